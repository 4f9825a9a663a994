# =============================================================================
# test_top_servo.py : servo scenarios at the top against the servo model
# =============================================================================
import cocotb

import node_model as nm
import servo_model as sv
import sup_model as su
import tm_ptp
from servo_bench import INTERVAL, NOMINAL, PHC_CMD, PHC_NS, PHC_SEC_LO, SOURCES_ALL, ServoBench
from servo_model import SECOND, UNIT
from tm_grandmaster import GM_IDENTITY, clock_at_second, until
from tm_ring import CLOCK_STEPS

SECONDS = 1000
COLD_SECONDS = 1_700_000_000
FAR = 10**7
RATE_LOCK = 50_000
RATE = 30_000
SETTLE_READ = 300

# scenarios after a quick lock: a wider lock threshold and a shorter lock count than the lock tests
QUICK = {sv.LOCK_THRESHOLD: 20, sv.LOCK_COUNT: 2}
# holdover scenarios: 6,144 cycles of holdover
SHORT_HOLDOVER = {**QUICK, sv.HOLDOVER_LIMIT: 24}
SOURCE_BITS_PPS = 0b100
# PTP time against the grandmaster's once locked: the lock threshold and a cycle of 3.2 ns
ACCURACY = 2 * UNIT + 3 * UNIT + UNIT // 5
LOCKED_BY = 16_000


async def quick_lock(bench):
    await bench.enable()
    await bench.wait_state(sv.LOCKED, bench.at(LOCKED_BY) - bench.now())


def assert_stays(bench, state, since, until=None):
    until = until if until is not None else bench.now()
    wrong = [(c, sv.STATE_NAMES[s]) for c, e, s in bench.states if since <= c <= until and s != state]
    assert not wrong, "SERVO_STATE left %s: %s" % (sv.STATE_NAMES[state], wrong[:4])


async def after_pulse(bench):
    """Just after the next pps_in pulse, where a grandmaster jump cannot meet a PPS_DELAY write."""
    count = len(bench.pps.pulses)
    while len(bench.pps.pulses) == count:
        await bench.cycles(16)
    await bench.cycles(20)


def assert_accuracy(bench):
    offset = bench.probes[-1][1] if bench.probes else None
    assert offset is not None and abs(offset) <= ACCURACY, (
        "PTP time is %s ns from the grandmaster's once locked" % (offset / UNIT if offset is not None else None))


def lock_record(bench, label):
    figures = bench.lock_figures()
    probe = bench.probes[-1][1] / UNIT if bench.probes and bench.probes[-1][1] is not None else float("nan")
    if figures is None:
        bench.record("%s: never locked" % label)
        return
    rounds, cycles, steady = figures
    bench.record("%s: LOCKED after %d rounds, %d cycles (%.1f us); largest used offset in LOCKED %s; "
                 "PTP time minus grandmaster at the end %.3f ns"
                 % (label, rounds, cycles, cycles * 0.0032, "%.3f ns" % steady if steady is not None else "none",
                    probe))


# -----------------------------------------------------------------------------
# Lock
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_lock_cold_start_three_sources(dut):
    """Grandmaster 1.7e9 s ahead of a clock fresh from reset and 50 ppm fast, three sources:
    one step, no rejection, LOCKED in the model's round."""
    bench = ServoBench(dut, "lock_cold_three")
    await bench.start(clock_at_second(COLD_SECONDS, FAR, RATE_LOCK))
    await bench.enable()
    await bench.wait_state(sv.LOCKED, 60 * INTERVAL)
    await bench.wait_rounds(3)
    await bench.probe()
    model = await bench.check()
    lock_record(bench, "cold start, A, B and PPS, 50 ppm")
    assert_accuracy(bench)
    counters = model.counters()
    assert counters[sv.STEPS] == 1, "%d steps" % counters[sv.STEPS]
    assert all(counters[k] == 0 for k in sv.REJECT), "a source was rejected"
    assert not any(s.status & 0x70 for s in bench.snapshots), "a source was flagged"


@cocotb.test()
async def test_lock_cold_start_pps_and_one_ring(dut):
    """Design review T3: ring B down, ring A and the PPS, grandmaster 1.7e9 s ahead."""
    bench = ServoBench(dut, "lock_cold_pps_a")
    await bench.start(clock_at_second(COLD_SECONDS, FAR, RATE_LOCK))
    bench.gm.enabled[nm.PORT_B] = False
    await bench.enable()
    await bench.wait_state(sv.LOCKED, 60 * INTERVAL)
    await bench.wait_rounds(3)
    await bench.probe()
    model = await bench.check()
    lock_record(bench, "cold start, A and PPS, 50 ppm")
    assert_accuracy(bench)
    assert model.counters()[sv.STEPS] == 1
    assert not any(s.status & 0x70 for s in bench.snapshots), "a source was flagged"
    assert any(s.taking == (sv.SOURCE_A, sv.SOURCE_PPS) for s in bench.snapshots), "the PPS never took part"


@cocotb.test()
async def test_lock_with_ring_b_disabled(dut):
    """Source B disabled while ring B still brings Syncs: B gives no samples and counts none,
    and each round closes at ring A's sample (section 3.16.2)."""
    bench = ServoBench(dut, "lock_b_disabled")
    await bench.start(clock_at_second(SECONDS, FAR, RATE_LOCK), phc_offset=300 * UNIT, config=QUICK)
    await bench.enable(sources=0b101)
    await bench.wait_state(sv.LOCKED, 30 * INTERVAL)
    await bench.wait_rounds(2)
    model = await bench.check()
    assert model.counters()[sv.SAMPLES[sv.SOURCE_B]] == 0
    assert all(sv.SOURCE_B not in s.taking for s in bench.snapshots)


@cocotb.test()
async def test_lock_from_rate_error_one_step(dut):
    """One-step Syncs, 300 ns and 50 ppm off: the PI pulls in without a step."""
    bench = ServoBench(dut, "lock_rate_one_step")
    await bench.start(clock_at_second(SECONDS, FAR, RATE_LOCK), two_step=False, phc_offset=300 * UNIT)
    await bench.enable()
    await bench.wait_state(sv.LOCKED, 60 * INTERVAL)
    await bench.wait_rounds(3)
    await bench.probe()
    model = await bench.check()
    lock_record(bench, "300 ns and 50 ppm, one-step, A, B and PPS")
    assert_accuracy(bench)
    assert model.counters()[sv.STEPS] == 0
    last = bench.snapshots[-1]
    rate = RATE_LOCK * NOMINAL // 10**9
    bench.record("lock_rate_one_step_integral: integral %d against the rate error %d (%.2f %%)"
                 % (last.integral, rate, 100.0 * (last.integral - rate) / rate))
    for sent in bench.gm.sent:
        if getattr(sent, "planned", None) is not None and sent.record.start != sent.planned:
            raise AssertionError("a one-step Sync left at %d, planned %d" % (sent.record.start, sent.planned))


