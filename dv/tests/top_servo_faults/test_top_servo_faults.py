# =============================================================================
# test_top_servo_faults.py : adversarial servo sources at the top
# =============================================================================
import cocotb
from cocotb.triggers import FallingEdge

import node_model as nm
import servo_model as sv
import tm_ptp
from fault_bench import (CLOCK_STATE, FAR, INTERVAL, IRQ_STATUS, LOCKED_BY, PPS_WIDTH, QUICK, RATE, SECONDS,
                         FaultBench, PerSequence, locked_bench)
from servo_bench import POLL, RX_DELAY, STEP_DELAY, ServoBench, Snapshot, signed64
from servo_model import SECOND, UNIT
from tm_ptp import FOLLOW_UP
from tm_grandmaster import GM_MAC, clock_at_second
from tm_ptp_peer import sfd_ps

NOMINAL = (3 << 32) | 0x33333333
ROUND_PERIOD = 4650

SOURCES_ALL = 0b111
SOURCE_A = 0b001
SOURCE_B = 0b010
SOURCE_PPS = 0b100

# SERVO_STATUS words: sources taking part, flagged, no majority, not voted, stepped
STATUS_MASK = 0x7F7
THREE_REJECT_A = 0x017
RING_A_OUT_B_ALONE = 0x213
TWO_SPLIT_A_B = 0x133


def ns(value):
    return value * UNIT


def path_after(model, cycle):
    return [sv.STATE_NAMES[c.after] for c in model.changes if c.cycle > cycle and not c.optional]


def pps_rounds(model, since):
    return [r for r in model.rounds if r.cycle > since and sv.SOURCE_PPS in r.samples]


async def after_pulse(bench):
    """Just after the next pps_in pulse, where a grandmaster jump meets no PPS_DELAY write."""
    count = len(bench.pps.pulses)
    while len(bench.pps.pulses) == count:
        await bench.cycles(16)
    await bench.cycles(20)


def sequence_of(model, result):
    samples = model.own_samples.get((result.epoch, result.number), {})
    ring = next((samples[s] for s in sv.RING_SOURCES if s in samples), None)
    return ring.sequence if ring is not None else None


# -----------------------------------------------------------------------------
# A source that drifts
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_ring_a_drifts_slowly(dut):
    """LOCKED with A, B and the PPS. Ring A's correction drifts 40 ns further each round for six
    rounds, is held for one and then corrected. While within VOTE_THRESHOLD it is voted (median
    or mean); beyond it, it is rejected beside B and the PPS and splits the rounds it shares
    with B alone. B and the PPS are never rejected and the clock never steps."""
    bench = await locked_bench(dut, "ring_a_drift")
    gm = bench.gm
    await bench.between_rounds()
    since = bench.now()
    first = gm.sequence + 1

    def drift(port, sequence):
        step = sequence - first + 1
        if port != nm.PORT_A or not 1 <= step <= 7:
            return 0
        return ns(40) * min(step, 6)

    gm.correction_fault = drift
    await bench.until(since + 9 * INTERVAL)
    model = await bench.check()
    counters = model.counters()
    bench.log.info("states after the drift began: %s", path_after(model, since))
    assert counters[sv.STEPS] == 0, "%d steps" % counters[sv.STEPS]
    assert counters[sv.REJECT[sv.SOURCE_B]] == 0 and counters[sv.REJECT[sv.SOURCE_PPS]] == 0, (
        "a correct source was rejected: REJECT B %d, PPS %d" % (counters[sv.REJECT[1]], counters[sv.REJECT[2]]))
    rejected = [r for r in model.rounds if r.cycle > since and r.vote.rejected == sv.SOURCE_A]
    split = [r for r in model.rounds if r.cycle > since and r.vote.no_majority]
    assert rejected and split, "ring A drifted without a rejection (%d) or a split round (%d)" % (
        len(rejected), len(split))
    voted = [r for r in model.rounds if since < r.cycle and r.vote.rejected is None and not r.vote.no_majority
             and 1 <= (sequence_of(model, r) or 0) - first + 1 <= 2]
    assert len(voted) == 2, "ring A within the threshold was not voted in the first three rounds"


# -----------------------------------------------------------------------------
# Two faulty sources
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_two_sources_split(dut):
    """LOCKED, then ring A 3 us late and the PPS 1 ms off: no two sources agree, so every round
    has no majority and flags every source, no offset is used and the round timer takes the
    clock to HOLDOVER, where pps_out keeps pulsing. Ring A corrected with the PPS still off: the
    PPS is rejected beside A and B, and the clock leaves HOLDOVER on their offset."""
    bench = await locked_bench(dut, "two_split", config={**QUICK, sv.MISS_LIMIT: 2, sv.HOLDOVER_LIMIT: 80})
    gm = bench.gm
    # just after a pulse, so the PPS_DELAY written next carries the error
    await after_pulse(bench)
    since = bench.now()
    gm.correction_error[nm.PORT_A] = ns(3000)
    bench.pps.error_ns = 1_000_000
    entered = await bench.wait_state(sv.HOLDOVER, 22_000)
    clock_state = await bench.env.read(CLOCK_STATE)
    assert clock_state & 3 == 2, "CLOCK_STATE reads %d in HOLDOVER" % clock_state
    await bench.wait_rounds(1)
    await bench.between_rounds()
    repaired = bench.now()
    gm.correction_error[nm.PORT_A] = 0
    await bench.until(repaired + 5 * INTERVAL)
    bench.pps.error_ns = 0
    model = await bench.check()
    counters = model.counters()
    assert counters[sv.STEPS] == 0
    split = [r for r in model.rounds if since + INTERVAL < r.cycle <= repaired]
    assert split and all(r.vote.no_majority and r.vote.flagged == r.vote.taking for r in split), (
        "rounds with two faulty sources: %s" % ["%03X" % r.status for r in split])
    assert any(len(r.samples) == 3 for r in split) and any(len(r.samples) == 2 for r in split)
    path = path_after(model, since)
    assert path[:1] == ["HOLDOVER"] and path[1] in ("LOCKED", "LOCKING"), "states %s" % path
    after = [r for r in pps_rounds(model, repaired) if r.vote.rejected == sv.SOURCE_PPS]
    assert after, "the PPS 1 ms off was never rejected beside A and B"
    assert entered < repaired


@cocotb.test()
async def test_two_sources_collude(dut):
    """Ring A and the PPS both 2 us ahead of a correct ring B. With F = 1 the pair outvotes B:
    B is rejected and flagged, the clock steps 2 us onto the faulty pair and locks there, and
    the rounds of A and B alone have no majority."""
    bench = await locked_bench(dut, "two_collude")
    gm = bench.gm
    await after_pulse(bench)
    since = bench.now()
    gm.correction_error[nm.PORT_A] = ns(-2000)
    bench.pps.error_ns = 2000
    await bench.until(since + 8 * INTERVAL)
    await bench.wait_state(sv.LOCKED, 6 * INTERVAL)
    await bench.wait_rounds(1)
    _, offset = await bench.probe()
    model = await bench.check()
    counters = model.counters()
    assert counters[sv.STEPS] == 1, "%d steps" % counters[sv.STEPS]
    stepped = [s for s in bench.snapshots if s.status & sv.STATUS_STEPPED]
    assert len(stepped) == 1 and stepped[0].status & STATUS_MASK == 0x427, (
        "stepping round status %s" % ["%03X" % s.status for s in stepped])
    assert counters[sv.REJECT[sv.SOURCE_B]] >= 2 and counters[sv.NO_MAJORITY] >= 1
    # the pair reads PTP time 2 us ahead, so the step puts it 2 us behind the grandmaster's
    assert offset is not None and abs(offset + ns(2000)) < ns(30), (
        "PTP time %.1f ns from the grandmaster's, 2,000 ns behind expected" % (offset / UNIT))


# -----------------------------------------------------------------------------
# A source that flaps
# -----------------------------------------------------------------------------
FLAPS = "S.PSP.SP"


