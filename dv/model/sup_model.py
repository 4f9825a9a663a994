# =============================================================================
# sup_model.py : supervision frames and node table
# =============================================================================
import struct
from dataclasses import dataclass, field

# -----------------------------------------------------------------------------
# Registers, counters and interrupts
# -----------------------------------------------------------------------------
SUP_CTRL = 0x0900
SUP_INTERVAL = 0x0904
SUP_UNIT = 0x0908
SUP_FORGET = 0x090C
SUP_BREAK = 0x0910
SUP_SWEEP = 0x0914
NODE_INDEX = 0x0918
NODE_INFO = 0x091C
NODE_MAC_LO = 0x0920
NODE_SEEN = 0x0924
NODE_COUNT = 0x0928
SUP_STATUS = 0x092C
SUP_TIME = 0x0930
SUP_SEQ = 0x0934

CTRL_TRANSMIT = 1 << 0
CTRL_TABLE = 1 << 1
CTRL_PROXY = 1 << 2
CTRL_DEST_SHIFT = 8

SUP_TX = 0
SUP_RX = 1
SUP_MALFORMED = 2
NODE_FULL = 3
RING_BREAK = 4
LEARN_DROP = 5
COUNTER_NAMES = ("SUP_TX", "SUP_RX", "SUP_MALFORMED", "NODE_FULL", "RING_BREAK", "LEARN_DROP")

IRQ_RING_BREAK = 1 << 10
IRQ_NODE_FULL = 1 << 14

INFO_VALID = 1 << 16
INFO_PROXY = 1 << 17
INFO_ONE_PATH = 1 << 18
INFO_LATCHED = 1 << 31
READ_LIMIT = 64


def counter_offset(index):
    return 0x1880 + 8 * index


# -----------------------------------------------------------------------------
# Modes and frame constants
# -----------------------------------------------------------------------------
MODE_DANH = 0
MODE_DANP = 1
MODE_REDBOX_SAN = 2
MODE_REDBOX_PRP = 3
MODE_QUADBOX = 4
MODES = (MODE_DANH, MODE_DANP, MODE_REDBOX_SAN, MODE_REDBOX_PRP, MODE_QUADBOX)
REDBOX_MODES = (MODE_REDBOX_SAN, MODE_REDBOX_PRP)

PORT_A = 0
PORT_B = 1

ETYPE_VLAN = 0x8100
ETYPE_HSR = 0x892F
ETYPE_SUP = 0x88FB
DEST_PREFIX = bytes.fromhex("01154E0001")
TLV_PRP = 20
TLV_HSR = 23
TLV_REDBOX = 30
TLV_END = 0
TLV_MAC_LENGTH = 6
SUP_VERSION = 1
LAN_ID = (0xA, 0xB)

MIN_FRAME = 60
PRP_PAD = 54
SEQ_MOD = 1 << 16
TIME_MOD = 1 << 16

SETS = 64
WAYS = 4
ENTRIES = SETS * WAYS
WALK_STEPS = 256


# -----------------------------------------------------------------------------
# Addresses
# -----------------------------------------------------------------------------
def mac_int(mac):
    if isinstance(mac, int):
        return mac
    if isinstance(mac, str):
        return int(mac.replace(":", "").replace("-", ""), 16)
    return int.from_bytes(bytes(mac), "big")


def mac_bytes(mac):
    return mac_int(mac).to_bytes(6, "big")


def set_of(mac):
    """Set index: exclusive or of the eight 6-bit groups of the address."""
    value = mac_int(mac)
    index = 0
    for group in range(8):
        index ^= (value >> (6 * group)) & 0x3F
    return index


def mac_in_set(target, serial, prefix=0x02):
    """An address of the set target, distinct for each serial number below 2^24."""
    value = (prefix << 40) | ((serial & 0xFFFFFF) << 8)
    value |= (set_of(value) ^ target) & 0x3F
    assert set_of(value) == target
    return value


def is_multicast(mac):
    return bool(mac_int(mac) >> 40 & 1)


