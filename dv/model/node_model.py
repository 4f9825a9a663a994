# =============================================================================
# node_model.py : transaction-level reference model of the node
# =============================================================================
import struct
import zlib
from dataclasses import dataclass, field

import switch_model as sm

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------
PORT_A = 0
PORT_B = 1
PORT_IL = 2
PORT_HOST = 3
PORT_NAMES = ("A", "B", "IL", "HOST")

SEQ_MOD = 1 << 16
WINDOW = 64

ETYPE_VLAN = 0x8100
ETYPE_HSR = 0x892F
ETYPE_PTP = 0x88F7
ETYPE_SUP = 0x88FB
MAC_PDELAY = bytes.fromhex("0180C200000E")

KIND_OTHER = 0
KIND_PTP = 1
KIND_PDELAY = 2
KIND_SUP = 3

MIN_RING_FRAME = 64
MIN_STREAM_FRAME = 14
INIT_CYCLES_MAX = 4096
AGING_UNIT = 1 << 16

# counters of each port, in register order
CNT_TX = 0
CNT_RX = 1
CNT_UNIQUE = 2
CNT_DUPLICATE = 3
CNT_WRONG_LAN = 4
CNT_FCS_ERROR = 5
CNT_RUNT = 6
CNT_OVERSIZE = 7
CNT_STALE = 8
CNT_UNTAGGED = 9
CNT_OWN = 10
CNT_BAD_PREAMBLE = 11
CNT_SUPPRESSED = 12
CNT_LENGTH_ERROR = 13
COUNTER_NAMES = ("TX", "RX", "UNIQUE", "DUPLICATE", "WRONG_LAN", "FCS_ERROR", "RUNT",
                 "OVERSIZE", "STALE", "UNTAGGED", "OWN", "BAD_PREAMBLE", "SUPPRESSED", "LENGTH_ERROR")
NCOUNT = len(COUNTER_NAMES)

IRQ_INIT_DONE = 0
IRQ_TS_NOT_EMPTY = 1
IRQ_TS_OVERFLOW = 2
IRQ_EVICT = 3
IRQ_TAIL_DROP = 4

# Ring admission falls after the header is in (byte 32) and before the first
# data may leave an idle egress (section 3.5), counted from the Start.
ADMIT_EARLIEST = 10
ADMIT_LATEST = 48

# a stream frame is admitted within this many cycles of its last beat
STREAM_ADMIT = 64

# a copy discarded without being sent leaves its queue within this many cycles of its end
DISCARD_CYCLES = 200

# -----------------------------------------------------------------------------
# Register map
# -----------------------------------------------------------------------------
@dataclass
class Register:
    name: str
    offset: int
    access: str
    reset: int
    mask: int


