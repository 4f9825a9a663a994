# =============================================================================
# tm_grandmaster.py : testbench grandmaster, ring paths and PPS source
# =============================================================================
"""The grandmaster keeps its own time (a PeerClock in units of 2^-16 ns of
simulation time) and sends each Sync and Follow_Up into both ring inputs, as
the two directions of an HSR ring would bring them: each direction has its
own path delay, and the transparent clocks on it leave the path in the
correctionField, so that T + cS + cF equals the grandmaster's time at the
SFD on the node's pins. The node's own PD_DELAY stays 0, so the last link is
part of the correction."""

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time

import node_model as nm
import tm_ptp
from servo_model import NS_PER_SEC, UNIT
from tm_ptp_peer import PeerClock, sfd_ps
from tm_ring import CLOCK_STEPS

GM_MAC = bytes.fromhex("02CC00000042")
GM_IDENTITY = 0x00CC_00FF_FE00_0042
FOLLOW_UP_GAP = 100


async def until(env, cycle):
    """Returns at the rising edge that starts `cycle`, or at once when it has begun."""
    remaining = cycle * CLOCK_STEPS - get_sim_time("step")
    if remaining > CLOCK_STEPS:
        # one timer to half a cycle before the edge, so no coroutine wakes on every edge
        await Timer(remaining - CLOCK_STEPS // 2, unit="step")
    while env.now() < cycle:
        await RisingEdge(env.dut.clk)


def clock_at_second(second, cycle, rate_ppb):
    """A grandmaster clock that reads exactly `second` seconds at the start of `cycle`."""
    elapsed = cycle * CLOCK_STEPS * (NS_PER_SEC + rate_ppb) // (NS_PER_SEC * 1000)
    return PeerClock(offset_ns=second * NS_PER_SEC - elapsed, rate_ppb=rate_ppb)


class SentSync:
    """One message of the grandmaster as it reached one ring input."""

    def __init__(self, port, message_type, sequence, origin, correction, record):
        self.port = port
        self.message_type = message_type
        self.sequence = sequence
        self.origin = origin
        self.correction = correction
        self.record = record
        self.truth = None


class Grandmaster:

    def __init__(self, env, clock, interval, paths=(150, 420), two_step=True, domain=0, identity=GM_IDENTITY):
        self.env = env
        self.clock = clock
        self.interval = interval
        self.paths = list(paths)
        self.two_step = two_step
        self.domain = domain
        self.identity = identity
        self.sequence = 0
        self.hsr_sequence = 0
        self.running = False
        self.enabled = [True, True]
        self.correction_error = [0, 0]
        self.origin_error = [0, 0]
        self.vlan = [None, None]
        # a port set here carries the grandmaster's messages without the HSR tag
        self.untagged = [False, False]
        self.drop_follow_up = lambda port, sequence: False
        self.wrong_follow_up = lambda port, sequence: False
        self.follow_up_delay = lambda port, sequence: FOLLOW_UP_GAP
        self.correction_fault = lambda port, sequence: 0
        self.sent = []
        self.ticks = []
        self.task = None

    # control ---------------------------------------------------------------------
    def start(self, first_cycle):
        self.running = True
        self.task = cocotb.start_soon(self._run(first_cycle))

    def stop(self):
        self.running = False

    def resume(self):
        self.running = True

    def kill(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None

    def step_time(self, seconds=0, nanoseconds=0):
        self.clock.step(seconds, nanoseconds)

    def time_at_cycle(self, cycle):
        return self.clock.at(cycle * CLOCK_STEPS)

    def next_tick(self):
        return self.ticks[-1] + self.interval if self.ticks else None

    # sending ---------------------------------------------------------------------
    async def _run(self, first_cycle):
        tick = first_cycle
        while True:
            await until(self.env, tick)
            if self.running:
                self.ticks.append(tick)
                self._message(tick)
            else:
                self.ticks.append(tick)
            tick += self.interval

    def _message(self, tick):
        self.sequence = (self.sequence + 1) & 0xFFFF
        sequence = self.sequence
        departure = self.clock.at(tick * CLOCK_STEPS)
        origin = departure >> 16 << 16
        # whole nanoseconds in the origin timestamp, the rest in the Sync's correction
        fraction = departure - origin
        sync_hsr = self._hsr()
        follow_hsr = self._hsr()
        for port in (nm.PORT_A, nm.PORT_B):
            if self.enabled[port]:
                cocotb.start_soon(self._send(port, tick + self.paths[port], sequence, origin, fraction,
                                             sync_hsr, follow_hsr))

    def _hsr(self):
        self.hsr_sequence = (self.hsr_sequence + 1) & 0xFFFF
        return self.hsr_sequence

    def _frame(self, port, message, hsr_sequence):
        hsr = None if self.untagged[port] else (port, hsr_sequence)
        return tm_ptp.ptp_frame(message, GM_MAC, vlan=self.vlan[port], hsr=hsr)

    def inject(self, port, message, lane=0):
        """Sends one more message on a ring input now, outside the grandmaster's schedule."""
        record = self.env.rings[port].send(self._frame(port, message, self._hsr()),
                                           ident=("extra", port, message.message_type, message.sequence_id),
                                           lane=lane)
        self.sent.append(SentSync(port, message.message_type, message.sequence_id, 0, message.correction, record))
        return record

    async def send_sync(self, port, sequence, two_step=False, shift=0, follow_up_gap=FOLLOW_UP_GAP, lane=0):
        """A Sync outside the schedule with its Start in `lane` of the next cycle, its time `shift`
        units behind the grandmaster's at its SFD; a two-step Sync gets its Follow_Up
        follow_up_gap cycles later. Returns the Sync's SentSync."""
        await FallingEdge(self.env.dut.clk)
        planned = self.env.now() + 1
        arrival = self.clock.at(sfd_ps(planned, lane))
        told = arrival - shift
        origin = told >> 16 << 16
        timestamp = divmod(origin >> 16, NS_PER_SEC)
        if two_step:
            message = tm_ptp.sync(sequence, two_step=True, correction=told - origin, timestamp=(0, 0),
                                  clock_identity=self.identity, domain=self.domain)
        else:
            message = tm_ptp.sync(sequence, two_step=False, correction=told - origin, timestamp=timestamp,
                                  clock_identity=self.identity, domain=self.domain)
        self.inject(port, message, lane)
        entry = self.sent[-1]
        entry.origin = origin
        entry.truth = arrival
        entry.planned = planned
        if two_step:
            cocotb.start_soon(self._late_follow_up(port, sequence, origin, timestamp, planned + follow_up_gap))
        return entry

    async def _late_follow_up(self, port, sequence, origin, timestamp, cycle):
        await until(self.env, cycle)
        message = tm_ptp.follow_up(sequence, correction=0, timestamp=timestamp, clock_identity=self.identity,
                                   domain=self.domain)
        self.inject(port, message)
        self.sent[-1].origin = origin

    async def _send(self, port, cycle, sequence, origin, fraction, sync_hsr, follow_hsr):
        ring = self.env.rings[port]
        await until(self.env, cycle - 1)
        # origin_error is in whole seconds and moves only the timestamp this port carries
        timestamp = divmod((origin >> 16) + self.origin_error[port] * NS_PER_SEC, NS_PER_SEC)
        error = self.correction_error[port] + self.correction_fault(port, sequence)
        if self.two_step:
            message = tm_ptp.sync(sequence, two_step=True, correction=fraction, timestamp=(0, 0),
                                  clock_identity=self.identity, domain=self.domain)
            record = ring.send(self._frame(port, message, sync_hsr), ident=("gm", port, "sync", sequence))
            entry = SentSync(port, tm_ptp.SYNC, sequence, origin, fraction, record)
            self.sent.append(entry)
            while not record.sent:
                await RisingEdge(self.env.dut.clk)
            arrival = self.clock.at(sfd_ps(record.start))
            entry.truth = arrival
            if self.drop_follow_up(port, sequence):
                return
            follow_sequence = sequence
            if self.wrong_follow_up(port, sequence):
                follow_sequence = (sequence + 0x100) & 0xFFFF
            correction = arrival - origin - fraction + error
            await until(self.env, self.env.now() + self.follow_up_delay(port, sequence))
            message = tm_ptp.follow_up(follow_sequence, correction=correction, timestamp=timestamp,
                                       clock_identity=self.identity, domain=self.domain)
            record = ring.send(self._frame(port, message, follow_hsr), ident=("gm", port, "fu", sequence))
            self.sent.append(SentSync(port, tm_ptp.FOLLOW_UP, follow_sequence, origin, correction, record))
            return
        # one-step: queued between edges on an idle input, the frame starts at the next edge
        await FallingEdge(self.env.dut.clk)
        planned = self.env.now() + 1
        arrival = self.clock.at(sfd_ps(planned))
        correction = arrival - origin + error
        message = tm_ptp.sync(sequence, two_step=False, correction=correction, timestamp=timestamp,
                              clock_identity=self.identity, domain=self.domain)
        record = ring.send(self._frame(port, message, sync_hsr), ident=("gm", port, "sync1", sequence))
        entry = SentSync(port, tm_ptp.SYNC, sequence, origin, correction, record)
        entry.truth = arrival
        entry.planned = planned
        self.sent.append(entry)


# -----------------------------------------------------------------------------
# PPS source
# -----------------------------------------------------------------------------
class PpsSource:
    """Pulses pps_in once every `every` grandmaster ticks, `lead` cycles before the tick.

    A real PPS comes once per second, far beyond a simulation's reach. Each pulse is
    therefore placed at an arbitrary sub-second of grandmaster time, and that sub-second,
    rounded to whole nanoseconds, is written to PPS_DELAY two rounds ahead, so the
    servo sees the phase a pulse at the whole second would give. error_ns offsets the
    written value (a PPS off by error_ns)."""

    def __init__(self, env, grandmaster, every=2, lead=500, write_after=1500):
        self.env = env
        self.grandmaster = grandmaster
        self.every = every
        self.lead = lead
        self.write_after = write_after
        self.error_ns = 0
        self.running = True
        self.pulses = []
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self._run())

    def kill(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None

    def delay_for(self, capture_cycle):
        """PPS_DELAY for a pulse captured at the edge that starts capture_cycle."""
        time = self.grandmaster.time_at_cycle(capture_cycle)
        nanoseconds = (time + UNIT // 2) >> 16
        phase = nanoseconds % NS_PER_SEC
        if phase >= NS_PER_SEC // 2:
            phase -= NS_PER_SEC
        return phase

    async def _run(self):
        gm = self.grandmaster
        while not gm.ticks:
            await RisingEdge(self.env.dut.clk)
        tick = gm.ticks[0] + self.every * gm.interval
        while True:
            pulse = tick - self.lead
            write = pulse - self.every * gm.interval + self.write_after
            await until(self.env, write)
            if self.running:
                delay = self.delay_for(pulse + 1)
                value = (delay - self.error_ns) & 0xFFFFFFFF
                await self.env.write(0x084C, value)
                await until(self.env, pulse)
                # drive mid-cycle: the edge that starts cycle pulse + 1 samples it first
                await Timer(CLOCK_STEPS // 2, unit="step")
                self.env.dut.pps_in.value = 1
                self.pulses.append({"cycle": pulse + 1, "delay": delay, "written": value,
                                    "truth": gm.time_at_cycle(pulse + 1)})
                await Timer(3 * CLOCK_STEPS, unit="step")
                self.env.dut.pps_in.value = 0
            tick += self.every * gm.interval
