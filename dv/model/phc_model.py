# =============================================================================
# phc_model.py : cycle model of the PHC counter and its buses
# =============================================================================
"""Reference model of tm_phc written from the PHC datasheet (doc/phc.rst) and
the interface specification, section 3.11.

V(c) is the counter value of cycle c.  V(r) = 0 in the first cycle r after
reset.  V(c+1) = {set_sec, set_ns, 0} when a set is presented in cycle c,
otherwise V(c) + cfg_addend(c) + step(c).  time_bus(c) = V(c - BUS_DELAY).
A cycle whose time shows a new second reached by counting alone (no set or
step between it and the cycle before) is a tick, and a PPS pulse starts in it.
"""

from collections import deque

NS_PER_SEC = 10**9
SEC_MOD = 1 << 48
RAW_NS_MOD = 1 << 48
M32 = (1 << 32) - 1
BUS_DELAY = 3


class PhcModel:
    def __init__(self):
        self.reset()

    def reset(self):
        self.sec = 0
        self.ns = 0
        self.frac = 0
        self.raw_ns = 0
        self.raw_frac = 0
        # bus values of the cycles to come, oldest first, with their tick
        self.pending = [(0, 0, False)] * BUS_DELAY
        self.tick = False

    def time_value(self):
        return (self.sec << 48) | (self.ns << 16) | (self.frac >> 16)

    def raw_value(self):
        return (self.raw_ns << 16) | (self.raw_frac >> 16)

    def cycle(self, addend, set_req=None, step_req=None):
        """Advance one cycle with the inputs of this cycle.

        Returns the (time_bus, raw_bus) pair expected in this cycle, and sets
        self.tick when that time is a second reached by counting.
        set_req is (sec, ns); step_req is (sec, ns) with sec signed.
        """
        self.pending.append((self.time_value(), self.raw_value(), self.tick))
        shown_time, shown_raw, self.shown_tick = self.pending.pop(0)
        shown = (shown_time, shown_raw)
        previous_sec = self.sec

        add_ns = addend >> 32
        add_frac = addend & M32

        raw_frac = self.raw_frac + add_frac
        self.raw_frac = raw_frac & M32
        self.raw_ns = (self.raw_ns + add_ns + (raw_frac >> 32)) % RAW_NS_MOD

        if set_req is not None:
            self.sec, self.ns = set_req
            self.frac = 0
            self.tick = False
            return shown

        frac = self.frac + add_frac
        self.frac = frac & M32
        ns = self.ns + add_ns + (frac >> 32)
        sec = self.sec
        if step_req is not None:
            sec += step_req[0]
            ns += step_req[1]
        while ns >= NS_PER_SEC:
            ns -= NS_PER_SEC
            sec += 1
        self.ns = ns
        self.sec = sec % SEC_MOD
        self.tick = step_req is None and self.sec != previous_sec
        return shown


CLOCK_LOCKED = 1
CLOCK_HOLDOVER = 2


