# =============================================================================
# test_switch_ncell256.py : admission at reset values in the 256-cell build
# =============================================================================

import os
import sys

import cocotb

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "switch"))

import switch_model as sm  # noqa: E402
from switch_tb import MAX_LEN, Harness, make_frame  # noqa: E402

LONGEST = MAX_LEN - 4


def small_harness(dut, seed):
    """The bench at the reset QUEUE values of the model's build, which must be
    the build under test."""
    assert len(dut.free_cells) == sm.CELL_W + 1, "free_cells is %d bits, the model's build has %d cells" % (
        len(dut.free_cells), sm.NCELL)
    h = Harness(dut, seed=seed)
    assert h.reserve == [[r for r, _ in row] for row in sm.reset_queues()]
    return h


def sent(h, frame, egresses):
    for egress in egresses:
        copies = [rx for rx in h.rx[egress] if rx.get("frame") is frame]
        assert len(copies) == 1, "frame %d left egress %d %d times" % (frame.index, egress, len(copies))


@cocotb.test()
async def test_reset_values_admit_every_stream(dut):
    """A 60-byte interlink frame, a redundant host frame and a raw host frame
    for ring A are admitted and sent at the reset values."""
    h = small_harness(dut, seed=31)
    await h.start()
    il = h.queue(sm.PORT_IL, make_frame(h.rng, 60), dest=0b0011)
    redundant = h.queue(sm.PORT_HOST, make_frame(h.rng, 60), dest=0b0011, seq_new=True)
    raw = h.queue(sm.PORT_HOST, make_frame(h.rng, 60), dest=0b0001, seq_new=False)
    await h.run(5000)
    h.check("reset values")
    sent(h, il, (sm.PORT_A, sm.PORT_B))
    sent(h, redundant, (sm.PORT_A, sm.PORT_B))
    sent(h, raw, (sm.PORT_A,))


@cocotb.test()
async def test_reset_values_longest_frames(dut):
    """Frames of MAX_LEN - 4 bytes from both streams, host frames to three
    egresses among them, pass one after another at the reset values."""
    h = small_harness(dut, seed=32)
    await h.start()
    frames = []
    for index in range(4):
        frames.append((h.queue(sm.PORT_IL, make_frame(h.rng, LONGEST), dest=0b0011), (0, 1)))
        mask = (0b0011, 0b0111, 0b0001, 0b0110)[index]
        frames.append((h.queue(sm.PORT_HOST, make_frame(h.rng, LONGEST), dest=mask,
                               seq_new=(mask == 0b0011)), [e for e in range(3) if mask >> e & 1]))
    await h.run(30000)
    h.check("longest frames")
    for frame, egresses in frames:
        sent(h, frame, egresses)


@cocotb.test()
async def test_reset_values_store_ring(dut):
    """With ring frames stored whole before their decision (DANP), the pool
    at the reset values still holds a host precharge of three frames."""
    h = small_harness(dut, seed=33)
    h.store_ring = 1
    await h.start()
    host = h.queue(sm.PORT_HOST, make_frame(h.rng, LONGEST), dest=0b0111, seq_new=False)
    il = h.queue(sm.PORT_IL, make_frame(h.rng, LONGEST), dest=0b0011)
    ring = h.queue(sm.PORT_A, make_frame(h.rng, 1000), dest=0b0100, dec_delay=300)
    await h.run(20000)
    h.check("store ring")
    sent(h, host, (0, 1, 2))
    sent(h, il, (0, 1))
    sent(h, ring, (2,))