# -----------------------------------------------------------------------------
# Ring break
# -----------------------------------------------------------------------------
IRQ_RING_BREAK = 1 << 10
SUPERVISOR_MAC = 0x02DD00000007
SUPERVISION_PERIOD = 2000

# node table on, time unit 1,024 cycles, break after 8 units, a set visited every 16 cycles
SUPERVISION = ((0x0908, 1024), (0x090C, 1000), (0x0910, 8), (0x0914, 16), (0x0900, 0x2))


class Supervisor:
    """A ring node that sends its supervision frame toward both ring ports every period."""

    def __init__(self, env):
        self.env = env
        self.ports = (nm.PORT_A, nm.PORT_B)
        self.sequence = 0

    def start(self):
        cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            frame = su.supervision_frame(SUPERVISOR_MAC, 0, self.sequence, su.MODE_DANH)
            for port in self.ports:
                self.env.rings[port].send(su.ring_copy(frame, su.MODE_DANH, port, 0x200 + self.sequence))
            self.sequence += 1
            await until(self.env, self.env.now() + SUPERVISION_PERIOD)


@cocotb.test()
async def test_ring_break(dut):
    """Ring B's Syncs stop: the clock stays LOCKED on A and the PPS, and pps_out keeps pulsing."""
    crossing = LOCKED_BY + 9_000
    bench = ServoBench(dut, "ring_break")
    await bench.start(clock_at_second(SECONDS, bench.at(crossing), RATE), phc_offset=20 * UNIT, config=QUICK)
    bench.expect_crossing(bench.at(crossing))
    env = bench.env
    for offset, value in SUPERVISION:
        await env.write(offset, value)
    supervisor = Supervisor(env)
    supervisor.start()
    await quick_lock(bench)
    await bench.until(bench.at(LOCKED_BY))
    locked = bench.now()
    await env.write(0x0300, 0xFFFFFFFF)
    before = await env.read(0x0300)
    bench.gm.enabled[nm.PORT_B] = False
    supervisor.ports = (nm.PORT_A,)
    # past the break time of 8 units of 1,024 cycles after B's last supervision frame
    await bench.until(bench.at(crossing + 3_000))
    assert_stays(bench, sv.LOCKED, locked)
    model = await bench.check()
    assert bench.state_at(model, bench.at(crossing)) == sv.LOCKED, "the second is not reached in LOCKED"
    broken = [s.taking for s in bench.snapshots if s.cycle > locked + 2 * INTERVAL]
    assert broken and all(taking in ((sv.SOURCE_A, sv.SOURCE_PPS), (sv.SOURCE_A,)) for taking in broken), (
        "rounds after the break took part as %s" % broken)
    after = await env.read(0x0300)
    assert not before & IRQ_RING_BREAK, "IRQ_STATUS bit 10 set while both directions supervise"
    assert after & IRQ_RING_BREAK, "IRQ_STATUS bit 10 not set after ring B's supervision stopped (%08X)" % after


# -----------------------------------------------------------------------------
# Grandmaster loss
# -----------------------------------------------------------------------------
async def holdover_drift(bench, entered, limit_cycles):
    """Probes PTP time against the grandmaster across the holdover and checks the drift
    against the model's held addend and the grandmaster's rate."""
    await bench.until(entered + 400)
    first_cycle, first = await bench.probe()
    await bench.until(entered + limit_cycles - 600)
    last_cycle, last = await bench.probe()
    model = bench.run_model(bench.now())
    held = model.servo.addend_in_use()
    gm = bench.gm
    span = last_cycle - first_cycle
    predicted = (span * held >> 16) - (gm.time_at_cycle(last_cycle) - gm.time_at_cycle(first_cycle))
    measured = last - first
    tolerance = UNIT // 8
    ppb = predicted / UNIT / (span * 3.2) * 1e9
    bench.record("holdover: %d cycles, drift %.4f ns, model %.4f ns from the held addend %010X "
                 "(%.1f ppb against the grandmaster)" % (span, measured / UNIT, predicted / UNIT, held, ppb))
    assert abs(measured - predicted) <= tolerance, (
        "holdover drift %.4f ns, the model's bound %.4f ns" % (measured / UNIT, predicted / UNIT))


@cocotb.test()
async def test_grandmaster_loss(dut):
    """All Syncs stop: HOLDOVER after MISS_LIMIT rounds with pps_out still pulsing, drift within the
    model's bound, UNSYNCHRONIZED at the limit, and a relock through a step when the grandmaster
    returns 0.9 s away (design review T5), with pps_out back."""
    # HOLDOVER from about 13,000 cycles after the stop for 6,144 cycles
    crossing = LOCKED_BY + 15_500
    bench = ServoBench(dut, "grandmaster_loss")
    await bench.start(clock_at_second(SECONDS, bench.at(crossing), RATE), phc_offset=20 * UNIT,
                      config=SHORT_HOLDOVER)
    bench.expect_crossing(bench.at(crossing))
    await quick_lock(bench)
    await bench.until(bench.at(LOCKED_BY))
    bench.gm.stop()
    entered = await bench.wait_state(sv.HOLDOVER, 20_000)
    clock_state = await bench.env.read(0x0240)
    assert clock_state & 3 == 2, "CLOCK_STATE reads %d in HOLDOVER" % clock_state
    limit = bench.config[sv.HOLDOVER_LIMIT] * 256
    await holdover_drift(bench, entered, limit)
    await bench.wait_state(sv.UNSYNCHRONIZED, 2_000)
    clock_state = await bench.env.read(0x0240)
    assert clock_state & 3 == 3, "CLOCK_STATE reads %d in UNSYNCHRONIZED" % clock_state
    await after_pulse(bench)
    gm = bench.gm
    # the relock takes about 9,000 cycles
    second_crossing = bench.now() + 20_000
    jump = (SECONDS + 1) * SECOND - gm.time_at_cycle(second_crossing)
    gm.clock.offset += jump
    bench.expect_crossing(second_crossing)
    gm.resume()
    await bench.wait_state(sv.LOCKED, 30_000)
    await bench.until(second_crossing + 3_000)
    model = await bench.check()
    assert model.counters()[sv.STEPS] == 1
    states = [sv.STATE_NAMES[bench.state_at(model, c)] for c in (bench.at(crossing), second_crossing)]
    assert states == ["HOLDOVER", "LOCKED"], "the two seconds are reached in %s" % states


