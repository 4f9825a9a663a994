# =============================================================================
# phc_model.py : cycle model of the PHC counter and its buses
# =============================================================================
"""Reference model of tm_phc written from the PHC datasheet (doc/phc.rst).

V(c) is the counter value of cycle c.  V(r) = 0 in the first cycle r after
reset.  V(c+1) = {set_sec, set_ns, 0} when a set is presented in cycle c,
otherwise V(c) + cfg_addend(c) + step(c).  time_bus(c) = V(c - BUS_DELAY).
"""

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
        # bus values of the cycles to come, oldest first
        self.pending = [(0, 0)] * BUS_DELAY

    def time_value(self):
        return (self.sec << 48) | (self.ns << 16) | (self.frac >> 16)

    def raw_value(self):
        return (self.raw_ns << 16) | (self.raw_frac >> 16)

    def cycle(self, addend, set_req=None, step_req=None):
        """Advance one cycle with the inputs of this cycle.

        Returns the (time_bus, raw_bus) pair expected in this cycle.
        set_req is (sec, ns); step_req is (sec, ns) with sec signed.
        """
        self.pending.append((self.time_value(), self.raw_value()))
        shown = self.pending.pop(0)

        add_ns = addend >> 32
        add_frac = addend & M32

        raw_frac = self.raw_frac + add_frac
        self.raw_frac = raw_frac & M32
        self.raw_ns = (self.raw_ns + add_ns + (raw_frac >> 32)) % RAW_NS_MOD

        if set_req is not None:
            self.sec, self.ns = set_req
            self.frac = 0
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
        return shown
