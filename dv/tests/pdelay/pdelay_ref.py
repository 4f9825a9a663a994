# =============================================================================
# pdelay_ref.py : peer-delay exchange, arithmetic and filter reference
# =============================================================================
"""Integer reference of the peer-delay initiator (interface specification,
section 3.10). Times are in units of 2^-16 ns. Python integers are exact, and
>> on a negative number rounds toward minus infinity as the section asks."""

NS_PER_SEC = 10**9
RATIO_LIMIT = 858_993
SECONDS_LIMIT = 127
MASK64 = (1 << 64) - 1


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def field_difference(sec_a, ns_a, sec_b, ns_b):
    """Difference of two timestamp fields, None past the seconds limit."""
    if abs(sec_a - sec_b) > SECONDS_LIMIT:
        return None
    return ((sec_a - sec_b) * NS_PER_SEC + ns_a - ns_b) << 16


class Filter:
    def __init__(self):
        self.state = 0
        self.valid = False

    def enter(self, sample, depth):
        if not self.valid:
            self.state = sample << 16
            self.valid = True
        else:
            self.state += ((sample << 16) - self.state) >> depth

    @property
    def register(self):
        return signed(self.state >> 16, 32)


class Exchange:
    def __init__(self, seq):
        self.seq = seq
        self.t1 = None
        self.response = None
        self.follow = None
        self.double = False

    @property
    def complete(self):
        if self.double or self.t1 is None or self.response is None:
            return False
        return not self.response["two_step"] or self.follow is not None


class PdelayModel:
    """One ring port's initiator: exchange matching, judgement at each request,
    the two samples and both filters."""

    def __init__(self, clock_id, port_number):
        self.identity = (clock_id, port_number)
        self.reset()

    def reset(self):
        self.delay = Filter()
        self.ratio = Filter()
        self.prev = None
        self.exchange = None
        self.next_seq = 0
        self.failures = 0
        self.counts = {"lost": 0, "double": 0, "bound": 0, "restart": 0}

    # registers --------------------------------------------------------------
    @property
    def link_delay(self):
        return self.delay.register

    @property
    def nrr(self):
        return self.ratio.register

    def restart(self):
        self.counts["restart"] += 1
        self.delay.valid = False
        self.ratio.valid = False
        self.prev = None
        self.failures = 0

    def enable(self):
        self.restart()
        self.exchange = None

    # exchange ---------------------------------------------------------------
    def request_sent(self, cfg):
        """The next request leaves: judge the open exchange, then open a new
        one. Returns the new request's sequenceId."""
        previous = self.exchange
        if previous is not None:
            if previous.complete:
                self.failures = 0
                self.samples(previous, cfg)
            else:
                if not previous.double:
                    self.counts["lost"] += 1
                self.failures += 1
                if cfg["loss_limit"] and self.failures >= cfg["loss_limit"]:
                    self.restart()
        seq = self.next_seq
        self.next_seq = (self.next_seq + 1) & 0xFFFF
        self.exchange = Exchange(seq)
        return seq

    def report(self, tag, raw):
        ex = self.exchange
        if ex is not None and ex.t1 is None and tag == (ex.seq & 0x7F):
            ex.t1 = raw

    def received(self, message):
        """A good Pdelay_Resp or Pdelay_Resp_Follow_Up on the port."""
        ex = self.exchange
        if ex is None or message["seq"] != ex.seq or message["requester"] != self.identity:
            return
        key = "response" if message["type"] == 3 else "follow"
        if getattr(ex, key) is not None:
            if not ex.double:
                self.counts["double"] += 1
            ex.double = True
            return
        setattr(ex, key, message)

    # arithmetic -------------------------------------------------------------
    def samples(self, ex, cfg):
        resp = ex.response
        if resp["two_step"]:
            fu = ex.follow
            span = field_difference(fu["sec"], fu["ns"], resp["sec"], resp["ns"])
            turn = None if span is None else span + signed(resp["corr"], 64) + signed(fu["corr"], 64)
            self.ratio_sample(fu, resp["raw"], cfg)
        else:
            turn = signed(resp["corr"], 64)

        rate = (1 << 32) + (self.ratio.register if self.ratio.valid else 0)
        round_trip = signed(resp["raw"] - ex.t1, 64)
        if turn is None or not -(1 << 63) <= turn < (1 << 63):
            self.counts["bound"] += 1
            return
        delay = (((round_trip * rate) >> 32) - turn) >> 1
        if signed(cfg["min_delay"], 32) <= delay <= signed(cfg["max_delay"], 32):
            self.delay.enter(delay, cfg["avg_depth"])
        else:
            self.counts["bound"] += 1

    def ratio_sample(self, fu, t4, cfg):
        prev = self.prev
        self.prev = (fu["sec"], fu["ns"], signed(fu["corr"], 64), t4)
        if prev is None:
            return
        span = field_difference(fu["sec"], fu["ns"], prev[0], prev[1])
        if span is None:
            self.counts["bound"] += 1
            return
        numerator = span + signed(fu["corr"], 64) - prev[2]
        denominator = signed(t4 - prev[3], 64)
        if numerator <= 0 or denominator <= 0:
            self.counts["bound"] += 1
            return
        quotient = (numerator << 32) // denominator
        if abs(quotient - (1 << 32)) > RATIO_LIMIT:
            self.counts["bound"] += 1
            return
        self.ratio.enter(quotient - (1 << 32), cfg["avg_depth"])
