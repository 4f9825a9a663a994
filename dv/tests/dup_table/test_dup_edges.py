# =============================================================================
# test_dup_edges.py : stash eviction order and SCRUB walk over the stash
# =============================================================================
import random

import cocotb

import dup_model as dm
from dup_bench import DupBench
from dup_scenarios import A, B, START, sources_for_sets
from test_dup_table import run_all

UNIT = dm.COARSE_CYCLES
BANKED = 2 * dm.WAYS
SPACING = 30


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
def fill_stash(bench, sources, at):
    """Commit every source once on A. The first eight fill the two sets."""
    for src in sources:
        bench.lookup(A, src, 1, at=at, fate_at=at + 10, tag="fill")
        at += SPACING
    return at


def expect(bench, name, frame, code):
    bench.directed.append((name, frame, lambda record, code=code: record.observed[0] == code))


# -----------------------------------------------------------------------------
# Scenarios
# -----------------------------------------------------------------------------
def eviction_order(seed):
    """A full stash evicts the slots with the oldest last-seen time first.

    Slots 0 to 7 are refreshed one coarse unit after the fill, so the six
    evictions that follow must take slots 8 to 13 in turn, never a refreshed
    slot and never slot 0 again.
    """
    rng = random.Random(seed)
    bench = DupBench("eviction_order_%d" % seed)
    hot = sources_for_sets(rng, 0x5A, 0xC3, BANKED + dm.STASH + 6)
    stashed = hot[BANKED:BANKED + dm.STASH]
    extra = hot[BANKED + dm.STASH:]
    fill_stash(bench, hot[:BANKED + dm.STASH], START)

    # refresh the lower half of the stash in the next coarse unit
    at = UNIT + 2000
    for src in stashed[:8]:
        bench.lookup(A, src, 2, at=at, fate_at=at + 10)
        at += SPACING

    # new sources of the same sets, one eviction each
    for src in extra:
        bench.lookup(A, src, 1, at=at, fate_at=at + 10)
        at += SPACING

    # number 1 is in the window of a kept entry and unknown to a new one
    at += 100
    for slot, src in enumerate(stashed):
        probe = bench.lookup(B, src, 1, ok=False, at=at)
        kept = slot < 8 or slot >= 8 + len(extra)
        expect(bench, "slot %d %s" % (slot, "kept" if kept else "evicted"), probe, dm.DUP if kept else dm.NEW)
        at += SPACING
    for src in extra:
        expect(bench, "evicting source kept", bench.lookup(B, src, 1, ok=False, at=at), dm.DUP)
        at += SPACING
    return bench


def scrub_over_stash(seed, frames=320):
    """Both rings probe a full stash of young entries through a SCRUB walk.

    Aging is 4 units and every entry is less than two units old, so each
    probe must find its entry. Back-to-back probes place many LOOKUPs right
    behind the SCRUB of their own stash slot.
    """
    rng = random.Random(seed)
    bench = DupBench("scrub_over_stash_%d" % seed, aging=4, suppress_age=1)
    hot = sources_for_sets(rng, 0x3C, 0x96, BANKED + dm.STASH)
    stashed = hot[BANKED:]
    fill_stash(bench, hot, START)

    # the walk starts when the coarse time first advances
    at = UNIT - 200
    for index in range(frames):
        for port, stride in ((A, 1), (B, 7)):
            src = stashed[(index * stride + port * 5) % dm.STASH]
            probe = bench.lookup(port, src, 1, ok=False, at=at, fate_delay=1)
            expect(bench, "young stash entry found", probe, dm.DUP)
    return bench


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def stash_eviction_order(dut):
    await run_all(dut, [eviction_order(seed) for seed in (1, 2)])


@cocotb.test()
async def scrub_walk_keeps_stash(dut):
    await run_all(dut, [scrub_over_stash(1)])
