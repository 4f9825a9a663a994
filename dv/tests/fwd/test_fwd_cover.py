# =============================================================================
# test_fwd_cover.py : interlink supervision frames against the model
# =============================================================================

import cocotb

import fwd_model as fm
from fwd_bench import Frame, FwdBench, make_hdr
from test_fwd import SUP_MC, node_cfg

SOURCES = [0x02CE00000000 + n for n in range(1, 4)]


@cocotb.test()
async def test_interlink_supervision(dut):
    """Supervision frames from the interlink, tagged and untagged, take the supervision class."""
    bench = FwdBench(dut, seed=109)
    bench.set_cfg(node_cfg())
    await bench.start()
    rng = bench.rng
    for n in range(16):
        hdr = make_hdr(DA=SUP_MC, SA=rng.choice(SOURCES), ETYPE=fm.ETYPE_SUP, SUP=1)
        if n % 2:
            hdr.update(VLAN=1, PCP=rng.randrange(8))
        bench.send_il(Frame(fm.PORT_IL, hdr, rng.choice([60, 70]), 0, rng.randrange(65536)))
    await bench.drain()
    bench.finish(dut._log)
