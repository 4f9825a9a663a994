# =============================================================================
# dup_scenarios.py : traffic for the duplicate-table bench
# =============================================================================
import random

import dup_model as dm
from dup_bench import DupBench

A = dm.PORT_A
B = dm.PORT_B
START = 400
MIN_FRAME = 21
MAX_FRAME = 386


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
def random_sources(rng, count):
    sources = set()
    while len(sources) < count:
        sources.add(rng.getrandbits(48) & ~(1 << 40))
    return sorted(sources)


def source_pair_stream(bench, src, base, numbers, start, period, skew, early, corrupt_early=None,
                       fate_cycles=16, tag=None):
    """Early copy of base + i at start + i x period, late copy skew frames later.

    corrupt_early(i) says whether the early copy of base + i fails.
    """
    late = B if early == A else A
    for index in range(numbers):
        at = start + index * period
        ok = not (corrupt_early and corrupt_early(index))
        bench.lookup(early, src, base + index, ok=ok, at=at, fate_at=at + fate_cycles, tag=tag)
    for index in range(numbers):
        at = start + (index + skew) * period
        bench.lookup(late, src, base + index, at=at, fate_at=at + fate_cycles, tag=tag)


def interleave(rng, bench, plan, slot, start, displacement, corrupt, long_share=0.1):
    """Send the (src, seq) plan in order on A and, slightly shuffled, on B."""
    order_b = list(range(len(plan)))
    for index in range(len(order_b)):
        other = min(len(order_b) - 1, index + rng.randrange(displacement + 1))
        order_b[index], order_b[other] = order_b[other], order_b[index]
    end = start
    for port, order in ((A, list(range(len(plan)))), (B, order_b)):
        for position, item in enumerate(order):
            src, seq = plan[item]
            at = start + position * slot + rng.randrange(slot // 2)
            length = MAX_FRAME if rng.random() < long_share else MIN_FRAME - 5 + rng.randrange(8)
            bench.lookup(port, src, seq, ok=rng.random() >= corrupt, at=at, fate_at=at + length)
            end = max(end, at + length)
    return end


def source_plan(rng, sources, numbers):
    """Numbers in order per source, sources interleaved at random."""
    cursors = {src: rng.getrandbits(16) for src in sources}
    left = {src: numbers for src in sources}
    live = list(sources)
    plan = []
    while live:
        pick = rng.randrange(len(live))
        src = live[pick]
        plan.append((src, cursors[src] % dm.SEQ_MOD))
        cursors[src] += 1
        left[src] -= 1
        if not left[src]:
            live[pick] = live[-1]
            live.pop()
    return plan


def sources_for_sets(rng, set0, set1, count):
    found = []
    while len(found) < count:
        src = dm.source_with_sets(set0, set1, rng.getrandbits(48))
        if src not in found:
            found.append(src)
    return found


def field_sources(base, first, second, width):
    """Addresses equal to base outside two fields of width bits."""
    return [base | x << first | y << second for x in range(1 << width) for y in range(1 << width)]


# -----------------------------------------------------------------------------
# Random and capacity
# -----------------------------------------------------------------------------
def many_sources(seed, count=1024, numbers=2):
    rng = random.Random(seed)
    bench = DupBench("many_sources_%d" % seed)
    sources = random_sources(rng, count)
    plan = source_plan(rng, sources, numbers)
    end = interleave(rng, bench, plan, 12, START, 24, corrupt=0.03, long_share=0.02)
    bench.expect_no_eviction = True
    return bench


def fields_a_then_b(name, sources, seed, seq=100, slot=12):
    """Each source sends one number on ring A, then the same number on ring B."""
    rng = random.Random(seed)
    bench = DupBench(name)
    order = list(sources)
    rng.shuffle(order)
    at = START
    for port in (A, B):
        for src in order:
            bench.lookup(port, src, seq, at=at, fate_at=at + MIN_FRAME)
            at += slot
    bench.expect_no_eviction = True
    return bench


def fields_line_rate(name, sources, seed, numbers=4000, lag=12):
    """Consecutive numbers per source in random source order at the 64-byte
    frame rate on ring A, and the same frames lag frames later on ring B."""
    rng = random.Random(seed)
    bench = DupBench(name)
    plan = source_plan(rng, sources, -(-numbers // len(sources)))[:numbers]
    for port, offset in ((A, 0), (B, lag)):
        for index, (src, seq) in enumerate(plan):
            at = START + (index + offset) * MIN_FRAME
            bench.lookup(port, src, seq, at=at, fate_at=at + MIN_FRAME)
    bench.expect_no_eviction = True
    return bench


def churn(seed):
    """A hot pair of sets overflows the stash while background traffic runs."""
    rng = random.Random(seed)
    bench = DupBench("churn_%d" % seed)
    hot = sources_for_sets(rng, 17, 17 ^ 0x03, 2 * dm.WAYS + dm.STASH + 12)
    background = random_sources(rng, 64)
    plan = source_plan(rng, background, 6)
    interleave(rng, bench, plan, 24, START, 6, corrupt=0.05)
    # hot sources on A only, one at a time, so commit order is the fate order
    at = START + 5
    for round_index in range(3):
        order = list(hot)
        if round_index:
            rng.shuffle(order)
        for src in order:
            bench.lookup(A, src, 100 + round_index, at=at, fate_at=at + 10, tag="hot")
            if round_index:
                # an old number tells whether the source was evicted meanwhile
                bench.lookup(B, src, 100, ok=False, at=at + 12, tag="hot")
            at += 30
    bench.exclude_tags.add("hot")
    return bench


def random_traffic(seed, sources=48, numbers=40):
    """Mixed traffic with skew, corruption, long frames and MARKs."""
    rng = random.Random(seed)
    bench = DupBench("random_%d" % seed)
    ring = random_sources(rng, sources)
    plan = source_plan(rng, ring, numbers)
    end = interleave(rng, bench, plan, 16, START, 40, corrupt=0.1, long_share=0.15)
    sent = random_sources(rng, 6)
    at = START
    returns = []
    for index in range(60):
        src = sent[index % len(sent)]
        seq = 500 + index // len(sent)
        bench.mark(src, seq, at=at, tag="mark")
        returns.append((src, seq))
        at += rng.randrange(20, 120)
    at = max(at, end) + 50
    for port in (A, B):
        for src, seq in returns:
            bench.lookup(port, src, seq, at=at, fate_delay=rng.randrange(1, 6))
    return bench


# -----------------------------------------------------------------------------
# Directed
# -----------------------------------------------------------------------------
def same_cycle():
    bench = DupBench("same_cycle")
    rng = random.Random(7)
    src = random_sources(rng, 4)
    at = START
    # same number on both ports in the same cycle: ok/ok, bad/ok, ok/bad, bad/bad
    for index, (ok_a, ok_b) in enumerate([(1, 1), (0, 1), (1, 0), (0, 0), (1, 1)]):
        for port, ok in ((A, ok_a), (B, ok_b)):
            bench.lookup(port, src[0], 10 + index, ok=bool(ok), at=at, fate_delay=1 + 3 * port)
        at += 40
    # different numbers: the older must be served first, also across the wrap
    for seq_a, seq_b in [(101, 100), (100, 101), (0x0000, 0xFFFF), (0xFFFF, 0x0000), (300, 300 + 40000)]:
        bench.lookup(A, src[1], seq_a, at=at, fate_delay=2)
        bench.lookup(B, src[1], seq_b, at=at, fate_delay=2)
        at += 40
    # same cycle for a fresh source, with a MARK of another source pending
    bench.mark(src[3], 7, at=at)
    bench.lookup(A, src[2], 5, at=at, fate_delay=1)
    bench.lookup(B, src[2], 5, at=at, fate_delay=1)
    return bench


def skew_boundary(skew, early):
    """Late copy of s together with the early s + skew, many early copies failed."""
    rng = random.Random(skew * 2 + early)
    pattern = [rng.random() < 0.6 for _ in range(200)]
    bench = DupBench("skew_%d_%s_early" % (skew, "AB"[early]))
    src = 0x02AB00000000 | (skew << 8) | early
    source_pair_stream(bench, src, 1000, 200, START, MIN_FRAME, skew, early,
                       corrupt_early=lambda index: pattern[index])
    return bench


def skew_beyond(early):
    """Late copy of s one frame after the early s + 64, so s can be behind the window."""
    rng = random.Random(65 + early)
    pattern = [rng.random() < 0.5 for _ in range(140)]
    bench = DupBench("skew_65_%s_early" % "AB"[early], e2e=False)
    src = 0x02AC00000000 | early
    source_pair_stream(bench, src, 1000, 140, START, MIN_FRAME, 65, early,
                       corrupt_early=lambda index: pattern[index])
    return bench


def wrap(seed):
    rng = random.Random(seed)
    bench = DupBench("wrap_%d" % seed)
    src = 0x02CC00000000 | seed
    early = A if seed % 2 else B
    base = 0xFFFF - 40 - rng.randrange(20)
    late = B if early == A else A
    for index in range(140):
        at = START + index * MIN_FRAME
        bench.lookup(early, src, base + index, ok=rng.random() > 0.3, at=at, fate_at=at + 16)
    for index in range(140):
        at = START + (index + 40 + seed % 24) * MIN_FRAME
        bench.lookup(late, src, base + index, ok=rng.random() > 0.3, at=at, fate_at=at + 16)
    return bench


def corrupt_sequence():
    """A copy whose number was corrupted far ahead and whose FCS failed."""
    bench = DupBench("corrupt_sequence")
    src = 0x02DD00000001
    for index in range(120):
        at = START + index * MIN_FRAME
        seq = 2000 + index
        if index in (30, 70):
            bench.lookup(A, src, seq + 30000, ok=False, at=at, fate_at=at + 16, bogus=True)
        elif index == 50:
            bench.lookup(A, src, seq + 20000 + 32767, ok=False, at=at, fate_at=at + 16, bogus=True)
        else:
            bench.lookup(A, src, seq, at=at, fate_at=at + 16)
        bench.lookup(B, src, seq, at=at + 5 * MIN_FRAME, fate_at=at + 5 * MIN_FRAME + 16)
    return bench


def suppression():
    """Second pass of a corrupted frame on the same port, expiry and a full list."""
    bench = DupBench("suppression", suppress_age=2)
    src = 0x02EE00000002
    life = 2 * dm.SUPPRESS_UNIT
    at = START
    frames = []
    # corrupted on A, intact on B, second pass on A while the entry lives
    bench.lookup(A, src, 1, ok=False, at=at)
    bench.lookup(B, src, 1, at=at + 30)
    frames.append(("second pass, copy on B", bench.lookup(A, src, 1, ok=False, at=at + 300), False))
    # corrupted on A only, second pass corrupted again
    bench.lookup(A, src, 2, ok=False, at=at + 400)
    frames.append(("second pass, no other copy", bench.lookup(A, src, 2, ok=False, at=at + 700), False))
    # after expiry the pass is forwarded again (the second pass above renewed the entry)
    frames.append(("after expiry", bench.lookup(A, src, 1, ok=False, at=at + 2 * life), True))
    # nine failures fill the list, the first is replaced
    at = START + 3 * life
    for index in range(9):
        bench.lookup(B, src, 100 + index, ok=False, at=at + 30 * index)
    at += 400
    frames.append(("kept entry", bench.lookup(B, src, 101, ok=False, at=at), False))
    frames.append(("replaced entry", bench.lookup(B, src, 100, ok=False, at=at + 30), True))
    bench.directed = [(name, frame, lambda record, expected=expected: record.observed[1] == expected)
                      for name, frame, expected in frames]
    return bench


def mark_late():
    bench = DupBench("mark_late")
    src = 0x02FF00000003
    at = START
    for seq in range(100, 300):
        bench.mark(src, seq, at=at)
        at += 3
    checks = []
    at += 100
    for port in (A, B):
        for seq in (299, 250, 236):
            checks.append(("in window", bench.lookup(port, src, seq, at=at)))
            at += 20
        for seq in (100, 150, 235):
            checks.append(("late", bench.lookup(port, src, seq, at=at)))
            at += 20
    bench.directed = [(name, frame, lambda record, code=(dm.DUP if name == "in window" else dm.STALE):
                       record.observed[1] is False and record.observed[0] == code)
                      for name, frame in checks]
    return bench


def fate_race(length):
    """First copy fails; the second is requested before, at and after that fate."""
    bench = DupBench("fate_race_%d" % length)
    src = 0x02A700000007
    at = START
    seq = 10
    frame_cycles = length // 4
    for first_ok, second_ok in ((False, True), (False, False), (True, True)):
        for delta in range(-14, 8):
            fate = at + max(frame_cycles, 16)
            bench.lookup(A, src, seq, ok=first_ok, at=at, fate_at=fate)
            bench.lookup(B, src, seq, ok=second_ok, at=fate + delta, fate_delay=2)
            seq += 1
            at = fate + 40
    return bench


def reset_in_traffic(seed):
    rng = random.Random(seed)
    bench = DupBench("reset_%d" % seed)
    ring = random_sources(rng, 16)
    plan = source_plan(rng, ring, 30)
    end = interleave(rng, bench, plan, 14, START, 8, corrupt=0.1, long_share=0.2)
    bench.reset(START + (end - START) // 2, length=5)
    # a request raised during the sweep and one in the first cycle after it
    after = random_sources(rng, 2)
    bench.lookup(A, after[0], 1, after_init=0)
    bench.lookup(B, after[0], 1, after_init=0)
    bench.lookup(A, after[1], 1, after_init=300)
    bench.reset(end + 200, length=3)
    bench.lookup(A, after[1], 2, after_init=0)
    bench.lookup(B, after[1], 2, after_init=0)
    bench.mark(after[0], 9, at=0)
    return bench


def aging(seed):
    """Idle sources age out between the bounds while live sources stay."""
    rng = random.Random(seed)
    unit = dm.COARSE_CYCLES
    bench = DupBench("aging_%d" % seed, aging=2, suppress_age=1)
    live = random_sources(rng, 4)
    idle = random_sources(rng, 4)
    seq = {src: 0 for src in live + idle}
    for src in live + idle:
        bench.lookup(A, src, 0, at=START)
    checks = []
    for step in range(1, 19):
        at = START + step * unit // 4
        for src in live:
            seq[src] += 1
            bench.lookup(A, src, seq[src], at=at)
            bench.lookup(B, src, seq[src], at=at, ok=rng.random() > 0.5)
            probe = bench.lookup(B, src, 0, ok=False, at=at + 40)
            checks.append(("live kept", probe, lambda record: record.observed[0] == dm.DUP))
        for src in idle:
            probe = bench.lookup(B, src, 0, ok=False, at=at + 80)
            if step < 4:
                checks.append(("idle kept", probe, lambda record: record.observed[0] == dm.DUP))
            elif step > 16:
                checks.append(("idle removed", probe, lambda record: record.observed[0] == dm.NEW))
    bench.directed = checks
    return bench


def aging_churn(seed):
    """A full population leaves by aging and a new one takes its place."""
    rng = random.Random(seed)
    unit = dm.COARSE_CYCLES
    bench = DupBench("aging_churn_%d" % seed, aging=2, suppress_age=1)
    population = random_sources(rng, 1024 + 960)
    rng.shuffle(population)
    first = population[:1024]
    second = population[1024:]
    plan = source_plan(rng, first, 1)
    interleave(rng, bench, plan, 12, START, 24, corrupt=0.02, long_share=0.0)
    live = first[:64]
    numbers = {src: seq for src, seq in plan if src in live}
    for step in range(1, 9):
        at = START + step * unit // 2
        for index, src in enumerate(live):
            numbers[src] += 1
            bench.lookup(A, src, numbers[src], at=at + 12 * index)
            bench.lookup(B, src, numbers[src], at=at + 12 * index + 6)
    interleave(rng, bench, source_plan(rng, second, 1), 12, START + 4 * unit + unit // 2, 24,
               corrupt=0.02, long_share=0.0)
    bench.expect_no_eviction = True
    return bench


# -----------------------------------------------------------------------------
# DANP: LAN lookups final at issue
# -----------------------------------------------------------------------------
def danp_line_rate(seed, frames=600, aging=0):
    """Both LANs at the 64-byte frame rate with final LOOKUPs.

    Each LAN carries every frame of a few sources, some lost on one LAN, with
    a skew of up to 24 frames between the LANs and none for a run of frames,
    so that both copies of a number are requested in the same cycle. The
    numbers start close to the wrap, and node frames are marked on the way.
    """
    rng = random.Random(seed)
    bench = DupBench("danp_line_rate_%d" % seed, aging=aging, suppress_age=1)
    sources = random_sources(rng, 6)
    cursors = {src: 0xFFFF - rng.randrange(80) for src in sources}
    plan = []
    for _ in range(frames):
        src = rng.choice(sources)
        plan.append((src, cursors[src] % dm.SEQ_MOD))
        cursors[src] += 1
    lag = 0
    for index, (src, seq) in enumerate(plan):
        at = START + index * MIN_FRAME
        if frames // 3 <= index < frames // 2:
            lag = 0
        elif index % 40 == 0:
            lag = rng.randrange(25)
        lost = rng.random()
        if lost >= 0.04:
            bench.lookup(A, src, seq, at=at, final=True)
        if lost < 0.02 or lost >= 0.06:
            bench.lookup(B, src, seq, at=at + lag * MIN_FRAME, final=True)
    node = random_sources(rng, 1)[0]
    for index in range(40):
        bench.mark(node, 7000 + index, at=START + index * 15 * MIN_FRAME)
    return bench


def danp_with_scrub(seed):
    """The line-rate mix long enough for two SCRUB walks, with aging on."""
    return danp_line_rate(seed, frames=2 * dm.COARSE_CYCLES // MIN_FRAME + 400, aging=2)