@cocotb.test()
async def test_ring_a_flaps_every_round(dut):
    """LOCKED; ring A turns from right to a second ahead (S) or 2 us off in phase (P) and back
    from one round to the next. In LOCKED, S rounds keep B by the local clock and reject A, with
    or without the PPS; P rounds reject A beside B and the PPS and have no majority with B alone.
    The clock stays LOCKED and never steps."""
    bench = await locked_bench(dut, "ring_a_flaps")
    gm = bench.gm
    await bench.between_rounds()
    since = bench.now()
    first = gm.sequence + 1

    def kind(port, sequence):
        index = sequence - first
        if port != nm.PORT_A or not 0 <= index < len(FLAPS):
            return "."
        return FLAPS[index]

    gm.origin_error = PerSequence(gm, lambda port, sequence: -1 if kind(port, sequence) == "S" else 0)
    gm.correction_fault = lambda port, sequence: ns(2000) if kind(port, sequence) == "P" else 0
    await bench.until(since + (len(FLAPS) + 2) * INTERVAL)
    model = await bench.check()
    bench.assert_stays(sv.LOCKED, since)
    counters = model.counters()
    assert counters[sv.STEPS] == 0

    # the outcome of each faulty round
    seen = set()
    for result in model.rounds:
        sequence = sequence_of(model, result)
        if sequence is None or not 0 <= sequence - first < len(FLAPS) or FLAPS[sequence - first] == ".":
            continue
        fault = FLAPS[sequence - first]
        pps = sv.SOURCE_PPS in result.samples
        if fault == "S":
            expected = THREE_REJECT_A if pps else RING_A_OUT_B_ALONE
        else:
            expected = THREE_REJECT_A if pps else TWO_SPLIT_A_B
        snapshot = bench.snapshot_of(result)
        assert snapshot is not None, "round %d of sequenceId %d not read" % (result.number, sequence)
        assert snapshot.status & STATUS_MASK == expected, (
            "round of sequenceId %d (%s, PPS %s): SERVO_STATUS %03X, section 3.16.2 gives %03X"
            % (sequence, fault, pps, snapshot.status & STATUS_MASK, expected))
        seen.add((fault, pps))
    assert len(seen) == 4, "fault and PPS cases met: %s" % sorted(seen)


# -----------------------------------------------------------------------------
# Follow_Up loss with the other ring broken
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_follow_up_loss_with_ring_b_silent(dut):
    """Ring B stops (a break) while A, B and the PPS stay enabled. One Follow_Up lost on A costs
    one missed round and keeps LOCKED. Six lost in a row leave no ring sample, and PPS captures
    close no round while a ring source is enabled, so the clock goes to HOLDOVER after MISS_LIMIT
    missed rounds and pulses at a second reached in HOLDOVER. A returns a second ahead, and the
    first PPS sample after it is 60 ns from PTP time, as a holdover drift beyond LOCK_THRESHOLD
    would make it. In HOLDOVER the lone ring A is rejected and the PPS alone moves the clock to
    LOCKING, where the lone-ring rule no longer holds, so A's next round steps the clock by its
    wrong second."""
    crossing = LOCKED_BY + 24_000
    bench = FaultBench(dut, "fu_loss_b_silent")
    await bench.start(clock_at_second(SECONDS, bench.at(crossing), RATE), phc_offset=ns(20), config=QUICK)
    bench.expect_crossing(bench.at(crossing))
    gm = bench.gm
    await bench.quick_lock(LOCKED_BY)
    await bench.between_rounds()
    broken = bench.now()
    gm.enabled[nm.PORT_B] = False
    single = gm.sequence + 2

    # the last good round leaves three round periods and a slack before the crossing
    tick = gm.next_tick()
    ticks = []
    while tick <= bench.at(crossing) - 3 * ROUND_PERIOD - 1_700:
        ticks.append(tick)
        tick += INTERVAL
    last_good = gm.sequence + len(ticks)
    lost = set(range(last_good + 1, last_good + 7))
    assert single < last_good, "no room for the single loss"
    gm.drop_follow_up = lambda port, sequence: sequence == single or sequence in lost
    gm.origin_error = PerSequence(gm, lambda port, sequence: -1 if port == nm.PORT_A and sequence > last_good + 6
                                  else 0)

    # the PPS error puts the first PPS sample after the return 60 ns from PTP time, whatever the drift
    returned = ticks[-1] + 7 * INTERVAL
    await bench.until(returned - 6_000)
    _, drift = await bench.probe()
    assert drift is not None, "no probe of the holdover drift"
    bench.pps.error_ns = 60 - round(drift / UNIT)
    while not any(p["cycle"] > returned - 1_000 for p in bench.pps.pulses):
        await bench.cycles(16)
    await bench.cycles(20)
    bench.pps.error_ns = 0
    await bench.until(ticks[-1] + 12 * INTERVAL)
    model = await bench.check()
    counters = model.counters()
    path = path_after(model, broken)
    assert path == ["HOLDOVER", "LOCKING", "LOCKED"], "states after the break %s" % path
    holdover = next(c.cycle for c in model.changes if c.cycle > broken and c.after == sv.HOLDOVER)
    assert holdover > ticks[-1], "HOLDOVER before the long loss (single loss at sequenceId %d)" % single
    assert bench.state_at(model, bench.at(crossing)) == sv.HOLDOVER, "the second is not reached in HOLDOVER"
    assert counters[sv.SAMPLES[sv.SOURCE_B]] > 0
    captured = [c for c in bench.captures if ticks[-1] + 1_000 < c["cycle"] < ticks[-1] + 6 * INTERVAL]
    assert captured, "no PPS capture during the loss"

    # A rejected and the PPS alone used in HOLDOVER, then A's second stands in LOCKING
    unlocked = next(r for r in model.rounds if r.state_before == sv.HOLDOVER and r.vote.offset is not None)
    snapshot = bench.snapshot_of(unlocked)
    assert snapshot is not None and snapshot.status & STATUS_MASK == 0x215, (
        "the round that left HOLDOVER: %s" % ("%03X" % snapshot.status if snapshot else None))
    stepped = [r for r in model.rounds if r.stepped]
    assert counters[sv.STEPS] == 1 and len(stepped) == 1 and stepped[0].state_before == sv.LOCKING
    assert stepped[0].vote.reference == 1 and sv.SOURCE_A in stepped[0].samples


@cocotb.test()
async def test_lone_ring_b_off_in_phase(dut):
    """Ring B 5 us off in phase (its whole seconds right) while A loses Follow_Ups. Beside the PPS
    the two split; alone, B keeps its seconds by the lone-ring rule and is not voted, so it steps
    the clock 5 us while LOCKED. A and the PPS then reject B and step back."""
    bench = await locked_bench(dut, "lone_b_phase")
    gm = bench.gm
    await bench.between_rounds()
    since = bench.now()
    gm.correction_error[nm.PORT_B] = ns(5000)
    # PPS pulses come before the rounds of odd sequenceIds while the grandmaster runs
    odd = gm.sequence + 1 if gm.sequence % 2 == 0 else gm.sequence + 2
    lost = {odd + 2, odd + 5}
    gm.drop_follow_up = lambda port, sequence: port == nm.PORT_A and sequence in lost
    await bench.until(since + 9 * INTERVAL)
    gm.correction_error[nm.PORT_B] = 0
    await bench.until(since + 10 * INTERVAL)
    model = await bench.check()
    statuses = {}
    for result in model.rounds:
        sequence = sequence_of(model, result)
        if sequence in lost:
            statuses[sequence] = (sv.SOURCE_PPS in result.samples, bench.snapshot_of(result))
    assert set(statuses) == lost, "rounds of B alone: %s" % sorted(statuses)
    with_pps, snapshot = statuses[odd + 2]
    assert with_pps and snapshot.status & STATUS_MASK == 0x166, (
        "B beside the PPS: %03X, two split 166 expected" % snapshot.status)
    with_pps, snapshot = statuses[odd + 5]
    assert not with_pps and snapshot.status & STATUS_MASK == 0x602, (
        "B alone: %03X, not voted and stepped 602 expected" % snapshot.status)
    assert model.counters()[sv.STEPS] >= 1


# -----------------------------------------------------------------------------
# Grandmaster loss and return
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_grandmaster_returns_with_other_times(dut):
    """The grandmaster stops; in HOLDOVER it returns 1.03 s ahead, so A and B step the clock (the
    PPS, whose delay was written before the jump, is rejected) and it goes through LOCKING to
    LOCKED. It stops again; the PPS keeps coming in UNSYNCHRONIZED and closes no round, a second
    reached there makes no pulse, and the return 250 ns away relocks without a step."""
    config = {**QUICK, sv.MISS_LIMIT: 2, sv.HOLDOVER_LIMIT: 16}
    bench = await locked_bench(dut, "gm_return", config=config)
    gm = bench.gm
    await bench.until(bench.at(6_000))
    gm.stop()
    stopped = bench.now()
    await bench.wait_state(sv.HOLDOVER, 14_000)

    # the jump puts a second of grandmaster time where the second stop will be UNSYNCHRONIZED
    await after_pulse(bench)
    crossing = bench.now() + 28_000
    jump = (SECONDS + 1) * SECOND - gm.time_at_cycle(crossing)
    gm.clock.offset += jump
    bench.expect_crossing(crossing)
    gm.resume()
    await bench.wait_state(sv.LOCKING, 3 * INTERVAL)
    await bench.wait_state(sv.LOCKED, 10 * INTERVAL)
    gm.stop()
    await bench.wait_state(sv.UNSYNCHRONIZED, 20_000)
    unsynchronized = bench.now()
    assert unsynchronized < crossing - 2_000, "UNSYNCHRONIZED at %d, after the second at %d" % (
        unsynchronized, crossing)
    await bench.until(crossing + 1_000)
    await after_pulse(bench)
    gm.step_time(nanoseconds=250)
    gm.resume()
    await bench.wait_state(sv.LOCKED, 12 * INTERVAL)
    model = await bench.check()
    path = path_after(model, stopped)
    assert path == ["HOLDOVER", "LOCKING", "LOCKED", "HOLDOVER", "UNSYNCHRONIZED", "LOCKING", "LOCKED"], (
        "states %s" % path)
    assert model.counters()[sv.STEPS] == 1
    stepped = [s for s in bench.snapshots if s.status & sv.STATUS_STEPPED]
    assert len(stepped) == 1 and abs(stepped[0].offsets[3] + jump) < ns(1000), (
        "stepped by %s, the jump %d" % ([s.offsets[3] for s in stepped], jump))
    pulses = [c for c in bench.captures if unsynchronized < c["cycle"] < crossing]
    assert pulses, "no pps_in capture while UNSYNCHRONIZED"
    assert bench.state_at(model, crossing) == sv.UNSYNCHRONIZED