def _register_map():
    regs = [
        Register("ID",              0x0000, "RO",  0x544D4852, 0xFFFFFFFF),
        Register("VERSION",         0x0004, "RO",  0x00020000, 0xFFFFFFFF),
        Register("STATUS",          0x0008, "RO",  0x00000000, 0x00000001),
        Register("CTRL",            0x000C, "RW",  0x00000000, 0x0000007F),
        Register("OWN_MAC_LO",      0x0010, "RW",  0x00000000, 0xFFFFFFFF),
        Register("OWN_MAC_HI",      0x0014, "RW",  0x00000000, 0x0000FFFF),
        Register("MAX_LEN",         0x0018, "RW",  0x000005F8, 0x00003FFF),
        Register("AGING",           0x001C, "RW",  0x00000774, 0x0000FFFF),
        Register("SUPPRESS_AGE",    0x0020, "RW",  0x00000400, 0x0000FFFF),
        Register("SPECIAL_CLASS",   0x0024, "RW",  0x00000077, 0x00000077),
        Register("BUF_FREE",        0x0028, "RO",  0x00000000, 0x0FFF0FFF),
    ]
    for n in range(4):
        regs.append(Register("HOST_ADDR_LO%d" % n, 0x0040 + 8 * n, "RW", 0, 0xFFFFFFFF))
        regs.append(Register("HOST_ADDR_HI%d" % n, 0x0044 + 8 * n, "RW", 0, 0x8000FFFF))
    for p in range(4):
        regs.append(Register("PCP_MAP%d" % p, 0x0060 + 4 * p, "RW", 0x00FAC688, 0x07FFFFFF))
    for e in range(4):
        regs.append(Register("STRICT%d" % e, 0x0070 + 4 * e, "RW", 1, 0x0000000F))
    for e in range(4):
        for c in range(8):
            regs.append(Register("QUANTUM%d_%d" % (e, c), 0x0080 + 0x20 * e + 4 * c, "RW",
                                 0x000005F8, 0x0000FFFF))
    for e in range(4):
        for c in range(8):
            reset = 0x07FF0034 if c == 7 else 0x07FF0000
            regs.append(Register("QUEUE%d_%d" % (e, c), 0x0100 + 0x20 * e + 4 * c, "RW",
                                 reset, 0x0FFF0FFF))
    regs += [
        Register("PHY_RX_LAT_A",     0x0180, "RW",  0, 0xFFFFFFFF),
        Register("PHY_TX_LAT_A",     0x0184, "RW",  0, 0xFFFFFFFF),
        Register("ASYM_A",           0x0188, "RW",  0, 0xFFFFFFFF),
        Register("PHY_RX_LAT_B",     0x0190, "RW",  0, 0xFFFFFFFF),
        Register("PHY_TX_LAT_B",     0x0194, "RW",  0, 0xFFFFFFFF),
        Register("ASYM_B",           0x0198, "RW",  0, 0xFFFFFFFF),
        Register("PHC_CMD",          0x0200, "WO",  0, 0x00000007),
        Register("PHC_SEC_HI",       0x0204, "RW",  0, 0x0000FFFF),
        Register("PHC_SEC_LO",       0x0208, "RW",  0, 0xFFFFFFFF),
        Register("PHC_NS",           0x020C, "RW",  0, 0xFFFFFFFF),
        Register("PHC_LATCH_SEC_HI", 0x0220, "RO",  0, 0x0000FFFF),
        Register("PHC_LATCH_SEC_LO", 0x0224, "RO",  0, 0xFFFFFFFF),
        Register("PHC_LATCH_NS",     0x0228, "RO",  0, 0xFFFFFFFF),
        Register("PHC_LATCH_FRAC",   0x022C, "RO",  0, 0x0000FFFF),
        Register("PHC_ADDEND_NS",    0x0230, "RW",  3, 0x000000FF),
        Register("PHC_ADDEND_FRAC",  0x0234, "RW",  0x33333333, 0xFFFFFFFF),
        Register("IRQ_STATUS",       0x0300, "W1C", 0, 0x000003FF),
        Register("IRQ_ENABLE",       0x0304, "RW",  0, 0x000003FF),
        Register("TS_COUNT",         0x0310, "RO",  0, 0x0000001F),
        Register("TS_INFO",          0x0314, "RO",  0, 0x800003FF),
        Register("TS_SEC_HI",        0x0318, "RO",  0, 0x0000FFFF),
        Register("TS_SEC_LO",        0x031C, "RO",  0, 0xFFFFFFFF),
        Register("TS_NS",            0x0320, "RO",  0, 0xFFFFFFFF),
        Register("TS_FRAC",          0x0324, "RO",  0, 0x0000FFFF),
        Register("EVICT_LO",         0x1600, "RO",  0, 0xFFFFFFFF),
        Register("EVICT_HI",         0x1604, "RO",  0, 0x0000FFFF),
        Register("ORPHAN_LO_A",      0x1608, "RO",  0, 0xFFFFFFFF),
        Register("ORPHAN_HI_A",      0x160C, "RO",  0, 0x0000FFFF),
        Register("ORPHAN_LO_B",      0x1618, "RO",  0, 0xFFFFFFFF),
        Register("ORPHAN_HI_B",      0x161C, "RO",  0, 0x0000FFFF),
    ]
    return regs


REGISTERS = _register_map()
REG = {r.name: r.offset for r in REGISTERS}
REG_BY_OFFSET = {r.offset: r for r in REGISTERS}

CTRL_RING_A = 1 << 0
CTRL_RING_B = 1 << 1
CTRL_IL = 1 << 2
CTRL_HOST = 1 << 3
CTRL_ALL = CTRL_RING_A | CTRL_RING_B | CTRL_IL | CTRL_HOST


def counter_offset(port, index):
    return 0x1000 + 0x80 * port + 8 * index


def drop_offset(egress, klass):
    return 0x1400 + 0x40 * egress + 8 * klass


# -----------------------------------------------------------------------------
# Frame helpers
# -----------------------------------------------------------------------------
def fcs_bytes(data):
    return struct.pack("<I", zlib.crc32(data) & 0xFFFFFFFF)


def fcs_ok(frame_with_fcs):
    return len(frame_with_fcs) >= 4 and fcs_bytes(frame_with_fcs[:-4]) == frame_with_fcs[-4:]


def stomped_fcs(data):
    return struct.pack("<I", (zlib.crc32(data) ^ 0xFFFFFFFF) & 0xFFFFFFFF)


def pad60(data):
    return data + bytes(max(0, 60 - len(data)))


