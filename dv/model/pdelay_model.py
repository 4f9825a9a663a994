# =============================================================================
# pdelay_model.py : reference model of the peer-delay engine
# =============================================================================
"""Times are integers in units of 2^-16 ns.  Free-running stamps are given by
the testbench; only their differences are used."""

import struct
from dataclasses import dataclass, field

import fwd_model as fm

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------
PDELAY_MAC     = bytes.fromhex("0180C200000E")
ETYPE_PTP      = 0x88F7
ETYPE_VLAN     = 0x8100
ETYPE_HSR      = 0x892F

PDELAY_REQ     = 0x2
PDELAY_RESP    = 0x3
PDELAY_RESP_FU = 0xA

MESSAGE_LENGTH = 54
FRAME_LENGTH   = 68
CONTROL_FIELD  = 5
TWO_STEP_FLAG  = 0x0200
LOG_INTERVAL_RESP = 0x7F

NS_PER_SEC     = 10**9
UNIT           = 1 << 16
ONE            = 1 << 32
RATIO_LIMIT    = 858993
SECONDS_LIMIT  = 127
ABANDON_CYCLES = 1 << 20
DELAY_SHIFT    = 24
RATIO_SHIFT    = 16
BOUND_SCALE    = 1 << 8
MOD64          = 1 << 64
ROUND_TRIP_LIMIT = 1 << 62
MASK32         = (1 << 32) - 1

# registers of ring port p
PD_CTRL        = 0x0500
PD_INTERVAL    = 0x0504
PD_MAX_DELAY   = 0x0508
PD_MIN_DELAY   = 0x050C
PD_LOSS_LIMIT  = 0x0510
PD_STATUS      = 0x0514
PD_DELAY       = 0x0518
PD_NRR         = 0x051C
PD_COUNTERS    = 0x1700
PHY_RX_LAT     = 0x0180
PHY_TX_LAT     = 0x0184
ASYM           = 0x0188
CLOCK_ID_HI    = 0x0250
CLOCK_ID_LO    = 0x0254
PTP_CFG        = 0x0258
IRQ_STATUS     = 0x0300
PHC_CMD        = 0x0200
CTRL           = 0x000C

RESET_VALUES = {
    PD_CTRL:       0x00000000,
    PD_INTERVAL:   0x12A05F20,
    PD_MAX_DELAY:  0x00EA6000,
    PD_MIN_DELAY:  0xFFFFF000,
    PD_LOSS_LIMIT: 0x00000003,
}

CTRL_RESPONDER = 1 << 0
CTRL_INITIATOR = 1 << 1
CTRL_ONE_STEP  = 1 << 2

STATUS_DELAY_VALID = 1 << 0
STATUS_RATIO_VALID = 1 << 1
STATUS_OUTSTANDING = 1 << 2

LOST, DOUBLE, BOUND, BUSY, RESTART, ANSWERED = range(6)
COUNTER_NAMES = ("PD_LOST", "PD_DOUBLE", "PD_BOUND", "PD_BUSY", "PD_RESTART", "PD_ANSWERED")
IRQ_FAULT_BIT = (7, 8)


def register(offset, port):
    return offset + 0x40 * port


def latency_register(offset, port):
    return offset + 0x10 * port


def counter_offset(port, index):
    return PD_COUNTERS + 0x40 * port + 8 * index


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


# -----------------------------------------------------------------------------
# Messages
# -----------------------------------------------------------------------------
@dataclass
class PortIdentity:
    clock: int
    port: int

    def pack(self):
        return struct.pack(">QH", self.clock, self.port)

    @staticmethod
    def unpack(data):
        clock, port = struct.unpack(">QH", data[:10])
        return PortIdentity(clock, port)


