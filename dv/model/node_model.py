# =============================================================================
# node_model.py : transaction-level reference model of the node
# =============================================================================
import struct
import zlib
from dataclasses import dataclass, field

import fwd_model as fm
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
STREAM_BEAT = 4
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
CNT_NO_TRAILER = 14
CNT_WINDOW_RESTART = 15
COUNTER_NAMES = ("TX", "RX", "UNIQUE", "DUPLICATE", "WRONG_LAN", "FCS_ERROR", "RUNT",
                 "OVERSIZE", "STALE", "UNTAGGED", "OWN", "BAD_PREAMBLE", "SUPPRESSED", "LENGTH_ERROR",
                 "NO_TRAILER", "WINDOW_RESTART")
NCOUNT = len(COUNTER_NAMES)

IRQ_INIT_DONE = 0
IRQ_TS_NOT_EMPTY = 1
IRQ_TS_OVERFLOW = 2
IRQ_EVICT = 3
IRQ_TAIL_DROP = 4
IRQ_IGNORED_WRITE = 13

STATUS_INIT_DONE = 1 << 0
STATUS_SWEEP = 1 << 1
STATUS_IGNORED = 1 << 2

# operating modes (CTRL bits 6:4)
MODE_DANH = fm.MODE_DANH
MODE_DANP = fm.MODE_DANP
MODE_REDBOX_SAN = fm.MODE_REDBOX_SAN
MODE_REDBOX_PRP = fm.MODE_REDBOX_PRP
MODE_QUADBOX = fm.MODE_QUADBOX

# PRP redundancy control trailer
TRAILER_BYTES = 6
TRAILER_SUFFIX = 0x88FB
TRAILER_PAD_TO = 54
LAN_A = fm.LAN_A
LAN_B = fm.LAN_B

# Ring admission falls after the header is in (byte 32) and before the first
# data may leave an idle egress (section 3.5), counted from the Start.
ADMIT_EARLIEST = 10
ADMIT_LATEST = 48

# a stream frame is admitted within this many cycles of its last beat
STREAM_ADMIT = 64

# DANP LAN LOOKUP: arrival after the Start, 8 + floor((L - 5) / 4) cycles for L bytes with FCS,
# and the longest wait from arrival to issue (sections 3.5 and 6.1)
DANP_LOOKUP = 8
DANP_WINDOW = 5

# a copy discarded without being sent leaves its queue within this many cycles of its end
DISCARD_CYCLES = 200

# A ring egress finishes a frame it took off its queue before a disable took effect, and that
# frame can start on the pins up to this many cycles after the write.
DISABLE_START = 63

# A port enable written over AXI4-Lite takes effect between the write's issue and its response,
# which the testbench records, so a frame starting this many cycles before the response may fall
# on either side of it.
ENABLE_MARGIN = 16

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
        Register("VERSION",         0x0004, "RO",  0x00030000, 0xFFFFFFFF),
        Register("STATUS",          0x0008, "RO",  0x00000000, 0x00000007),
        Register("CTRL",            0x000C, "RW",  0x00000000, 0x0000007F),
        Register("OWN_MAC_LO",      0x0010, "RW",  0x00000000, 0xFFFFFFFF),
        Register("OWN_MAC_HI",      0x0014, "RW",  0x00000000, 0x0000FFFF),
        Register("MAX_LEN",         0x0018, "RW",  0x000005F8, 0x00003FFF),
        Register("AGING",           0x001C, "RW",  0x00000774, 0x0000FFFF),
        Register("SUPPRESS_AGE",    0x0020, "RW",  0x00000400, 0x0000FFFF),
        Register("SPECIAL_CLASS",   0x0024, "RW",  0x00000077, 0x00000077),
        Register("BUF_FREE",        0x0028, "RO",  0x00000000, 0x0FFF0FFF),
        Register("PRP_CFG",         0x002C, "RW",  0x00000010, 0x00000073),
        Register("SKEW_TIME",       0x0030, "RW",  0x00000008, 0x0000FFFF),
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
    for e, row in enumerate(sm.reset_queues()):
        for c, (reserve, limit) in enumerate(row):
            regs.append(Register("QUEUE%d_%d" % (e, c), 0x0100 + 0x20 * e + 4 * c, "RW",
                                 limit << 16 | reserve, 0x0FFF0FFF))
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
        Register("IRQ_STATUS",       0x0300, "W1C", 0, 0x00007FFF),
        Register("IRQ_ENABLE",       0x0304, "RW",  0, 0x00007FFF),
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
    """Tagged frame with its path and sequence number cleared, for matching before numbering.

    A frame with a valid PRP trailer has the trailer's number cleared instead."""
    h = parse(data)
    if h is None:
        return bytes(data)
    out = bytearray(data)
    if not h.hsr:
        if trailer_of(data) is not None:
            out[-6] = 0
            out[-5] = 0
        return bytes(out)
    offset = h.hsr_offset
    out[offset + 2] &= 0x0F
    out[offset + 4] = 0
    out[offset + 5] = 0
    return bytes(out)


@dataclass
class Trailer:
    seq: int
    lan: int
    size: int


def trailer_size(data):
    """LSDU size a trailer must carry: length without FCS less 14, or 18 with a VLAN tag."""
    vlan = len(data) >= 14 and struct.unpack(">H", data[12:14])[0] == ETYPE_VLAN
    return len(data) - (18 if vlan else 14)


def trailer_of(data):
    """The valid redundancy control trailer at the end of a frame without FCS, or None."""
    if len(data) < 14 + TRAILER_BYTES:
        return None
    seq, word, suffix = struct.unpack(">HHH", data[-6:])
    if suffix != TRAILER_SUFFIX or (word & 0xFFF) != trailer_size(data) & 0xFFF:
        return None
    return Trailer(seq=seq, lan=word >> 12, size=word & 0xFFF)


def append_trailer(data, seq, lan):
    """Trailer after the last byte, the frame first padded with zeros to 54 bytes."""
    body = bytes(data) + bytes(max(0, TRAILER_PAD_TO - len(data)))
    size = trailer_size(body + bytes(TRAILER_BYTES))
    return body + struct.pack(">HHH", seq & 0xFFFF, ((lan & 0xF) << 12) | (size & 0xFFF), TRAILER_SUFFIX)