# -----------------------------------------------------------------------------
# Frames sent
# -----------------------------------------------------------------------------
def supervision_frame(own_mac, dest_byte, sup_seq, mode, announced=None):
    """Frame before its tag or trailer and before padding; announced is a proxy MAC or None."""
    tlv = TLV_PRP if mode == MODE_DANP else TLV_HSR
    frame = DEST_PREFIX + bytes([dest_byte & 0xFF]) + mac_bytes(own_mac)
    frame += struct.pack("!HHH", ETYPE_SUP, SUP_VERSION, sup_seq % SEQ_MOD)
    if announced is None:
        frame += bytes([tlv, TLV_MAC_LENGTH]) + mac_bytes(own_mac)
    else:
        frame += bytes([tlv, TLV_MAC_LENGTH]) + mac_bytes(announced)
        frame += bytes([TLV_REDBOX, TLV_MAC_LENGTH]) + mac_bytes(own_mac)
    return frame + bytes([TLV_END, 0])


def pad(frame, length=MIN_FRAME):
    return frame + bytes(max(0, length - len(frame)))


def hsr_copy(frame, path, seq):
    """Tag inserted after the source address, padded by the transmit path, LSDU size of the padded frame."""
    tagged = pad(frame[:12] + struct.pack("!HHH", ETYPE_HSR, 0, seq % SEQ_MOD) + frame[12:])
    size = len(tagged) - 14
    return tagged[:14] + struct.pack("!H", (path & 0xF) << 12 | size) + tagged[16:]


def prp_copy(frame, lan, seq):
    """Padded to 54 bytes, then the trailer, so the frame reaches 60 bytes."""
    body = pad(frame, PRP_PAD)
    size = len(body) + 6 - 14
    return body + struct.pack("!HHH", seq % SEQ_MOD, (lan & 0xF) << 12 | size, ETYPE_SUP)


def ring_copy(frame, mode, port, seq):
    """The copy of a redundant send on ring port A or B."""
    if mode == MODE_DANP:
        return prp_copy(frame, LAN_ID[port], seq)
    return hsr_copy(frame, port, seq)


# -----------------------------------------------------------------------------
# Frames received
# -----------------------------------------------------------------------------
@dataclass
class Received:
    malformed: bool
    mac: int = 0
    tlv: int = 0
    redbox: int = None


def parse_supervision(data):
    """None for a frame that is not a supervision frame, else its verdict, announced MAC and RedBox MAC."""
    data = bytes(data)
    offset = 12
    if len(data) < offset + 2:
        return None
    etype = struct.unpack("!H", data[offset:offset + 2])[0]
    if etype == ETYPE_VLAN and len(data) >= offset + 6:
        offset += 4
        etype = struct.unpack("!H", data[offset:offset + 2])[0]
    if etype == ETYPE_HSR and len(data) >= offset + 8:
        offset += 6
        etype = struct.unpack("!H", data[offset:offset + 2])[0]
    if etype != ETYPE_SUP:
        return None
    body = offset + 2
    if data[:5] != DEST_PREFIX or len(data) < body + 4:
        return Received(True)
    version = struct.unpack("!H", data[body:body + 2])[0] & 0xFFF
    if version > 1:
        return Received(True)
    tlv = body + 4
    if len(data) < tlv + 2 + TLV_MAC_LENGTH:
        return Received(True)
    if data[tlv] not in (TLV_PRP, TLV_HSR) or data[tlv + 1] != TLV_MAC_LENGTH:
        return Received(True)
    second = tlv + 2 + TLV_MAC_LENGTH
    redbox = None
    if (len(data) >= second + 2 + TLV_MAC_LENGTH and data[second] == TLV_REDBOX
            and data[second + 1] == TLV_MAC_LENGTH):
        redbox = mac_int(data[second + 2:second + 8])
    return Received(False, mac_int(data[tlv + 2:tlv + 8]), data[tlv], redbox)


# -----------------------------------------------------------------------------
# Node table
# -----------------------------------------------------------------------------
@dataclass
class Entry:
    mac: int
    proxy: bool
    seen: list = field(default_factory=lambda: [0, 0])
    one_path: bool = False

    def info(self):
        return (INFO_LATCHED | INFO_VALID | (INFO_PROXY if self.proxy else 0)
                | (INFO_ONE_PATH if self.one_path else 0) | (self.mac >> 32))

    def seen_word(self):
        return self.seen[1] << 16 | self.seen[0]