@cocotb.test()
async def test_holdover_limit_stops_pps(dut):
    """A second reached in UNSYNCHRONIZED makes no pulse; the grandmaster's return relocks."""
    bench = ServoBench(dut, "holdover_limit")
    stop = bench.at(LOCKED_BY)
    crossing = stop + 3 * 4650 + SHORT_HOLDOVER[sv.HOLDOVER_LIMIT] * 256 + 3_000
    await bench.start(clock_at_second(SECONDS, crossing, RATE), phc_offset=20 * UNIT, config=SHORT_HOLDOVER)
    bench.expect_crossing(crossing)
    await quick_lock(bench)
    await bench.until(stop)
    bench.gm.stop()
    await bench.wait_state(sv.UNSYNCHRONIZED, 30_000)
    await bench.until(crossing + 2_000)
    bench.gm.resume()
    await bench.wait_state(sv.LOCKED, 30_000)
    model = await bench.check()
    state = bench.state_at(model, crossing)
    assert state == sv.UNSYNCHRONIZED, "the second is reached in %s" % sv.STATE_NAMES[state]


# -----------------------------------------------------------------------------
# Follow_Up loss
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_follow_up_loss(dut):
    """One Follow_Up lost on A, every other one on B, one on both in the same round and one with
    the wrong sequenceId: SERVO_STATE never leaves LOCKED and pps_out never misses its pulse."""
    crossing = LOCKED_BY + 21_000
    bench = ServoBench(dut, "follow_up_loss")
    await bench.start(clock_at_second(SECONDS, bench.at(crossing), RATE), phc_offset=20 * UNIT, config=QUICK)
    bench.expect_crossing(bench.at(crossing))
    await quick_lock(bench)
    await bench.until(bench.at(LOCKED_BY))
    locked = bench.now()
    base = bench.gm.sequence + 2
    lost_a = {base + 1}
    lost_b = {base, base + 2, base + 4, base + 6}
    lost_both = {base + 8}
    wrong_a = {base + 9}

    def drop(port, sequence):
        if sequence in lost_both:
            return True
        return sequence in (lost_a if port == nm.PORT_A else lost_b)

    bench.gm.drop_follow_up = drop
    bench.gm.wrong_follow_up = lambda port, sequence: port == nm.PORT_A and sequence in wrong_a
    # the Sync after the wrong Follow_Up counts it missing on A
    await bench.until(locked + 14 * INTERVAL)
    assert_stays(bench, sv.LOCKED, locked)
    model = await bench.check()
    counters = model.counters()
    assert counters[sv.FU_MISSING[0]] >= 3 and counters[sv.FU_MISSING[1]] >= 5
    assert counters[sv.FU_UNMATCHED[0]] >= 1
    assert counters[sv.MISSED_ROUNDS] >= 1, "the round without samples was not counted as missed"
    assert bench.state_at(model, bench.at(crossing)) == sv.LOCKED and locked < bench.at(crossing), (
        "the second is not reached in LOCKED during the losses")


# -----------------------------------------------------------------------------
# Bad sources
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_bad_sources(dut):
    """Ring A's correction 5 us off, then the PPS 1 ms off: each rejected and flagged while the clock
    follows the others. Then the PPS disabled with A still off: no majority, no offset used."""
    bench = ServoBench(dut, "bad_sources")
    await bench.start(clock_at_second(SECONDS, FAR, RATE), phc_offset=20 * UNIT, config=QUICK)
    await quick_lock(bench)
    await bench.wait_rounds(1)
    locked = bench.now()
    await bench.env.write(0x0300, 0xFFFFFFFF)
    bench.gm.correction_error[nm.PORT_A] = 5000 * UNIT
    await bench.cycles(4 * INTERVAL)
    bench.gm.correction_error[nm.PORT_A] = 0
    irq = await bench.env.read(0x0300)
    assert irq & sv.IRQ_REJECT, "IRQ_STATUS bit 11 not set by a rejection (%08X)" % irq
    await bench.cycles(INTERVAL)
    # PPS_DELAY is written 4,500 cycles ahead of its pulse, so at least two pulses are off
    bench.pps.error_ns = 1_000_000
    await bench.cycles(5 * INTERVAL)
    bench.pps.error_ns = 0
    await bench.cycles(3 * INTERVAL)
    # A 80 ns late and B 80 ns early: each agrees with the PPS but not with the other
    bench.gm.correction_error[nm.PORT_A] = -80 * UNIT
    bench.gm.correction_error[nm.PORT_B] = 80 * UNIT
    await bench.cycles(4 * INTERVAL)
    bench.gm.correction_error[nm.PORT_A] = 0
    bench.gm.correction_error[nm.PORT_B] = 0
    await bench.cycles(2 * INTERVAL)
    assert_stays(bench, sv.LOCKED, locked)
    # between a round with the PPS and the next, so the change meets no round that could take it
    await after_pulse(bench)
    await bench.cycles(1_700)
    await bench.env.write(sv.SERVO_CTRL, 0b011 << 1 | 1)
    bench.gm.correction_error[nm.PORT_A] = 5000 * UNIT
    await bench.cycles(6 * INTERVAL)
    bench.gm.correction_error[nm.PORT_A] = 0
    await bench.cycles(2 * INTERVAL)
    model = await bench.check()
    counters = model.counters()
    assert any(c.before == sv.HOLDOVER and c.after == sv.LOCKED for c in model.changes), (
        "the rounds without majority did not end in HOLDOVER and a return to LOCKED")
    assert counters[sv.REJECT[sv.SOURCE_A]] >= 2, "A rejected %d times" % counters[sv.REJECT[0]]
    assert counters[sv.REJECT[sv.SOURCE_PPS]] >= 2
    assert counters[sv.NO_MAJORITY] >= 3
    flagged_a = [s for s in bench.snapshots if s.status >> 4 & 1 and not s.status & sv.STATUS_NO_MAJORITY]
    assert flagged_a, "ring A never flagged alone"


