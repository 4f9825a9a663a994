# =============================================================================
# test_switch_drr.py : tm_switch deficit carried across rounds, stream runts
# =============================================================================

import cocotb

import switch_model as sm
from switch_tb import Harness, check_drr_shares, make_frame

RUNT = 1


@cocotb.test()
async def test_drr_deficit_carried(dut):
    """Quanta of 1,500 and 500 bytes with 1,000-byte frames: each class overdraws
    its deficit and carries the rest, and the bytes still split 3:1."""
    h = Harness(dut, seed=19)
    h.ready_prob = [1.0, 1.0, 1.0, 1.0]
    h.quanta = [1500, 500] + [1528] * 6
    h.strict = [1, 1, 1, 1]
    await h.start()
    for _ in range(32):
        h.queue(sm.PORT_A, make_frame(h.rng, 1000), dest=0b0100, cls=0)
        h.queue(sm.PORT_B, make_frame(h.rng, 1000), dest=0b0100, cls=1)
    await h.run(40000)
    h.check("deficit carried")
    out = h.rx[2]
    check_drr_shares(dut._log, out, h.quanta)


@cocotb.test()
async def test_stream_runts(dut):
    """Interlink and host runts of 1 to 13 bytes, one-beat frames among them,
    between good frames: each runt is discarded and the good frames pass."""
    h = Harness(dut, seed=23)
    await h.start()
    for index in range(24):
        for port in (sm.PORT_IL, sm.PORT_HOST):
            length = 1 + index % 13
            h.queue(port, make_frame(h.rng, 60)[:length], status=1 << RUNT, dest=0b0011)
            h.queue(port, make_frame(h.rng, 60 + 8 * index), dest=0b0011)
    await h.run(40000)
    h.check("stream runts")
