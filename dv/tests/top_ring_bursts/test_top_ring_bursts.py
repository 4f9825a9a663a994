# =============================================================================
# test_top_ring_bursts.py : ring bursts faster than lane-0 pacing, first trains
# =============================================================================
import random

import cocotb

import node_model as nm
import tm_topframes as tf
from tm_env import TopEnv, report
from tm_ring import LANES, LINE_GAP, deficit_idle_gaps, input_gaps

BURST_GROUP = bytes.fromhex("01AA00000001")
BURST_SOURCE = bytes.fromhex("02BB00000001")
MIX_GROUP = "01:00:5e:00:00:07"
LATENCY_LIMIT = 48
MIN_GAP = LINE_GAP + 1


async def start_env(dut, seed):
    env = TopEnv(dut, seed=seed)
    env.gap_starts = True
    await env.start()
    return env


def whole_copies(env, records, egress, strip):
    """Copies on one egress that differ from the frame sent, as (ident, bytes sent, bytes seen,
    marked good), and the idents of frames with no copy there."""
    sent = {r.ident: r for r in records}
    faults = []
    seen = set()
    for frame in env.observed()[egress]:
        ident = tf.ident_of(frame.data)
        if ident not in sent:
            continue
        seen.add(ident)
        payload = bytes(sent[ident].wire[:-4])
        wanted = nm.strip_hsr(payload) if strip else payload
        if frame.data != wanted or frame.bad:
            faults.append((ident, len(wanted), len(frame.data), not frame.bad))
    missing = sorted(set(sent) - seen)
    return faults, missing


def describe_faults(name, faults, missing):
    text = []
    for ident, wanted, got, good in faults[:6]:
        text.append("number %d: %d bytes sent, %d out%s" % (ident % 1000, wanted, got,
                                                            " and marked good" if good else ""))
    if missing:
        text.append("missing %s" % [ident % 1000 for ident in missing[:8]])
    return "%s: %d copies not whole%s" % (name, len(faults) + len(missing),
                                          (" (" + "; ".join(text) + ")") if text else "")


async def run_burst(env, name, sizes, gaps, ident_base):
    """Ring A sends one source's numbers 0 to len(sizes) - 1 with the given gaps; every copy must
    leave ring B and the interlink whole."""
    ring = env.rings[nm.PORT_A]
    records = []
    for number, size in enumerate(sizes):
        frame = tf.hsr_frame(BURST_GROUP, BURST_SOURCE, number, 0, size, ident_base + number)
        gap = gaps[number - 1] if number else None
        records.append(ring.send(frame, ident=ident_base + number, gap=gap))
    await env.wait_sources()
    await env.drain()

    measured = input_gaps(records)
    lanes = sorted({r.lane for r in records})
    assert measured == list(gaps), "ring A input gaps %s differ from the plan" % measured[:8]
    lines = ["%s: %d frames of %d to %d bytes, gaps %d to %d bytes averaging %.2f, Start lanes %s"
             % (name, len(sizes), min(sizes), max(sizes), min(measured), max(measured),
                sum(measured) / len(measured), lanes)]
    failures = []
    for egress, strip in ((nm.PORT_B, False), (nm.PORT_IL, True)):
        faults, missing = whole_copies(env, records, egress, strip)
        lines.append("  %s: %d of %d copies whole" % (nm.PORT_NAMES[egress], len(sizes) - len(faults)
                                                      - len(missing), len(sizes)))
        if faults or missing:
            failures.append(describe_faults(nm.PORT_NAMES[egress], faults, missing))
    report(env.log, name, lines)
    assert not failures, "; ".join(failures)
    await env.check(name)
    return records


# -----------------------------------------------------------------------------
# Deficit idle count bursts, Starts in lane 0
# -----------------------------------------------------------------------------
@cocotb.parametrize(sizes=[(1404, 1521), (300, 1000)])
@cocotb.test()
async def test_deficit_idle_burst_lane0(dut, sizes):
    """64 frames on ring A at deficit idle count, 9 to 15 byte gaps averaging 12, every Start in
    lane 0: every copy leaves ring B and the interlink whole."""
    env = await start_env(dut, 4100 + sizes[0])
    rng = random.Random(sizes[0])
    lengths = [rng.randint(*sizes) for _ in range(64)]
    gaps = deficit_idle_gaps(lengths)
    records = await run_burst(env, "dic_burst_%d" % sizes[0], lengths, gaps, 410000)
    assert {r.lane for r in records} == {0}, "a Start left lane 0"
    # the deficit left at the end of the burst is at most 3 bytes
    assert min(gaps) >= 9 and max(gaps) <= 15 and 0 <= MIN_GAP * len(gaps) - sum(gaps) < LANES, \
        "gaps of %d to %d bytes, %d in all" % (min(gaps), max(gaps), sum(gaps))


