# =============================================================================
# test_switch_edges.py : tm_switch ring reserve and late decisions
# =============================================================================

import cocotb

import switch_model as sm
from switch_tb import Harness, make_frame

RING_RESERVE = 6

# admission answers a ring decision 2 or 3 cycles after it arrives
ADMIT_LATE = 3


def reserve_in_use(frames, frame, stored):
    """Fewest and most cells of earlier stored frames of the same ingress that
    can still be undecided at the first beat of `frame`. A decision admitted
    within two cycles of that beat may fall on either side of it."""
    fewest = most = 0
    for other in frames:
        if other is frame:
            break
        if other.ingress != frame.ingress or not stored[other.index]:
            continue
        admitted = other.dec_at + ADMIT_LATE
        cells = sm.cells_of(len(other.data))
        if admitted > frame.sof_cycle + 2:
            fewest += cells
        if admitted >= frame.sof_cycle - 2:
            most += cells
    return fewest, most


@cocotb.test()
async def test_ring_reserve_used_up(dut):
    """Ring frames whose decisions come late use up their ingress reserve, so
    the next frame is stored empty and all its buffered copies are dropped,
    while the frames around it leave intact and every cell comes back."""
    h = Harness(dut, seed=31)
    await h.start()

    # ring A: two 3-cell frames fill the reserve, the third starts on it
    for n in range(5):
        h.queue(sm.PORT_A, make_frame(h.rng, 120), dest=0b0110, cls=n % 2, dec_delay=90 if n < 2 else 20,
                idle_before=10 if n == 3 else 0)

    # ring B: three 2-cell frames fill the reserve, the fourth starts on it
    for n in range(6):
        h.queue(sm.PORT_B, make_frame(h.rng, 60), dest=0b0101, cls=n % 2, dec_delay=75 if n < 3 else 20,
                idle_before=15 if n == 4 else 0)

    await h.run(6000)
    h.check("reserve used up", expect_no_drops=False)

    stored = {}
    empty = []
    for frame in h.model.frames:
        fewest, most = reserve_in_use(h.model.frames, frame, stored)
        assert (fewest < RING_RESERVE) == (most < RING_RESERVE), \
            "frame %d: a decision lands too close to its first beat" % frame.index
        stored[frame.index] = most < RING_RESERVE
        buffered = frame.fields["DEST"] & ~(1 << frame.ingress) & 0xF
        if stored[frame.index]:
            assert frame.dropped == 0, "frame %d stored but dropped at %x" % (frame.index, frame.dropped)
        else:
            empty.append(frame)
            assert frame.dropped == buffered, \
                "frame %d started on a used-up reserve, dropped at %x, want %x" % (frame.index, frame.dropped,
                                                                                  buffered)
    dut._log.info("reserve used up: frames %s started with no reserve left", [f.index for f in empty])
    assert {f.ingress for f in empty} == {sm.PORT_A, sm.PORT_B}, "the reserve was not used up on both rings"