def mac_int(mac):
    return int.from_bytes(mac, "big")


def seq_ahead(new, ref):
    """Distance of new ahead of ref, modulo 2^16."""
    return (new - ref) % SEQ_MOD


@dataclass
class Header:
    da: bytes
    sa: bytes
    vlan: bool = False
    pcp: int = 0
    hsr: bool = False
    hsr_offset: int = 0
    path: int = 0
    lsdu: int = 0
    seq: int = 0
    etype: int = 0
    ptp: bool = False
    ptp_type: int = 0
    ptp_domain: int = 0
    ptp_seq: int = 0
    sup: bool = False
    pdelay: bool = False

    @property
    def multicast(self):
        return bool(self.da[0] & 1)


def parse(data):
    """Header fields of a frame without preamble (FCS may be present)."""
    if len(data) < 14:
        return None
    h = Header(da=bytes(data[0:6]), sa=bytes(data[6:12]))
    offset = 12
    etype = struct.unpack(">H", data[offset:offset + 2])[0]
    if etype == ETYPE_VLAN and len(data) >= 18:
        h.vlan = True
        h.pcp = data[14] >> 5
        offset = 16
        etype = struct.unpack(">H", data[offset:offset + 2])[0]
    if etype == ETYPE_HSR and len(data) >= offset + 8:
        h.hsr = True
        h.hsr_offset = offset
        word = struct.unpack(">H", data[offset + 2:offset + 4])[0]
        h.path = word >> 12
        h.lsdu = word & 0xFFF
        h.seq = struct.unpack(">H", data[offset + 4:offset + 6])[0]
        offset += 6
        etype = struct.unpack(">H", data[offset:offset + 2])[0]
    h.etype = etype
    body = offset + 2
    h.ptp = etype == ETYPE_PTP
    h.sup = etype == ETYPE_SUP
    h.pdelay = h.da == MAC_PDELAY
    if h.ptp and len(data) >= body + 32:
        h.ptp_type = data[body] & 0x0F
        h.ptp_domain = data[body + 4]
        h.ptp_seq = struct.unpack(">H", data[body + 30:body + 32])[0]
    return h


def strip_hsr(data):
    h = parse(data)
    if h is None or not h.hsr:
        return bytes(data)
    return bytes(data[:h.hsr_offset]) + bytes(data[h.hsr_offset + 6:])


def insert_hsr(data, path, seq):
    """HSR tag after the source address or the VLAN tag, LSDU size as the dissector counts it."""
    h = parse(data)
    offset = 16 if h is not None and h.vlan else 12
    tagged_len = len(data) + 6
    lsdu = max(tagged_len, 60) - (offset + 2)
    tag = struct.pack(">HHH", ETYPE_HSR, ((path & 0xF) << 12) | (lsdu & 0xFFF), seq & 0xFFFF)
    return bytes(data[:offset]) + tag + bytes(data[offset:])


def wildcard_seq(data):
    """Tagged frame with its path and sequence number cleared, for matching before numbering."""
    h = parse(data)
    if h is None or not h.hsr:
        return bytes(data)
    out = bytearray(data)
    offset = h.hsr_offset
    out[offset + 2] &= 0x0F
    out[offset + 4] = 0
    out[offset + 5] = 0
    return bytes(out)


# -----------------------------------------------------------------------------
# Transactions
# -----------------------------------------------------------------------------
@dataclass
class RingArrival:
    """One frame seen on a ring input; cycles count clock edges from time zero."""
    port: int
    data: bytes
    start: int
    end: int
    preamble_ok: bool = True
    xgmii_error: bool = False
    ident: object = None
    bypass: object = None


@dataclass
class StreamArrival:
    """One frame accepted on s_il or s_host."""
    port: int
    data: bytes
    end: int
    bad: bool = False
    cut: bool = False
    raw_mask: int = 0
    klass: int = 0
    redundant: bool = True
    ts_request: bool = False
    tag: int = 0
    ident: object = None


@dataclass
class Expected:
    egress: int
    data: bytes
    required: bool = True
    bad: bool = False
    ingress: int = 0
    klass: int = 0
    order: int = 0
    ident: object = None
    key: object = None
    kind: int = KIND_OTHER
    sfd_cycle: int = 0
    sfd_lane: int = 0
    local: int = -1
    prefix_ok: bool = False
    deadline: object = None
    alternatives: list = field(default_factory=list)
    length_error: bool = False
    book: object = None


def book_key(item):
    """Key of one expected copy, the same in every run of the model over one stimulus."""
    if item.book is not None:
        return item.book
    ident = item.ident
    if ident is None:
        ident = ("local", item.local)
    return (item.egress, item.ingress, ident)


