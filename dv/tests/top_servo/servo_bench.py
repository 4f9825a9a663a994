# =============================================================================
# servo_bench.py : servo testbench at the top level
# =============================================================================
import os

import cocotb
from cocotb.triggers import RisingEdge, Timer

import node_model as nm
import servo_model as sv
import tm_ptp
from servo_model import SECOND, UNIT
from tm_env import TopEnv, build_dir
from tm_grandmaster import Grandmaster, PpsSource, until
from tm_ring import CLOCK_STEPS

# -----------------------------------------------------------------------------
# Settings of the compressed scenarios
# -----------------------------------------------------------------------------
INTERVAL      = 3000
POLL          = 200
SETTLE        = 230
RX_DELAY      = 12
# the block's rounds see a sample about 14 cycles after the frame's end, 2 after the model's event
STEP_DELAY    = sv.STEP_DELAY + 14 - RX_DELAY
CAPTURE_DELAY = 4
STATE_SLACK   = POLL + SETTLE + 600
PPS_WINDOW    = 40
PPS_WIDTH     = 64
NOMINAL       = (3 << 32) | 0x33333333

CONFIG = {
    sv.KP:               16,
    sv.KI:               8,
    sv.STEP_THRESHOLD:   1000,
    sv.LOCK_THRESHOLD:   2,
    sv.UNLOCK_THRESHOLD: 50,
    sv.VOTE_THRESHOLD:   100,
    sv.LOCK_COUNT:       4,
    sv.MISS_LIMIT:       3,
    sv.ROUND_WAIT:       800,
    sv.ROUND_PERIOD:     4650,
    sv.HOLDOVER_LIMIT:   40,
    sv.PPS_AGE:          3000,
}

SOURCES_ALL = 0b111
SOURCE_BITS = {"A": 1, "B": 2, "PPS": 4}

EVT_INFO = 0x0260
PHC_CMD = 0x0200
PHC_SEC_HI = 0x0204
PHC_SEC_LO = 0x0208
PHC_NS = 0x020C
CLOCK_STATE = 0x0240
PPS_CTRL = 0x0244
PPS_WIDTH_REG = 0x0248
IRQ_STATUS = 0x0300


def evt(channel, field):
    return EVT_INFO + 0x20 * channel + 4 * field


def signed64(hi, lo):
    return sv.signed(hi << 32 | lo, 64)


