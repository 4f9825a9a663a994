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


def in_range(value):
    return -(1 << 63) <= value < (1 << 63)


def checked_sum(*terms):
    """Sum taken left to right, None once a partial sum leaves 64 bits."""
    total = 0
    for term in terms:
        if term is None:
            return None
        total += term
        if not in_range(total):
            return None
    return total


def field_difference(sec_a, ns_a, sec_b, ns_b):
    """Difference of two timestamp fields, None past the seconds limit."""
    if abs(sec_a - sec_b) > SECONDS_LIMIT:
        return None
    return ((sec_a - sec_b) * NS_PER_SEC + ns_a - ns_b) << 16


class Filter:
    """Exponential filter whose state keeps 16 more fraction bits than its
    samples; the register drops `shift` bits of the state."""

    def __init__(self, shift):
        self.shift = shift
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
        return signed(self.state >> self.shift, 32)


class Exchange:
    def __init__(self, seq):
        self.seq = seq
        self.t1 = None
        self.response = None
        self.follow = None
        self.double = False
        self.computed = False
        self.delay = None
        self.ratio = None

    @property
    def complete(self):
        if self.double or self.t1 is None or self.response is None:
            return False
        return not self.response["two_step"] or self.follow is not None


class PdelayModel:
    """One ring port's initiator. The samples of an exchange are worked out
    when it completes and enter the filters when the next request leaves."""

    def __init__(self, clock_id, port_number):
        self.identity = (clock_id, port_number)
        self.reset()

    def reset(self):
        self.delay = Filter(24)   # PD_DELAY in 2^-8 ns
        self.ratio = Filter(16)   # PD_NRR in 2^-32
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
        """Valid bits, t3prev and t4prev, the open exchange and its samples go."""
        self.counts["restart"] += 1
        self.delay.valid = False
        self.ratio.valid = False
        self.prev = None
        self.failures = 0
        self.exchange = None

    def enable(self):
        self.restart()

    def disable(self):
        self.exchange = None

    # exchange ---------------------------------------------------------------
    def request_sent(self, cfg):
        """The next request leaves: the open exchange's samples enter or it
        fails, then a new exchange opens. Returns the new sequenceId."""
        previous = self.exchange
        if previous is not None:
            if previous.complete:
                self.failures = 0
                if previous.ratio is not None:
                    self.ratio.enter(previous.ratio, cfg["avg_depth"])
                if previous.delay is not None:
                    self.delay.enter(previous.delay, cfg["avg_depth"])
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

    def report(self, tag, raw, cfg):
        ex = self.exchange
        if ex is not None and ex.t1 is None and tag == (ex.seq & 0x7F):
            ex.t1 = raw
            self.settle(ex, cfg)

    def received(self, message, cfg):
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
        self.settle(ex, cfg)

    def settle(self, ex, cfg):
        if ex.complete and not ex.computed:
            ex.computed = True
            self.samples(ex, cfg)

    # arithmetic -------------------------------------------------------------
    def samples(self, ex, cfg):
        # the ratio in use is the one standing at completion
        rate = (1 << 32) + (self.ratio.register if self.ratio.valid else 0)
        resp = ex.response
        if resp["two_step"]:
            fu = ex.follow
            span = field_difference(fu["sec"], fu["ns"], resp["sec"], resp["ns"])
            turn = checked_sum(span, signed(resp["corr"], 64), signed(fu["corr"], 64))
            ex.ratio = self.ratio_sample(fu, resp["raw"])
        else:
            turn = signed(resp["corr"], 64)

        round_trip = signed(resp["raw"] - ex.t1, 64)
        if turn is None or abs(round_trip) > (1 << 62):
            self.counts["bound"] += 1
            return
        delay = (((round_trip * rate) >> 32) - turn) >> 1
        low = signed(cfg["min_delay"], 32) << 8
        high = signed(cfg["max_delay"], 32) << 8
        if low <= delay <= high:
            ex.delay = delay
        else:
            self.counts["bound"] += 1

    def ratio_sample(self, fu, t4):
        prev = self.prev
        self.prev = (fu["sec"], fu["ns"], signed(fu["corr"], 64), t4)
        if prev is None:
            return None
        span = field_difference(fu["sec"], fu["ns"], prev[0], prev[1])
        if span is None:
            self.counts["bound"] += 1
            return None
        numerator = checked_sum(span, signed(fu["corr"], 64), -prev[2])
        denominator = signed(t4 - prev[3], 64)
        if numerator is None or numerator <= 0 or denominator <= 0:
            self.counts["bound"] += 1
            return None
        quotient = (numerator << 32) // denominator
        if abs(quotient - (1 << 32)) > RATIO_LIMIT:
            self.counts["bound"] += 1
            return None
        return quotient - (1 << 32)