# -----------------------------------------------------------------------------
# Rings a second apart
# -----------------------------------------------------------------------------
IRQ_STATUS = 0x0300
STATUS_FLAGS = 0x070


async def between_rounds(bench):
    """1,000 cycles after the next Sync tick, once both rings have read their origin for it
    and its round has closed, so that a change of the origin error meets no round halfway."""
    await bench.until(bench.gm.next_tick() + 1_000)


def flagged_rounds(bench, flags, since, until):
    return [s for s in bench.snapshots if since <= s.cycle <= until and (s.status & STATUS_FLAGS) == flags]


@cocotb.test()
async def test_ring_a_second_off_while_locked(dut):
    """LOCKED with A, B and the PPS. Ring A's origin one second behind puts its path a second ahead:
    A is rejected and counted while B and the PPS keep the clock, with no step and a pulse at the
    second reached meanwhile. Then ring B's origin a second ahead, with the same outcome for B."""
    crossing = LOCKED_BY + 9_000
    bench = ServoBench(dut, "ring_second_off_locked")
    await bench.start(clock_at_second(SECONDS, bench.at(crossing), RATE), phc_offset=20 * UNIT, config=QUICK)
    bench.expect_crossing(bench.at(crossing))
    env = bench.env
    gm = bench.gm
    await quick_lock(bench)
    await bench.until(bench.at(LOCKED_BY))
    await between_rounds(bench)
    locked = bench.now()
    await env.write(IRQ_STATUS, 0xFFFFFFFF)

    # ring A a second ahead
    gm.origin_error[nm.PORT_A] = -1
    await bench.cycles(4 * INTERVAL)
    gm.origin_error[nm.PORT_A] = 0
    irq = await env.read(IRQ_STATUS)
    assert irq & sv.IRQ_REJECT, "IRQ_STATUS bit 11 not set while ring A was a second off (%08X)" % irq
    await between_rounds(bench)
    switched = bench.now()

    # ring B a second behind
    gm.origin_error[nm.PORT_B] = 1
    await bench.cycles(4 * INTERVAL)
    gm.origin_error[nm.PORT_B] = 0
    await bench.cycles(INTERVAL)
    model = await bench.check()
    assert_stays(bench, sv.LOCKED, locked)
    assert bench.state_at(model, bench.at(crossing)) == sv.LOCKED and locked < bench.at(crossing) < switched, (
        "the second is not reached in LOCKED while ring A is off")
    counters = model.counters()
    assert counters[sv.STEPS] == 0, "%d steps" % counters[sv.STEPS]
    assert not any(s.status & sv.STATUS_STEPPED for s in bench.snapshots), "the block stepped"
    assert counters[sv.REJECT[sv.SOURCE_A]] >= 3 and counters[sv.REJECT[sv.SOURCE_B]] >= 3, (
        "REJECT A %d, B %d" % (counters[sv.REJECT[0]], counters[sv.REJECT[1]]))
    assert counters[sv.NO_MAJORITY] == 0
    for flags, since, until_cycle in ((0x010, locked, switched), (0x020, switched, bench.now())):
        rounds = flagged_rounds(bench, flags, since, until_cycle)
        assert any(sv.SOURCE_PPS in s.taking for s in rounds) and any(
            s.status & sv.STATUS_NOT_VOTED for s in rounds), (
            "no round with the PPS and none of one ring alone among %s" % ["%03X" % s.status for s in rounds])


@cocotb.test()
async def test_rings_a_second_apart_while_locking(dut):
    """LOCKING from 300 ns and 50 ppm; ring A's path a second ahead for three rounds: each round
    has no majority and flags every source, no offset is used and the clock neither steps nor leaves
    LOCKING."""
    bench = ServoBench(dut, "rings_apart_locking")
    await bench.start(clock_at_second(SECONDS, FAR, RATE_LOCK), phc_offset=300 * UNIT)
    gm = bench.gm
    await bench.enable()
    await bench.wait_state(sv.LOCKING, 3 * INTERVAL)
    await bench.wait_rounds(1)
    await between_rounds(bench)
    since = bench.now()
    gm.origin_error[nm.PORT_A] = -1
    await bench.cycles(3 * INTERVAL)
    gm.origin_error[nm.PORT_A] = 0
    faulty = bench.now()
    await bench.wait_rounds(2)
    model = await bench.check()
    assert_stays(bench, sv.LOCKING, since)
    counters = model.counters()
    assert counters[sv.NO_MAJORITY] == 3, "NO_MAJORITY %d" % counters[sv.NO_MAJORITY]
    assert counters[sv.STEPS] == 0 and all(counters[k] == 0 for k in sv.REJECT)
    closes = {(r.epoch, r.number): r.cycle for r in model.rounds}
    rounds = [s for s in bench.snapshots if since < closes.get((s.epoch, s.count), 0) <= faulty]
    split = [s for s in rounds
             if s.status & sv.STATUS_NO_MAJORITY and (s.status & STATUS_FLAGS) == (s.status & 7) << 4]
    assert len(rounds) == 3 and split == rounds, (
        "rounds with ring A off: %s" % ["%03X" % s.status for s in rounds])


@cocotb.test()
async def test_holdover_second_off_on_return(dut):
    """HOLDOVER after the grandmaster stops; it returns with ring A's path a second ahead. The local
    clock breaks the tie: ring B is used, A rejected, and the clock goes back to LOCKED without a
    step, pulsing at a second reached after the return."""
    crossing = LOCKED_BY + 19_000
    bench = ServoBench(dut, "holdover_second_off")
    # MISS_LIMIT 2 to reach HOLDOVER a round period sooner
    await bench.start(clock_at_second(SECONDS, bench.at(crossing), RATE), phc_offset=20 * UNIT,
                      config={**QUICK, sv.MISS_LIMIT: 2})
    bench.expect_crossing(bench.at(crossing))
    gm = bench.gm
    await quick_lock(bench)
    await bench.until(bench.at(LOCKED_BY))
    gm.stop()
    entered = await bench.wait_state(sv.HOLDOVER, 14_000)
    gm.origin_error[nm.PORT_A] = -1
    gm.resume()
    await bench.until(bench.at(crossing + 2_000))
    model = await bench.check()
    counters = model.counters()
    assert counters[sv.STEPS] == 0, "%d steps" % counters[sv.STEPS]
    assert any(c.before == sv.HOLDOVER and c.after == sv.LOCKED for c in model.changes)
    assert not any(c.after == sv.LOCKING and c.cycle > entered - 1_000 for c in model.changes)
    assert counters[sv.REJECT[sv.SOURCE_A]] >= 3 and counters[sv.NO_MAJORITY] == 0
    assert bench.state_at(model, bench.at(crossing)) == sv.LOCKED and entered < bench.at(crossing), (
        "the second is not reached in LOCKED after the return")