# -----------------------------------------------------------------------------
# Exact 12-byte gaps, Starts in the lane that follows
# -----------------------------------------------------------------------------
EXACT_CASES = [(seed, 1400, 1517) for seed in (1, 2, 3, 5, 8, 13)] + [(seed, 300, 1000) for seed in (21, 34, 55)]


@cocotb.parametrize(case=EXACT_CASES)
@cocotb.test()
async def test_exact_gap_burst(dut, case):
    """64 frames on ring A with gaps of exactly 12 bytes, each Start in the lane that follows:
    every copy leaves ring B and the interlink whole."""
    seed, low, high = case
    env = await start_env(dut, 4200 + seed)
    rng = random.Random(seed * 7 + low)
    lengths = [rng.randint(low, high) for _ in range(64)]
    records = await run_burst(env, "exact_gap_%d_%d" % (low, seed), lengths, [MIN_GAP] * 63,
                              420000 + 1000 * seed)
    assert len({r.lane for r in records}) > 1, "every Start fell in one lane"


# -----------------------------------------------------------------------------
# Random mix at about 30 % load, Starts in random lanes
# -----------------------------------------------------------------------------
def mix_plan(rng, frames, load):
    """Sizes and gaps of a random mix: long runs of frames mostly at exactly 12-byte gaps, so that
    chains form, with idle between runs to bring the load down to about load."""
    sizes = [rng.choice((64, 65, 66, 67, 128, 333, 614, 700, 1000, 1522)) if rng.random() < 0.5
             else rng.randint(64, 1522) for _ in range(frames)]
    busy = sum(size + len(tf.MAGIC) for size in sizes)
    idle_total = int(busy * (1 - load) / load)
    breaks = sorted(rng.sample(range(1, frames - 1), frames // 48))
    share = idle_total // len(breaks)
    gaps = []
    for number in range(1, frames):
        gap = MIN_GAP if rng.random() < 0.85 else MIN_GAP + rng.randint(1, LANES - 1)
        if number in breaks:
            gap += rng.randint(share // 2, share * 3 // 2)
        gaps.append(gap)
    return sizes, gaps


@cocotb.test()
async def test_random_lane_mix(dut):
    """Both ring inputs carry random frames at about 30 % load, each Start in a random lane and gaps
    of at least 12 bytes: every frame is forwarded and delivered whole."""
    env = await start_env(dut, 4300)
    rng = random.Random(4300)
    sources = {nm.PORT_A: bytes.fromhex("02BB000000A1"), nm.PORT_B: bytes.fromhex("02BB000000B1")}
    records = {}
    plans = {}
    for port in (nm.PORT_A, nm.PORT_B):
        sizes, gaps = mix_plan(rng, 160, 0.3)
        plans[port] = (sizes, gaps)
        ring = env.rings[port]
        base = 430000 + 10000 * port
        records[port] = []
        for number, size in enumerate(sizes):
            frame = tf.hsr_frame(MIX_GROUP, sources[port], number, port, size, base + number)
            records[port].append(ring.send(frame, ident=base + number, lane=rng.randrange(LANES),
                                           gap=gaps[number - 1] if number else None))
    await env.wait_sources(limit=400000)
    await env.drain()

    lines = []
    failures = []
    for port, other in ((nm.PORT_A, nm.PORT_B), (nm.PORT_B, nm.PORT_A)):
        sent = records[port]
        span = sent[-1].end - sent[0].start + 1
        busy = sum((len(r.wire) + len(tf.MAGIC)) / LANES for r in sent)
        measured = input_gaps(sent)
        lanes = sorted({r.lane for r in sent})
        lines.append("ring %s: %d frames, load %.2f, gaps at least %d bytes, Start lanes %s"
                     % (nm.PORT_NAMES[port], len(sent), busy / span, min(measured), lanes))
        assert min(measured) >= MIN_GAP and lanes == [0, 1, 2, 3], "ring %s input is not the mix planned" \
            % nm.PORT_NAMES[port]
        for egress, strip in ((other, False), (nm.PORT_IL, True)):
            faults, missing = whole_copies(env, sent, egress, strip)
            if faults or missing:
                failures.append(describe_faults("%s to %s" % (nm.PORT_NAMES[port], nm.PORT_NAMES[egress]),
                                                faults, missing))
    report(env.log, "random_lane_mix", lines)
    assert not failures, "; ".join(failures)
    await env.check("random_lane_mix")


# -----------------------------------------------------------------------------
# First trains after reset
# -----------------------------------------------------------------------------
TRAIN_SIZES = {nm.PORT_A: (525, 502, 586, 576, 411, 585, 500, 450),
               nm.PORT_B: (577, 559, 420, 511, 579, 531, 480, 520)}
TRAIN_SOURCES = {nm.PORT_A: bytes.fromhex("02BB000000C1"), nm.PORT_B: bytes.fromhex("02BB000000C2")}
SLOT_PERIOD = 8
ISSUE_PHASE = 2


async def send_trains(env, first_number, ident_base):
    """Both ring inputs start a back-to-back train at lane-0, 12-byte pacing in one cycle."""
    queued = env.now()
    trains = {}
    for port in (nm.PORT_A, nm.PORT_B):
        trains[port] = []
        for index, size in enumerate(TRAIN_SIZES[port]):
            number = first_number + index
            ident = ident_base + 100 * port + index
            frame = tf.hsr_frame(BURST_GROUP, TRAIN_SOURCES[port], number, port, size, ident)
            trains[port].append(env.rings[port].send(frame, ident=ident))
    await env.wait_sources()
    return queued, trains


def train_latencies(env, board, trains):
    latency = {}
    for port, other in ((nm.PORT_A, nm.PORT_B), (nm.PORT_B, nm.PORT_A)):
        starts = {m.expected.ident: m.observed.start for m in board.matched(other)}
        latency[port] = [starts[r.ident] - r.start if r.ident in starts else None for r in trains[port]]
    return latency


@cocotb.test()
async def test_first_trains_after_reset(dut):
    """After reset, with no frame before, both ring inputs start back-to-back trains in one cycle:
    every frame leaves the other ring port within 48 cycles of its Start, and within the duplicate
    table's two-cycle issue phase of the slowest frame of the same train sent again once the
    egresses have been idle, because the latency of a frame on the bypass does not depend on the
    frames before it."""
    env = await start_env(dut, 4400)
    queued, first = await send_trains(env, 0, 440000)
    assert first[nm.PORT_A][0].start == first[nm.PORT_B][0].start, "the trains did not start in one cycle"
    await env.cycles(400)

    # the same trains again, in the same phase of the 8-cycle slot schedule
    while (env.now() - queued) % SLOT_PERIOD:
        await env.cycles(1)
    _, again = await send_trains(env, len(TRAIN_SIZES[nm.PORT_A]), 441000)
    phase = (again[nm.PORT_A][0].start - first[nm.PORT_A][0].start) % SLOT_PERIOD
    assert phase == 0 and again[nm.PORT_A][0].start == again[nm.PORT_B][0].start, "second trains out of phase"
    for trains in (first, again):
        for port in trains:
            gaps = input_gaps(trains[port])
            assert all(r.lane == 0 for r in trains[port]) and all(MIN_GAP <= g < MIN_GAP + LANES for g in gaps)

    board = await env.check("first_trains")
    early = train_latencies(env, board, first)
    later = train_latencies(env, board, again)
    lines = ["Start in to Start out, cycles, trains started in one cycle on both ring inputs"]
    faults = []
    for port, other in ((nm.PORT_A, nm.PORT_B), (nm.PORT_B, nm.PORT_A)):
        name = "%s to %s" % (nm.PORT_NAMES[port], nm.PORT_NAMES[other])
        lines.append("  %s after reset %s" % (name, early[port]))
        lines.append("  %s again      %s" % (name, later[port]))
        if any(value is None or value > LATENCY_LIMIT for value in later[port]):
            faults.append("%s second train took %s cycles, limit %d" % (name, later[port], LATENCY_LIMIT))
            continue
        # the two copies of a train may meet the table's two-cycle issue phase differently
        bypass = max(later[port]) + ISSUE_PHASE
        for index, value in enumerate(early[port]):
            if value is None or value > LATENCY_LIMIT:
                faults.append("%s frame %d took %s cycles, limit %d" % (name, index, value, LATENCY_LIMIT))
            elif value > bypass:
                faults.append("%s frame %d took %d cycles, at most %d when sent again" % (name, index, value,
                                                                                        bypass - ISSUE_PHASE))
    report(env.log, "first_trains", lines)
    assert not faults, "; ".join(faults)
