# =============================================================================
# test_danp_cover.py : DANP trailers with the right suffix and a wrong size
# =============================================================================
import cocotb

import node_model as nm
import tm_prp as tp
from tm_prp import ModeEnv
from tm_traffic import GROUP, source_mac

OTHER_NODE = bytes.fromhex("02CC000000D3")


def with_size(frame, size):
    """The frame with the size field of its trailer replaced, suffix and LAN kept."""
    word = int.from_bytes(frame[-4:-2], "big")
    word = (word & 0xF000) | (size & 0xFFF)
    return bytes(frame[:-4]) + word.to_bytes(2, "big") + bytes(frame[-2:])


@cocotb.test()
async def test_trailer_size_off_by_one(dut):
    """Trailers one byte too long and too short on both LANs: no trailer, delivered unchanged if multicast."""
    env = ModeEnv(dut, seed=95)
    await env.start()
    await env.set_mode(nm.MODE_DANP)
    sent = 0
    for port, lan in ((nm.PORT_A, nm.LAN_A), (nm.PORT_B, nm.LAN_B)):
        for n, (dst, length) in enumerate(((GROUP, 300), (OTHER_NODE, 120), (GROUP, 64))):
            good = tp.prp_frame(dst, source_mac(170 + port), 20 + n, lan, length, 3400000 + 10 * port + n)
            size = nm.trailer_of(good).size
            for delta in (1, -1):
                frame = with_size(good, size + delta)
                assert nm.trailer_of(frame) is None and frame[-2:] == bytes.fromhex("88FB")
                env.rings[port].send(frame, ident=("size", port, n, delta))
                sent += 1
        await env.wait_sources()
    await env.cycles(500)
    await env.check("danp_trailer_size")
    for port in (nm.PORT_A, nm.PORT_B):
        counted = env.model.counter_range(port, nm.CNT_NO_TRAILER).low
        assert counted == sent // 2, "stimulus: NO_TRAILER of port %d is %d, %d sent" % (port, counted, sent // 2)