@cocotb.test()
async def test_one_second_step_alike_on_both_rings(dut):
    """The grandmaster's time jumps one second ahead, seen alike on both rings: their whole
    seconds agree, so the round steps once and the clock locks again."""
    bench = ServoBench(dut, "second_step_alike")
    await bench.start(clock_at_second(SECONDS, FAR, RATE), phc_offset=20 * UNIT, config=QUICK)
    await quick_lock(bench)
    await after_pulse(bench)
    bench.gm.step_time(seconds=1)
    await bench.wait_state(sv.LOCKING, 3 * INTERVAL)
    await bench.wait_state(sv.LOCKED, 12 * INTERVAL)
    model = await bench.check()
    assert model.counters()[sv.STEPS] == 1
    assert not any(s.status & STATUS_FLAGS for s in bench.snapshots), "a source was flagged"
    stepped = [s for s in bench.snapshots if s.status & sv.STATUS_STEPPED]
    assert len(stepped) == 1 and abs(stepped[0].offsets[3] + SECOND) < 1_000 * UNIT, (
        "stepped rounds %s" % [s.offsets[3] for s in stepped])


# -----------------------------------------------------------------------------
# One ring alone
# -----------------------------------------------------------------------------
SOURCE_BITS_RINGS = 0b011
STATUS_B_REJECTED_PPS_USED = 0x226
STATUS_B_REJECTED_ALONE = 0x022


async def ring_b_off_and_follow_up_loss(dut, name, pps):
    """Ring B's path a second behind in LOCKED, then A's Follow_Up lost once, every other round for
    three rounds and once on both rings. Returns the bench, its model and the cycle B went off."""
    crossing = LOCKED_BY + 18_000
    bench = ServoBench(dut, name)
    await bench.start(clock_at_second(SECONDS, bench.at(crossing), RATE), phc_offset=20 * UNIT, config=QUICK,
                      pps=pps)
    bench.expect_crossing(bench.at(crossing))
    gm = bench.gm
    await bench.enable(sources=SOURCES_ALL if pps else SOURCE_BITS_RINGS)
    await bench.wait_state(sv.LOCKED, bench.at(LOCKED_BY) - bench.now())
    await bench.until(bench.at(LOCKED_BY))
    await between_rounds(bench)
    locked = bench.now()
    await bench.env.write(IRQ_STATUS, 0xFFFFFFFF)

    # losses of both PPS parities, so a lone B round meets the PPS and one does not
    first = gm.sequence + 1
    lost_a = {first + 1, first + 4, first + 6, first + 8}
    lost_both = {first + 10}
    gm.origin_error[nm.PORT_B] = 1
    gm.drop_follow_up = lambda port, sequence: sequence in lost_both or (port == nm.PORT_A and sequence in lost_a)
    await bench.until(locked + 12 * INTERVAL)

    model = await bench.check()
    assert_stays(bench, sv.LOCKED, locked)
    assert bench.state_at(model, bench.at(crossing)) == sv.LOCKED and locked < bench.at(crossing), (
        "the second is not reached in LOCKED during the losses")
    counters = model.counters()
    assert counters[sv.STEPS] == 0, "%d steps" % counters[sv.STEPS]
    assert not any(s.status & sv.STATUS_STEPPED for s in bench.snapshots), "the block stepped"
    assert counters[sv.REJECT[sv.SOURCE_B]] >= 10 and counters[sv.REJECT[sv.SOURCE_A]] == 0, (
        "REJECT A %d, B %d" % (counters[sv.REJECT[0]], counters[sv.REJECT[1]]))
    assert counters[sv.NO_MAJORITY] == 0
    irq = await bench.env.read(IRQ_STATUS)
    assert irq & sv.IRQ_REJECT, "IRQ_STATUS bit 11 not set while ring B was a second off (%08X)" % irq
    return bench, model, locked


@cocotb.test()
async def test_follow_up_loss_with_ring_b_off(dut):
    """LOCKED with A, B and the PPS, ring B's path a second behind, and A's Follow_Up lost once,
    every other round and once on both rings: each round of B alone rejects B and goes on with the
    PPS, or uses no offset without it. The clock never leaves LOCKED nor steps, and pps_out pulses."""
    bench, model, locked = await ring_b_off_and_follow_up_loss(dut, "fu_loss_ring_b_off", pps=True)
    statuses = {s.status & 0x7F7 for s in bench.snapshots if s.cycle > locked}
    assert {STATUS_B_REJECTED_PPS_USED, STATUS_B_REJECTED_ALONE} <= statuses, (
        "rounds of B alone with and without the PPS not both seen: %s" % sorted("%03X" % v for v in statuses))


@cocotb.test()
async def test_follow_up_loss_with_ring_b_off_without_pps(dut):
    """The same with the PPS source disabled: every round of B alone rejects B and uses no offset,
    so the round timer counts a missed round for each loss, and the rounds of A between them keep
    the clock LOCKED."""
    bench, model, locked = await ring_b_off_and_follow_up_loss(dut, "fu_loss_ring_b_off_no_pps", pps=False)
    alone = [s for s in bench.snapshots if s.cycle > locked and s.status & 0x7F7 == STATUS_B_REJECTED_ALONE]
    assert len(alone) == 4, "%d rounds of B alone rejected, 4 expected" % len(alone)
    assert model.counters()[sv.MISSED_ROUNDS] >= 5


