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