class PpsModel:
    """pps_out of interface section 3.11 at the PHC ports: the pulse starts in
    a tick cycle when the gate inputs of the cycle before allow it, lasts
    cfg_pps_width cycles (taken from that same cycle), and a tick while high
    restarts it."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.high = False
        self.left = 0
        self.gate = (0, 0, 0)

    def cycle(self, tick, clock_state, enable, width):
        """Returns pps_out of this cycle. The gate arguments are this cycle's
        inputs, which count for the next cycle."""
        state, on, size = self.gate
        if tick and on and state in (CLOCK_LOCKED, CLOCK_HOLDOVER) and size:
            self.high = True
            self.left = size - 1
        elif self.high:
            if self.left == 0:
                self.high = False
            else:
                self.left -= 1
        self.gate = (clock_state, enable, width)
        return int(self.high)


CAPTURE_DEPTH = 4


class CaptureFifo:
    """One capture FIFO: 4 entries, a pop and a capture in one cycle are both
    served, a capture that finds the FIFO full (without a pop) is lost."""

    def __init__(self):
        self.entries = deque()
        self.full_pop_and_capture = 0

    def step(self, pop, capture):
        """Applies one cycle's pop and capture (a time or None); returns True
        when the capture was lost."""
        if pop and capture is not None and len(self.entries) >= CAPTURE_DEPTH:
            self.full_pop_and_capture += 1
        if pop and self.entries:
            self.entries.popleft()
        if capture is None:
            return False
        if len(self.entries) >= CAPTURE_DEPTH:
            return True
        self.entries.append(capture)
        return False


# -----------------------------------------------------------------------------
# PTP time at the block's pins
# -----------------------------------------------------------------------------
NOMINAL_ADDEND = (3 << 32) | 0x33333333
LANE_OFFSET = (0, 52429, 104858, 157286)
COMMAND_DELAY = 4

# An addend write counts from the fourth cycle after its response, as a set does, and a latency
# write applies to every frame whose Start is on the pins in the cycle before the response or later.
ADDEND_DELAY = COMMAND_DELAY
LATENCY_LEAD = 1
PREAMBLE_BYTES = 7

PHC_CMD = 0x0200
PHC_SEC_HI = 0x0204
PHC_SEC_LO = 0x0208
PHC_NS = 0x020C
PHC_ADDEND_NS = 0x0230
PHC_ADDEND_FRAC = 0x0234
PHY_RX_LAT = (0x0180, 0x0190)
PHY_TX_LAT = (0x0184, 0x0194)
SERVO_CTRL = 0x0800
PHC_REGISTERS = (PHC_CMD, PHC_SEC_HI, PHC_SEC_LO, PHC_NS, PHC_ADDEND_NS, PHC_ADDEND_FRAC, SERVO_CTRL) \
    + PHY_RX_LAT + PHY_TX_LAT


def signed32(value):
    value &= M32
    return value - (1 << 32) if value >> 31 else value


class Trajectory:
    """Counter value in 2^-32 ns from anchors (cycle, value, addend); value None is unknown."""

    def __init__(self):
        self.anchors = []

    def add(self, cycle, value, addend):
        self.anchors = [a for a in self.anchors if a[0] < cycle]
        self.anchors.append((cycle, value, addend))

    def at(self, cycle):
        anchor = None
        for item in self.anchors:
            if item[0] > cycle:
                break
            anchor = item
        if anchor is None or anchor[1] is None:
            return None
        start, value, addend = anchor
        return value + (cycle - start) * addend

    def addend_at(self, cycle):
        anchor = None
        for item in self.anchors:
            if item[0] > cycle:
                break
            anchor = item
        return NOMINAL_ADDEND if anchor is None or anchor[2] is None else anchor[2]


class PhcTimeline:
    """PTP time of every cycle, from the block's resets and the host's register writes.

    reset(r) takes the first cycle r with rst low, in which the counter is zero, so the time
    of cycle c is V(c - 3) of the PHC datasheet. write(t, offset, value) takes the cycle t of
    the write's response. A set or step is seen from cycle t + 4 (interface specification,
    section 4.7), and so is an addend write, whose cycle is the last one counted with the old
    addend. A time of 2^-32 ns is returned as an (earliest, latest) pair, which are equal.
    """

    def __init__(self):
        self.events = []
        self.cache = {}

    def reset(self, cycle):
        self.events.append((cycle, 0, "reset", 0, 0))

    def last_reset(self, cycle):
        """First cycle with rst low of the last reset released by cycle."""
        return max(event[0] for event in self.events if event[2] == "reset" and event[0] <= cycle)

    def write(self, cycle, offset, value, strb=0xF):
        if offset in PHC_REGISTERS:
            mask = sum(0xFF << (8 * lane) for lane in range(4) if strb >> lane & 1)
            self.events.append((cycle, 1, "write", offset, (value & mask, mask)))

    def _replay(self):
        """Trajectory of the counter, and the history of each latency register by response cycle."""
        key = len(self.events)
        if key in self.cache:
            return self.cache[key]
        regs = {}
        latency = {offset: [] for offset in PHY_RX_LAT + PHY_TX_LAT}
        actions = []
        servo = False
        for cycle, _, kind, offset, written in sorted(self.events, key=lambda e: e[:3]):
            if kind == "reset":
                regs = {PHC_ADDEND_NS: NOMINAL_ADDEND >> 32, PHC_ADDEND_FRAC: NOMINAL_ADDEND & M32}
                servo = False
                actions.append((cycle, 0, "reset", None))
                for register in latency:
                    latency[register].append((cycle, 0))
                continue
            data, mask = written
            value = data if offset == PHC_CMD else (regs.get(offset, 0) & ~mask) | data
            if offset == SERVO_CTRL:
                regs[offset] = value
                if value & 1 and not servo:
                    actions.append((cycle, 1, "unknown", None))
                servo = bool(value & 1)
            elif offset in latency:
                regs[offset] = value
                latency[offset].append((cycle, value))
            elif offset == PHC_CMD and not servo:
                if value & 1:
                    seconds = (regs.get(PHC_SEC_HI, 0) & 0xFFFF) << 32 | regs.get(PHC_SEC_LO, 0)
                    total = (seconds * NS_PER_SEC + regs.get(PHC_NS, 0)) << 32
                    actions.append((cycle + COMMAND_DELAY, 1, "set", total))
                elif value & 2:
                    jump = (signed32(regs.get(PHC_SEC_LO, 0)) * NS_PER_SEC + regs.get(PHC_NS, 0)) << 32
                    actions.append((cycle + COMMAND_DELAY, 1, "step", jump))
            elif offset != PHC_CMD and not (servo and offset in (PHC_ADDEND_NS, PHC_ADDEND_FRAC)):
                regs[offset] = value
                if offset in (PHC_ADDEND_NS, PHC_ADDEND_FRAC):
                    addend = (regs[PHC_ADDEND_NS] & 0xFF) << 32 | regs[PHC_ADDEND_FRAC]
                    actions.append((cycle + ADDEND_DELAY, 1, "addend", addend))

        path = Trajectory()
        for cycle, _, kind, value in sorted(actions, key=lambda a: (a[0], a[1])):
            if kind == "reset":
                path.add(cycle, 0, 0)
                path.add(cycle + BUS_DELAY, 0, NOMINAL_ADDEND)
            elif kind == "unknown":
                path.add(cycle, None, None)
            elif kind == "set":
                path.add(cycle, value, path.addend_at(cycle))
            elif kind == "step":
                now = path.at(cycle)
                path.add(cycle, None if now is None else now + value, path.addend_at(cycle))
            else:
                path.add(cycle, path.at(cycle), value)
        self.cache[key] = (path, latency)
        return path, latency

    def window(self, cycle):
        """(earliest, latest) PTP time of a cycle in 2^-32 ns, or None where it is not modelled."""
        value = self._replay()[0].at(cycle)
        if value is None:
            return None
        return value, value

    def latency(self, offset, start):
        """A latency register as taken by a frame whose Start is on the pins in cycle start."""
        _, latency = self._replay()
        current = 0
        for when, value in latency[offset]:
            if when - LATENCY_LEAD <= start:
                current = value
        return current

    def stamp(self, cycle, lane, port, transmit=False):
        """(earliest, latest) SFD timestamp of ring port port in 2^-16 ns, or None."""
        window = self.window(cycle)
        if window is None:
            return None
        start = (4 * cycle + lane - PREAMBLE_BYTES) // 4
        offset = (PHY_TX_LAT if transmit else PHY_RX_LAT)[port]
        shift = self.latency(offset, start) if transmit else -self.latency(offset, start)
        value = (window[0] >> 16) + LANE_OFFSET[lane] + shift
        return value, value