@cocotb.test()
async def test_grandmaster_step_on_one_ring(dut):
    """Ring B enabled but silent and no PPS; the grandmaster's time jumps a second ahead. A alone is
    rejected in LOCKED and its rounds use no offset, so the round timer counts missed rounds and the
    clock goes to HOLDOVER and at the holdover limit of 2,048 cycles to UNSYNCHRONIZED, where A's
    next round steps once and the clock locks again."""
    bench = ServoBench(dut, "gm_step_one_ring")
    await bench.start(clock_at_second(SECONDS, FAR, RATE), phc_offset=20 * UNIT, pps=False,
                      config={**QUICK, sv.MISS_LIMIT: 2, sv.HOLDOVER_LIMIT: 8})
    gm = bench.gm
    await bench.enable(sources=SOURCE_BITS_RINGS)
    await bench.wait_state(sv.LOCKED, bench.at(LOCKED_BY) - bench.now())
    gm.enabled[nm.PORT_B] = False
    await bench.wait_rounds(1)
    await between_rounds(bench)
    jumped = bench.now()
    gm.step_time(seconds=1)
    # two round periods, the holdover limit, the stepping round and two rounds to lock
    await bench.until(jumped + 7 * INTERVAL)
    model = await bench.check()
    path = [sv.STATE_NAMES[c.after] for c in model.changes if c.cycle > jumped]
    assert path == ["HOLDOVER", "UNSYNCHRONIZED", "LOCKING", "LOCKED"], "states after the jump %s" % path
    counters = model.counters()
    assert counters[sv.STEPS] == 1 and counters[sv.REJECT[sv.SOURCE_A]] >= 2 and counters[sv.NO_MAJORITY] == 0
    stepped = [s for s in bench.snapshots if s.status & sv.STATUS_STEPPED]
    assert len(stepped) == 1 and stepped[0].taking == (sv.SOURCE_A,) and abs(
        stepped[0].offsets[3] + SECOND) < 1_000 * UNIT, "stepped rounds %s" % [
        ("%03X" % s.status, s.offsets[3]) for s in stepped]


# -----------------------------------------------------------------------------
# Grandmaster step, disable and host writes
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_grandmaster_step(dut):
    """The grandmaster's time jumps 3 s ahead, then 1.6 s back: one step and a relock each. Then
    300 ns: LOCKING without a step, and LOCKED again."""
    bench = ServoBench(dut, "grandmaster_step")
    await bench.start(clock_at_second(SECONDS, FAR, RATE), phc_offset=20 * UNIT, config=QUICK)
    await quick_lock(bench)
    await bench.wait_rounds(1)
    await after_pulse(bench)
    bench.gm.step_time(seconds=3)
    await bench.wait_state(sv.LOCKING, 3 * INTERVAL)
    await bench.wait_state(sv.LOCKED, 12 * INTERVAL)
    # back by 1.6 s: the nearest whole second of the offset is 2, its phase -0.4 s
    await after_pulse(bench)
    bench.gm.step_time(seconds=-2, nanoseconds=400_000_000)
    await bench.wait_state(sv.LOCKING, 3 * INTERVAL)
    await bench.wait_state(sv.LOCKED, 12 * INTERVAL)
    # 300 ns: beyond UNLOCK_THRESHOLD, below STEP_THRESHOLD
    await after_pulse(bench)
    bench.gm.step_time(nanoseconds=300)
    await bench.wait_state(sv.LOCKING, 3 * INTERVAL)
    await bench.wait_state(sv.LOCKED, 12 * INTERVAL)
    model = await bench.check()
    assert any(c.cause == "unlock" for c in model.changes), "no LOCKED to LOCKING on an offset"
    assert model.counters()[sv.STEPS] == 2
    stepped = [s for s in bench.snapshots if s.status & sv.STATUS_STEPPED]
    assert len(stepped) == 2 and stepped[0].offsets[3] < -2 * SECOND and stepped[1].offsets[3] > SECOND


@cocotb.test()
async def test_disable_and_host_writes(dut):
    """Host clock writes while the servo runs are ignored and flagged; disabled, the servo is in
    FREE_RUN and the host's writes count again."""
    bench = ServoBench(dut, "disable")
    await bench.start(clock_at_second(SECONDS, FAR, RATE), phc_offset=20 * UNIT, config=QUICK)
    await quick_lock(bench)
    await bench.wait_rounds(1)
    env = bench.env
    await env.write(0x0300, 0xFFFFFFFF)
    await env.write(sv.PHC_ADDEND_FRAC, 0x12345678)
    await env.write(0x0240, 0)
    irq = await env.read(0x0300)
    assert irq & sv.IRQ_IGNORED, "IRQ_STATUS bit 13 not set by a clock write while the servo runs"
    clock_state = await env.read(0x0240)
    assert clock_state & 3 == 1, "CLOCK_STATE reads %d while LOCKED" % clock_state
    frac = await env.read(sv.PHC_ADDEND_FRAC)
    assert frac == 0x33333333, "PHC_ADDEND_FRAC reads %08X after an ignored write" % frac
    _, before = await bench.probe()
    await env.write(PHC_SEC_LO, 5)
    await env.write(PHC_NS, 0)
    await env.write(PHC_CMD, 2)
    await bench.cycles(16)
    _, after = await bench.probe()
    assert abs(after - before) < 10 * UNIT, "a host step moved PTP time by %.3f ns while the servo runs" % (
        (after - before) / UNIT)
    # clear of the next round, whose registers follow its close by a few hundred cycles
    await bench.wait_rounds(1)
    rounds = await env.read(sv.ROUND_COUNT)
    await bench.disable()
    await bench.wait_state(sv.FREE_RUN, 2 * INTERVAL)
    after = await env.read(sv.ROUND_COUNT)
    bench.log.info("ROUND_COUNT %d before the disable, %d after it", rounds, after)
    assert after >= rounds, "ROUND_COUNT fell from %d to %d when the servo was disabled" % (rounds, after)
    await env.write(0x0300, 0xFFFFFFFF)
    await env.write(sv.PHC_ADDEND_FRAC, 0x33330000)
    await env.write(0x0240, 2)
    await bench.cycles(16)
    irq = await env.read(0x0300)
    assert not irq & sv.IRQ_IGNORED, "IRQ_STATUS bit 13 set by a write with the servo disabled"
    assert (await env.read(0x0240)) & 3 == 2, "CLOCK_STATE write not taken with the servo disabled"
    addend = ((await env.read(sv.SERVO_ADDEND_HI)) & 0xFF) << 32 | await env.read(sv.SERVO_ADDEND_LO)
    assert addend == 3 << 32 | 0x33330000, "SERVO_ADDEND %010X after the host's write" % addend
    await bench.check(counters=False)


# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------
async def reset_and_check(bench, label):
    result = await bench.reset_with_access(sv.GM_ID_LO, 0x5A5A5A5A, sv.SERVO_STATE)
    assert result["bresp"] == 0 and result["rresp"] == 0, "%s: access after reset answered %s" % (label, result)
    assert result["rdata"] == 0, "%s: SERVO_STATE reads %d in the first cycle after reset" % (label, result["rdata"])
    env = bench.env
    assert await env.read(sv.GM_ID_LO) == 0x5A5A5A5A, "%s: write in the first cycle after reset lost" % label
    assert await env.read(sv.ROUND_COUNT) == 0
    assert await env.read(sv.SERVO_CTRL) == 0
    addend = ((await env.read(sv.SERVO_ADDEND_HI)) & 0xFF) << 32 | await env.read(sv.SERVO_ADDEND_LO)
    assert addend == NOMINAL, "%s: SERVO_ADDEND %010X after reset" % (label, addend)
    await env.configure()
    await bench.configure()
    await bench.set_phc(bench.gm.time_at_cycle(bench.now()) + 20 * UNIT)
    bench.resume()


@cocotb.test()
async def test_reset_mid_round_and_in_holdover(dut):
    """Reset between ring A's and ring B's sample of one round, and again in HOLDOVER, each with an
    access in the first cycle after it; the servo starts over in FREE_RUN and locks again."""
    bench = ServoBench(dut, "reset")
    await bench.start(clock_at_second(SECONDS, FAR, RATE), phc_offset=20 * UNIT, config=QUICK)
    await quick_lock(bench)
    gm = bench.gm
    tick = gm.next_tick()
    await bench.until(tick + gm.paths[nm.PORT_A] + 100 + 60)
    await reset_and_check(bench, "mid-round")
    await quick_lock_again(bench)
    gm.stop()
    await bench.wait_state(sv.HOLDOVER, 20_000)
    await bench.cycles(2_000)
    await reset_and_check(bench, "holdover")
    gm.resume()
    await quick_lock_again(bench)
    await bench.check()


async def quick_lock_again(bench):
    await bench.enable()
    await bench.wait_state(sv.LOCKED, 16 * INTERVAL)


# -----------------------------------------------------------------------------
# PPS alone
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_pps_only(dut):
    """Only the PPS enabled, PTP time 5 s and 300 ns ahead: each capture closes a round, the
    phase is pulled in and the 5 s stay."""
    bench = ServoBench(dut, "pps_only")
    await bench.start(clock_at_second(SECONDS, FAR, RATE), phc_offset=5 * SECOND + 300 * UNIT, config=QUICK,
                      pps_every=1)
    await bench.enable(sources=SOURCE_BITS_PPS)
    await bench.wait_state(sv.LOCKED, 24 * INTERVAL)
    await bench.wait_rounds(1, limit=2 * INTERVAL)
    _, offset = await bench.probe()
    model = await bench.check()
    assert model.counters()[sv.STEPS] == 0
    assert all(s.taking == (sv.SOURCE_PPS,) for s in bench.snapshots)
    assert offset is not None and abs(offset - 5 * SECOND) <= 25 * UNIT, (
        "PTP time is %.3f ns from the grandmaster's plus 5 s" % ((offset - 5 * SECOND) / UNIT))


