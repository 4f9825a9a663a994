# =============================================================================
# test_top_cover.py : top-level cases for cover points of the test plan
# =============================================================================
import cocotb

import node_model as nm
import tm_topframes as tf
from tm_env import TopEnv
from tm_traffic import GROUP

PEER = bytes.fromhex("02BB00000061")
FABRIC = bytes.fromhex("02CC00000061")


@cocotb.test()
async def test_tail_drop_every_class(dut):
    """Ring frames of all eight classes into B queues limited to one cell: each frame is forwarded or counted."""
    env = TopEnv(dut, seed=61)
    await env.start()

    # a 64-byte frame takes two cells, so only a bypassed copy leaves B
    for klass in range(8):
        await env.write(0x0100 + 0x20 * nm.PORT_B + 4 * klass, 1 << 16)

    # Runs of three frames per class. Back-to-back ring frames of one ingress keep the
    # bypass while B has nothing else queued, so interlink frames of every class are
    # offered alongside to keep B busy and make ring frames find their queue.
    per_class = 6
    sent = {klass: 0 for klass in range(8)}
    for klass in range(8):
        env.il.send(tf.plain_frame(GROUP, FABRIC, 1400, 632000 + klass, vlan=klass << 13 | 7))
    for index in range(8 * per_class):
        klass = index // 3 % 8
        frame = tf.hsr_frame(GROUP, PEER, 900 + index, 0, 64, 631000 + index, vlan=klass << 13 | 7)
        env.rings[nm.PORT_A].send(frame, ident=("class", klass, index))
        sent[klass] += 1
    await env.wait_sources()

    drops = tuple((nm.PORT_B, klass) for klass in range(8))
    board = await env.check("tail_drop_every_class", tail_drop=drops)
    forwarded = [m.expected.ident for m in board.matched(nm.PORT_B)
                 if isinstance(m.expected.ident, tuple) and m.expected.ident[0] == "class"]
    assert len(board.matched(nm.PORT_IL)) == 8 * per_class, "interlink copies lost with the tail drop"
    for klass in range(8):
        dropped = await env.read_drop(nm.PORT_B, klass)
        passed = sum(1 for ident in forwarded if ident[1] == klass)
        env.log.info("class %d at B: %d forwarded, %d tail-dropped", klass, passed, dropped)
        assert passed + dropped == sent[klass], "class %d: %d forwarded and %d dropped of %d" % (
            klass, passed, dropped, sent[klass])
        # ring frames that find B busy with interlink frames are tail-dropped at the one-cell limit
        assert dropped > 0, "class %d: no tail drop with a limit below one frame" % klass