@dataclass
class Timestamp:
    seconds: int = 0
    nanoseconds: int = 0

    def pack(self):
        return struct.pack(">HIL", self.seconds >> 32, self.seconds & MASK32, self.nanoseconds)

    @staticmethod
    def unpack(data):
        high, low, nanoseconds = struct.unpack(">HIL", data[:10])
        return Timestamp(high << 32 | low, nanoseconds)

    def units(self):
        return (self.seconds * NS_PER_SEC + self.nanoseconds) * UNIT

    @staticmethod
    def from_units(value):
        """Whole nanoseconds of a time in 2^-16 ns; the fraction is dropped."""
        total = value >> 16
        return Timestamp(total // NS_PER_SEC, total % NS_PER_SEC)


@dataclass
class PdelayMessage:
    message_type: int
    sequence_id: int
    source: PortIdentity
    domain: int = 0
    sdo: int = 0
    minor_sdo: int = 0
    version: int = 2
    minor_version: int = 0
    length: int = MESSAGE_LENGTH
    flags: int = 0
    correction: int = 0
    type_specific: int = 0
    control: int = CONTROL_FIELD
    log_interval: int = 0
    timestamp: Timestamp = field(default_factory=Timestamp)
    requesting: PortIdentity = field(default_factory=lambda: PortIdentity(0, 0))

    @property
    def two_step(self):
        return bool(self.flags & TWO_STEP_FLAG)

    def pack(self):
        head = struct.pack(">BBHBBHqI", (self.sdo & 0xF) << 4 | self.message_type,
                           (self.minor_version & 0xF) << 4 | (self.version & 0xF), self.length,
                           self.domain, self.minor_sdo, self.flags, self.correction, self.type_specific)
        head += self.source.pack() + struct.pack(">HBB", self.sequence_id & 0xFFFF, self.control,
                                                 self.log_interval & 0xFF)
        return head + self.timestamp.pack() + self.requesting.pack()

    @staticmethod
    def unpack(data):
        if len(data) < MESSAGE_LENGTH:
            return None
        first, second, length, domain, minor_sdo, flags, correction, type_specific = \
            struct.unpack(">BBHBBHqI", data[:20])
        sequence_id, control, log_interval = struct.unpack(">HBB", data[30:34])
        return PdelayMessage(message_type=first & 0xF, sdo=first >> 4, version=second & 0xF,
                             minor_version=second >> 4, length=length, domain=domain, minor_sdo=minor_sdo,
                             flags=flags, correction=correction, type_specific=type_specific,
                             source=PortIdentity.unpack(data[20:30]), sequence_id=sequence_id,
                             control=control, log_interval=log_interval,
                             timestamp=Timestamp.unpack(data[34:44]),
                             requesting=PortIdentity.unpack(data[44:54]))


def pdelay_frame(source_mac, message, vlan=None):
    """Ethernet frame without FCS; vlan is the 16-bit TCI or None."""
    head = PDELAY_MAC + bytes(source_mac)
    if vlan is not None:
        head += struct.pack(">HH", ETYPE_VLAN, vlan)
    return head + struct.pack(">H", ETYPE_PTP) + message.pack()


def parse_pdelay(data):
    """The message of a received peer-delay frame, or None for any other frame."""
    if len(data) < 14 or bytes(data[0:6]) != PDELAY_MAC:
        return None
    offset = 12
    etype = struct.unpack(">H", data[offset:offset + 2])[0]
    if etype == ETYPE_VLAN:
        offset += 4
        etype = struct.unpack(">H", data[offset:offset + 2])[0]
    if etype != ETYPE_PTP:
        return None
    message = PdelayMessage.unpack(bytes(data[offset + 2:]))
    if message is None or message.version != 2:
        return None
    return message


# -----------------------------------------------------------------------------
# Arithmetic
# -----------------------------------------------------------------------------
def field_difference(later, earlier):
    """later - earlier of two timestamp fields, None when their seconds differ by more than 127."""
    if abs(later.seconds - earlier.seconds) > SECONDS_LIMIT:
        return None
    return later.units() - earlier.units()


def free_difference(later, earlier):
    return signed(later - earlier, 64)


def in_range64(value):
    return -(1 << 63) <= value < 1 << 63


def checked_sum(*terms):
    """Sum of the terms in the order given, None when a partial sum leaves the signed 64-bit range."""
    total = 0
    for term in terms:
        total += term
        if not in_range64(total):
            return None
    return total


def rate_quotient(t3_diff, t4_diff):
    """q of a two-step exchange, or None when either difference is not above zero."""
    if t3_diff is None or t3_diff <= 0 or t4_diff <= 0:
        return None
    return (t3_diff << 32) // t4_diff


def ratio_in_bound(q):
    return q is not None and abs(q - ONE) <= RATIO_LIMIT


def delay_sample(t4_t1, ratio, turnaround):
    return (((t4_t1 * ratio) >> 32) - turnaround) >> 1


def filter_step(state, sample, k, first):
    """Filter state with 16 fraction bits below the register's own."""
    if first:
        return sample << 16
    return state + (((sample << 16) - state) >> k)


def register_of(state, shift):
    return (state >> shift) & MASK32


# -----------------------------------------------------------------------------
# Events
# -----------------------------------------------------------------------------
@dataclass
class Event:
    cycle: int
    kind: str            # write, rx, tx, reset, snapshot
    offset: int = 0
    value: int = 0
    data: bytes = b""
    stamp: int = 0       # free-running SFD time
    end: int = 0         # cycle of the frame's end
    ptp_time: object = None
    tag: object = None

    def order(self):
        rank = {"reset": 0, "write": 1, "tx": 2, "rx": 3, "snapshot": 4}[self.kind]
        return (self.cycle, rank)


@dataclass
class Exchange:
    sequence_id: int
    t1: int
    response: object = None
    t4: int = 0
    follow_up: object = None
    responses: int = 0
    follow_ups: int = 0
    double: bool = False
    computed: bool = False
    delay: object = None
    ratio: object = None

    def complete(self):
        if self.response is None:
            return False
        if not self.response.two_step:
            return True
        return self.follow_up is not None


@dataclass
class Answer:
    request: PdelayMessage
    stamp: int
    end: int
    ptp_time: object
    one_step: bool
    response: object = None
    response_stamp: int = 0
    response_cycle: object = None
    left: object = None
    cut: bool = False
    waiting_since: int = 0


# -----------------------------------------------------------------------------
# One ring port
# -----------------------------------------------------------------------------
class PortModel:

    def __init__(self, port, own_mac=bytes(6)):
        self.port = port
        self.own_mac = bytes(own_mac)
        self.errors = []
        self.snapshots = {}
        self.answers = []
        self.exchanges = []
        self.expected_frames = []
        self.periods = []
        self.faults = []
        self.unsent = []
        self.now = 0
        self.reset()

    def reset(self):
        self.regs = {register(offset, self.port): value for offset, value in RESET_VALUES.items()}
        for offset in (PHY_RX_LAT, PHY_TX_LAT, ASYM):
            self.regs[latency_register(offset, self.port)] = 0
        for offset in (CLOCK_ID_HI, CLOCK_ID_LO, PTP_CFG):
            self.regs[offset] = 0
        self.counters = [0] * 6
        self.irq = False
        self.ctrl_register = 0
        self.due_count = 0
        self.sequence = 0
        self.exchange = None
        self.outstanding = None
        self.failures = 0
        self.restarted_at = None
        self.restart_state()
        self.delay_state = 0
        self.ratio_state = 0

    def restart_state(self):
        self.delay_valid = False
        self.ratio_valid = False
        self.previous = None

    # register views ------------------------------------------------------------------
    def reg(self, offset):
        return self.regs.get(register(offset, self.port), 0)

    @property
    def ctrl(self):
        return self.reg(PD_CTRL)

    @property
    def depth(self):
        return self.ctrl >> 8 & 0xF

    def own_identity(self):
        return PortIdentity(self.regs[CLOCK_ID_HI] << 32 | self.regs[CLOCK_ID_LO], self.port + 1)

    def status(self):
        value = STATUS_DELAY_VALID if self.delay_valid else 0
        value |= STATUS_RATIO_VALID if self.ratio_valid else 0
        value |= STATUS_OUTSTANDING if self.outstanding is not None else 0
        return value

    def delay_register(self):
        return register_of(self.delay_state, DELAY_SHIFT)

    def nrr_register(self):
        return register_of(self.ratio_state, RATIO_SHIFT)

    def ratio_in_use(self):
        return ONE + signed(self.nrr_register(), 32) if self.ratio_valid else ONE

    def fault(self, index=None):
        if index is not None:
            self.counters[index] += 1
        self.irq = True
        self.faults.append((self.now, COUNTER_NAMES[index] if index is not None else "fault"))

    def restart(self):
        self.restart_state()
        self.exchange = None
        self.failures = 0
        if self.restarted_at != self.now:
            self.fault(RESTART)
        self.restarted_at = self.now

    def error(self, text):
        self.errors.append("ring %s: %s" % ("AB"[self.port], text))

    # replay ---------------------------------------------------------------------------
    def run(self, events):
        for event in sorted(events, key=Event.order):
            self.requests_unsent(event.cycle)
            self.now = event.cycle
            self.abandon_stale(event.cycle)
            getattr(self, "on_" + event.kind)(event)
        return self

    @property
    def port_enabled(self):
        return bool(self.ctrl_register >> self.port & 1)

    def requests_unsent(self, cycle):
        """Requests that fall due before cycle while the ring port is disabled (CTRL) are not sent,
        but each ends the open exchange and takes its sequenceId (interface section 3.10)."""
        if not self.periods or self.periods[-1][1] is not None:
            return
        begin, _, interval = self.periods[-1]
        while interval and begin + (self.due_count + 1) * interval < cycle:
            self.due_count += 1
            if self.port_enabled:
                continue
            self.now = begin + self.due_count * interval
            self.unsent.append(self.now)
            self.judge()
            self.exchange = Exchange(self.sequence & 0xFFFF, None)
            self.exchanges.append(self.exchange)
            self.sequence += 1

    def abandon_stale(self, cycle):
        answer = self.outstanding
        if answer is not None and cycle - answer.waiting_since > ABANDON_CYCLES:
            answer.cut = True
            self.outstanding = None
            self.fault(BUSY)

    def on_reset(self, event):
        self.close_period(event.cycle)
        if self.outstanding is not None:
            self.outstanding.cut = True
        self.reset()

    def unanswered(self, now, limit=1500):
        return ["ring %s: Pdelay_Req %d ending at cycle %d was not answered within %d cycles"
                % ("AB"[self.port], answer.request.sequence_id, answer.end, limit)
                for answer in self.answers if answer.left is None and not answer.cut and answer.end < now - limit]

    def close_period(self, cycle):
        if self.periods and self.periods[-1][1] is None:
            self.periods[-1][1] = cycle

    def on_snapshot(self, event):
        self.snapshots[event.tag] = {
            "PD_STATUS": self.status(), "PD_DELAY": self.delay_register(), "PD_NRR": self.nrr_register(),
            "counters": list(self.counters), "irq": self.irq}

    def on_write(self, event):
        offset = event.offset
        if offset == CTRL:
            if fm.ctrl_write_accepted(self.ctrl_register, event.value):
                self.ctrl_register = event.value
            return
        if offset == IRQ_STATUS and event.value >> IRQ_FAULT_BIT[self.port] & 1:
            self.irq = False
            return
        if offset in (latency_register(PHY_RX_LAT, self.port), latency_register(PHY_TX_LAT, self.port),
                      latency_register(ASYM, self.port)):
            self.regs[offset] = event.value & MASK32
            self.restart()
            return
        if offset in (CLOCK_ID_HI, CLOCK_ID_LO, PTP_CFG):
            self.regs[offset] = event.value & MASK32
            return
        if offset == register(PD_CTRL, self.port):
            before = self.ctrl
            self.regs[offset] = event.value & 0x0F07
            if not self.ctrl & CTRL_RESPONDER and self.outstanding is not None:
                self.outstanding.cut = True
                self.outstanding = None
            if self.ctrl & CTRL_INITIATOR and not before & CTRL_INITIATOR:
                self.restart()
                self.periods.append([event.cycle, None, self.reg(PD_INTERVAL)])
                self.due_count = 0
            if not self.ctrl & CTRL_INITIATOR:
                self.exchange = None
                self.close_period(event.cycle)
            return
        if offset == register(PD_LOSS_LIMIT, self.port):
            self.regs[offset] = event.value & 0xFF
            return
        if offset in (register(PD_INTERVAL, self.port), register(PD_MAX_DELAY, self.port),
                      register(PD_MIN_DELAY, self.port)):
            self.regs[offset] = event.value & MASK32

    def schedule_errors(self, starts, now, early=16, late=96):
        """Requests against the schedule of every period the initiator was enabled; the write's
        cycle is taken when its response came, so a request may lead it by a few cycles."""
        errors = []
        for begin, end, interval in self.periods:
            stop = now if end is None else end
            inside = [s for s in starts if begin - early < s <= stop + late]
            due = [begin + n * interval for n in range(1, (stop - begin) // interval + 1)]
            due = [cycle for cycle in due if cycle not in self.unsent]
            for n, cycle in enumerate(due):
                if n < len(inside):
                    if not -early <= inside[n] - cycle <= late:
                        errors.append("Pdelay_Req %d of the period from cycle %d left at %d, due %d"
                                      % (n, begin, inside[n], cycle))
                elif cycle < stop - late:
                    errors.append("Pdelay_Req %d of the period from cycle %d, due at %d, never left"
                                  % (n, begin, cycle))
                    break
            if len(inside) > len(due) + 1:
                errors.append("%d requests in the period from cycle %d, %d due" % (len(inside), begin, len(due)))
        return ["ring %s: %s" % ("AB"[self.port], text) for text in errors]

    # frames sent by the block ---------------------------------------------------------
    def on_tx(self, event):
        message = parse_pdelay(event.data)
        if message is None:
            return
        self.check_frame_header(event.data)
        if message.message_type == PDELAY_REQ:
            self.request_sent(event, message)
        elif message.message_type in (PDELAY_RESP, PDELAY_RESP_FU):
            self.answer_sent(event, message)
        else:
            self.error("message type %d sent at cycle %d" % (message.message_type, event.cycle))

    def check_frame_header(self, data):
        if len(data) != FRAME_LENGTH:
            self.error("peer-delay frame of %d bytes, %d expected" % (len(data), FRAME_LENGTH))
        if bytes(data[6:12]) != self.own_mac:
            self.error("source address %s, OWN_MAC %s" % (bytes(data[6:12]).hex(), self.own_mac.hex()))

    def expected_request(self):
        config = self.regs[PTP_CFG]
        return PdelayMessage(message_type=PDELAY_REQ, sequence_id=self.sequence & 0xFFFF,
                             source=self.own_identity(), domain=config & 0xFF, sdo=config >> 8 & 0xF,
                             log_interval=config >> 16 & 0xFF)

    def compare(self, seen, wanted, what, cycle):
        self.expected_frames.append((cycle, wanted))
        if seen != wanted:
            differences = ["%s %r not %r" % (name, getattr(seen, name), getattr(wanted, name))
                           for name in wanted.__dataclass_fields__ if getattr(seen, name) != getattr(wanted, name)]
            self.error("%s at cycle %d: %s" % (what, cycle, ", ".join(differences)))

    def request_sent(self, event, message):
        if not self.ctrl & CTRL_INITIATOR:
            self.error("Pdelay_Req sent at cycle %d with the initiator disabled" % event.cycle)
        self.compare(message, self.expected_request(), "Pdelay_Req", event.cycle)
        self.judge()
        self.exchange = Exchange(self.sequence & 0xFFFF, event.stamp)
        self.exchanges.append(self.exchange)
        self.sequence += 1

    def judge(self):
        exchange = self.exchange
        if exchange is None:
            return
        if exchange.double:
            failed = True
        elif not exchange.complete():
            self.fault(LOST)
            failed = True
        else:
            failed = False
            self.enter(exchange)
        if failed:
            self.failures += 1
            limit = self.reg(PD_LOSS_LIMIT) & 0xFF
            if limit and self.failures >= limit:
                self.restart()
        else:
            self.failures = 0

    def enter(self, exchange):
        k = self.depth
        if exchange.delay is not None:
            self.delay_state = filter_step(self.delay_state, exchange.delay, k, not self.delay_valid)
            self.delay_valid = True
        if exchange.ratio is not None:
            self.ratio_state = filter_step(self.ratio_state, exchange.ratio - ONE, k, not self.ratio_valid)
            self.ratio_valid = True

    # responder ------------------------------------------------------------------------
    def expected_answer(self, answer, turnaround, t2):
        request = answer.request
        base = dict(sequence_id=request.sequence_id, source=self.own_identity(), domain=request.domain,
                    sdo=request.sdo, control=CONTROL_FIELD, log_interval=LOG_INTERVAL_RESP,
                    requesting=request.source)
        if answer.one_step:
            return [PdelayMessage(message_type=PDELAY_RESP, correction=signed(request.correction + turnaround, 64),
                                  **base)]
        t3 = t2.units() + turnaround
        response = PdelayMessage(message_type=PDELAY_RESP, flags=TWO_STEP_FLAG, timestamp=t2, **base)
        follow_up = PdelayMessage(message_type=PDELAY_RESP_FU, timestamp=Timestamp.from_units(t3),
                                  correction=signed(request.correction + (t3 & 0xFFFF), 64), **base)
        return [response, follow_up]

    def answer_sent(self, event, message):
        answer = self.outstanding
        if answer is None:
            self.error("%s sent at cycle %d with no request outstanding"
                       % ("Pdelay_Resp" if message.message_type == PDELAY_RESP else "Pdelay_Resp_Follow_Up",
                          event.cycle))
            return
        if answer.response is None:
            if message.message_type != PDELAY_RESP:
                self.error("follow-up before its response at cycle %d" % event.cycle)
                return
            answer.response = message
            answer.response_stamp = event.stamp
            answer.response_cycle = event.cycle
            turnaround = free_difference(event.stamp, answer.stamp)
            t2 = message.timestamp
            if answer.ptp_time is not None and not answer.one_step:
                reference = Timestamp.from_units(answer.ptp_time)
                if reference != t2:
                    self.error("requestReceiptTimestamp %r, request stamped %r" % (t2, reference))
            answer.expected = self.expected_answer(answer, turnaround, t2)
            self.compare(message, answer.expected[0], "Pdelay_Resp", event.cycle)
            if answer.one_step:
                self.answer_left(answer, event)
        else:
            if message.message_type != PDELAY_RESP_FU:
                self.error("second response at cycle %d" % event.cycle)
                return
            self.compare(message, answer.expected[1], "Pdelay_Resp_Follow_Up", event.cycle)
            self.answer_left(answer, event)

    def answer_left(self, answer, event):
        answer.left = event.end
        self.outstanding = None

    def request_received(self, event, message):
        if not self.ctrl & CTRL_RESPONDER:
            return
        if self.outstanding is not None:
            self.fault(BUSY)
            return
        self.counters[ANSWERED] += 1
        answer = Answer(message, event.stamp, event.end, event.ptp_time, bool(self.ctrl & CTRL_ONE_STEP),
                        waiting_since=event.end)
        self.answers.append(answer)
        self.outstanding = answer

    # initiator ------------------------------------------------------------------------
    def on_rx(self, event):
        message = parse_pdelay(event.data)
        if message is None:
            return
        if message.message_type == PDELAY_REQ:
            self.request_received(event, message)
            return
        exchange = self.exchange
        if (message.message_type not in (PDELAY_RESP, PDELAY_RESP_FU) or exchange is None
                or not self.ctrl & CTRL_INITIATOR or message.requesting != self.own_identity()
                or message.sequence_id != exchange.sequence_id):
            return
        if message.message_type == PDELAY_RESP:
            exchange.responses += 1
            if exchange.responses == 1:
                exchange.response = message
                exchange.t4 = event.stamp
        else:
            exchange.follow_ups += 1
            if exchange.follow_ups == 1:
                exchange.follow_up = message
        if exchange.responses > 1 or exchange.follow_ups > 1:
            if not exchange.double:
                exchange.double = True
                self.fault(DOUBLE)
            return
        if exchange.complete() and not exchange.computed:
            self.compute(exchange)

    def compute(self, exchange):
        exchange.computed = True
        response = exchange.response
        follow_up = exchange.follow_up
        if not response.two_step:
            turnaround = response.correction
        else:
            span = field_difference(follow_up.timestamp, response.timestamp)
            turnaround = None if span is None else checked_sum(span, response.correction, follow_up.correction)
            t3_field = follow_up.timestamp
            t3 = t3_field.units() + follow_up.correction
            if self.previous is not None:
                t3_previous_field, t3_previous, t4_previous = self.previous
                t3_diff = field_difference(t3_field, t3_previous_field)
                if t3_diff is not None:
                    t3_diff = checked_sum(t3_diff, follow_up.correction, -(t3_previous - t3_previous_field.units()))
                q = rate_quotient(t3_diff, free_difference(exchange.t4, t4_previous))
                if ratio_in_bound(q):
                    exchange.ratio = q
                else:
                    self.fault(BOUND)
            self.previous = (t3_field, t3, exchange.t4)
        round_trip = free_difference(exchange.t4, exchange.t1)
        if turnaround is None or abs(round_trip) > ROUND_TRIP_LIMIT:
            self.fault(BOUND)
            return
        d = delay_sample(round_trip, self.ratio_in_use(), turnaround)
        low = signed(self.reg(PD_MIN_DELAY), 32) * BOUND_SCALE
        high = signed(self.reg(PD_MAX_DELAY), 32) * BOUND_SCALE
        if low <= d <= high:
            exchange.delay = d
        else:
            self.fault(BOUND)


# -----------------------------------------------------------------------------
# Free-running clock of the block
# -----------------------------------------------------------------------------
class FreeClock:
    """Free-running SFD stamps from the cycle of the SFD at the pins, for an addend
    whose 16 low fraction bits are zero, so that every difference is exact."""

    def __init__(self, addend_ns, addend_frac):
        if addend_frac & 0xFFFF:
            raise ValueError("addend fraction 0x%08X has low bits set" % addend_frac)
        self.per_cycle = addend_ns << 16 | addend_frac >> 16

    def rx(self, cycle, rx_latency):
        return cycle * self.per_cycle - rx_latency

    def tx(self, cycle, tx_latency):
        return cycle * self.per_cycle + tx_latency