# -----------------------------------------------------------------------------
# PPS gate at the holdover limit
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_pps_pulse_completes_across_holdover_limit(dut):
    """A 3,000-cycle pps_out pulse starts in HOLDOVER about 1,500 cycles before the holdover limit.
    The gate closes in UNSYNCHRONIZED while the pulse is high, and the pulse completes its width
    (section 3.11)."""
    crossing = LOCKED_BY + 16_000
    width = 3_000
    config = {**QUICK, sv.MISS_LIMIT: 2}
    bench = FaultBench(dut, "pps_gate_limit")
    await bench.start(clock_at_second(SECONDS, bench.at(crossing), RATE), phc_offset=ns(20), config=config)
    bench.expect_crossing(bench.at(crossing))
    gm = bench.gm
    env = bench.env
    await env.write(PPS_WIDTH, width)
    await bench.quick_lock(LOCKED_BY)
    await bench.wait_rounds(1)

    # a round closes at ring B's Follow_Up, a fixed delay after its tick
    tick = gm.ticks[-2]
    follow_up = next(e for e in gm.sent if e.port == nm.PORT_B and e.message_type == FOLLOW_UP
                     and e.record.sent and tick <= e.record.start < tick + INTERVAL)
    delay = follow_up.record.end + RX_DELAY - tick
    tick = gm.next_tick() + INTERVAL
    holdover = tick + delay + 2 * ROUND_PERIOD
    while bench.at(crossing) + width // 2 - holdover > 9_000:
        tick += INTERVAL
        holdover += INTERVAL
    limit = (bench.at(crossing) + width // 2 - holdover + 255) // 256
    assert 8 <= limit <= 40, "holdover limit %d out of the planned range" % limit
    await env.write(sv.HOLDOVER_LIMIT, limit)
    await bench.until(tick + 1_000)
    gm.stop()

    # CLOCK_STATE while the pulse is high
    await bench.until(bench.at(crossing) - 50)
    samples = []
    while bench.now() < bench.at(crossing) + width + 50:
        state = await env.read(CLOCK_STATE) & 3
        samples.append((bench.now(), state, int(dut.pps_out.value)))
        await bench.cycles(100)
    model = await bench.check()
    unsync = next((c.cycle for c in model.changes if c.after == sv.UNSYNCHRONIZED), None)
    assert unsync is not None and bench.at(crossing) + 300 < unsync < bench.at(crossing) + width - 300, (
        "the model's holdover limit at %s, the pulse from %d" % (unsync, bench.at(crossing)))
    assert any(state == 3 and high for _, state, high in samples), (
        "CLOCK_STATE never read 3 while pps_out was high: %s" % samples[::5])
    near = [(rise, fall) for rise, fall in bench.pulses() if abs(rise - bench.at(crossing)) <= 40]
    assert len(near) == 1 and near[0][1] is not None and near[0][1] - near[0][0] == width, (
        "pulse at the second %s, %d cycles wide expected" % (near, width))


# -----------------------------------------------------------------------------
# Register writes while locked
# -----------------------------------------------------------------------------
async def round_closed(bench, after=60):
    """`after` cycles past the close of the next round, taken as the end of ring B's Follow_Up."""
    gm = bench.gm
    tick = gm.next_tick()
    await bench.until(tick + 10)
    while True:
        follow_ups = [e for e in gm.sent if e.port == nm.PORT_B and e.record.sent and e.record.start >= tick
                      and e.message_type == FOLLOW_UP]
        if follow_ups:
            break
        await bench.cycles(8)
    await bench.until(follow_ups[-1].record.end + after)


@cocotb.test()
async def test_servo_writes_mid_lock(dut):
    """Gains, thresholds and source enables written while LOCKED, each between two rounds and one
    gain while the servo works on a round (it takes effect at the next round, section 4.15): a new
    KP and KI, KI 0 with the PI update in flight, UNLOCK_THRESHOLD 0 and LOCK_COUNT 1,
    VOTE_THRESHOLD 0, STEP_THRESHOLD 0, then source A off, B and the PPS off, the PPS on again
    after a capture made while it was off, and off and on between a capture and its round. A PPS
    sample takes part if the source is enabled at the round and it is young enough (section
    3.16.2), and a capture made while the source is off gives no sample."""
    bench = await locked_bench(dut, "writes_mid_lock")
    env = bench.env
    since = bench.now()

    async def write_between(offset, value, rounds=1):
        await bench.between_rounds()
        await env.write(offset, value)
        await bench.cycles((rounds - 1) * INTERVAL)

    await write_between(sv.KP, 24)
    await env.write(sv.KI, 12)
    await round_closed(bench, after=60)
    await env.write(sv.KI, 0)
    await bench.cycles(INTERVAL)
    await write_between(sv.UNLOCK_THRESHOLD, 0)
    await write_between(sv.UNLOCK_THRESHOLD, 50)
    await env.write(sv.LOCK_COUNT, 1)
    await env.write(sv.KI, 8)
    await write_between(sv.VOTE_THRESHOLD, 0)
    await write_between(sv.VOTE_THRESHOLD, 100)
    await write_between(sv.STEP_THRESHOLD, 0)
    await write_between(sv.STEP_THRESHOLD, 1000)
    await write_between(sv.SERVO_CTRL, (SOURCE_B | SOURCE_PPS) << 1 | 1, rounds=2)
    await write_between(sv.SERVO_CTRL, SOURCE_A << 1 | 1)

    # a capture made while the PPS source is off is not taken, even if it is on at the round
    await after_pulse(bench)
    await env.write(sv.SERVO_CTRL, SOURCES_ALL << 1 | 1)
    unused = bench.now()

    # a capture taken and the source switched off and on before its round: it takes part
    await after_pulse(bench)
    await env.write(sv.SERVO_CTRL, (SOURCE_A | SOURCE_B) << 1 | 1)
    await env.write(sv.SERVO_CTRL, SOURCES_ALL << 1 | 1)
    kept = bench.now()
    await bench.cycles(INTERVAL)
    model = await bench.check()
    causes = [c.cause for c in model.changes if c.cycle > since]
    bench.log.info("state changes after the writes began: %s",
                   [(c.cycle, sv.STATE_NAMES[c.after], c.cause) for c in model.changes if c.cycle > since])
    assert "unlock" in causes, "UNLOCK_THRESHOLD 0 did not unlock"
    assert model.counters()[sv.STEPS] >= 1, "STEP_THRESHOLD 0 did not step"
    rounds = [r for r in model.rounds if r.cycle > since]
    assert any(r.samples.keys() == {sv.SOURCE_B, sv.SOURCE_PPS} for r in rounds)
    assert any(r.samples.keys() == {sv.SOURCE_A} for r in rounds)
    after_unused = next(r for r in model.rounds if r.cycle > unused)
    after_kept = next(r for r in model.rounds if r.cycle > kept)
    assert sv.SOURCE_PPS not in after_unused.samples, "a capture made with the PPS source off took part"
    assert sv.SOURCE_PPS in after_kept.samples, "the PPS sample did not outlive its source's off and on"


# -----------------------------------------------------------------------------
# Reset in HOLDOVER
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_reset_in_holdover_during_a_pulse(dut):
    """HOLDOVER with a 4,000-cycle pps_out pulse high: reset ends the pulse (section 5) and the
    servo starts over in FREE_RUN with every report at its reset value. Enabled again without a
    host set of PTP time, the first round steps the 1,000 s from the reset time and the clock
    locks."""
    crossing = 28_000
    width = 4_000
    bench = FaultBench(dut, "reset_holdover_pulse")
    await bench.start(clock_at_second(SECONDS, bench.at(crossing), RATE), phc_offset=ns(20), config=QUICK)
    bench.expect_crossing(bench.at(crossing))
    gm = bench.gm
    env = bench.env
    await env.write(PPS_WIDTH, width)
    await bench.quick_lock(LOCKED_BY)
    await bench.until(bench.at(10_000))
    gm.stop()
    await bench.wait_state(sv.HOLDOVER, bench.at(crossing) - 1_000 - bench.now())
    await bench.until(bench.at(crossing) + 1_500)
    assert int(dut.pps_out.value) == 1, "pps_out low 1,500 cycles into a 4,000-cycle pulse in HOLDOVER"
    result = await bench.reset_with_access(sv.GM_ID_LO, 0x5A5A5A5A, sv.SERVO_STATE)
    reset_at = env.resets[-1]
    assert result["rdata"] == 0, "SERVO_STATE reads %d in the first cycle after reset" % result["rdata"]
    values = {name: await env.read(offset) for name, offset in (
        ("CLOCK_STATE", CLOCK_STATE), ("IRQ_STATUS", IRQ_STATUS), ("ROUND_COUNT", sv.ROUND_COUNT),
        ("SERVO_STATUS", sv.SERVO_STATUS), ("INTEGRAL_LO", sv.INTEGRAL_LO),
        ("SERVO_ADDEND_LO", sv.SERVO_ADDEND_LO), ("SERVO_ADDEND_HI", sv.SERVO_ADDEND_HI))}
    expected = {"CLOCK_STATE": 0, "IRQ_STATUS": values["IRQ_STATUS"] & ~0x3800, "ROUND_COUNT": 0,
                "SERVO_STATUS": 0, "INTEGRAL_LO": 0, "SERVO_ADDEND_LO": NOMINAL & 0xFFFFFFFF,
                "SERVO_ADDEND_HI": NOMINAL >> 32}
    assert values == expected, "after reset %s, expected %s" % (values, expected)

    # configured again without setting PTP time, which restarted at 0 s
    await env.configure()
    await bench.configure()
    bench.resume()
    gm.resume()
    await bench.enable()
    await bench.wait_state(sv.LOCKED, 12 * INTERVAL)
    await bench.wait_rounds(1)
    _, offset = await bench.probe()
    model = await bench.check()
    path = path_after(model, reset_at)
    assert path[:3] == ["FREE_RUN", "LOCKING", "LOCKED"] or path[:2] == ["LOCKING", "LOCKED"], "states %s" % path
    stepped = [s for s in bench.snapshots if s.epoch == 1 and s.status & sv.STATUS_STEPPED]
    assert len(stepped) == 1 and stepped[0].offsets[3] < -(SECONDS - 1) * SECOND, (
        "stepping rounds after reset %s" % [s.offsets[3] for s in stepped])
    pulse = [(rise, fall) for rise, fall in bench.pulses() if abs(rise - bench.at(crossing)) <= 40]
    assert len(pulse) == 1 and pulse[0][1] is not None and reset_at <= pulse[0][1] <= reset_at + 8, (
        "the pulse at the second %s did not end with the reset at %d" % (pulse, reset_at))
    assert offset is not None and abs(offset) < ns(6), "PTP time %s from the grandmaster's" % offset


# -----------------------------------------------------------------------------
# A lone ring's whole seconds
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_lone_ring_seconds_stand(dut):
    """Only source A and the PPS enabled (ring B still brings Syncs): a grandmaster jump of one
    second steps the clock, because a lone ring's seconds stand with one ring source enabled. In
    the LOCKING that follows, with both ring sources enabled and B silent, a second jump seen on A
    alone steps again, because the lone-ring rejection holds only in LOCKED and HOLDOVER."""
    bench = await locked_bench(dut, "lone_ring_seconds", sources=SOURCE_A | SOURCE_PPS)
    gm = bench.gm
    await after_pulse(bench)
    since = bench.now()
    gm.step_time(seconds=1)
    await bench.wait_state(sv.LOCKING, 2 * INTERVAL)
    await bench.between_rounds()
    second = bench.now()
    gm.enabled[nm.PORT_B] = False
    bench.sources = SOURCES_ALL
    await bench.env.write(sv.SERVO_CTRL, SOURCES_ALL << 1 | 1)
    gm.step_time(seconds=1)
    await bench.cycles(INTERVAL)
    await bench.wait_state(sv.LOCKED, 8 * INTERVAL)
    await bench.wait_rounds(1)
    model = await bench.check()
    counters = model.counters()
    assert counters[sv.STEPS] == 2 and all(counters[k] == 0 for k in sv.REJECT), (
        "STEPS %d, REJECT %s" % (counters[sv.STEPS], [counters[k] for k in sv.REJECT]))
    stepped = [r for r in model.rounds if r.stepped and r.cycle > since]
    assert [r.state_before for r in stepped] == [sv.LOCKED, sv.LOCKING], (
        "steps from %s" % [sv.STATE_NAMES[r.state_before] for r in stepped])
    assert stepped[1].cycle > second and sv.SOURCE_B not in stepped[1].samples
    for result in stepped:
        snapshot = bench.snapshot_of(result)
        assert snapshot is not None and abs(snapshot.offsets[3] + SECOND) < ns(1000), (
            "stepped by %s" % (snapshot.offsets[3] if snapshot else None))


# -----------------------------------------------------------------------------
# Both rings off in whole seconds
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_both_rings_wrong_seconds(dut):
    """LOCKED; ring A a second ahead and ring B a second behind, the PPS right. Neither W is 0,
    and the PPS settles phase only, so every round has no majority: HOLDOVER, then UNSYNCHRONIZED
    at the limit. With B corrected and A still off, the rings still disagree outside LOCKED and
    HOLDOVER, so the rounds stay without majority. With A corrected too, the clock relocks
    without a step."""
    config = {**QUICK, sv.MISS_LIMIT: 2, sv.HOLDOVER_LIMIT: 8}
    bench = await locked_bench(dut, "both_rings_seconds", config=config)
    gm = bench.gm
    await bench.between_rounds()
    since = bench.now()
    gm.origin_error[nm.PORT_A] = -1
    gm.origin_error[nm.PORT_B] = 1
    await bench.wait_state(sv.UNSYNCHRONIZED, 20_000)
    await bench.between_rounds()
    half = bench.now()
    gm.origin_error[nm.PORT_B] = 0
    await bench.until(half + 2 * INTERVAL)
    await bench.between_rounds()
    repaired = bench.now()
    gm.origin_error[nm.PORT_A] = 0
    await bench.wait_state(sv.LOCKED, 8 * INTERVAL)
    model = await bench.check()
    counters = model.counters()
    assert counters[sv.STEPS] == 0 and all(counters[k] == 0 for k in sv.REJECT)
    path = path_after(model, since)
    assert path == ["HOLDOVER", "UNSYNCHRONIZED", "LOCKING", "LOCKED"], "states %s" % path
    faulty = [r for r in model.rounds if since + INTERVAL < r.cycle < repaired]
    assert faulty and all(r.vote.no_majority for r in faulty), (
        "rounds with the rings off: %s" % ["%03X" % r.status for r in faulty])
    lone_a = [r for r in faulty if r.cycle > half + INTERVAL]
    assert lone_a and all(r.state_before == sv.UNSYNCHRONIZED for r in lone_a)


# -----------------------------------------------------------------------------
# A Sync just after a step
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_sync_just_after_a_step(dut):
    """Ring B 1,150 cycles behind A, beyond ROUND_WAIT, so each Sync makes a round of A closed by
    its wait and then a round of B. A grandmaster jump of 2 ms steps on A's round, and ring B's
    two-step Sync of that tick is moved to have its SFD 60 cycles after that round's close, once
    the PHC has taken the step. The step drops only the pending Syncs, the open round and the PPS
    sample (section 3.16.3), so B's Sync is pending, its Follow_Up makes a sample and B's round
    is voted."""
    bench = await locked_bench(dut, "sync_after_step", paths=(150, 1150))
    gm = bench.gm
    await bench.wait_rounds(1)

    # A's round closes ROUND_WAIT after the sample of its Follow_Up
    tick = gm.ticks[-2]
    follow_up = next(e for e in gm.sent if e.port == nm.PORT_A and e.message_type == FOLLOW_UP
                     and e.record.sent and tick <= e.record.start < tick + INTERVAL)
    close = follow_up.record.end + RX_DELAY + bench.config[sv.ROUND_WAIT] - tick

    # a tick without a PPS pulse before it, so no PPS sample meets the jump
    target = gm.next_tick() + INTERVAL
    sequence = gm.sequence + 2
    if sequence % 2:
        target += INTERVAL
        sequence += 1
    await bench.until(target - 1_000)
    gm.step_time(nanoseconds=2_000_000)
    gm.paths[nm.PORT_B] = close + 60
    await bench.until(target + 10)
    gm.paths[nm.PORT_B] = 1150
    await bench.wait_state(sv.LOCKING, 2 * INTERVAL)
    await bench.cycles(2 * INTERVAL)
    sync = next(e for e in gm.sent if e.port == nm.PORT_B and e.message_type == 0 and e.sequence == sequence)
    try:
        model = await bench.check()
    finally:
        # the case holds only if B's Sync was stamped with the stepped time
        stamp = getattr(sync, "t2", None)
        bench.log.info("ring B's Sync %d: Start at %d, the round of A closed at %s, t2 minus the grandmaster's "
                       "time %s ns", sequence, sync.record.start,
                       [r.cycle for r in bench.model.rounds if r.stepped] if bench.model else None,
                       (stamp - sync.truth) / UNIT if stamp is not None else None)
        assert stamp is not None and abs(stamp - sync.truth) < ns(100), (
            "ring B's Sync of sequenceId %d was not stamped after the step" % sequence)
    stepped = [r for r in model.rounds if r.stepped]
    assert len(stepped) == 1 and sequence_of(model, stepped[0]) == sequence, "steps %s" % [
        sequence_of(model, r) for r in stepped]
    after = next((r for r in model.rounds if r.cycle > stepped[0].cycle), None)
    assert after is not None and set(after.samples) == {sv.SOURCE_B} and sequence_of(model, after) == sequence, (
        "the round after the step %s" % (sorted(after.samples) if after else None))


# -----------------------------------------------------------------------------
# A babbling source
# -----------------------------------------------------------------------------
BURST = 6
BURST_GAP = 30


async def send_one_step(bench, sequence):
    """A one-step Sync of the grandmaster on ring A outside its schedule, its origin and
    correction made for the cycle its Start reaches the pins."""
    gm = bench.gm
    await FallingEdge(bench.dut.clk)
    planned = bench.now() + 1
    arrival = gm.clock.at(sfd_ps(planned))
    origin = arrival >> 16 << 16
    message = tm_ptp.sync(sequence, two_step=False, correction=arrival - origin,
                          timestamp=divmod(origin >> 16, sv.NS_PER_SEC), clock_identity=gm.identity,
                          domain=gm.domain)
    record = gm.inject(nm.PORT_A, message)
    sent = gm.sent[-1]
    sent.truth = arrival
    sent.planned = planned
    return record


@cocotb.test()
async def test_babbling_ring_a(dut):
    """LOCKED; ring A brings six extra one-step Syncs of the grandmaster, right in time, 30
    cycles apart, each with a new sequenceId. Each is a sample (section 3.16.1), each new
    sequenceId closes the open round (section 3.16.2), and the last round closes at its wait:
    six rounds of A alone, each voted and used, and LOCKED kept."""
    bench = await locked_bench(dut, "babbling_a")
    gm = bench.gm
    await bench.wait_rounds(1)
    # once the last round has been read
    await bench.until(gm.next_tick() + 1_600)
    since = bench.now()
    # the burst's rounds close closer together than the polls, so only the last of them is read
    bench.burst_window = (since, since + 2 * INTERVAL)
    first = (gm.sequence + 0x4000) & 0xFFFF
    records = []
    for index in range(BURST):
        records.append(await send_one_step(bench, (first + index) & 0xFFFF))
        await bench.cycles(BURST_GAP - 1)
    await bench.cycles(3 * INTERVAL)
    model = await bench.check()
    starts = [r.start for r in records]
    bench.log.info("burst Starts at %s", starts)
    burst = [r for r in model.rounds if (sequence_of(model, r) or 0) - first in range(BURST)]
    assert len(burst) == BURST and all(set(r.samples) <= {sv.SOURCE_A, sv.SOURCE_PPS} for r in burst), (
        "rounds of the burst %s" % [sorted(r.samples) for r in burst])
    bench.assert_stays(sv.LOCKED, since)


# -----------------------------------------------------------------------------
# Syncs and rounds around a servo step
# -----------------------------------------------------------------------------
JUMP = ns(2_000_000)


async def sync_at(bench, port, sequence, start, two_step=False, shift=JUMP, lane=0):
    """A Sync of the grandmaster on port with its Start on the pins in `lane` of cycle start."""
    await bench.until(start - 1)
    return await bench.gm.send_sync(port, sequence, two_step=two_step, shift=shift, lane=lane)


async def both(*coroutines):
    tasks = [cocotb.start_soon(c) for c in coroutines]
    return [await t for t in tasks]


async def servo_step(bench):
    """A one-step Sync on ring A alone with a time 2 ms behind the grandmaster's, clear of its
    ticks, so its round closes at its wait and steps PTP time by 2 ms. Returns the model's close
    of that round, the model's first cycle of the stepped time, the sequenceId used and the
    frame's length in cycles."""
    gm = bench.gm
    await bench.wait_rounds(1)
    await bench.until(gm.next_tick() + 800)
    sequence = (gm.sequence + 0x4000) & 0xFFF0
    entry = await gm.send_sync(nm.PORT_A, sequence, shift=JUMP)
    while not entry.record.sent:
        await bench.cycles(1)
    close = entry.record.end + RX_DELAY + bench.config[sv.ROUND_WAIT]
    return close, close + STEP_DELAY, sequence, entry.record.end - entry.record.start


def stamp_error(entry):
    """PTP time at the entry's SFD, as its host copy carries it, less the grandmaster's, in ns."""
    stamp = getattr(entry, "t2", None)
    return (stamp - entry.truth) / UNIT if stamp is not None else None


def assert_stamped(entry, stepped, what):
    """The Sync's host copy shows the time from before the step (about 0) or after it (about
    -2 ms), so the placement against the block's step is as the test means it."""
    assert entry.record.start == entry.planned, "%s left at %d, planned %d" % (
        what, entry.record.start, entry.planned)
    error = stamp_error(entry)
    want = -JUMP / UNIT if stepped else 0
    assert error is not None and abs(error - want) < 200, (
        "%s: PTP time at its SFD %s ns from the grandmaster's, %d ns expected" % (what, error, want))


def stepping_round(bench, close):
    stepped = [r for r in bench.model.rounds if r.stepped and r.cycle >= close]
    assert stepped and stepped[0].cycle == close, "the model's stepping round %s, placed for %d" % (
        [r.cycle for r in stepped], close)
    return stepped[0]


@cocotb.test()
async def test_syncs_stamped_before_a_servo_step(dut):
    """LOCKED without the PPS; a lone Sync 2 ms off steps PTP time. A one-step Sync on A and a
    two-step Sync on B, both from the same false time, have their SFD 6 cycles before PTP time
    takes the step and end after it. Both are dropped without a count, B's Follow_Up counts in
    FU_UNMATCHED_B, no second step follows, and the clock locks again as the model gives."""
    bench = await locked_bench(dut, "stamped_before_step", pps=False)
    close, taken, sequence, _ = await servo_step(bench)
    since = bench.now()
    syncs = await both(sync_at(bench, nm.PORT_A, (sequence + 1) & 0xFFFF, taken - 7),
                       sync_at(bench, nm.PORT_B, (sequence + 1) & 0xFFFF, taken - 7, two_step=True))
    await bench.until(bench.gm.next_tick() - 100)
    steps = await bench.env.read(sv.counter_offset(sv.STEPS))
    await bench.wait_state(sv.LOCKED, 8 * INTERVAL)
    await bench.wait_rounds(1)
    model = await bench.check()
    for entry, name in zip(syncs, ("A's one-step Sync", "B's two-step Sync")):
        assert_stamped(entry, False, name)
        assert entry.record.end + RX_DELAY > taken, "%s ended at %d, before the step" % (name, entry.record.end)
    stepped = stepping_round(bench, close)
    assert sorted((s, q) for _, s, q in model.stale_syncs) == [(sv.SOURCE_A, sequence + 1),
                                                              (sv.SOURCE_B, sequence + 1)], (
        "Syncs the model drops: %s" % model.stale_syncs)
    assert not [r for r in model.rounds if sequence_of(model, r) == sequence + 1]
    before = [r for r in model.rounds if r.stepped and r.cycle <= stepped.cycle]
    assert steps == len(before), "STEPS %d before the next tick, model %d" % (steps, len(before))
    counters = model.counters()
    assert counters[sv.FU_UNMATCHED[sv.SOURCE_B]] == 1 and counters[sv.FU_UNMATCHED[sv.SOURCE_A]] == 0
    assert path_after(model, since)[:1] == ["LOCKING"], "states %s" % path_after(model, since)


@cocotb.test()
async def test_sync_stamped_just_after_a_servo_step(dut):
    """LOCKED without the PPS; a lone Sync 2 ms off steps PTP time. A one-step Sync on A from the
    same time has its SFD 6 cycles after PTP time took the step, so it is a good sample: its
    round of A is voted and used without a second step."""
    bench = await locked_bench(dut, "stamped_after_step", pps=False)
    close, taken, sequence, _ = await servo_step(bench)
    entry = await sync_at(bench, nm.PORT_A, sequence + 1, taken + 5)
    await bench.wait_state(sv.LOCKED, 8 * INTERVAL)
    await bench.wait_rounds(1)
    model = await bench.check()
    assert_stamped(entry, True, "A's Sync after the step")
    stepping_round(bench, close)
    assert model.stale_syncs == []
    after = [r for r in model.rounds if sequence_of(model, r) == sequence + 1]
    assert len(after) == 1 and set(after[0].samples) == {sv.SOURCE_A} and not after[0].stepped, (
        "rounds of the Sync after the step: %s" % [(sorted(r.samples), r.stepped) for r in after])
    assert abs(after[0].vote.offset) < ns(100), "offset %.1f ns" % (after[0].vote.offset / UNIT)
    assert bench.snapshot_of(after[0]) is not None, "the round of the Sync after the step was not read"


@cocotb.test()
async def test_rounds_queued_behind_a_servo_step(dut):
    """LOCKED without the PPS; a lone Sync 2 ms off steps PTP time. One-step Syncs on A and B from
    the same time end in the cycles after the stepping round's close, so their round closes and
    waits behind it. The step drops the pending Syncs, the open round and the PPS sample, and a
    round closed behind it carries the time from before the step as well, so it is dropped with
    them: both samples count in SAMPLES, the round is neither voted nor counted, and no second
    step follows."""
    bench = await locked_bench(dut, "queued_behind_step", pps=False)
    close, taken, sequence, length = await servo_step(bench)
    # their samples come 3 and 4 cycles after the close, far ahead of the step
    starts = (close - RX_DELAY + 3 - length, close - RX_DELAY + 4 - length)
    syncs = await both(sync_at(bench, nm.PORT_A, sequence + 1, starts[0]),
                       sync_at(bench, nm.PORT_B, sequence + 1, starts[1]))
    await bench.until(bench.gm.next_tick() - 100)
    steps = await bench.env.read(sv.counter_offset(sv.STEPS))
    count = await bench.env.read(sv.ROUND_COUNT)
    await bench.wait_state(sv.LOCKED, 8 * INTERVAL)
    await bench.wait_rounds(1)
    model = await bench.check()
    stepped = stepping_round(bench, close)
    for entry, name in zip(syncs, ("A's Sync", "B's Sync")):
        assert_stamped(entry, False, name)
    events = sorted(e.record.end + RX_DELAY for e in syncs)
    assert close < events[0] and events[1] < taken - sv.SAMPLE_SLACK, (
        "samples at %s, the close at %d and the step at %d" % (events, close, taken))
    dropped = [sorted(s) for c, s in model.dropped_rounds if close < c <= taken]
    assert dropped == [[sv.SOURCE_A, sv.SOURCE_B]], "rounds the model drops: %s" % model.dropped_rounds
    assert not [r for r in model.rounds if sequence_of(model, r) == sequence + 1]
    assert steps == sum(1 for r in model.rounds if r.stepped and r.cycle <= stepped.cycle), "STEPS %d" % steps
    assert count == stepped.number, "ROUND_COUNT %d before the next tick, model %d" % (count, stepped.number)


# -----------------------------------------------------------------------------
# The longest burst the servo votes in full, and one more
# -----------------------------------------------------------------------------
async def watch_reports(bench, stop):
    """With the polls paused, reads each round report as it comes and every SERVO_ADDEND value in
    the order it appears, until cycle stop."""
    env = bench.env
    addends = []
    await bench.pause()
    try:
        while bench.now() < stop:
            hi = await env.read(sv.SERVO_ADDEND_HI)
            lo = await env.read(sv.SERVO_ADDEND_LO)
            addend = (hi & 0xFF) << 32 | lo
            if not addends or addends[-1] != addend:
                addends.append(addend)
            count = await env.read(sv.ROUND_COUNT)
            if count == bench.last_count:
                continue
            status = await env.read(sv.SERVO_STATUS)
            offsets = []
            for source in range(4):
                offsets.append(signed64(await env.read(sv.offset_hi(source)), await env.read(sv.offset_lo(source))))
            integral = signed64(await env.read(sv.INTEGRAL_HI), await env.read(sv.INTEGRAL_LO))
            state = await env.read(sv.SERVO_STATE) & 7
            if await env.read(sv.ROUND_COUNT) != count:
                continue
            if count > bench.last_count + 1:
                bench.errors.append("round reports %d to %d came faster than the watch read them"
                                    % (bench.last_count + 1, count - 1))
            bench.snapshots.append(Snapshot(bench.now(), bench.epoch, count, status, offsets, integral, addend,
                                            state))
            bench.states.append((bench.now(), bench.epoch, state))
            bench.last_count = count
    finally:
        bench.resume()
    return addends


def distinct(values):
    result = []
    for value in values:
        if not result or result[-1] != value:
            result.append(value)
    return result


async def run_burst(dut, name, count):
    """LOCKED without the PPS and clear of the grandmaster's round; `count` one-step Syncs of the
    grandmaster on ring A, right in time, 30 cycles apart, each with a new sequenceId. Every
    round report is read as it comes."""
    bench = await locked_bench(dut, name, pps=False)
    gm = bench.gm
    await bench.wait_rounds(1)
    await bench.until(gm.next_tick() + 1_000)
    since = bench.now()
    first = (gm.sequence + 0x4000) & 0xFFFF
    bench.burst_window = (since, since + 2 * INTERVAL)
    watch = cocotb.start_soon(watch_reports(bench, since + 2 * INTERVAL - POLL))
    for index in range(count):
        await sync_at(bench, nm.PORT_A, (first + index) & 0xFFFF, since + BURST_GAP * index, shift=0)
    addends = await watch
    await bench.wait_rounds(2)
    model = await bench.check()
    burst = [r for r in model.rounds if 0 <= ((sequence_of(model, r) or 0) - first) & 0xFFFF < count]
    start_addend = [r for r in model.rounds if r.cycle < since][-1].addend
    expected = distinct([start_addend] + [r.addend for r in model.rounds if r.cycle >= since])
    bench.log.info("SERVO_ADDEND seen %s, model %s", ["%010X" % a for a in addends], ["%010X" % a for a in expected])
    assert addends == expected[:len(addends)] and len(addends) >= len(distinct([start_addend] + [
        r.addend for r in burst])), "SERVO_ADDEND in the burst %s, model %s" % (
        ["%010X" % a for a in addends], ["%010X" % a for a in expected])
    missing = [r.number for r in burst if bench.snapshot_of(r) is None]
    assert not missing, "rounds %s of the burst were not reported" % missing
    bench.assert_stays(sv.LOCKED, since)
    return bench, model, burst, first


@cocotb.test()
async def test_burst_of_nine_one_step_syncs(dut):
    """Nine one-step Syncs on A 30 cycles apart, the most the specification lets a port bring
    faster than one per 285 cycles: nine samples and nine rounds of A, each voted and used, its
    report and addend as the model gives, and LOCKED kept."""
    bench, model, burst, first = await run_burst(dut, "burst_of_nine", 9)
    assert model.lost == [] and len(burst) == 9, "model rounds of the burst %d, lost %s" % (
        len(burst), [s.sequence for s in model.lost])
    assert all(r.vote.offset is not None and not r.stepped for r in burst)
    assert [sequence_of(model, r) for r in burst] == [(first + n) & 0xFFFF for n in range(9)]


@cocotb.test()
async def test_burst_of_ten_one_step_syncs(dut):
    """Ten one-step Syncs on A 30 cycles apart. The tenth replaces a sample not yet taken, which
    is lost without a count: SAMPLES_A, every round report and addend as the model gives, LOCKED
    kept and the grandmaster's rounds voted after the burst."""
    bench, model, burst, first = await run_burst(dut, "burst_of_ten", 10)
    assert len(model.lost) == 1 and len(burst) == 9, "model rounds of the burst %d, lost %s" % (
        len(burst), [s.sequence for s in model.lost])
    later = [r for r in model.rounds if r.cycle > burst[-1].cycle]
    assert later and all(bench.snapshot_of(r) is not None for r in later[:-1]), (
        "rounds after the burst %s, read %s" % ([r.number for r in later],
                                                [bench.snapshot_of(r) is not None for r in later]))


# -----------------------------------------------------------------------------
# Untagged Syncs on an HSR ring port
# -----------------------------------------------------------------------------
def from_grandmaster(frames, since):
    return [f for f in frames if f.data[6:12] == GM_MAC and f.start is not None and f.start > since]


@cocotb.test()
async def test_untagged_syncs_on_ring_b(dut):
    """DANH, LOCKED with A, B and the PPS over two ring paths of the same length. The grandmaster's
    messages on ring B then come without an HSR tag, B's Follow_Up correction 40 ns off. Ring B's
    receiver reads every frame of its port (section 3.16.1), so B's samples are taken and voted
    as the model gives. At the ring the frames are dropped (section 3.2): UNTAGGED of B counts
    each, none is forwarded to A or delivered to the interlink, and the host gets the PTP copies
    of ring A only, because the untagged rule comes before the host delivery."""
    bench = await locked_bench(dut, "untagged_ring_b", paths=(150, 150))
    gm = bench.gm
    env = bench.env
    await bench.between_rounds()
    since = bench.now()
    before = await env.read_counter(nm.PORT_B, nm.CNT_UNTAGGED)
    gm.untagged[nm.PORT_B] = True
    gm.correction_error[nm.PORT_B] = ns(40)
    await bench.until(since + 6 * INTERVAL)
    model = await bench.check()

    # the servo took B's untagged messages
    untagged = [e for e in gm.sent if e.port == nm.PORT_B and e.record.sent and e.record.start > since]
    tagged_a = [e for e in gm.sent if e.port == nm.PORT_A and e.record.sent and e.record.start > since]
    syncs = [e for e in untagged if e.message_type == tm_ptp.SYNC]
    assert len(syncs) >= 5 and all(getattr(e, "t2", None) is not None for e in syncs), (
        "%d untagged Syncs on B, %d with a time stamp" % (len(syncs), sum(hasattr(e, "t2") for e in syncs)))
    with_b = [r for r in model.rounds if r.cycle > since and sv.SOURCE_B in r.samples]
    assert len(with_b) >= len(syncs) - 1, "the model has %d rounds with B after %d untagged Syncs" % (
        len(with_b), len(syncs))
    read_b = [s for s in bench.snapshots if s.cycle > since and sv.SOURCE_B in s.taking]
    assert len(read_b) >= len(with_b) - 1, "%d round reports name B, the model has %d rounds with it" % (
        len(read_b), len(with_b))
    bench.assert_stays(sv.LOCKED, since)

    # the ring port dropped them
    counted = await env.read_counter(nm.PORT_B, nm.CNT_UNTAGGED) - before
    assert counted == len(untagged), "UNTAGGED of B rose by %d for %d untagged frames" % (counted, len(untagged))
    board = await env.check("untagged_ring_b", timestamps=False)
    observed = env.observed()
    forwarded = from_grandmaster(observed[nm.PORT_A], since)
    assert not forwarded, "%d grandmaster frames left ring A after B turned untagged" % len(forwarded)
    delivered = from_grandmaster(observed[nm.PORT_IL], since)
    assert len(delivered) == len(tagged_a), "%d grandmaster frames on the interlink, ring A sent %d" % (
        len(delivered), len(tagged_a))
    host = from_grandmaster(observed[nm.PORT_HOST], since)
    ports = sorted({f.ingress_port for f in host})
    assert ports == [nm.PORT_A] and len(host) == len(tagged_a), (
        "host copies from ports %s: %d, ring A sent %d" % (ports, len(host), len(tagged_a)))
    assert board.errors == []


# -----------------------------------------------------------------------------
# Start lanes around a servo step
# -----------------------------------------------------------------------------
# per step: (lane, SFD cycle less the block's first stepped cycle) on A and on B
LANE_STEPS = (((0, -1), (0, 0)),
              ((1, 0), (2, 0)),
              ((3, 0), (1, 1)))
# the block's first stepped cycle less the model's lies within these, by the step tests above
STEP_SPREAD = (-5, 6)


def start_for(sfd_cycle, lane):
    """The Start cycle that puts a Start in `lane` with its SFD in sfd_cycle."""
    return sfd_cycle - (lane + 7) // 4


def stepped_on_host(bench, entry):
    """Whether the host copy of a Sync carries the time after the step, from its stamp."""
    bench.env.collect()
    for frame in bench.env.host.received:
        if frame.kind != 1 or frame.bad or frame.ingress_port != entry.port:
            continue
        stamp = frame.timestamp
        t2 = sv.timestamp_units(stamp >> 48, stamp >> 16 & 0xFFFFFFFF, stamp & 0xFFFF)
        parsed = sv.parse_ptp(frame.data, t2)
        if parsed is None or (parsed.message_type, parsed.sequence, parsed.correction) != (
                sv.SYNC, entry.sequence, entry.correction):
            continue
        error = (t2 - entry.truth) / UNIT
        if abs(error) < 200:
            return False
        if abs(error + JUMP / UNIT) < 200:
            return True
        raise AssertionError("Sync %d on %s stamped %.1f ns from the grandmaster's time" % (
            entry.sequence, nm.PORT_NAMES[entry.port], error))
    raise AssertionError("no host copy of Sync %d on %s" % (entry.sequence, nm.PORT_NAMES[entry.port]))


async def lanes_at_step(bench, pair, number, delay):
    """A servo step, then one-step Syncs on A and B placed by pair around the step's first cycle,
    the model's plus delay. Returns the placed Syncs as (entry, lane, offset, close, sequence)."""
    close, taken, sequence, _ = await servo_step(bench)
    # both Syncs may be samples whose round closes a few cycles after the stepping round
    bench.more_windows.append((close, close + STEP_DELAY + 400))
    sequence = (sequence + 1 + number) & 0xFFFF
    sends = [sync_at(bench, port, sequence, start_for(taken + delay + offset, lane), lane=lane)
             for port, (lane, offset) in zip((nm.PORT_A, nm.PORT_B), pair)]
    entries = await both(*sends)
    await bench.until(bench.gm.next_tick() + 1_600)
    return [(entry, lane, offset, close, sequence) for entry, (lane, offset) in zip(entries, pair)]


@cocotb.test()
async def test_sync_start_lanes_around_a_servo_step(dut):
    """LOCKED without the PPS; again and again a lone Sync 2 ms off steps PTP time, and one-step
    Syncs on A and B from the same time have their SFD around the first cycle of the stepped
    time, with their Start in lanes 0 to 3. The specification gives that cycle only as about 24
    after the stepping round, so lane-0 Syncs first find it from their host stamps, and the
    model takes the step there. The model decides which Syncs are dropped. By section 3.16.3
    those stamped before the step and those with the Start in lanes 1 to 3 stamped in the first
    stepped cycle are dropped without a count, and the others are samples whose rounds are
    voted."""
    bench = await locked_bench(dut, "lanes_around_step", pps=False, lane_starts=True)
    placed = []

    # the block's first stepped cycle, from lane-0 Syncs on either side of it
    low, high = STEP_SPREAD
    while low < high:
        span = high - low
        probes = (low + span // 3, low + 2 * span // 3)
        found = await lanes_at_step(bench, tuple((0, p) for p in probes), len(placed), 0)
        placed += [(entry, lane, offset, close, sequence, 0) for entry, lane, offset, close, sequence in found]
        for entry, _, offset, _, _ in found:
            if stepped_on_host(bench, entry):
                high = min(high, offset)
            else:
                low = max(low, offset + 1)
        assert low <= high, "the host stamps place the step nowhere (%d, %d)" % (low, high)
    delay = low
    bench.step_delay += delay
    bench.log.info("PTP time takes a servo step %d cycles after the model's close", bench.step_delay)

    for pair in LANE_STEPS:
        found = await lanes_at_step(bench, pair, len(placed), delay)
        placed += [(entry, lane, offset + delay, close, sequence, 1) for entry, lane, offset, close, sequence
                   in found]
    await bench.wait_state(sv.LOCKED, 8 * INTERVAL)
    await bench.wait_rounds(1)
    # the placement against the block's step is checked first, so a misplaced Sync is not
    # reported as a servo error
    failure = None
    try:
        model = await bench.check()
    except AssertionError as error:
        failure = error
        model = bench.model

    def describe(entry, lane, offset, sequence):
        return "%s's Sync %d, Start in lane %d, SFD %+d cycles from the step" % (
            nm.PORT_NAMES[entry.port], sequence, lane, offset - delay)

    for entry, lane, offset, close, sequence, _ in placed:
        bench.log.info("%s: SFD at %s, PTP time there %s ns from the grandmaster's",
                       describe(entry, lane, offset, sequence), entry.record.sfd, stamp_error(entry))
    for entry, lane, offset, close, sequence, _ in placed:
        what = describe(entry, lane, offset, sequence)
        taken = close + bench.step_delay
        assert entry.record.sfd[0] == close + STEP_DELAY + offset and entry.record.lane == lane, (
            "%s placed at %s" % (what, entry.record.sfd))
        assert_stamped(entry, entry.record.sfd[0] >= taken, what)
        stepping_round(bench, close)
    if failure is not None:
        raise failure

    dropped = {(s, q) for _, s, q in model.stale_syncs}
    for entry, lane, offset, close, sequence, _ in placed:
        source = sv.SOURCE_A if entry.port == nm.PORT_A else sv.SOURCE_B
        what = describe(entry, lane, offset, sequence)
        first = entry.record.sfd[0] - close - bench.step_delay
        # section 3.16.3 written out: the lane rule applies in the first stepped cycle only
        stale = first < 0 or (first == 0 and lane != 0)
        assert ((source, sequence) in dropped) == stale, "%s: the model %s it" % (
            what, "drops" if (source, sequence) in dropped else "keeps")
        rounds = [r for r in model.rounds if sequence_of(model, r) == sequence and source in r.samples]
        if stale:
            assert not rounds, "%s is in rounds %s" % (what, [r.number for r in rounds])
        else:
            assert len(rounds) == 1 and not rounds[0].stepped, "%s: rounds %s" % (
                what, [(r.number, r.stepped) for r in rounds])
            assert bench.snapshot_of(rounds[0]) is not None, "the round of %s was not read" % what
    lanes = sorted({(lane, entry.record.sfd[0] - close - bench.step_delay)
                    for entry, lane, _, close, _, final in placed if final})
    assert lanes == [(0, -1), (0, 0), (1, 0), (1, 1), (2, 0), (3, 0)], "placements %s" % lanes


# -----------------------------------------------------------------------------
# Disable while a servo step is due
# -----------------------------------------------------------------------------
STEP_OFF = ns(5_000_000)
# Write responses counted from the Terminate of the stepping Sync. The block's step request
# falls inside the sweep, so the disable meets it in every cycle around it, and the first
# response is early enough for the model to drop the step for certain.
RESPONSES = (26,) + tuple(range(34, 45))
# sequenceIds of the stepping Syncs, far from the grandmaster's own
STEP_SEQUENCE = 0x4000


def ptp_stepped(offset):
    """Whether a probe (PTP time less the grandmaster's) shows the 5 ms step made."""
    if offset is not None and abs(offset) < ns(1_000):
        return False
    if offset is not None and abs(offset + STEP_OFF) < ns(1_000):
        return True
    raise AssertionError("PTP time %s ns from the grandmaster's, neither stepped nor kept"
                         % (offset / UNIT if offset is not None else None))


async def source_a_bench(dut, name, state):
    config = dict(QUICK)
    if state == sv.LOCKING:
        config[sv.LOCK_COUNT] = 100
    bench = FaultBench(dut, name)
    await bench.start(clock_at_second(SECONDS, FAR, RATE), two_step=False, pps=False, phc_offset=20 * UNIT,
                      config=config)
    await bench.cycles(400)
    return bench


async def enable_into(bench, state):
    """PTP time set 20 ns from the grandmaster's, source A alone enabled, and the servo brought
    to `state` between two Syncs of A."""
    gm = bench.gm
    await bench.set_phc(gm.time_at_cycle(bench.now()) + 20 * UNIT)
    if state == sv.FREE_RUN:
        await bench.until(gm.next_tick() + 600)
        await bench.enable(SOURCE_A)
        await bench.cycles(POLL + 20)
    else:
        await bench.enable(SOURCE_A)
        await bench.wait_state(state, 8 * INTERVAL)
        await bench.wait_rounds(1)
        await bench.until(gm.next_tick() + 800)
    assert bench.state() == state, "SERVO_STATE %s before the step" % sv.STATE_NAMES[bench.state()]


async def step_and_disable(bench, sequence, response=None):
    """A one-step Sync on A 5 ms off, clear of the grandmaster's own, so its round steps. SERVO_CTRL
    is then written 0x2 with its response `response` cycles after the Sync's Terminate, or once
    the stepping round has been read when response is None. Returns what the block showed."""
    env = bench.env
    gm = bench.gm
    await bench.pause()
    started = bench.now()
    latency = await env.write(sv.SERVO_DOMAIN, 0) - started
    entry = await gm.send_sync(nm.PORT_A, sequence, shift=STEP_OFF)
    while not entry.record.sent:
        await bench.cycles(1)
    end = entry.record.end
    if response is not None:
        await bench.until(end + response - latency)
        placed = await env.write(sv.SERVO_CTRL, SOURCE_A << 1)
        assert placed == end + response, "write response %d cycles after the Terminate, %d wanted" % (
            placed - end, response)
    bench.resume()
    await bench.wait_rounds(1)
    if response is None:
        await bench.disable()
    await bench.wait_state(sv.FREE_RUN, 2 * INTERVAL)
    _, offset = await bench.probe()
    seen = {"sequence": entry.sequence, "response": response, "cycle": bench.now(),
            "stepped": ptp_stepped(offset), "steps": await env.read(sv.counter_offset(sv.STEPS)),
            "count": await env.read(sv.ROUND_COUNT), "state": await env.read(sv.SERVO_STATE) & 7}
    bench.log.info("disable %s: PTP time %.1f ns from the grandmaster's, STEPS %d, ROUND_COUNT %d",
                   "after the report" if response is None else "%d cycles after the Terminate" % response,
                   offset / UNIT, seen["steps"], seen["count"])
    return seen


def check_disables(model, cases):
    """Each case against the model. Where the model leaves the step to the disable's exact cycle,
    the block's PTP time tells which happened, and STEPS must agree with it."""
    outcome = {}
    for case in cases:
        result = next((r for r in model.rounds if sequence_of(model, r) == case["sequence"]), None)
        assert result is not None and result.stepped, "the Sync %d made no stepping round in the model" % (
            case["sequence"])
        made = case["stepped"] if result.step_made is None else result.step_made
        assert case["stepped"] == made, "disable at %s: PTP time %s, the model %s the step" % (
            case["response"], "stepped" if case["stepped"] else "kept", "makes" if made else "drops")
        outcome[result.number] = made
        steps = 0
        for earlier in model.rounds:
            if earlier.stepped and earlier.number <= result.number:
                decided = earlier.step_made if earlier.step_made is not None else outcome.get(earlier.number)
                assert decided is not None, "round %d steps with no outcome to match" % earlier.number
                steps += decided
        assert case["steps"] == steps, "disable at %s: STEPS %d, model %d with the step %s" % (
            case["response"], case["steps"], steps, "made" if made else "dropped")
        assert case["count"] == result.number, "disable at %s: ROUND_COUNT %d, model %d" % (
            case["response"], case["count"], result.number)
        state = ServoBench.state_at(model, case["cycle"])
        assert case["state"] == state, "disable at %s: SERVO_STATE %s, model %s" % (
            case["response"], sv.STATE_NAMES[case["state"]], sv.STATE_NAMES[state])
    return outcome


async def disable_while_step_due(dut, name, state):
    bench = await source_a_bench(dut, name, state)
    cases = []
    for number, response in enumerate(RESPONSES):
        await enable_into(bench, state)
        cases.append(await step_and_disable(bench, STEP_SEQUENCE + number, response))
    model = await bench.check()
    check_disables(model, cases)
    certain = [r for r in model.rounds if r.stepped and r.step_made is False]
    assert certain, "the model drops no step for certain in the sweep"
    dropped = [c["response"] for c in cases if not c["stepped"]]
    bench.log.info("step dropped with the response at %s, made at %s", dropped,
                   [c["response"] for c in cases if c["stepped"]])
    assert dropped, "every disable of the sweep came after the step request"
    before = [r.state_before for r in model.rounds if r.stepped]
    assert before == [state] * len(RESPONSES), "stepping rounds from %s" % [sv.STATE_NAMES[s] for s in before]


@cocotb.test()
async def test_disable_while_step_due_in_free_run(dut):
    """Source A alone, FREE_RUN: a one-step Sync 5 ms off makes a stepping round, and SERVO_CTRL
    is written 0x2 with its response 26 and 34 to 44 cycles after the Sync's Terminate. A step
    still due at the disable is dropped and not counted (interface specification, section 6):
    PTP time kept, FREE_RUN, STEPS without it, the round reported and counted in ROUND_COUNT.
    A step made before the disable is counted. Every register as the model gives."""
    await disable_while_step_due(dut, "disable_step_due_free_run", sv.FREE_RUN)


@cocotb.test()
async def test_disable_while_step_due_in_locking(dut):
    """The same sweep of disables while LOCKING."""
    await disable_while_step_due(dut, "disable_step_due_locking", sv.LOCKING)


@cocotb.test()
async def test_disable_while_step_due_in_locked(dut):
    """The same sweep of disables while LOCKED."""
    await disable_while_step_due(dut, "disable_step_due_locked", sv.LOCKED)


@cocotb.test()
async def test_disable_after_a_servo_step(dut):
    """LOCKED with source A alone, the same stepping Sync, and the disable written once the
    stepping round has been read: PTP time stepped by 5 ms and the step counted in STEPS, as
    the model gives."""
    bench = await source_a_bench(dut, "disable_after_step", sv.LOCKED)
    await enable_into(bench, sv.LOCKED)
    case = await step_and_disable(bench, STEP_SEQUENCE)
    model = await bench.check()
    outcome = check_disables(model, [case])
    assert list(outcome.values()) == [True] and case["stepped"], "the step was not made"