def strip_trailer(data):
    """The frame without its last six bytes, padding before the trailer kept."""
    return bytes(data[:-TRAILER_BYTES])


def frame_seq(data):
    """Sequence number of an HSR tag, else of a valid trailer, else None."""
    h = parse(data)
    if h is not None and h.hsr:
        return h.seq
    trailer = trailer_of(data)
    return trailer.seq if trailer is not None else None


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
    # lane of the Start in its cycle
    lane: int = 0

    @property
    def sfd(self):
        """Cycle and lane of the SFD, seven bytes after the Start."""
        position = 4 * self.start + self.lane + 7
        return position // 4, position % 4


def danp_lookup_arrival(arrival):
    """Cycle at which a DANP LAN frame's LOOKUP reaches the duplicate table."""
    return arrival.start + DANP_LOOKUP + (len(arrival.data) - 5) // 4


def danp_key(arrival):
    return arrival.port, arrival.end


def danp_pairs(arrivals):
    """Good LAN frames of one source with two numbers, one on A and one on B, whose LOOKUPs arrive
    fewer than DANP_WINDOW cycles apart, as (newer, older, free). The older number is judged first
    when its LOOKUP arrives no later. When the newer one arrives first, free is set and either may be
    judged first. A port's previous LOOKUP never holds the next one here, because frames of 64 bytes
    or more end at least 16 cycles apart."""
    requests = []
    for arrival in arrivals:
        if arrival.port not in (PORT_A, PORT_B) or len(arrival.data) < 18:
            continue
        if not arrival.preamble_ok or arrival.xgmii_error or not fcs_ok(arrival.data):
            continue
        payload = bytes(arrival.data[:-4])
        h = parse(payload)
        seq = frame_seq(payload)
        if h is not None and seq is not None:
            requests.append((danp_lookup_arrival(arrival), h.sa, seq, arrival))
    requests.sort(key=lambda r: r[0])
    pairs = []
    for index, (cycle, source, seq, arrival) in enumerate(requests):
        for later, other_source, other_seq, other in requests[index + 1:]:
            if later - cycle >= DANP_WINDOW:
                break
            if other_source != source or other.port == arrival.port or other_seq == seq:
                continue
            if 1 <= seq_ahead(seq, other_seq) <= 32767:
                pairs.append((arrival, other, later > cycle))
            else:
                pairs.append((other, arrival, False))
    return pairs


def ctrl_history(writes, resets=(), ctrl=0):
    """(cycle, CTRL before, CTRL after) of every accepted CTRL write, from ctrl; a reset returns CTRL
    to 0."""
    events = [(cycle, 0, None) for cycle in resets]
    events += [(cycle, 1, (value, strb)) for cycle, offset, value, strb in writes if offset == REG["CTRL"]]
    for cycle, _, write in sorted(events, key=lambda e: (e[0], e[1])):
        if write is None:
            ctrl = 0
            continue
        value, strb = write
        mask = 0xFF if strb & 1 else 0
        new = ((ctrl & ~mask) | (value & mask)) & REG_BY_OFFSET[REG["CTRL"]].mask
        if not fm.ctrl_write_accepted(ctrl, new):
            continue
        yield cycle, ctrl, new
        ctrl = new


def mode_writes(writes, resets=()):
    """Cycles of the accepted CTRL writes that change the mode."""
    return [cycle for cycle, old, new in ctrl_history(writes, resets) if (old ^ new) >> 4 & 7]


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
    # cycle of the first beat, when known
    start: object = None
    # A frame open at a mode write ends there. written is the cycle of that write and head the
    # most bytes that the port can have taken before it.
    written: object = None
    head: int = 0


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
    decided: object = None
    maybe: bool = False
    swept: bool = False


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
    interlink: set = field(default_factory=set)


class AgingMargin(Exception):
    """A lookup fell where the entry may or may not have aged out."""


class SkewMargin(Exception):
    """A number outside the window fell where the skew-time rule may or may not restart it."""


class AdmissionMargin(Exception):
    """A frame's outcome depends on admission timing that the specification leaves open."""


class DuplicateTable:

    def __init__(self):
        self.entries = {}
        self.now = 0
        self.skew_units = 0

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
        """'new', 'duplicate', 'stale' or 'restart' (new by the skew-time rule)."""
        entry = self._entry(source)
        if entry is None:
            return "new"
        ahead = seq_ahead(seq, entry.top)
        if 1 <= ahead <= 32767:
            return "new"
        behind = seq_ahead(entry.top, seq)
        if behind < WINDOW:
            return "duplicate" if entry.seen.get(seq) else "new"
        return self._outside(entry, source)

    def _outside(self, entry, source):
        """Skew-time rule: stale while young, a restart once idle past SKEW_TIME + 2 units."""
        if not self.skew_units:
            return "stale"
        idle = self.now - entry.refreshed
        if idle < (self.skew_units + 1) * AGING_UNIT:
            return "stale"
        if idle >= (self.skew_units + 2) * AGING_UNIT:
            return "restart"
        raise SkewMargin("source %s looked up %d cycles after its last refresh, inside the skew-time margin"
                         % (source.hex(), idle))

    def seen_on(self, source, seq, port):
        entry = self._entry(source)
        if entry is None:
            return False
        if seq_ahead(entry.top, seq) >= WINDOW:
            return False
        return port in entry.seen.get(seq, ())

    def seen_by_interlink(self, source, seq):
        entry = self._entry(source)
        return (entry is not None and seq_ahead(entry.top, seq) < WINDOW
                and seq in entry.interlink)

    def node_sent(self, source):
        entry = self._entry(source)
        return entry is not None and entry.node_sent

    def _slide(self, entry, seq):
        entry.top = seq
        entry.seen = {s: p for s, p in entry.seen.items() if seq_ahead(seq, s) < WINDOW}
        entry.interlink = {s for s in entry.interlink if seq_ahead(seq, s) < WINDOW}

    def record(self, source, seq, ports, restart=False):
        """A number entering the table; a stale number changes nothing and refreshes nothing."""
        entry = self._entry(source)
        if entry is None:
            entry = DupEntry(top=seq)
            self.entries[source] = entry
        ahead = seq_ahead(seq, entry.top)
        if restart and not 1 <= ahead <= 32767 and seq_ahead(entry.top, seq) >= WINDOW:
            entry.top = seq
            entry.seen = {}
            entry.interlink = set()
        elif 1 <= ahead <= 32767:
            self._slide(entry, seq)
        elif seq_ahead(entry.top, seq) >= WINDOW:
            return entry
        entry.refreshed = self.now
        entry.seen.setdefault(seq, set()).update(ports)
        return entry

    def mark(self, source, seq):
        entry = self.record(source, seq, (PORT_A, PORT_B))
        entry.node_sent = True

    def record_interlink(self, source, seq, restart=False):
        """An interlink frame sent into the ring: both paths recorded, as MARK."""
        entry = self.record(source, seq, (PORT_A, PORT_B), restart)
        entry.node_sent = True
        entry.interlink.add(seq)


