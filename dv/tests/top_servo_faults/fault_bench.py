# =============================================================================
# fault_bench.py : servo fault testbench with interrupt and counter checks
# =============================================================================
import os
import sys

import cocotb
from cocotb.triggers import FallingEdge

# the scenario bench of the top_servo suite is shared, not copied
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top_servo"))

import node_model as nm  # noqa: E402
import servo_model as sv  # noqa: E402
from servo_bench import INTERVAL, POLL, RX_DELAY, SETTLE, STATE_SLACK, ServoBench  # noqa: E402
from servo_model import UNIT  # noqa: E402
from tm_grandmaster import clock_at_second  # noqa: E402

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
IRQ_STATUS   = 0x0300
CLOCK_STATE  = 0x0240
PPS_WIDTH    = 0x0248
IRQ_SERVO    = sv.IRQ_REJECT | sv.IRQ_STATE
ROUND_CAUSES = ("offset", "step", "lock count", "unlock")

# counters read after every round, against the model's running count
ROUND_COUNTERS = (sv.REJECT[0], sv.REJECT[1], sv.REJECT[2], sv.NO_MAJORITY, sv.STEPS)

# grandmaster clock and quick lock
SECONDS   = 1000
FAR       = 10**7
RATE      = 30_000
LOCKED_BY = 16_000
QUICK     = {sv.LOCK_THRESHOLD: 20, sv.LOCK_COUNT: 2}