@dataclass
class CounterRange:
    low: int = 0
    high: int = 0

    def add(self, low, high=None):
        self.low += low
        self.high += low if high is None else high

    def __contains__(self, value):
        return self.low <= value <= self.high


# -----------------------------------------------------------------------------
# Duplicate table
# -----------------------------------------------------------------------------
@dataclass
class DupEntry:
    top: int
    seen: dict = field(default_factory=dict)
    node_sent: bool = False
    refreshed: int = 0
    undecided: bool = False


class AgingMargin(Exception):
    """A lookup fell where the entry may or may not have aged out."""


class AdmissionMargin(Exception):
    """A frame's outcome depends on admission timing that the specification leaves open."""


class DuplicateTable:

    def __init__(self):
        self.entries = {}
        self.now = 0

    def age(self, now, units):
        """Remove entries idle past AGING + 2 units; an entry between the two bounds is left undecided."""
        self.now = now
        if not units or now < units * AGING_UNIT:
            return
        for source in list(self.entries):
            idle = now - self.entries[source].refreshed
            if idle >= (units + 2) * AGING_UNIT:
                del self.entries[source]
            elif idle >= units * AGING_UNIT:
                self.entries[source].undecided = True

    def _entry(self, source):
        entry = self.entries.get(source)
        if entry is not None and entry.undecided:
            raise AgingMargin("source %s looked up %d cycles after its last refresh, inside the aging margin"
                              % (source.hex(), self.now - entry.refreshed))
        return entry

    def classify(self, source, seq):
        entry = self._entry(source)
        if entry is None:
            return "new"
        ahead = seq_ahead(seq, entry.top)
        if 1 <= ahead <= 32767:
            return "new"
        behind = seq_ahead(entry.top, seq)
        if behind < WINDOW:
            return "duplicate" if entry.seen.get(seq) else "new"
        return "stale"

    def seen_on(self, source, seq, port):
        entry = self._entry(source)
        if entry is None:
            return False
        if seq_ahead(entry.top, seq) >= WINDOW:
            return False
        return port in entry.seen.get(seq, ())

    def node_sent(self, source):
        entry = self._entry(source)
        return entry is not None and entry.node_sent

    def _slide(self, entry, seq):
        entry.top = seq
        entry.seen = {s: p for s, p in entry.seen.items() if seq_ahead(seq, s) < WINDOW}

    def record(self, source, seq, ports):
        entry = self._entry(source)
        if entry is None:
            entry = DupEntry(top=seq)
            self.entries[source] = entry
        entry.refreshed = self.now
        ahead = seq_ahead(seq, entry.top)
        if 1 <= ahead <= 32767:
            self._slide(entry, seq)
        elif seq_ahead(entry.top, seq) >= WINDOW:
            return entry
        entry.seen.setdefault(seq, set()).update(ports)
        return entry

    def mark(self, source, seq):
        entry = self.record(source, seq, (PORT_A, PORT_B))
        entry.node_sent = True