# -----------------------------------------------------------------------------
# Node model
# -----------------------------------------------------------------------------
class NodeModel:
    # None judges DANP LAN frames in the order of their ends; a dict, by danp_key of the older
    # frame, orders them by LOOKUP arrival with its choice where the order is free (default older)
    danp_choice = None

    def __init__(self):
        self.expected = []
        self.local_frames = []
        self.order = 0
        self.departures = None
        self.streams_seen = 0
        self.now = 0
        self.maybe = False
        self.override = 0
        self.decided_at = None
        self.edges = []
        self.offered = ()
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
        self._clear_tables()
        self.init_done = False
        self.interlink_holds = 0
        self.sweep = None
        self.disabled_at = {}

    def _clear_tables(self):
        # frames judged before a sweep keep the old epoch and never enter the swept table
        self.epoch = getattr(self, "epoch", 0) + 1
        self.table = DuplicateTable()
        self.pending = {}
        self.failed_copies = {}
        self.il_held = {}
        self.in_flight = {}

    def finish_init(self):
        """STATUS bit 0 rises: after reset, or at the end of the sweep that a mode change starts."""
        self.init_done = True
        self.regs[REG["STATUS"]] = (self.regs[REG["STATUS"]] | STATUS_INIT_DONE) & ~STATUS_SWEEP
        self.regs[REG["BUF_FREE"]] = sm.NCELL << 16 | sm.NCELL
        self.regs[REG["IRQ_STATUS"]] |= 1 << IRQ_INIT_DONE
        if self.sweep is not None:
            self._discard_queued(*self.sweep)
            self.sweep = None

    def _discard_queued(self, written, disabled):
        """Every copy decided before the sweep ends and not already leaving at the mode write is
        taken off its queue unsent and counted as a tail drop of its egress and class.

        A ring egress sends nothing once disabled, so its copies must have started by then. A stream
        egress listed in offered had a first beat waiting at the write, and its earliest later copy
        counts as leaving. Without observed departures a copy leaves as soon as it is decided.

        The transparent clock, which this model leaves to its own, drops an orphan PTP message at
        the ring egress, so a ring-to-ring PTP copy never seen may have gone that way. It stays an
        optional copy and counts as a discard at most once."""
        done = self.now
        old = [x for x in self.expected if x.deadline is None and not x.swept
               and x.decided is not None and x.decided <= done]
        offered = {egress for cycle, egress in self.offered if cycle == written}
        departures = self.departures
        waiting = {}
        discarded = set()
        for item in old:
            item.swept = True
            limit = written
            if item.egress in (PORT_A, PORT_B):
                limit = min(written, disabled.get(item.egress, written) + DISABLE_START)
            if departures is None:
                seen = (item.decided, item.decided)
            else:
                seen = departures.get(book_key(item))
            if seen is not None and seen[0] <= limit:
                continue
            if seen is None and departures is not None and self._tc_copy(item):
                item.required = False
                self.drops[item.egress][item.klass].add(0, 1)
                continue
            if departures is not None and seen is not None and item.egress in offered:
                best = waiting.get(item.egress)
                if best is None or seen[0] < departures[book_key(best)][0]:
                    waiting[item.egress] = item
            discarded.add(id(item))
        for item in waiting.values():
            discarded.discard(id(item))
        kept = []
        for item in self.expected:
            if id(item) not in discarded:
                kept.append(item)
                continue
            surely = item.required and not item.maybe
            self.drops[item.egress][item.klass].add(1 if surely else 0, 1)
            if surely:
                self.regs[REG["IRQ_STATUS"]] |= 1 << IRQ_TAIL_DROP
        self.expected = kept

        # every queue is empty when STATUS bit 0 rises
        for entry in self.book.entries:
            if entry.depart[1] > done:
                entry.depart = (min(entry.depart[0], done), done)
        self.book.resort()

    def _flush_disabled(self, egress):
        """A disabled ring port finishes the frame it is sending. Every copy queued for it that has
        not started by the write is taken off unsent and counted as a tail drop of its class, as
        at a mode sweep. Without observed departures every copy leaves as soon as it is decided."""
        departures = self.departures
        if departures is None:
            return
        done = self.now
        kept = []
        for item in self.expected:
            queued = (item.egress == egress and item.deadline is None and not item.swept
                      and item.decided is not None and item.decided <= done)
            if queued:
                # judged here once, so a later mode sweep leaves it alone
                item.swept = True
            seen = departures.get(book_key(item)) if queued else None
            if not queued or (seen is not None and seen[0] <= done + DISABLE_START):
                kept.append(item)
                continue
            if seen is None and self._tc_copy(item):
                item.required = False
                self.drops[egress][item.klass].add(0, 1)
                kept.append(item)
                continue
            surely = item.required and not item.maybe
            self.drops[egress][item.klass].add(1 if surely else 0, 1)
            if surely:
                self.regs[REG["IRQ_STATUS"]] |= 1 << IRQ_TAIL_DROP
        self.expected = kept
        for entry in self.book.entries:
            if entry.egress == egress and entry.depart[1] > done:
                entry.depart = (min(entry.depart[0], done), done)

    @staticmethod
    def _tc_copy(item):
        h = parse(item.data)
        return (h is not None and h.ptp and item.ingress in (PORT_A, PORT_B)
                and item.egress in (PORT_A, PORT_B))

    def _write_ctrl(self, value):
        """CTRL write rule: a mode change only while every port is disabled; a change sweeps the tables."""
        old = self.regs[REG["CTRL"]]
        if not fm.ctrl_write_accepted(old, value):
            self.regs[REG["STATUS"]] |= STATUS_IGNORED
            self.regs[REG["IRQ_STATUS"]] |= 1 << IRQ_IGNORED_WRITE
            return
        self.regs[REG["CTRL"]] = value
        self.regs[REG["STATUS"]] &= ~STATUS_IGNORED
        for port in range(4):
            if old >> port & 1 and not value >> port & 1:
                self.disabled_at[port] = self.now
                if port in (PORT_A, PORT_B) and not (value ^ old) >> 4 & 7:
                    self._flush_disabled(port)
            elif value >> port & 1:
                self.disabled_at.pop(port, None)
        if (value ^ old) >> 4 & 7:
            self.regs[REG["STATUS"]] = (self.regs[REG["STATUS"]] & ~STATUS_INIT_DONE) | STATUS_SWEEP
            self.init_done = False
            self._clear_tables()
            if self.sweep is None:
                self.sweep = (self.now, dict(self.disabled_at))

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
        new = ((old & ~byte_mask) | (value & byte_mask)) & reg.mask
        if offset == REG["CTRL"]:
            self._write_ctrl(new)
            return
        self.regs[offset] = new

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
        if self.maybe:
            high = low if high is None else high
            low = 0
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
        return bool((self.regs[REG["CTRL"]] | self.override) >> port & 1)

    def _ctrl_edges(self, writes, resets):
        """(cycle, port, enabled after, enables raised) of every accepted CTRL write that changes a
        port's enable."""
        edges = []
        for cycle, ctrl, new in ctrl_history(writes, resets, self.regs[REG["CTRL"]]):
            for port in range(4):
                if (ctrl ^ new) >> port & 1:
                    edges.append((cycle, port, bool(new >> port & 1), new & CTRL_ALL & ~ctrl))
        return edges

    def _boundary(self, port, cycle):
        """A frame starting at cycle on a port whose enable changes within ENABLE_MARGIN after it may
        be taken or ignored: (maybe, enables to assume) for it."""
        for edge, edge_port, now_enabled, raised in self.edges:
            if edge_port == port and cycle <= edge <= cycle + ENABLE_MARGIN:
                return True, raised if now_enabled else 0
        return False, 0

    def _disabled_inside(self, arrival):
        """A stream port disabled after a frame's first beat takes that frame to its end."""
        if arrival.start is None:
            return False
        return any(port == arrival.port and not now_enabled and arrival.start <= edge <= arrival.end
                   for edge, port, now_enabled, _ in self.edges)

    @property
    def mode(self):
        return self.regs[REG["CTRL"]] >> 4 & 7

    @property
    def trailer_keep(self):
        return bool(self.regs[REG["PRP_CFG"]] & 1)

    @property
    def redbox_lan(self):
        return LAN_B if self.regs[REG["PRP_CFG"]] >> 1 & 1 else LAN_A

    @property
    def netid(self):
        return self.regs[REG["PRP_CFG"]] >> 4 & 7

    @property
    def skew_units(self):
        return self.regs[REG["SKEW_TIME"]] & 0xFFFF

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
        if self.maybe:
            kwargs["required"] = False
        item = Expected(order=self.order, **kwargs)
        item.decided = self.now if self.decided_at is None else self.decided_at
        item.maybe = self.maybe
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
        # a PRP LAN frame is judged when it has ended
        if self.mode == MODE_DANP:
            return {"lan": True}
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
                self._pdelay_copy(arrival, h, payload, failed)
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

        # verdict, with the skew-time restart and a number held by an interlink frame
        key = (source, seq)
        verdict = self.table.classify(source, seq)
        # a restart is counted when the frame is settled as new, so a held copy does not count it
        restart = verdict == "restart"
        if restart:
            verdict = "new"
        held_by_interlink = key in self.il_held
        if held_by_interlink:
            verdict = "duplicate"

        # forwarding: never a stale frame (section 3.14)
        suppressed = self.table.seen_on(source, seq, port) or held_by_interlink
        failed_at = self.failed_copies.get((source, seq, port))
        suppress_cycles = (self.regs[REG["SUPPRESS_AGE"]] & 0xFFFF) * 1024
        if failed_at is not None and arrival.start - failed_at <= suppress_cycles:
            suppressed = True
        addressed = self.addressed_here(h)
        forward = fm.ring_forwarded(h.multicast, addressed, not suppressed, verdict == "stale",
                                    self.enabled(other))
        if suppressed:
            self._count(port, CNT_SUPPRESSED)
        elif verdict == "stale":
            self._count(port, CNT_SUPPRESSED, 0, 1)

        # delivery by mode: the interlink, or the host for a unicast to a RedBox
        netid_match = self.mode == MODE_REDBOX_PRP and fm.netid_of_path(h.path) == self.netid
        target = fm.ring_delivery(self.mode, h.multicast, addressed, netid_match)
        deliver_port = {"interlink": PORT_IL, "host": PORT_HOST}.get(target)
        if deliver_port == PORT_HOST and (h.ptp or h.sup):
            deliver_port = None
        deliverable = deliver_port is not None and not h.sup and self.enabled(deliver_port)
        first = self.pending.get(key)
        # a number held by an interlink frame makes the copy a duplicate, whatever the other copy's fate
        if first is not None and first["port"] != port and first["state"] == "new" and not held_by_interlink:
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

        # delivered copy, admitted at the decision like the others
        il_outcome = None
        if il_copy:
            il_outcome = self._admit(deliver_port, klass, charge, window, port, (deliver_port, port, ident),
                                     arrival.end)
            if il_outcome == "either":
                raise AdmissionMargin("delivered copy of %s at cycles %d..%d may or may not be tail-dropped: %s"
                                      % (ident, window[0], window[1],
                                         self.book.describe(deliver_port, klass, window, port,
                                                            self.queue_regs())))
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
                             kind=KIND_PTP if h.ptp else KIND_SUP, sfd_cycle=arrival.sfd[0],
                             sfd_lane=arrival.sfd[1], ident=ident, required=outcome == "admit")

        record = {"port": port, "state": state, "failed": failed, "deliverable": deliverable and il_outcome != "drop",
                  "payload": payload, "klass": klass, "ident": ident, "holders": [],
                  "oversize": oversize, "length_error": length_error, "cut": cut,
                  "deliver_port": deliver_port, "mode": self.mode, "start": arrival.start,
                  "restart": restart, "il_holders": [], "epoch": self.epoch}
        if state == "held":
            first["holders"].append(record)
        self.pending[key] = record
        return record

    def _pdelay_copy(self, arrival, h, payload, failed):
        """Host copy of an untagged peer-delay frame, decided at its header like an HSR frame.

        The frame states no length, so the copy is charged its own cells only if it has ended by the
        decision, and a maximum frame otherwise (section 3.7). A copy that does not fit is tail-dropped,
        and one of a frame that then fails is booked until it is discarded."""
        port = arrival.port
        if not self.enabled(PORT_HOST):
            return
        klass = self.frame_class(port, h)
        window = (arrival.start + ADMIT_EARLIEST, arrival.start + ADMIT_LATEST)
        ended = arrival.end <= window[1]
        charges = {sm.ring_charge(len(payload), 0, h.vlan, self.max_len, ended=ended),
                   sm.ring_charge(len(payload), 0, h.vlan, self.max_len, ended=False)}
        charge = (min(charges), max(charges))
        ident = arrival.ident if arrival.ident is not None else ("pdelay", port, arrival.start)
        key = (PORT_HOST, port, ident)
        outcome = self._admit(PORT_HOST, klass, charge, window, port, key, arrival.end)
        if failed or outcome == "drop":
            return
        item = self._expect(egress=PORT_HOST, data=payload, ingress=port, klass=klass, kind=KIND_PDELAY,
                            sfd_cycle=arrival.sfd[0], sfd_lane=arrival.sfd[1], ident=arrival.ident,
                            required=outcome == "admit")
        item.book = key

    def _delivered_form(self, record, data):
        """The frame as delivered: tag stripped, a trailer appended, or the tag kept."""
        mode = record["mode"]
        if mode == MODE_QUADBOX and record["deliver_port"] == PORT_IL:
            return bytes(data)
        untagged = strip_hsr(data)
        h = parse(record["payload"])
        # each PRP LAN is a PTP path of its own, so a PTP frame gets no trailer
        if mode == MODE_REDBOX_PRP and record["deliver_port"] == PORT_IL and not h.ptp:
            return append_trailer(untagged, h.seq, self.redbox_lan)
        return untagged

    # PRP LAN ingress (DANP) -------------------------------------------------------
    def _lan_frame(self, arrival):
        """A frame that ended on LAN port A or B in DANP, judged at its end."""
        port = arrival.port
        data = arrival.data
        length = len(data)
        good = fcs_ok(data) and not arrival.xgmii_error
        payload = bytes(data[:-4]) if length >= 4 else bytes(data)
        oversize = length > self.max_len
        failed = not good or oversize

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
        klass = self.frame_class(port, h)
        ident = arrival.ident if arrival.ident is not None else ("lan", port, arrival.end)
        host = dict(ingress=port, klass=klass, sfd_cycle=arrival.sfd[0], sfd_lane=arrival.sfd[1], ident=ident)
        window = (arrival.end, arrival.end + STREAM_ADMIT)
        cells = sm.cells_of(len(payload))
        charge = (cells, cells)
        trailer = trailer_of(payload)
        maybe = 0 if failed else 1

        # peer-delay and PTP frames go to the host only, every copy, and never count a trailer;
        # a PTP host copy loses its HSR tag as on a ring port, and a tagged frame to the
        # peer-delay address is an HSR frame
        pdelay = h.pdelay and not h.hsr
        if pdelay or h.ptp:
            if not failed and self.enabled(PORT_HOST):
                outcome = self._admit(PORT_HOST, klass, charge, window, port, (PORT_HOST, port, ident),
                                      arrival.end)
                if outcome != "drop":
                    data = strip_hsr(payload) if h.ptp else payload
                    self._expect(egress=PORT_HOST, data=data, kind=KIND_PDELAY if pdelay else KIND_PTP,
                                 required=outcome == "admit", **host)
            return

        if trailer is None:
            # whether a tagged frame, judged by its tag, counts as one without trailer is not settled
            self._count(port, CNT_NO_TRAILER, 0 if h.hsr else maybe, 1)
        elif trailer.lan != fm.lan_of_port(port):
            self._count(port, CNT_WRONG_LAN, maybe, 1)

        # supervision frames: every copy to the host, never to the interlink
        if h.sup:
            if trailer is not None:
                verdict = self.table.classify(h.sa, trailer.seq)
                index = CNT_DUPLICATE if verdict == "duplicate" else CNT_STALE if verdict == "stale" else CNT_UNIQUE
                self._count(port, index, 0, 1)
                if verdict == "restart":
                    self._count(port, CNT_WINDOW_RESTART, 0, 1)
                if not failed and verdict != "stale":
                    self.table.record(h.sa, trailer.seq, (port,), verdict == "restart")
            if not failed and self.enabled(PORT_HOST):
                outcome = self._admit(PORT_HOST, klass, charge, window, port, (PORT_HOST, port, ident),
                                      arrival.end)
                if outcome != "drop":
                    # whether a host copy keeps its trailer is not settled, so both forms are taken
                    other_form = [(strip_trailer(payload), False)] if trailer is not None else []
                    self._expect(egress=PORT_HOST, data=payload, kind=KIND_SUP, required=outcome == "admit",
                                 alternatives=other_form, **host)
            return

        deliverable = fm.lan_delivery(h.multicast, self.addressed_here(h)) and self.enabled(PORT_IL)
        # the number is the trailer's, or the HSR tag's for a tagged frame without a valid trailer
        seq = trailer.seq if trailer is not None else h.seq if h.hsr else None
        if seq is None:
            # no duplicate discard, delivered as it is
            if deliverable and not failed:
                outcome = self._admit(PORT_IL, klass, charge, window, port, (PORT_IL, port, ident), arrival.end)
                if outcome != "drop":
                    self._expect(egress=PORT_IL, data=payload, ingress=port, klass=klass, ident=ident,
                                 required=outcome == "admit")
            return

        verdict = self.table.classify(h.sa, seq)
        restart = verdict == "restart"
        if failed:
            for index in (CNT_UNIQUE, CNT_DUPLICATE, CNT_STALE, CNT_WINDOW_RESTART):
                self._count(port, index, 0, 1)
            return
        if restart:
            self._count(port, CNT_WINDOW_RESTART)
        if verdict == "duplicate":
            self._count(port, CNT_DUPLICATE)
            self.table.record(h.sa, seq, (port,))
            return
        if verdict == "stale":
            self._count(port, CNT_STALE)
            return
        self._count(port, CNT_UNIQUE)
        if deliverable:
            outcome = self._admit(PORT_IL, klass, charge, window, port, (PORT_IL, port, ident), arrival.end)
            if outcome == "either":
                raise AdmissionMargin("LAN frame %s at cycle %d may or may not be tail-dropped" % (ident, arrival.end))
            if outcome == "drop":
                return
            out = payload if self.trailer_keep or trailer is None else strip_trailer(payload)
            # a tagged frame without trailer: "as it is" (section 3.12) or untagged as in DANH, not settled
            other_form = [(strip_hsr(payload), False)] if trailer is None else []
            self._expect(egress=PORT_IL, data=out, ingress=port, klass=klass, ident=ident,
                         key=("deliver", h.sa, seq), alternatives=other_form)
        self.table.record(h.sa, seq, (port,), restart)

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
                       for e in self.book.live(window[0]))
            if not busy:
                outcome = "either"
        if outcome == "drop":
            self.drops[egress][klass].add(0 if self.maybe else 1, 1)
            if not self.maybe:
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
        if record.get("lan"):
            self._lan_frame(arrival)
            return
        h = parse(record["payload"])
        key = (h.sa, h.seq)
        port = record["port"]
        if self.pending.get(key) is record:
            del self.pending[key]
        # a frame judged in an earlier mode commits nothing to the table of the new one
        current = record["epoch"] == self.epoch
        if record["state"] == "held":
            self._held_copy_end(record, key, arrival.end, current)
            return
        self._settle(record, record["state"])
        # A frame judged stale queues no COMMIT, even when the window has moved past its number by
        # its end (Duplicate table datasheet, section 4).
        if not record["failed"] and current:
            if record["state"] != "stale":
                self.table.record(h.sa, h.seq, (port,), record["restart"])
        elif current:
            self.failed_copies[(h.sa, h.seq, port)] = arrival.end
        for holder in record["holders"]:
            outcome = "duplicate" if not record["failed"] else "new"
            self._settle(holder, outcome)
            if not holder["failed"] and holder.get("ended") and current:
                self.table.record(h.sa, h.seq, (holder["port"],), holder["restart"] and record["failed"])
            holder["settled"] = True
        self._interlink_fate(record, key)

    # duplicate hold -------------------------------------------------------------
    def _copy_judged(self, record):
        """A ring copy that an interlink LOOKUP waits for until its fate: judged new, or held
        behind the other port's copy, and not stale."""
        if record is None or record.get("lan") or record["state"] not in ("new", "held"):
            return
        h = parse(record["payload"])
        self.in_flight.setdefault((h.sa, h.seq), []).append(record)

    def _held_copy_end(self, record, key, end, current):
        """The fate of a copy held behind the other port's copy. It is settled by that copy, but
        its own failure still enters the suppression list and leaves the number unrecorded."""
        if record["failed"] and current:
            self.failed_copies[(key[0], key[1], record["port"])] = end
        self._interlink_fate(record, key)

    def _interlink_fate(self, record, key):
        """A ring copy's fate for the interlink frames waiting on it. The first good fate drops such
        a frame, and it is sent only when every copy it waits for has failed."""
        flying = [r for r in self.in_flight.pop(key, []) if r is not record]
        if flying:
            self.in_flight[key] = flying
        for held in record["il_holders"]:
            if held.get("settled"):
                continue
            held["waiting"] = [r for r in held["waiting"] if r is not record]
            if not record["failed"]:
                self._count(PORT_IL, CNT_DUPLICATE)
            elif held["waiting"]:
                continue
            else:
                if held["restart"]:
                    self._count(PORT_IL, CNT_WINDOW_RESTART)
                self._inject(held)
            held["settled"] = True
            if self.il_held.get(key) is held:
                del self.il_held[key]

    def _settle(self, record, outcome):
        # a delivered copy is queued at the frame's decision, although its fate comes at the end
        outer = self.maybe, self.decided_at
        self.maybe = outer[0] or bool(record.get("maybe"))
        self.decided_at = record.get("decided")
        try:
            self._settle_record(record, outcome)
        finally:
            self.maybe, self.decided_at = outer

    def _settle_record(self, record, outcome):
        port = record["port"]
        failed = record["failed"]
        index = {"new": CNT_UNIQUE, "duplicate": CNT_DUPLICATE, "stale": CNT_STALE}[outcome]
        self._count(port, index, 0 if failed else 1, 1)
        if outcome == "new" and record["restart"]:
            self._count(port, CNT_WINDOW_RESTART, 0 if failed else 1, 1)
        if outcome != "new" or not record["deliverable"]:
            return
        egress = record["deliver_port"]
        extra = {}
        if egress == PORT_HOST:
            extra = dict(kind=KIND_OTHER, sfd_cycle=record["start"] + 1, sfd_lane=3)
        if record["length_error"]:
            item = self._expect(egress=egress, data=self._delivered_form(record, record["cut"]), bad=True,
                                required=False, ingress=port, klass=record["klass"], ident=record["ident"],
                                prefix_ok=record["state"] == "held", **extra)
            item.length_error = True
        elif not failed:
            h = parse(record["payload"])
            self._expect(egress=egress, data=self._delivered_form(record, record["payload"]), ingress=port,
                         klass=record["klass"], ident=record["ident"], key=("deliver", h.sa, h.seq), **extra)
        elif record["state"] != "held" and egress == PORT_IL:
            self._expect(egress=egress, data=self._delivered_form(record, record["payload"]), required=False,
                         bad=True, ingress=port, klass=record["klass"], ident=record["ident"],
                         prefix_ok=record["oversize"])

    def _holder_end(self, record):
        record["ended"] = True
        if record.get("settled") and not record["failed"] and record["epoch"] == self.epoch:
            h = parse(record["payload"])
            self.table.record(h.sa, h.seq, (record["port"],))

    # stream ingress ------------------------------------------------------------
    def _cut_at_write(self, arrival):
        """A stream frame open at a mode write is cut there, its rest dropped after the sweep."""
        port = arrival.port
        limit = max(self.max_len - 4, 0)
        self._count(port, CNT_RX)
        if len(arrival.data) <= limit or arrival.head <= limit:
            self._count(port, CNT_BAD_PREAMBLE)
            return

        # The beats before the write may already have passed the limit, which ends the frame as
        # oversize there. The testbench knows only a bound on them, so either count may stand.
        self._count(port, CNT_OVERSIZE, 0, 1)
        self._count(port, CNT_BAD_PREAMBLE, 0, 1)

    def _stream_frame(self, arrival):
        port = arrival.port
        data = bytes(arrival.data)
        if arrival.written is not None:
            self._cut_at_write(arrival)
            return None
        if not self.init_done or not self.enabled(port):
            return None

        # A frame ends as oversize at the beat that passes the limit, before any later tlast or
        # start beat is seen. Only a tlast beat that passes it itself can still carry the bad-frame bit.
        limit = max(self.max_len - 4, 0)
        if len(data) > limit:
            passed_on_last = not arrival.cut and (len(data) - 1) // STREAM_BEAT == limit // STREAM_BEAT
            if not (passed_on_last and arrival.bad):
                self._count(port, CNT_RX)
                self._count(port, CNT_OVERSIZE)
                return

        if arrival.cut:
            self._count(port, CNT_RX, 0, 1)
            self._count(port, CNT_BAD_PREAMBLE)
            return
        self._count(port, CNT_RX)
        if arrival.bad:
            self._count(port, CNT_FCS_ERROR)
            # whether a bad interlink frame also counts as untagged or by its trailer is not settled
            h = parse(data) if port == PORT_IL and len(data) >= MIN_STREAM_FRAME else None
            if h is not None and self.mode == MODE_QUADBOX and not h.hsr:
                self._count(port, CNT_UNTAGGED, 0, 1)
            if h is not None and self.mode == MODE_REDBOX_PRP and not (h.ptp or h.pdelay):
                trailer = trailer_of(data)
                index = CNT_NO_TRAILER if trailer is None else CNT_WRONG_LAN
                if trailer is None or trailer.lan != self.redbox_lan:
                    self._count(port, index, 0, 1)
            return
        if len(data) < MIN_STREAM_FRAME:
            self._count(port, CNT_RUNT)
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
        if port == PORT_HOST:
            rule = fm.host_redundant_rule(self.mode, h.ptp)
        else:
            trailer = trailer_of(data) if self.mode == MODE_REDBOX_PRP else None
            if self.mode == MODE_REDBOX_PRP:
                if trailer is not None and trailer.lan != self.redbox_lan:
                    self._count(port, CNT_WRONG_LAN)
                elif trailer is None and not (h.ptp or h.pdelay):
                    self._count(port, CNT_NO_TRAILER)
            rule = fm.interlink_rule(self.mode, h.hsr, trailer is not None, h.ptp)
            if rule == "untagged":
                self._count(port, CNT_UNTAGGED)
                return
            if rule in ("trailer", "tagged"):
                seq = trailer.seq if rule == "trailer" else h.seq
                held = {"data": data, "seq": seq, "source": h.sa, "rule": rule, "klass": klass,
                        "ident": arrival.ident, "book": book, "trailer": trailer}
                self._interlink_lookup(held)
                return
        if rule == "plain":
            # PTP in DANP: both LANs without a trailer or a number
            for egress in (PORT_A, PORT_B):
                if self.enabled(egress):
                    book(self._expect(egress=egress, data=pad60(data), ingress=port, klass=klass,
                                      ident=arrival.ident))
            return
        index = len(self.local_frames)
        local = {"index": index, "data": data, "source": h.sa, "seq": None, "commit": None,
                 "ident": arrival.ident, "port": port, "klass": klass, "expects": [], "form": rule}
        self.local_frames.append(local)
        for egress in (PORT_A, PORT_B):
            if self.enabled(egress):
                item = self._expect(egress=egress, data=wildcard_seq(self._local_form(local, egress, 0)),
                                    ingress=port, klass=klass, ident=arrival.ident, local=index)
                local["expects"].append(book(item))
        return local

    @staticmethod
    def _local_form(local, egress, seq):
        if local["form"] == "prp":
            return append_trailer(local["data"], seq, fm.lan_of_port(egress))
        return pad60(insert_hsr(local["data"], egress, seq))

    def _commit(self, local):
        seq = self.seq_counter
        self.seq_counter = (self.seq_counter + 1) % SEQ_MOD
        local["seq"] = seq
        for item in local["expects"]:
            item.data = self._local_form(local, item.egress, seq)
            item.key = ("local", local["index"])
        self.table.mark(local["source"], seq)

    def _interlink_lookup(self, held):
        """Interlink LOOKUP of a trailer frame (HSR-PRP RedBox) or a tagged frame (QuadBox)."""
        # frames of one ingress and class leave in the order they arrived (section 3.6), so a frame
        # sent once its ring copy has failed keeps the place of its own end
        self.order += 1
        held["place"] = self.order
        key = (held["source"], held["seq"])
        if key in self.il_held:
            # an earlier interlink frame of the number still waits for a ring copy's fate
            self._count(PORT_IL, CNT_DUPLICATE)
            return
        verdict = self.table.classify(held["source"], held["seq"])
        if verdict == "duplicate":
            self._count(PORT_IL, CNT_DUPLICATE)
            return
        if verdict == "stale":
            self._count(PORT_IL, CNT_STALE)
            return
        held["restart"] = verdict == "restart"
        if self.in_flight.get(key):
            self._hold_interlink(held, key)
            return
        if held["restart"]:
            self._count(PORT_IL, CNT_WINDOW_RESTART)
        self._inject(held)

    def _hold_interlink(self, held, key):
        """Every ring copy of the number still in flight, a held one included, must fail before
        the interlink frame is sent (Duplicate table datasheet, section 6.5)."""
        held["waiting"] = list(self.in_flight[key])
        for record in held["waiting"]:
            record["il_holders"].append(held)
        self.il_held[key] = held
        self.interlink_holds += 1

    def _inject(self, held):
        """An interlink frame judged new goes to both ring ports and takes both paths of its number."""
        # whether an interlink frame judged new counts in UNIQUE is not settled
        self._count(PORT_IL, CNT_UNIQUE, 0, 1)
        data = held["data"]
        alternatives = []
        if held["rule"] == "trailer":
            body = strip_trailer(data)
            lan_b = self.redbox_lan == LAN_B
            out = pad60(insert_hsr(body, fm.prp_path_field(self.netid, lan_b), held["seq"]))
            # LanId of the path field: the RedBox's LAN, or that of a trailer from the other LAN
            if held["trailer"].lan in (LAN_A, LAN_B) and (held["trailer"].lan == LAN_B) != lan_b:
                other = fm.prp_path_field(self.netid, held["trailer"].lan == LAN_B)
                alternatives = [(pad60(insert_hsr(body, other, held["seq"])), False)]
        else:
            out = pad60(data)
        for egress in (PORT_A, PORT_B):
            if self.enabled(egress):
                item = self._expect(egress=egress, data=out, ingress=PORT_IL, klass=held["klass"],
                                    ident=held["ident"], alternatives=list(alternatives))
                item.order = held.get("place", item.order)
                held["book"](item)
        self.table.record_interlink(held["source"], held["seq"], held.get("restart", False))

    # event loop ----------------------------------------------------------------
    def run(self, ring=(), streams=(), commits=(), writes=(), resets=(), inits=(), departures=None, offered=()):
        """Process every transaction in cycle order and return the expected egress frames.

        commits holds (cycle, local index) pairs: the cycle a ring egress first committed
        to each local frame, which the scheduler decides and the model takes as given.
        departures maps the book key of each copy seen at an egress to its (first, last)
        cycle there. With it the model books queue charges and decides tail drops, and
        without it every ring copy is admitted. offered holds (cycle, egress) for a stream egress
        whose first beat was waiting on the handshake at the mode write of that cycle.
        """
        self.departures = departures
        self.offered = tuple(offered)
        self.edges = self._ctrl_edges(writes, resets)
        events = []
        for arrival in ring:
            h = parse(arrival.data[:-4]) if len(arrival.data) >= 18 else None
            header = arrival.start + (1 if h is not None and h.vlan else 0)
            events.append((header, 1, arrival, "header"))
            events.append((arrival.end, 0, arrival, "end"))
        for arrival in streams:
            cycle = arrival.end if arrival.written is None else arrival.written
            events.append((cycle, 2, arrival, "stream"))
        for cycle, index in commits:
            events.append((cycle, 3, index, "commit"))
        for cycle in resets:
            events.append((cycle, -3, None, "reset"))
        for cycle in inits:
            events.append((cycle, -2, None, "init"))
        for cycle, offset, value, strb in writes:
            events.append((cycle, -1, (offset, value, strb), "write"))
        events = self._schedule(events)

        records = {}
        position = 0
        while position < len(events):
            time, rank = events[position][0], events[position][1]
            group = []
            while position < len(events) and events[position][:2] == (time, rank):
                group.append(events[position])
                position += 1
            self.now = time
            self.table.age(time, self.regs[REG["AGING"]] & 0xFFFF)
            self.table.skew_units = self.skew_units
            if rank == 1 or (rank == 0 and self.mode == MODE_DANP):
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
                    self.maybe, self.override = self._boundary(item.port, item.start)
                    record = self._ring_header(item)
                    if record is not None:
                        record["maybe"] = self.maybe
                        record["decided"] = time
                        self._copy_judged(record)
                    records[id(item)] = record
                    self.maybe, self.override = False, 0
                elif what == "end":
                    record = records.get(id(item))
                    self.maybe = bool(record is not None and record.get("maybe"))
                    if record is not None and record.get("state") == "held":
                        self._holder_end(record)
                    self._ring_end(item, record)
                    self.maybe = False
                elif what == "stream":
                    # a frame taken on a stream port was surely taken, whatever the recorded enable
                    _, self.override = self._boundary(item.port, item.end)
                    if self._disabled_inside(item):
                        self.override |= 1 << item.port
                    self._stream_frame(item)
                    self.override = 0
                elif what == "commit":
                    if (item < len(self.local_frames) and self.local_frames[item]["seq"] is None
                            and not self.local_frames[item].get("lost")):
                        self._commit(self.local_frames[item])
        for local in self.local_frames:
            if local["seq"] is None:
                for item in local["expects"]:
                    item.key = ("local", local["index"])
        return self.expected

    def _schedule(self, events):
        """Events in processing order, by cycle and then by kind."""
        events = sorted(events, key=lambda e: (e[0], e[1]))
        if self.danp_choice is not None:
            events = self._danp_order(events)
        return events

    def _danp_order(self, events):
        """The ends of a DANP pair of numbers from A and B put in their order of judgement, the later
        of the two moved just behind the earlier. Only for a run in DANP."""
        position = {id(e[2]): n for n, e in enumerate(events) if e[3] == "end"}
        moved = list(events)
        for newer, older, free in danp_pairs([e[2] for e in events if e[3] == "end"]):
            older_first = self.danp_choice.get(danp_key(older), True) if free else True
            first, second = (older, newer) if older_first else (newer, older)
            early = moved[position[id(first)]][:2]
            late = moved[position[id(second)]][:2]
            # ends in one cycle are judged older first
            if early < late or (early == late and older_first):
                continue
            _, _, item, what = moved[position[id(second)]]
            moved[position[id(second)]] = (early[0], early[1] + 0.1, item, what)
        return sorted(moved, key=lambda e: (e[0], e[1]))

    @staticmethod
    def _order_headers(group):
        """Judgements falling in one cycle: for one source the older number first, then A.

        Headers carry the HSR tag's number, the ends of PRP LAN frames the trailer's."""
        def key(event):
            arrival = event[2]
            if len(arrival.data) < 18:
                return None
            h = parse(arrival.data[:-4])
            seq = frame_seq(arrival.data[:-4])
            return None if h is None or seq is None else (h.sa, seq)

        ordered = sorted(group, key=lambda e: e[2].port)
        for i in range(len(ordered)):
            for j in range(i + 1, len(ordered)):
                ki = key(ordered[i])
                kj = key(ordered[j])
                if ki is None or kj is None or ki[0] != kj[0]:
                    continue
                if ki[1] != kj[1] and 1 <= seq_ahead(ki[1], kj[1]) <= 32767:
                    ordered[i], ordered[j] = ordered[j], ordered[i]
        return ordered