class PerSequence:
    """Stands in for a grandmaster's per-port list (origin_error, correction_error): each
    message reads rule(port, sequence) for the sequenceId it carries."""

    def __init__(self, grandmaster, rule):
        self.grandmaster = grandmaster
        self.rule = rule

    def __getitem__(self, port):
        return self.rule(port, self.grandmaster.sequence)


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------
class FaultBench(ServoBench):
    """The top_servo bench, with IRQ_STATUS bits 11 and 12 and the vote counters read after
    every round, and the width of every pps_out pulse."""

    def __init__(self, dut, name, seed=1):
        super().__init__(dut, name, seed)
        self.irq_reads = []
        self.pps_falls = []
        # cycles within which rounds may close too close together for the polls to read each
        self.burst_window = None
        self.more_windows = []

    async def start(self, *args, **kwargs):
        await super().start(*args, **kwargs)
        cocotb.start_soon(self._watch_falls())

    async def _watch_falls(self):
        while True:
            await FallingEdge(self.dut.pps_out)
            self.pps_falls.append(self.now())

    async def _poll(self):
        before = len(self.snapshots)
        errors = len(self.errors)
        await super()._poll()
        if any(low <= self.now() <= high for low, high in self.windows()):
            del self.errors[errors:]
        if len(self.snapshots) == before:
            return

        # clear only the bits read as set, so an event between the read and the write stays
        irq = await self.env.read(IRQ_STATUS)
        if irq & IRQ_SERVO:
            await self.env.write(IRQ_STATUS, irq & IRQ_SERVO)
        counters = []
        for index in ROUND_COUNTERS:
            counters.append(await self.env.read(sv.counter_offset(index)))
        snapshot = self.snapshots[-1]
        self.irq_reads.append({"cycle": self.now(), "epoch": snapshot.epoch, "count": snapshot.count,
                               "irq": irq, "counters": counters})

    # checks ----------------------------------------------------------------------
    async def check(self, counters=True):
        try:
            return await super().check(counters)
        finally:
            if self.model is not None:
                self.log_rounds(self.model, 0)

    def compare_rounds(self, model):
        errors = super().compare_rounds(model)
        unread = []
        early = []
        for low, high in self.windows():
            unread += ["the model closes round %d (epoch %d) at cycle %d" % (r.number, r.epoch, r.cycle)
                       for r in model.rounds if low <= r.cycle <= high]
            # the addend of a later round of the burst may be in use before that round is reported
            early += ["round %d (epoch %d, read at cycle %d): SERVO_ADDEND" % (s.count, s.epoch, s.cycle)
                      for s in self.snapshots if low <= s.cycle <= high + POLL + SETTLE]
        return [e for e in errors if not any(e.startswith(text) for text in unread + early)]

    def windows(self):
        return ([self.burst_window] if self.burst_window is not None else []) + self.more_windows

    def compare_pps(self, model):
        # the base check calls this last with the model, so the checks of this bench join its list
        errors = super().compare_pps(model)
        errors += self.compare_irq(model)
        errors += self.compare_round_counters(model)
        return errors

    def compare_irq(self, model):
        """Bit 11 after each round exactly as the model's vote gives; bit 12 wherever the model
        changes state, timer changes only where they fall clear of the read windows' ends."""
        errors = []
        round_changes = {id(c) for r in model.rounds for c in r.changes}
        previous = None
        for read in self.irq_reads:
            epoch, count = read["epoch"], read["count"]
            first = previous["count"] + 1 if previous and previous["epoch"] == epoch else 1
            start = previous["cycle"] if previous and previous["epoch"] == epoch else self._epoch_start(epoch)
            rounds = [r for r in model.rounds if r.epoch == epoch and first <= r.number <= count]
            where = "IRQ_STATUS read at cycle %d after round %d (epoch %d)" % (read["cycle"], count, epoch)
            reject = any(r.vote.rejected is not None or r.vote.no_majority for r in rounds)
            if bool(read["irq"] & sv.IRQ_REJECT) != reject:
                errors.append("%s: bit 11 %d, model %d (rounds %s)" % (
                    where, bool(read["irq"] & sv.IRQ_REJECT), reject, [r.number for r in rounds]))
            certain = any(not c.optional for r in rounds for c in r.changes)
            possible = any(r.changes for r in rounds)
            for change in model.changes:
                if id(change) in round_changes or change.optional or change.cause == "reset":
                    continue
                if start + STATE_SLACK < change.cycle < read["cycle"] - STATE_SLACK:
                    certain = True
                if start - STATE_SLACK < change.cycle < read["cycle"] + STATE_SLACK:
                    possible = True
            state_bit = bool(read["irq"] & sv.IRQ_STATE)
            if certain and not state_bit:
                errors.append("%s: bit 12 clear, the model changes state in the window" % where)
            if state_bit and not possible:
                errors.append("%s: bit 12 set, the model makes no state change near the window" % where)
            previous = read
        self.log.info("IRQ_STATUS read after %d rounds: bit 11 set after %d, bit 12 after %d",
                      len(self.irq_reads), sum(1 for r in self.irq_reads if r["irq"] & sv.IRQ_REJECT),
                      sum(1 for r in self.irq_reads if r["irq"] & sv.IRQ_STATE))
        return errors

    def _epoch_start(self, epoch):
        return self.env.resets[epoch] if epoch < len(self.env.resets) else 0

    def compare_round_counters(self, model):
        """REJECT, NO_MAJORITY and STEPS after each round against the model's rounds up to it. A
        step that a disable may have dropped counts either way."""
        errors = []
        for read in self.irq_reads:
            rounds = [r for r in model.rounds if r.epoch == read["epoch"] and r.number <= read["count"]]
            expected = [sum(1 for r in rounds if r.vote.rejected == s) for s in range(3)]
            expected.append(sum(1 for r in rounds if r.vote.no_majority))
            expected.append(sum(1 for r in rounds if r.stepped and r.step_made))
            either = sum(1 for r in rounds if r.stepped and r.step_made is None)
            for index, value, want in zip(ROUND_COUNTERS, read["counters"], expected):
                low, high = want, want + (either if index == sv.STEPS else 0)
                if not low <= value <= high:
                    errors.append("after round %d (epoch %d): %s %d, model %s" % (
                        read["count"], read["epoch"], sv.COUNTER_NAMES[index], value,
                        want if low == high else "%d or %d" % (low, high)))
        return errors

    # messages without a host copy ---------------------------------------------------
    def _frame_events(self):
        """An untagged message on a ring port reaches the servo but not the host (section 3.2 of
        the interface specification), so it has no host time stamp. A Sync of that kind takes the
        stamp of its twin on the other port, which must have started in the same cycle and lane,
        since both ports stamp the SFD from the same PTP time and no PHY latency is set here. In
        DANP an untagged frame is the LAN's own form and reaches the host with its stamp."""
        if getattr(self.env, "mode", nm.MODE_DANH) == nm.MODE_DANP:
            return super()._frame_events()
        everything = self.gm.sent
        untagged = [e for e in everything if e.record.sent and not nm.parse(bytes(e.record.wire[:-4])).hsr]
        self.gm.sent = [e for e in everything if all(e is not u for u in untagged)]
        try:
            events = super()._frame_events()
        finally:
            self.gm.sent = everything
        for entry in untagged:
            record = entry.record
            parsed = sv.parse_ptp(bytes(record.wire[:-4]))
            if parsed is None:
                continue
            if parsed.message_type == sv.SYNC:
                twin = next((e for e in everything if e.port != entry.port and e.message_type == entry.message_type
                             and e.sequence == entry.sequence and e.record.sent
                             and (e.record.start, e.record.lane) == (record.start, record.lane)
                             and getattr(e, "t2", None) is not None), None)
                if twin is None:
                    self.errors.append("untagged Sync %d on ring %s has no stamped twin on the other ring"
                                       % (entry.sequence, nm.PORT_NAMES[entry.port]))
                    continue
                parsed.t2 = entry.t2 = twin.t2
            parsed.stamped, _ = record.sfd
            parsed.lane = record.lane
            events.append((record.end + RX_DELAY, 1, "frame", entry.port, parsed))
        return events

    def log_rounds(self, model, since):
        for result in model.rounds:
            if result.cycle <= since:
                continue
            offset = result.vote.offset
            self.log.info("round %d (epoch %d) at %d: %s, status %03X, used %s, %s", result.number, result.epoch,
                          result.cycle, "+".join(sv.SOURCE_NAMES[s] for s in sorted(result.samples)), result.status,
                          "%.1f ns" % (offset / sv.UNIT) if offset is not None else "none",
                          sv.STATE_NAMES[result.state])

    def pulses(self):
        """Each pps_out pulse as (rise, fall), fall None while high."""
        result = []
        for rise in self.pps_edges:
            fall = next((f for f in self.pps_falls if f > rise), None)
            result.append((rise, fall))
        return result

    # waiting ---------------------------------------------------------------------
    async def between_rounds(self):
        """1,000 cycles after the next Sync tick, once both rings have read their origin for it and
        its round has closed."""
        await self.until(self.gm.next_tick() + 1_000)

    async def quick_lock(self, locked_by, sources=None):
        await self.enable(sources)
        await self.wait_state(sv.LOCKED, self.at(locked_by) - self.now())

    def assert_stays(self, state, since, until=None):
        until = until if until is not None else self.now()
        wrong = [(c, sv.STATE_NAMES[s]) for c, e, s in self.states if since <= c <= until and s != state]
        assert not wrong, "SERVO_STATE left %s: %s" % (sv.STATE_NAMES[state], wrong[:4])

    def rounds_after(self, model, cycle):
        return [r for r in model.rounds if r.cycle > cycle]

    def snapshot_of(self, result):
        return next((s for s in self.snapshots if (s.epoch, s.count) == (result.epoch, result.number)), None)


async def locked_bench(dut, name, config=QUICK, sources=None, lane_starts=False, **options):
    """A FaultBench whose grandmaster is far from a second, PTP time 20 ns off, run until LOCKED.
    lane_starts gives ring inputs that can start a frame in any lane."""
    bench = FaultBench(dut, name)
    bench.env.lane_starts = lane_starts
    await bench.start(clock_at_second(SECONDS, FAR, RATE), phc_offset=20 * UNIT, config=config, **options)
    await bench.quick_lock(LOCKED_BY, sources=sources)
    return bench


__all__ = ["FaultBench", "PerSequence", "locked_bench", "INTERVAL", "POLL", "SETTLE", "STATE_SLACK", "IRQ_STATUS",
           "CLOCK_STATE", "PPS_WIDTH", "SECONDS", "FAR", "RATE", "LOCKED_BY", "QUICK"]