def age(now, then):
    return (now - then) % TIME_MOD


class NodeTable:
    def __init__(self):
        self.entries = [None] * ENTRIES

    def find(self, mac):
        base = set_of(mac) * WAYS
        for way in range(WAYS):
            entry = self.entries[base + way]
            if entry is not None and entry.mac == mac:
                return base + way
        return None

    def free_way(self, mac):
        base = set_of(mac) * WAYS
        for way in range(WAYS):
            if self.entries[base + way] is None:
                return base + way
        return None

    def count(self):
        return sum(1 for entry in self.entries if entry is not None)

    def clear(self):
        self.entries = [None] * ENTRIES

    def valid(self):
        return {index: entry for index, entry in enumerate(self.entries) if entry is not None}

    def proxies(self):
        return [index for index, entry in enumerate(self.entries) if entry is not None and entry.proxy]


# -----------------------------------------------------------------------------
# Unit model
# -----------------------------------------------------------------------------
class SupModel:
    """Receive rules, node table, sweep, own-frame records and transmit numbering of the unit.

    Times are in SUP_UNIT units; the caller gives the unit time of each event.
    """

    def __init__(self, own_mac=0, mode=MODE_DANH):
        self.own_mac = mac_int(own_mac)
        self.mode = mode
        self.ctrl = 0
        self.forget = 0x7530
        self.brk = 0x0BB8
        self.table = NodeTable()
        self.reset()

    def reset(self):
        """Reset: table and own records cleared, counters and sequence at 0, transmit stopped."""
        self.ctrl = 0
        self.forget = 0x7530
        self.brk = 0x0BB8
        self.table.clear()
        self.own_seen = [0, 0]
        self.own_flag = False
        self.sup_seq = 0
        self.counters = [0] * len(COUNTER_NAMES)
        self.irq = 0
        self.sent = []

    def change_mode(self, mode):
        """An accepted mode change frees every entry and clears both own-frame records."""
        self.mode = mode
        self.table.clear()
        self.own_seen = [0, 0]
        self.own_flag = False

    def set_ctrl(self, value, now):
        # a record not seen since the bit rose counts as seen when it rose
        if value & CTRL_TRANSMIT and not self.ctrl & CTRL_TRANSMIT:
            self.own_seen = [now, now]
        self.ctrl = value

    def set_times(self, forget=None, brk=None):
        if forget is not None:
            self.forget = forget & 0x7FFF
        if brk is not None:
            self.brk = brk & 0x7FFF

    def _count(self, index, events=1):
        self.counters[index] += events

    # -- frames received -----------------------------------------------------
    def receive(self, port, data, now, good=True):
        """A frame that ended on ring port A or B; returns the verdict or None."""
        if not good:
            return None
        verdict = parse_supervision(data)
        if verdict is None:
            return None
        if verdict.malformed:
            self._count(SUP_MALFORMED)
            return verdict
        self._count(SUP_RX)
        if self.own_mac in (verdict.mac, verdict.redbox):
            self.own_seen[port] = now
        elif self.ctrl & CTRL_TABLE:
            self._supervision(port, verdict.mac, now)
        return verdict

    def _supervision(self, port, mac, now):
        index = self.table.find(mac)
        if index is not None:
            entry = self.table.entries[index]
            entry.seen[port] = now
            entry.proxy = False
            return index
        return self._insert(mac, False, now)

    def _insert(self, mac, proxy, now):
        index = self.table.free_way(mac)
        if index is None:
            self._count(NODE_FULL)
            self.irq |= IRQ_NODE_FULL
            return None
        self.table.entries[index] = Entry(mac, proxy, [now, now])
        return index

    # -- learning from the interlink -----------------------------------------
    def learn_offered(self, mac):
        mac = mac_int(mac)
        return self.mode in REDBOX_MODES and not is_multicast(mac) and mac != self.own_mac

    def learn(self, mac, now, served=True):
        """A source address of an interlink frame.

        A learn that meets the table busy waits for it, merged with a waiting offer of the same MAC, and is
        served later. served False is an offer the unit dropped, counted in LEARN_DROP.
        """
        mac = mac_int(mac)
        if not self.learn_offered(mac):
            return None
        if not served:
            self._count(LEARN_DROP)
            return None
        index = self.table.find(mac)
        if index is not None:
            entry = self.table.entries[index]
            if entry.proxy:
                entry.seen = [now, now]
            return index
        return self._insert(mac, True, now)

    # -- sweep ---------------------------------------------------------------
    def visit(self, set_index, now):
        """One sweep visit of a set; the own-frame records are judged at every visit."""
        for way in range(WAYS):
            index = set_index * WAYS + way
            entry = self.table.entries[index]
            if entry is None:
                continue
            ages = [age(now, entry.seen[0]), age(now, entry.seen[1])]
            if entry.proxy:
                if ages[0] > self.forget:
                    self.table.entries[index] = None
                continue
            if ages[0] > self.forget and ages[1] > self.forget:
                self.table.entries[index] = None
                continue
            entry.one_path = self._judge(entry.one_path, ages)
        if self.ctrl & CTRL_TRANSMIT:
            ages = [age(now, self.own_seen[0]), age(now, self.own_seen[1])]
            self.own_flag = self._judge(self.own_flag, ages)

    def _judge(self, flag, ages):
        # a departing node's ages grow together one unit apart, hence the margin
        margin = self.brk - 2
        one = (ages[0] <= margin and ages[1] > self.brk) or (ages[1] <= margin and ages[0] > self.brk)
        if one:
            if not flag:
                self._count(RING_BREAK)
                self.irq |= IRQ_RING_BREAK
            return True
        if ages[0] <= self.brk and ages[1] <= self.brk:
            return False
        return flag

    def sweep(self, now):
        """A whole sweep at one time, as the sets are visited in order."""
        for set_index in range(SETS):
            self.visit(set_index, now)

    # -- frames sent ---------------------------------------------------------
    def next_frame(self, announced=None, dest=None):
        """The next own (announced None) or proxy frame, numbered from the one counter."""
        if dest is None:
            dest = self.ctrl >> CTRL_DEST_SHIFT & 0xFF
        frame = supervision_frame(self.own_mac, dest, self.sup_seq, self.mode, announced)
        self.sup_seq = (self.sup_seq + 1) % SEQ_MOD
        self._count(SUP_TX)
        self.sent.append(frame)
        return frame

    def proxy_frames_enabled(self):
        return self.mode in REDBOX_MODES and bool(self.ctrl & CTRL_PROXY)

    # -- register views ------------------------------------------------------
    def node_fields(self, index):
        """(NODE_INFO, NODE_MAC_LO, NODE_SEEN) of an entry; an invalid entry shows only bit 31."""
        entry = self.table.entries[index & 0xFF]
        if entry is None:
            return INFO_LATCHED, None, None
        return entry.info(), entry.mac & 0xFFFFFFFF, entry.seen_word()

    def status(self):
        return int(self.own_flag)


# -----------------------------------------------------------------------------
# Transmit schedule
# -----------------------------------------------------------------------------
def walk_step(interval):
    return interval // WALK_STEPS


def schedule(enabled, interval, until, proxies_at):
    """Cycles and entries of the frames due from the bit's rise at cycle enabled up to cycle until.

    proxies_at(cycle) gives the proxy entry indices at a cycle. Own frames are due every interval,
    the first one interval after the bit rose; the walker starts at entry 0 with each own frame.
    """
    step = walk_step(interval)
    due = []
    own = enabled + interval
    while own <= until:
        due.append((own, None))
        if step:
            for index in range(WALK_STEPS):
                cycle = own + index * step
                if cycle > until or cycle >= own + interval:
                    break
                if index in proxies_at(cycle):
                    due.append((cycle, index))
        own += interval
    due.sort(key=lambda item: (item[0], -1 if item[1] is None else item[1]))
    return due