class Snapshot:
    """The registers of one closed round, read together after it."""

    def __init__(self, cycle, epoch, count, status, offsets, integral, addend, state):
        self.cycle = cycle
        self.epoch = epoch
        self.count = count
        self.status = status
        self.offsets = offsets
        self.integral = integral
        self.addend = addend
        self.state = state

    @property
    def taking(self):
        return tuple(s for s in range(3) if self.status >> s & 1)


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------
class ServoBench:

    def __init__(self, dut, name, seed=1):
        self.dut = dut
        self.name = name
        self.env = TopEnv(dut, seed=seed)
        # every test of a run shares one simulation time, so scenarios count cycles from here
        self.base = self.env.now()
        self.log = dut._log
        self.gm = None
        self.pps = None
        self.sources = SOURCES_ALL
        self.config = dict(CONFIG)
        self.snapshots = []
        self.states = []
        self.pps_edges = []
        self.captures = []
        self.probes = []
        self.crossings = []
        self.missed = []
        self.errors = []
        self.epoch = 0
        self.next_pulse = 0
        self.last_count = 0
        self.paused = False
        self.polling = False
        self.monitor_task = None
        self.model = None
        # cycles from the model's close of a stepping round to PTP time taking the step
        self.step_delay = STEP_DELAY
        self.enabled_at = None
        self.recorded = False

    def now(self):
        return self.env.now()

    def at(self, cycle):
        """The cycle `cycle` cycles after the test began."""
        return self.base + cycle

    async def cycles(self, count):
        await until(self.env, self.now() + count)

    async def until(self, cycle):
        await until(self.env, cycle)

    # start -----------------------------------------------------------------------
    async def start(self, clock, two_step=True, paths=(150, 420), pps=True, config=None, phc_offset=None,
                    pps_every=2):
        """clock is the grandmaster's PeerClock; phc_offset sets PTP time that far (units) from
        the grandmaster's before the servo starts, or None leaves the clock as reset made it."""
        await self.start_env()
        cocotb.start_soon(self._watch_pps())
        if config:
            self.config.update(config)
        await self.configure()
        if phc_offset is not None:
            await self.set_phc(clock.at(self.now() * CLOCK_STEPS) + phc_offset)
        self.gm = self.grandmaster(clock, paths, two_step)
        self.gm.start(self.now() + 200)
        if pps:
            self.pps = PpsSource(self.env, self.gm, every=pps_every)
            self.pps.start()
        self.monitor_task = cocotb.start_soon(self._monitor())

    async def start_env(self):
        await self.env.start()

    def grandmaster(self, clock, paths, two_step):
        return Grandmaster(self.env, clock, INTERVAL, paths=paths, two_step=two_step)

    async def configure(self):
        await self.env.write(sv.GM_ID_HI, self.gm_identity() >> 32)
        await self.env.write(sv.GM_ID_LO, self.gm_identity() & 0xFFFFFFFF)
        for offset, value in self.config.items():
            await self.env.write(offset, value)
        await self.env.write(PPS_WIDTH_REG, PPS_WIDTH)
        await self.env.write(PPS_CTRL, 1)

    @staticmethod
    def gm_identity():
        from tm_grandmaster import GM_IDENTITY
        return GM_IDENTITY

    async def set_phc(self, units):
        """Set PTP time so that it reads `units` about when the set takes effect."""
        seconds, nanoseconds = divmod(units >> 16, sv.NS_PER_SEC)
        # the set shows from the fourth cycle after the write's response, about 12 cycles on
        ahead = 4 * 3 + 12
        nanoseconds += ahead * 32 // 10
        seconds += nanoseconds // sv.NS_PER_SEC
        nanoseconds %= sv.NS_PER_SEC
        await self.env.write(PHC_SEC_HI, seconds >> 32 & 0xFFFF)
        await self.env.write(PHC_SEC_LO, seconds & 0xFFFFFFFF)
        await self.env.write(PHC_NS, nanoseconds)
        await self.env.write(PHC_CMD, 1)

    async def enable(self, sources=None):
        if sources is not None:
            self.sources = sources
        await self.env.write(sv.SERVO_CTRL, self.sources << 1 | 1)
        self.enabled_at = self.now()

    async def disable(self):
        await self.env.write(sv.SERVO_CTRL, self.sources << 1)

    # monitors --------------------------------------------------------------------
    async def _watch_pps(self):
        while True:
            await RisingEdge(self.dut.pps_out)
            self.pps_edges.append(self.now())

    async def _monitor(self):
        while True:
            await self.cycles(POLL)
            if self.paused:
                continue
            self.polling = True
            try:
                await self._poll()
            finally:
                self.polling = False

    async def _poll(self):
        count = await self.env.read(sv.ROUND_COUNT)
        state = await self.env.read(sv.SERVO_STATE) & 7
        missed = await self.env.read(sv.counter_offset(sv.MISSED_ROUNDS))
        self.states.append((self.now(), self.epoch, state))
        self.missed.append((self.now(), self.epoch, missed))
        await self._drain_captures()
        if count == self.last_count:
            return
        if count > self.last_count + 1:
            self.errors.append("rounds %d to %d closed between two polls at cycle %d, only the last is read"
                               % (self.last_count + 1, count - 1, self.now()))
        await self.cycles(SETTLE)
        for _ in range(3):
            first = await self.env.read(sv.ROUND_COUNT)
            status = await self.env.read(sv.SERVO_STATUS)
            offsets = []
            for source in range(4):
                hi = await self.env.read(sv.offset_hi(source))
                lo = await self.env.read(sv.offset_lo(source))
                offsets.append(signed64(hi, lo))
            hi = await self.env.read(sv.INTEGRAL_HI)
            lo = await self.env.read(sv.INTEGRAL_LO)
            integral = signed64(hi, lo)
            hi = await self.env.read(sv.SERVO_ADDEND_HI)
            lo = await self.env.read(sv.SERVO_ADDEND_LO)
            addend = (hi & 0xFF) << 32 | lo
            state = await self.env.read(sv.SERVO_STATE) & 7
            last = await self.env.read(sv.ROUND_COUNT)
            if first == last:
                break
        self.snapshots.append(Snapshot(self.now(), self.epoch, last, status, offsets, integral, addend, state))
        self.states.append((self.now(), self.epoch, state))
        self.last_count = last

    async def pause(self):
        self.paused = True
        while self.polling:
            await RisingEdge(self.dut.clk)

    def resume(self):
        self.paused = False
        if self.pps is not None:
            self.pps.running = True

    async def _drain_captures(self):
        """Pops the pps_in capture FIFO; each entry is paired with its pulse in order."""
        if self.pps is None:
            return
        while self.next_pulse < len(self.pps.pulses):
            info = await self.env.read(evt(2, 0))
            if not info >> 31:
                return
            sec_hi = await self.env.read(evt(2, 1))
            sec_lo = await self.env.read(evt(2, 2))
            nanoseconds = await self.env.read(evt(2, 3))
            fraction = await self.env.read(evt(2, 4)) & 0xFFFF
            pulse = self.pps.pulses[self.next_pulse]
            self.next_pulse += 1
            self.captures.append({"cycle": pulse["cycle"], "seconds": (sec_hi & 0xFFFF) << 32 | sec_lo,
                                  "nanoseconds": nanoseconds, "fraction": fraction, "pulse": pulse})

    async def probe(self):
        """PTP time against the grandmaster's at one cycle, through event_in[0]: (cycle, PHC - GM)."""
        await RisingEdge(self.dut.clk)
        await Timer(CLOCK_STEPS // 2, unit="step")
        self.dut.event_in.value = 1
        cycle = self.now() + 1
        await Timer(3 * CLOCK_STEPS, unit="step")
        self.dut.event_in.value = 0
        await self.cycles(4)
        info = await self.env.read(evt(0, 0))
        if not info >> 31:
            self.errors.append("no event_in[0] capture for the probe at cycle %d" % cycle)
            return cycle, None
        sec_hi = await self.env.read(evt(0, 1))
        sec_lo = await self.env.read(evt(0, 2))
        nanoseconds = await self.env.read(evt(0, 3))
        fraction = await self.env.read(evt(0, 4)) & 0xFFFF
        phc = sv.timestamp_units((sec_hi & 0xFFFF) << 32 | sec_lo, nanoseconds, fraction)
        offset = phc - self.gm.time_at_cycle(cycle)
        self.probes.append((cycle, offset))
        return cycle, offset

    # waiting ---------------------------------------------------------------------
    def state(self):
        return self.states[-1][2] if self.states else None

    async def wait_state(self, state, limit):
        started = self.now()
        while self.state() != state or self.states[-1][0] < started:
            if self.now() - started > limit:
                raise AssertionError("SERVO_STATE did not reach %s within %d cycles (reads %s)"
                                     % (sv.STATE_NAMES[state], limit,
                                        sv.STATE_NAMES[self.state()] if self.state() is not None else "nothing"))
            await self.cycles(POLL)
        return self.now()

    async def wait_rounds(self, count, limit=None):
        target = len(self.snapshots) + count
        limit = limit or (count + 2) * INTERVAL * 2
        started = self.now()
        while len(self.snapshots) < target:
            if self.now() - started > limit:
                raise AssertionError("only %d of %d rounds closed within %d cycles"
                                     % (len(self.snapshots) - target + count, count, limit))
            await self.cycles(POLL)

    def expect_crossing(self, cycle):
        """A second of PTP time is reached near cycle; pps_out must rise there if the gate is open."""
        self.crossings.append(cycle)

    # reset -----------------------------------------------------------------------
    async def reset_with_access(self, write_offset, write_value, read_offset):
        """rst for 8 cycles, then a write and a read presented in the first cycle after it."""
        await self.pause()
        # no PPS_DELAY write may be in flight when the access is driven at the pins
        if self.pps is not None:
            self.pps.running = False
            await self.cycles(64)
        await self.env.assert_reset()
        result = await self.env.first_cycle_access(write_offset, write_value, read_offset)
        self.epoch += 1
        if read_offset == sv.SERVO_STATE and result["rdata"] is not None:
            self.states.append((self.env.released + result["r"], self.epoch, result["rdata"] & 7))
        self.last_count = 0
        if self.pps is not None:
            self.next_pulse = sum(1 for p in self.pps.pulses if p["cycle"] <= self.env.released)
        await self.env.wait_init(self.env.released)
        return result

    # model -----------------------------------------------------------------------
    def _frame_events(self):
        """A model event for every grandmaster message the host saw, at its ring end cycle."""
        self.env.collect()
        pool = {}
        for entry in self.gm.sent:
            if entry.record.sent:
                key = (entry.port, entry.message_type, entry.sequence, entry.correction)
                pool.setdefault(key, []).append(entry)
        events = []
        seen = set()
        for frame in self.env.host.received:
            if frame.kind != 1 or frame.bad:
                continue
            stamp = frame.timestamp
            t2 = sv.timestamp_units(stamp >> 48, stamp >> 16 & 0xFFFFFFFF, stamp & 0xFFFF)
            parsed = sv.parse_ptp(frame.data, t2)
            if parsed is None:
                continue
            key = (frame.ingress_port, parsed.message_type, parsed.sequence, parsed.correction)
            entry = next((e for e in pool.get(key, []) if id(e) not in seen), None)
            if entry is None:
                continue
            seen.add(id(entry))
            entry.t2 = t2
            parsed.stamped, _ = entry.record.sfd
            parsed.lane = entry.record.lane
            events.append((entry.record.end + RX_DELAY, 1, "frame", entry.port, parsed))
        missing = [e for e in self.gm.sent if e.record.sent and id(e) not in seen
                   and not any(low <= e.record.end <= high + 64 for low, high in zip(self.env.resets,
                                                                                    self.env.inits))]
        for entry in missing[:5]:
            self.errors.append("no host copy of the grandmaster's %s %d from ring %s (ended cycle %d)"
                               % (tm_ptp.MESSAGE_NAMES[entry.message_type], entry.sequence,
                                  nm.PORT_NAMES[entry.port], entry.record.end))
        return events

    def _events(self):
        events = self._frame_events()
        for cycle, offset, value, strb in self.env.writes:
            events.append((cycle, 0, "write", offset, value, strb))
        for cycle in self.env.resets[1:]:
            events.append((cycle, -1, "reset"))
        for capture in self.captures:
            events.append((capture["cycle"] + CAPTURE_DELAY, 2, "pps", capture["nanoseconds"], capture["fraction"]))
        events.sort(key=lambda e: (e[0], e[1]))
        return events

    def _substitute(self, epoch, number, samples):
        snapshot = next((s for s in self.snapshots if s.epoch == epoch and s.count == number), None)
        if snapshot is None:
            return None
        used = sv.samples_from_registers(snapshot.status, snapshot.offsets)
        return used

    def run_model(self, stop):
        model = sv.ServoModel(step_delay=self.step_delay)
        model.substitute = self._substitute
        for event in self._events():
            cycle, kind = event[0], event[2]
            if cycle > stop:
                break
            if kind == "write":
                model.write(cycle, event[3], event[4], event[5])
            elif kind == "reset":
                model.reset(cycle)
            elif kind == "frame":
                model.frame(cycle, event[3], event[4])
            elif kind == "pps":
                model.pps_capture(cycle, event[3], event[4])
        model.finish(stop)
        self.model = model
        return model

    # checks ----------------------------------------------------------------------
    def compare_rounds(self, model):
        errors = []
        by_key = {(r.epoch, r.number): r for r in model.rounds}
        for snapshot in self.snapshots:
            key = (snapshot.epoch, snapshot.count)
            result = by_key.get(key)
            where = "round %d (epoch %d, read at cycle %d)" % (snapshot.count, snapshot.epoch, snapshot.cycle)
            if result is None:
                errors.append("%s: the model closed no such round" % where)
                continue
            own = model.own_samples.get(key, {})
            if set(own) != set(snapshot.taking):
                errors.append("%s: sources taking part %s, model %s" % (
                    where, [sv.SOURCE_NAMES[s] for s in snapshot.taking], [sv.SOURCE_NAMES[s] for s in sorted(own)]))
            for source, sample in own.items():
                if source in snapshot.taking and sv.signed(sample.register, 64) != snapshot.offsets[source]:
                    errors.append("%s: OFFSET %s %d, model %d (%+.3f ns)" % (
                        where, sv.SOURCE_NAMES[source], snapshot.offsets[source], sv.signed(sample.register, 64),
                        (snapshot.offsets[source] - sv.signed(sample.register, 64)) / UNIT))
            if snapshot.status & 0x7F7 != result.status:
                errors.append("%s: SERVO_STATUS %03X, model %03X" % (where, snapshot.status & 0x7F7, result.status))
            if 3 in result.offsets and sv.sat64(result.offsets[3]) != snapshot.offsets[3]:
                errors.append("%s: OFFSET used %d, model %d" % (where, snapshot.offsets[3], result.offsets[3]))
            if snapshot.integral not in result.integrals:
                errors.append("%s: INTEGRAL %d, model %s" % (where, snapshot.integral,
                                                              " or ".join(str(v) for v in result.integrals)))
            later = [c for c in model.changes if result.cycle < c.cycle <= snapshot.cycle]
            if later:
                continue
            if snapshot.addend != result.addend:
                errors.append("%s: SERVO_ADDEND %010X, model %010X" % (where, snapshot.addend, result.addend))
            if snapshot.state != result.state:
                errors.append("%s: SERVO_STATE %s, model %s" % (where, sv.STATE_NAMES[snapshot.state],
                                                              sv.STATE_NAMES[result.state]))
        seen = {(s.epoch, s.count) for s in self.snapshots}
        for result in model.rounds:
            if (result.epoch, result.number) not in seen and result.cycle < self.now() - 2 * SETTLE - POLL:
                errors.append("the model closes round %d (epoch %d) at cycle %d with %s, the block shows no such round"
                              % (result.number, result.epoch, result.cycle,
                                 [sv.SOURCE_NAMES[s] for s in sorted(result.samples)]))
        return errors

    def compare_states(self, model):
        """The sequence of states the block showed against the model's, each change within its slack."""
        errors = []
        seen = []
        for cycle, epoch, state in self.states:
            if not seen or seen[-1][1] != state:
                seen.append((cycle, state))
        expected = [(0, sv.FREE_RUN)]
        for change in model.changes:
            expected.append((change.cycle, change.after))
        # a change and its return within one poll may be missed by polling
        matched = 0
        for cycle, state in seen:
            while matched < len(expected) and expected[matched][1] != state:
                matched += 1
            if matched == len(expected):
                errors.append("SERVO_STATE %s seen at cycle %d, not in the model's sequence %s"
                              % (sv.STATE_NAMES[state], cycle,
                                 [(c, sv.STATE_NAMES[s]) for c, s in expected]))
                break
            if cycle < expected[matched][0] - 100:
                errors.append("SERVO_STATE %s seen at cycle %d, before the model's change at %d"
                              % (sv.STATE_NAMES[state], cycle, expected[matched][0]))
        seen_states = [s for _, s in seen]
        for change in model.changes:
            cycle, state = change.cycle, change.after
            if change.optional:
                continue
            # a state the block already showed counts, because a dropped step may leave it there
            if cycle < self.now() - STATE_SLACK and not any(
                    s == state and cycle <= c <= cycle + STATE_SLACK for c, _, s in self.states):
                errors.append("the model enters %s at cycle %d, the block does not within %d cycles (seen %s)"
                              % (sv.STATE_NAMES[state], cycle, STATE_SLACK,
                                 [sv.STATE_NAMES[s] for s in seen_states]))
        return errors

    def compare_missed(self, model):
        """Each missed round of the model against the MISSED_ROUNDS readings of the polls."""
        errors = []
        for number, cycle in enumerate(model.all_missed):
            epoch = sum(1 for r in model.resets if r <= cycle)
            count = sum(1 for c in model.all_missed[:number + 1] if sum(1 for r in model.resets if r <= c) == epoch)
            readings = [(c, v) for c, e, v in self.missed if e == epoch and c >= cycle + STATE_SLACK]
            if readings and readings[0][1] < count:
                errors.append("the model counts missed round %d at cycle %d, MISSED_ROUNDS reads %d at cycle %d"
                              % (count, cycle, readings[0][1], readings[0][0]))
                break
            early = [(c, v) for c, e, v in self.missed if e == epoch and c < cycle - 100 and v >= count]
            if early:
                errors.append("MISSED_ROUNDS reads %d at cycle %d, the model counts that missed round at cycle %d"
                              % (early[0][1], early[0][0], cycle))
                break
        return errors

    async def read_counters(self):
        values = []
        for index in range(len(sv.COUNTER_NAMES)):
            lo = await self.env.read(sv.counter_offset(index))
            hi = await self.env.read(sv.counter_offset(index) + 4)
            values.append((hi & 0xFFFF) << 32 | lo)
        return values

    @staticmethod
    def state_at(model, cycle):
        state = sv.FREE_RUN
        for change in model.changes:
            if change.cycle <= cycle:
                state = change.after
        return state

    def compare_pps(self, model):
        """A pulse at every second reached while the model's state opens the gate, and no other."""
        errors = []
        explained = set()
        for cycle in self.crossings:
            pulse = self.state_at(model, cycle) in sv.PPS_STATES
            near = [e for e in self.pps_edges if abs(e - cycle) <= PPS_WINDOW]
            explained.update(near)
            if pulse and not near:
                errors.append("no pps_out pulse within %d cycles of the second reached at cycle %d"
                              % (PPS_WINDOW, cycle))
            if not pulse and near:
                errors.append("pps_out pulses at cycle %d although the clock state closes the gate" % near[0])
        for edge in self.pps_edges:
            if edge not in explained:
                errors.append("pps_out pulses at cycle %d, where no second is reached" % edge)
        return errors

    async def check(self, counters=True):
        """Stops the sources, lets the last round and frames settle, and compares with the model."""
        await self.cycles(2 * SETTLE + POLL)
        if self.gm is not None:
            self.gm.stop()
        if self.pps is not None:
            self.pps.running = False
        await self.cycles(1500)
        await self.pause()
        await self._drain_captures()
        stop = self.now()
        model = self.run_model(stop)
        errors = list(self.errors)
        errors += self.compare_rounds(model)
        errors += self.compare_states(model)
        errors += self.compare_missed(model)
        errors += self.compare_pps(model)
        if counters:
            low = model.counters(least=True)
            values = await self.read_counters()
            model.finish(self.now())
            high = model.counters()
            for index, name in enumerate(sv.COUNTER_NAMES):
                if not low[index] <= values[index] <= high[index]:
                    errors.append("counter %s reads %d, model %d" % (name, values[index], low[index]))
        for text in errors[:12]:
            self.log.error(text)
        self.log.info("%d rounds read, model %d; states %s", len(self.snapshots), len(model.rounds),
                      [(c.cycle, sv.STATE_NAMES[c.after]) for c in model.changes])
        closes = {(r.epoch, r.number): r.cycle for r in model.rounds}
        lags = [s.cycle - SETTLE - closes[(s.epoch, s.count)] for s in self.snapshots if (s.epoch, s.count) in closes]
        if lags:
            self.log.info("rounds read %d to %d cycles after the model's close", min(lags) + SETTLE, max(lags) + SETTLE)
        rises = [(c, v) for n, (c, e, v) in enumerate(self.missed) if n == 0 or v != self.missed[n - 1][2]]
        self.log.info("missed rounds: model at %s; MISSED_ROUNDS first read as %s", model.all_missed, rises)
        if errors:
            raise AssertionError("%d servo errors, first: %s" % (len(errors), errors[0]))
        return model

    # results ---------------------------------------------------------------------
    def record(self, text):
        path = os.path.join(build_dir(), "servo_results.txt")
        lines = []
        if os.path.exists(path):
            with open(path) as handle:
                lines = [line for line in handle if self.recorded or line.split(" ", 1)[0] != self.name]
        self.recorded = True
        lines.append("%s %s\n" % (self.name, text))
        with open(path, "w") as handle:
            handle.writelines(lines)

    def lock_figures(self):
        """Rounds and cycles from the enable to LOCKED, and the largest used offset in LOCKED after it."""
        locked = next((s for s in self.snapshots if s.state == sv.LOCKED), None)
        if locked is None or self.enabled_at is None:
            return None
        rounds = sum(1 for s in self.snapshots if s.epoch == locked.epoch and s.cycle <= locked.cycle)
        steady = [abs(s.offsets[3]) / UNIT for s in self.snapshots if s.cycle > locked.cycle
                  and s.state == sv.LOCKED and not s.status & sv.STATUS_NO_MAJORITY]
        return rounds, locked.cycle - self.enabled_at, max(steady) if steady else None