# -----------------------------------------------------------------------------
# Receiver rules
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_receiver_rules(dut):
    """Ring B nearer than A and VLAN tagged; another grandmaster and another domain ignored; a
    correction beyond one second out of range; a Follow_Up later than the next Sync; MISS_LIMIT
    below 2 read back as 2. The clock stays LOCKED."""
    bench = ServoBench(dut, "receiver_rules")
    await bench.start(clock_at_second(SECONDS, FAR, RATE), paths=(420, 150), phc_offset=20 * UNIT, config=QUICK)
    gm = bench.gm
    gm.vlan[nm.PORT_B] = 4 << 13 | 1588
    await quick_lock(bench)
    await bench.wait_rounds(1)
    locked = bench.now()
    env = bench.env
    for value in (1, 0):
        await env.write(sv.MISS_LIMIT, value)
        assert await env.read(sv.MISS_LIMIT) == 2, "MISS_LIMIT written %d does not read 2" % value
    await env.write(sv.MISS_LIMIT, 3)
    base = gm.sequence + 2
    gm.correction_fault = lambda port, sequence: 2 * SECOND if port == nm.PORT_A and sequence == base else 0
    gm.follow_up_delay = lambda port, sequence: 3500 if port == nm.PORT_B and sequence == base + 3 else 100
    await bench.cycles(INTERVAL // 2)
    now_time = gm.time_at_cycle(bench.now())
    stamp = divmod(now_time >> 16, sv.NS_PER_SEC)
    foreign = tm_ptp.sync(0x4242, two_step=False, timestamp=stamp, clock_identity=GM_IDENTITY + 1)
    gm.inject(nm.PORT_A, foreign)
    other_domain = tm_ptp.sync(0x4243, two_step=False, timestamp=stamp, clock_identity=GM_IDENTITY, domain=5)
    gm.inject(nm.PORT_B, other_domain)
    await bench.cycles(8 * INTERVAL)
    assert_stays(bench, sv.LOCKED, locked)
    model = await bench.check()
    counters = model.counters()
    assert counters[sv.SAMPLE_RANGE] == 1, "SAMPLE_RANGE %d" % counters[sv.SAMPLE_RANGE]
    assert counters[sv.FU_UNMATCHED[1]] == 1 and counters[sv.FU_MISSING[1]] == 1


@cocotb.test()
async def test_disable_just_after_a_close(dut):
    """SERVO_CTRL bit 0 cleared 100 cycles after ring B's Follow_Up ends, which closes a round:
    the round closed before the disable and counts in ROUND_COUNT."""
    bench = ServoBench(dut, "disable_after_close")
    await bench.start(clock_at_second(SECONDS, FAR, RATE), phc_offset=20 * UNIT, config=QUICK)
    await quick_lock(bench)
    gm = bench.gm
    tick = gm.next_tick()
    await bench.until(tick + 10)
    follow_ups = [e for e in gm.sent if e.port == nm.PORT_B and e.message_type == tm_ptp.FOLLOW_UP]
    while not follow_ups or not follow_ups[-1].record.sent or follow_ups[-1].record.start < tick:
        await bench.cycles(4)
        follow_ups = [e for e in gm.sent if e.port == nm.PORT_B and e.message_type == tm_ptp.FOLLOW_UP]
    await bench.until(follow_ups[-1].record.end + 100)
    await bench.disable()
    await bench.wait_state(sv.FREE_RUN, INTERVAL)
    await bench.check(counters=False)


@cocotb.test()
async def test_disable_while_step_due(dut):
    """SERVO_CTRL bit 0 cleared 20 cycles after the Follow_Up that closes a stepping round:
    the step is dropped and not counted, and the state goes to FREE_RUN without LOCKING
    (specification, section 6)."""
    bench = ServoBench(dut, "disable_step_due")
    await bench.start(clock_at_second(SECONDS, FAR, RATE), phc_offset=20 * UNIT, config=QUICK)
    await quick_lock(bench)
    await after_pulse(bench)
    gm = bench.gm
    gm.step_time(seconds=3)
    tick = gm.next_tick()
    await bench.until(tick + 10)
    follow_ups = [e for e in gm.sent if e.port == nm.PORT_B and e.message_type == tm_ptp.FOLLOW_UP]
    while not follow_ups or not follow_ups[-1].record.sent or follow_ups[-1].record.start < tick:
        await bench.cycles(4)
        follow_ups = [e for e in gm.sent if e.port == nm.PORT_B and e.message_type == tm_ptp.FOLLOW_UP]
    # the block steps PTP time 30 to 50 cycles after that Follow_Up ends (measured), so the write
    # lands between the round's close and the step
    await bench.until(follow_ups[-1].record.end + 20)
    await bench.disable()
    await bench.wait_state(sv.FREE_RUN, INTERVAL)
    await bench.cycles(400)
    _, offset = await bench.probe()
    assert offset is not None and abs(offset + 3 * SECOND) < 100 * UNIT, (
        "PTP time is %.3f ns from the grandmaster's after a disable that should drop the step" % (offset / UNIT))
    steps = await bench.env.read(sv.counter_offset(sv.STEPS))
    bench.log.info("STEPS reads %d after the dropped step", steps)
    model = await bench.check()
    assert steps == model.counters(least=True)[sv.STEPS], (
        "STEPS reads %d, the model without the dropped step %d" % (steps, model.counters(least=True)[sv.STEPS]))


# -----------------------------------------------------------------------------
# LOCKING without its grandmaster
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_locking_falls_back_to_free_run(dut):
    """Syncs stop while LOCKING: FREE_RUN after MISS_LIMIT rounds with the nominal addend and the
    integral cleared; the next offset starts LOCKING again."""
    bench = ServoBench(dut, "locking_fallback")
    await bench.start(clock_at_second(SECONDS, FAR, RATE_LOCK), phc_offset=300 * UNIT)
    await bench.enable()
    await bench.wait_state(sv.LOCKING, 3 * INTERVAL)
    await bench.wait_rounds(2)
    bench.gm.stop()
    await bench.wait_state(sv.FREE_RUN, 20_000)
    await bench.cycles(SETTLE_READ)
    env = bench.env
    addend = ((await env.read(sv.SERVO_ADDEND_HI)) & 0xFF) << 32 | await env.read(sv.SERVO_ADDEND_LO)
    assert addend == NOMINAL, "SERVO_ADDEND %010X in FREE_RUN with the servo enabled" % addend
    bench.gm.resume()
    await bench.wait_state(sv.LOCKING, 3 * INTERVAL)
    await bench.wait_rounds(1)
    model = await bench.check()
    assert [c.after for c in model.changes] == [sv.LOCKING, sv.FREE_RUN, sv.LOCKING]


# -----------------------------------------------------------------------------
# PPS age across rounds and a step
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_pps_age_and_step(dut):
    """PPS_AGE of 7,000 cycles lets one PPS sample reach two ring rounds; a step drops it, so the
    round after a step has no PPS although its sample is young enough."""
    bench = ServoBench(dut, "pps_age_step")
    await bench.start(clock_at_second(SECONDS, FAR, RATE), phc_offset=20 * UNIT,
                      config={**QUICK, sv.PPS_AGE: 7000})
    await quick_lock(bench)
    await bench.wait_rounds(2)
    # between a pulse and the next Sync: the round that steps takes the pulse, the one after
    # would take it again by its age alone
    await after_pulse(bench)
    bench.gm.step_time(seconds=2)
    await bench.wait_state(sv.LOCKING, 3 * INTERVAL)
    await bench.wait_state(sv.LOCKED, 12 * INTERVAL)
    model = await bench.check()
    # the block's sources match the model's in every round, so the model's PPS captures tell reuse
    captures = [samples[sv.SOURCE_PPS].cycle for samples in model.own_samples.values() if sv.SOURCE_PPS in samples]
    assert len(captures) > len(set(captures)), "a PPS sample never reached a second round"
    stepped = [n for n, s in enumerate(bench.snapshots) if s.status & sv.STATUS_STEPPED]
    assert stepped and stepped[0] + 1 < len(bench.snapshots)
    after = bench.snapshots[stepped[0] + 1]
    assert sv.SOURCE_PPS in bench.snapshots[stepped[0]].taking and after.taking == (sv.SOURCE_A, sv.SOURCE_B), (
        "rounds around the step took %s and %s" % (bench.snapshots[stepped[0]].taking, after.taking))


# -----------------------------------------------------------------------------
# A sample stamped just after a step
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_sample_just_after_a_step(dut):
    """One-step Syncs with ring B 1,000 cycles behind A, beyond ROUND_WAIT: each Sync makes a
    round of A and then a round of B. A grandmaster jump of 2 ms steps on A's round, and B's Sync,
    stamped about 150 cycles after the step, is a sample of its own round (section 3.16.3 drops
    only the pending Syncs, the open round and the PPS sample)."""
    bench = ServoBench(dut, "sample_after_step")
    await bench.start(clock_at_second(SECONDS, FAR, RATE), two_step=False, paths=(150, 1150),
                      phc_offset=20 * UNIT, config=QUICK)
    await quick_lock(bench)
    await bench.wait_rounds(2)
    await after_pulse(bench)
    # The jump stays below half a second, because a ring alone a whole second off is rejected in
    # LOCKED while both ring sources are enabled. It comes after B's Sync of this tick, so A's next
    # round, which has no PPS, steps. The pulse after it carries a PPS_DELAY written before the
    # jump, so its rounds have no majority.
    await bench.until(bench.gm.next_tick() + 1_300)
    bench.gm.step_time(nanoseconds=2_000_000)
    await bench.wait_state(sv.LOCKING, 3 * INTERVAL)
    await bench.wait_rounds(2)
    await bench.check()
    stepped = [n for n, s in enumerate(bench.snapshots) if s.status & sv.STATUS_STEPPED]
    assert stepped and bench.snapshots[stepped[0] + 1].taking == (sv.SOURCE_B,), (
        "the round after the step took %s" % (bench.snapshots[stepped[0] + 1].taking,))