# -----------------------------------------------------------------------------
# Node model
# -----------------------------------------------------------------------------
class NodeModel:

    def __init__(self):
        self.expected = []
        self.local_frames = []
        self.order = 0
        self.departures = None
        self.streams_seen = 0
        self.reset()
        self.finish_init()

    # registers -----------------------------------------------------------------
    def reset(self):
        self.regs = {r.offset: r.reset for r in REGISTERS}
        self.counters = [[CounterRange() for _ in range(NCOUNT)] for _ in range(4)]
        self.drops = [[CounterRange() for _ in range(8)] for _ in range(4)]
        self.book = sm.QueueBook()
        self.table = DuplicateTable()
        self.seq_counter = 0
        self.pending = {}
        self.failed_copies = {}
        self.init_done = False

    def finish_init(self):
        self.init_done = True
        self.regs[REG["STATUS"]] |= 1
        self.regs[REG["BUF_FREE"]] = sm.NCELL << 16 | sm.NCELL
        self.regs[REG["IRQ_STATUS"]] |= 1 << IRQ_INIT_DONE

    def write(self, offset, value, strb=0xF):
        reg = REG_BY_OFFSET.get(offset)
        if reg is None or reg.access == "RO":
            return
        byte_mask = 0
        for lane in range(4):
            if strb >> lane & 1:
                byte_mask |= 0xFF << (8 * lane)
        if reg.access == "W1C":
            self.regs[offset] &= ~(value & byte_mask & reg.mask)
            return
        if reg.access == "WO":
            return
        old = self.regs[offset]
        self.regs[offset] = ((old & ~byte_mask) | (value & byte_mask)) & reg.mask

    def read(self, offset):
        if 0x1000 <= offset < 0x1200:
            return None
        if 0x1400 <= offset < 0x1600:
            egress, rest = divmod(offset - 0x1400, 0x40)
            klass, half = divmod(rest, 8)
            if egress < 4 and half in (0, 4):
                value = self.drops[egress][klass].low
                return value & 0xFFFFFFFF if half == 0 else (value >> 32) & 0xFFFF
            return 0
        reg = REG_BY_OFFSET.get(offset)
        if reg is None or reg.access == "WO":
            return 0
        return self.regs[offset] & reg.mask

    def counter_range(self, port, index):
        return self.counters[port][index]

    def _count(self, port, index, low=1, high=None):
        self.counters[port][index].add(low, high)

    @property
    def own_mac(self):
        lo = self.regs[REG["OWN_MAC_LO"]]
        hi = self.regs[REG["OWN_MAC_HI"]] & 0xFFFF
        return ((hi << 32) | lo).to_bytes(6, "big")

    def set_own_mac(self, mac):
        value = mac_int(mac)
        self.write(REG["OWN_MAC_LO"], value & 0xFFFFFFFF)
        self.write(REG["OWN_MAC_HI"], value >> 32)

    def host_addresses(self):
        out = []
        for n in range(4):
            hi = self.regs[0x44 + 8 * n]
            if hi >> 31:
                lo = self.regs[0x40 + 8 * n]
                out.append((((hi & 0xFFFF) << 32) | lo).to_bytes(6, "big"))
        return out

    def enabled(self, port):
        return bool(self.regs[REG["CTRL"]] >> port & 1)

    @property
    def max_len(self):
        return self.regs[REG["MAX_LEN"]] & 0x3FFF

    def frame_class(self, port, h):
        if h.ptp:
            return self.regs[REG["SPECIAL_CLASS"]] & 7
        if h.sup:
            return self.regs[REG["SPECIAL_CLASS"]] >> 4 & 7
        pcp_map = self.regs[0x60 + 4 * port]
        if h.vlan:
            return pcp_map >> (3 * h.pcp) & 7
        return pcp_map >> 24 & 7

    def addressed_here(self, h):
        return h.da == self.own_mac or h.da in self.host_addresses()

    # expectations --------------------------------------------------------------
    def _expect(self, **kwargs):
        self.order += 1
        item = Expected(order=self.order, **kwargs)
        self.expected.append(item)
        return item

    # ring ingress --------------------------------------------------------------
    def _ring_header(self, arrival):
        port = arrival.port
        other = PORT_B if port == PORT_A else PORT_A
        data = arrival.data
        length = len(data)
        good = fcs_ok(data) and not arrival.xgmii_error
        payload = bytes(data[:-4]) if length >= 4 else bytes(data)
        oversize = length > self.max_len
        failed = not good or oversize

        if not self.init_done or not self.enabled(port):
            return None
        self._count(port, CNT_RX)
        if not arrival.preamble_ok:
            self.counters[port][CNT_RX].add(-1, 0)
            self._count(port, CNT_BAD_PREAMBLE)
            return
        h = parse(payload)
        if length < MIN_RING_FRAME or h is None or length < 32:
            if good:
                self._count(port, CNT_RUNT)
            else:
                self._count(port, CNT_RUNT, 0, 1)
                self._count(port, CNT_FCS_ERROR, 0, 1)
            return
        if not good:
            self._count(port, CNT_FCS_ERROR)
        elif oversize:
            self._count(port, CNT_FCS_ERROR, 0, 1)
        if oversize:
            self._count(port, CNT_OVERSIZE)
        if not h.hsr:
            if h.pdelay:
                if not failed and self.enabled(PORT_HOST):
                    self._expect(egress=PORT_HOST, data=payload, ingress=port,
                                 klass=self.frame_class(port, h), kind=KIND_PDELAY,
                                 sfd_cycle=arrival.start + 1, sfd_lane=3, ident=arrival.ident)
            elif failed:
                self._count(port, CNT_UNTAGGED, 0, 1)
            else:
                self._count(port, CNT_UNTAGGED)
            return
        if h.sa == self.own_mac:
            self._count(port, CNT_OWN, 0 if failed else 1, 1)
            return

        source, seq = h.sa, h.seq
        klass = self.frame_class(port, h)
        ident = arrival.ident if arrival.ident is not None else (source, seq, port)

        # charge and length (section 3.7)
        window = (arrival.start + ADMIT_EARLIEST, arrival.start + ADMIT_LATEST)
        arriving = arrival.end > window[1]
        stated = sm.stated_length(h.lsdu, h.vlan, self.max_len)
        charges = {sm.ring_charge(len(payload), h.lsdu, h.vlan, self.max_len, ended=not arriving),
                   sm.ring_charge(len(payload), h.lsdu, h.vlan, self.max_len, ended=False)}
        charge = (min(charges), max(charges))
        overlong = stated is not None and len(payload) > stated
        cut = bytes(payload[:sm.cut_length(len(payload), charge[0])]) if overlong else None

        # forwarding
        suppressed = self.table.seen_on(source, seq, port)
        failed_at = self.failed_copies.get((source, seq, port))
        suppress_cycles = (self.regs[REG["SUPPRESS_AGE"]] & 0xFFFF) * 1024
        if failed_at is not None and arrival.start - failed_at <= suppress_cycles:
            suppressed = True
        verdict = self.table.classify(source, seq)
        if verdict == "stale" and self.table.node_sent(source):
            suppressed = True
        forward = not suppressed and self.enabled(other)
        if not h.multicast and self.addressed_here(h):
            forward = False
        if suppressed:
            self._count(port, CNT_SUPPRESSED)

        # delivery verdict
        deliverable = (h.multicast or self.addressed_here(h)) and not h.sup and self.enabled(PORT_IL)
        key = (source, seq)
        first = self.pending.get(key)
        if first is not None and first["port"] != port and first["state"] == "new":
            state = "held"
        else:
            state = verdict
        il_copy = deliverable and state in ("new", "held")
        host_copy = (h.ptp or h.sup) and self.enabled(PORT_HOST)
        may_bypass = self._may_bypass(arrival, (other, port, ident), window)

        # a frame longer than its stated length fails, and its buffered copies never leave good
        length_error = overlong and not failed
        if length_error:
            failed = True
            self._count(port, CNT_LENGTH_ERROR)
        elif overlong:
            self._count(port, CNT_LENGTH_ERROR, 0, 1)

        intact = not failed

        # interlink copy, admitted at the decision like the others
        il_outcome = None
        if il_copy:
            il_outcome = self._admit(PORT_IL, klass, charge, window, port, (PORT_IL, port, ident), arrival.end)
            if il_outcome == "either":
                raise AdmissionMargin("interlink copy of %s at cycles %d..%d may or may not be tail-dropped: %s"
                                      % (ident, window[0], window[1],
                                         self.book.describe(PORT_IL, klass, window, port, self.queue_regs())))
            if il_outcome == "drop":
                failed = True

        if forward:
            outcome = self._admit(other, klass, charge, window, port, (other, port, ident), arrival.end,
                                  may_bypass)
            if outcome != "drop":
                required = outcome == "admit"
                if length_error:
                    # cut and stomped if it was being sent, discarded if not, whole through the bypass
                    item = self._expect(egress=other, data=cut, required=False, bad=True, ingress=port,
                                        klass=klass, ident=ident,
                                        alternatives=[(payload, False)] if may_bypass else [])
                    item.length_error = True
                elif intact:
                    self._expect(egress=other, data=payload, required=required, ingress=port, klass=klass,
                                 ident=ident)
                else:
                    self._expect(egress=other, data=payload, required=False, bad=True, ingress=port,
                                 klass=klass, ident=ident, prefix_ok=oversize or overlong)

        # host copy, exempt from the verdict
        if host_copy:
            outcome = self._admit(PORT_HOST, klass, charge, window, port, (PORT_HOST, port, ident), arrival.end)
            if intact and outcome != "drop":
                self._expect(egress=PORT_HOST, data=strip_hsr(payload), ingress=port, klass=klass,
                             kind=KIND_PTP if h.ptp else KIND_SUP, sfd_cycle=arrival.start + 1,
                             sfd_lane=3, ident=ident, required=outcome == "admit")

        record = {"port": port, "state": state, "failed": failed, "deliverable": deliverable and il_outcome != "drop",
                  "payload": payload, "klass": klass, "ident": ident, "holders": [],
                  "oversize": oversize, "length_error": length_error, "cut": cut}
        if state == "held":
            first["holders"].append(record)
        self.pending[key] = record
        return record

    # queues ---------------------------------------------------------------------
    def queue_regs(self):
        rows = []
        for egress in range(4):
            row = []
            for klass in range(8):
                value = self.regs[0x100 + 0x20 * egress + 4 * klass]
                row.append((value & 0xFFF, value >> 16 & 0xFFF))
            rows.append(row)
        return rows

    def _may_bypass(self, arrival, key, window):
        if arrival.bypass is False:
            return False
        seen = self.departures.get(key) if self.departures else None
        # a copy that left after the bypass would have sent it was buffered
        return seen is None or seen[0] <= window[1]

    def _departure(self, key, admit_low, end):
        seen = self.departures.get(key) if self.departures else None
        if seen is not None:
            return seen
        return (admit_low, end + DISCARD_CYCLES)

    def _admit(self, egress, klass, charge, window, ingress, key, end, may_bypass=False):
        """Tail-drop outcome of one ring copy, 'admit', 'drop' or 'either', with its charge booked.

        Without observed departures the model admits every copy."""
        if self.departures is None:
            return "admit"
        departure = self._departure(key, window[0], end)
        outcome = self.book.decide(egress, klass, charge, window, ingress, self.queue_regs())
        if may_bypass and outcome != "admit":
            # a copy that takes the bypass is not charged, and the bypass needs empty queues
            busy = any(e.egress == egress and self.book.present(e, window, ingress, True)
                       for e in self.book.entries)
            if not busy:
                outcome = "either"
        if outcome == "drop":
            self.drops[egress][klass].add(1)
            self.regs[REG["IRQ_STATUS"]] |= 1 << IRQ_TAIL_DROP
            return outcome
        if outcome == "either":
            self.drops[egress][klass].add(0, 1)
        low = 0 if may_bypass or outcome == "either" else charge[0]
        self.book.add(egress, klass, (low, charge[1]), window, departure, ingress)
        return outcome

    def _ring_end(self, arrival, record):
        if record is None:
            return
        h = parse(record["payload"])
        key = (h.sa, h.seq)
        port = record["port"]
        if self.pending.get(key) is record:
            del self.pending[key]
        if record["state"] == "held":
            return
        self._settle(record, record["state"])
        if not record["failed"]:
            self.table.record(h.sa, h.seq, (port,))
        else:
            self.failed_copies[(h.sa, h.seq, port)] = arrival.end
        for holder in record["holders"]:
            outcome = "duplicate" if not record["failed"] else "new"
            self._settle(holder, outcome)
            if not holder["failed"] and holder.get("ended"):
                self.table.record(h.sa, h.seq, (holder["port"],))
            holder["settled"] = True

    def _settle(self, record, outcome):
        port = record["port"]
        failed = record["failed"]
        index = {"new": CNT_UNIQUE, "duplicate": CNT_DUPLICATE, "stale": CNT_STALE}[outcome]
        self._count(port, index, 0 if failed else 1, 1)
        if outcome != "new" or not record["deliverable"]:
            return
        untagged = strip_hsr(record["payload"])
        if record["length_error"]:
            item = self._expect(egress=PORT_IL, data=strip_hsr(record["cut"]), bad=True, required=False,
                                ingress=port, klass=record["klass"], ident=record["ident"],
                                prefix_ok=record["state"] == "held")
            item.length_error = True
        elif not failed:
            h = parse(record["payload"])
            self._expect(egress=PORT_IL, data=untagged, ingress=port, klass=record["klass"],
                         ident=record["ident"], key=("deliver", h.sa, h.seq))
        elif record["state"] != "held":
            self._expect(egress=PORT_IL, data=untagged, required=False, bad=True, ingress=port,
                         klass=record["klass"], ident=record["ident"], prefix_ok=record["oversize"])

    def _holder_end(self, record):
        record["ended"] = True
        if record.get("settled") and not record["failed"]:
            h = parse(record["payload"])
            self.table.record(h.sa, h.seq, (record["port"],))

    # stream ingress ------------------------------------------------------------
    def _stream_frame(self, arrival):
        port = arrival.port
        data = bytes(arrival.data)
        if not self.init_done or not self.enabled(port):
            return None
        if arrival.cut:
            self._count(port, CNT_RX, 0, 1)
            self._count(port, CNT_BAD_PREAMBLE)
            return
        self._count(port, CNT_RX)
        if arrival.bad:
            self._count(port, CNT_FCS_ERROR)
            return
        if len(data) < MIN_STREAM_FRAME:
            self._count(port, CNT_RUNT)
            return
        if len(data) > self.max_len - 4:
            self._count(port, CNT_OVERSIZE)
            return
        h = parse(data)
        number = self.streams_seen
        self.streams_seen += 1
        ident = arrival.ident if arrival.ident is not None else ("stream", port, number)
        window = (arrival.end, arrival.end + STREAM_ADMIT)
        charge = (sm.cells_of(len(data)),) * 2

        def book(item):
            item.book = (item.egress, port, ident)
            if self.departures is not None:
                self.book.add(item.egress, item.klass, charge, window,
                              self._departure(item.book, window[0], arrival.end), port)
            return item

        if port == PORT_HOST and not arrival.redundant:
            for egress in (PORT_A, PORT_B, PORT_IL):
                if arrival.raw_mask >> egress & 1 and self.enabled(egress):
                    out = pad60(data) if egress != PORT_IL else data
                    book(self._expect(egress=egress, data=out, ingress=port, klass=arrival.klass,
                                      ident=arrival.ident))
            return
        klass = arrival.klass if port == PORT_HOST else self.frame_class(port, h)
        index = len(self.local_frames)
        local = {"index": index, "data": data, "source": h.sa, "seq": None, "commit": None,
                 "ident": arrival.ident, "port": port, "klass": klass, "expects": []}
        self.local_frames.append(local)
        for egress in (PORT_A, PORT_B):
            if self.enabled(egress):
                item = self._expect(egress=egress, data=wildcard_seq(pad60(insert_hsr(data, 0, 0))),
                                    ingress=port, klass=klass, ident=arrival.ident, local=index)
                local["expects"].append(book(item))
        return local

    def _commit(self, local):
        seq = self.seq_counter
        self.seq_counter = (self.seq_counter + 1) % SEQ_MOD
        local["seq"] = seq
        for item in local["expects"]:
            item.data = pad60(insert_hsr(local["data"], item.egress, seq))
            item.key = ("local", local["index"])
        self.table.mark(local["source"], seq)

    # event loop ----------------------------------------------------------------
    def run(self, ring=(), streams=(), commits=(), writes=(), resets=(), inits=(), departures=None):
        """Process every transaction in cycle order and return the expected egress frames.

        commits holds (cycle, local index) pairs: the cycle a ring egress first committed
        to each local frame, which the scheduler decides and the model takes as given.
        departures maps the book key of each copy seen at an egress to its (first, last)
        cycle there. With it the model books queue charges and decides tail drops, and
        without it every ring copy is admitted.
        """
        self.departures = departures
        events = []
        for arrival in ring:
            h = parse(arrival.data[:-4]) if len(arrival.data) >= 18 else None
            header = arrival.start + (1 if h is not None and h.vlan else 0)
            events.append((header, 1, arrival, "header"))
            events.append((arrival.end, 0, arrival, "end"))
        for arrival in streams:
            events.append((arrival.end, 2, arrival, "stream"))
        for cycle, index in commits:
            events.append((cycle, 3, index, "commit"))
        for cycle in resets:
            events.append((cycle, -3, None, "reset"))
        for cycle in inits:
            events.append((cycle, -2, None, "init"))
        for cycle, offset, value, strb in writes:
            events.append((cycle, -1, (offset, value, strb), "write"))
        events.sort(key=lambda e: (e[0], e[1]))

        records = {}
        position = 0
        while position < len(events):
            time, rank = events[position][0], events[position][1]
            group = []
            while position < len(events) and events[position][:2] == (time, rank):
                group.append(events[position])
                position += 1
            self.table.age(time, self.regs[REG["AGING"]] & 0xFFFF)
            if rank == 1:
                group = self._order_headers(group)
            for _, _, item, what in group:
                if what == "reset":
                    for item in self.expected:
                        if item.deadline is None:
                            item.required = False
                            item.deadline = time + 2
                    for local in self.local_frames:
                        local["lost"] = True
                    self.reset()
                    records.clear()
                elif what == "write":
                    self.write(*item)
                elif what == "init":
                    self.finish_init()
                elif what == "header":
                    records[id(item)] = self._ring_header(item)
                elif what == "end":
                    record = records.get(id(item))
                    if record is not None and record["state"] == "held":
                        self._holder_end(record)
                    self._ring_end(item, record)
                elif what == "stream":
                    self._stream_frame(item)
                elif what == "commit":
                    if (item < len(self.local_frames) and self.local_frames[item]["seq"] is None
                            and not self.local_frames[item].get("lost")):
                        self._commit(self.local_frames[item])
        for local in self.local_frames:
            if local["seq"] is None:
                for item in local["expects"]:
                    item.key = ("local", local["index"])
        return self.expected

    @staticmethod
    def _order_headers(group):
        """Headers ending in one cycle: for one source the older number first, then A."""
        def key(event):
            arrival = event[2]
            h = parse(arrival.data[:-4]) if len(arrival.data) >= 18 else None
            return h, arrival.port

        ordered = sorted(group, key=lambda e: e[2].port)
        for i in range(len(ordered)):
            for j in range(i + 1, len(ordered)):
                hi, _ = key(ordered[i])
                hj, _ = key(ordered[j])
                if hi is None or hj is None or not hi.hsr or not hj.hsr or hi.sa != hj.sa:
                    continue
                if hi.seq != hj.seq and 1 <= seq_ahead(hi.seq, hj.seq) <= 32767:
                    ordered[i], ordered[j] = ordered[j], ordered[i]
        return ordered
