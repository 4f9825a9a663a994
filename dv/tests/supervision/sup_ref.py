# =============================================================================
# sup_ref.py : node table and supervision frame reference
# =============================================================================
"""Written from the interface specification, section 3.15: the set hash, the
update rules, the sweep judgement and the frame layout."""

import struct

SETS = 64
WAYS = 4
MASK16 = 0xFFFF

MODE_DANH = 0
MODE_DANP = 1
MODE_REDBOX_SAN = 2
MODE_REDBOX_PRP = 3
MODE_QUADBOX = 4
REDBOX_MODES = (MODE_REDBOX_SAN, MODE_REDBOX_PRP)

ETYPE_SUP = 0x88FB
TLV_PRP = 20
TLV_HSR = 23
TLV_REDBOX = 30


def set_of(mac):
    """Exclusive or of the eight 6-bit groups of the MAC."""
    value = 0
    for group in range(8):
        value ^= (mac >> (6 * group)) & 0x3F
    return value


def mac_in_set(target, rest):
    """A MAC whose set is target, with its upper 42 bits from rest."""
    upper = (rest & ((1 << 42) - 1)) << 6
    low = target ^ set_of(upper)
    return upper | low


def age(now, seen):
    return (now - seen) & MASK16


# -----------------------------------------------------------------------------
# Frames
# -----------------------------------------------------------------------------
def sup_payload(seq, tlv_type, announced, redbox=None, version=1, path=0):
    body = struct.pack(">HH", (path << 12) | version, seq & MASK16)
    body += bytes([tlv_type, 6]) + announced.to_bytes(6, "big")
    if redbox is not None:
        body += bytes([TLV_REDBOX, 6]) + redbox.to_bytes(6, "big")
    return body + bytes([0, 0])


def sup_frame(own_mac, dest_byte, seq, tlv_type, announced, redbox=None):
    """The frame the unit sends, before tag, trailer and padding."""
    head = bytes([0x01, 0x15, 0x4E, 0x00, 0x01, dest_byte]) + own_mac.to_bytes(6, "big")
    return head + struct.pack(">H", ETYPE_SUP) + sup_payload(seq, tlv_type, announced, redbox)


def tlv_for_mode(mode):
    return TLV_PRP if mode == MODE_DANP else TLV_HSR


# -----------------------------------------------------------------------------
# Node table
# -----------------------------------------------------------------------------
class Entry:
    def __init__(self, mac, proxy, now):
        self.mac = mac
        self.proxy = proxy
        self.seen = [now, now]
        self.one_path = False

    def fields(self):
        return (self.mac, self.proxy, self.one_path, self.seen[0], self.seen[1])


class NodeTable:
    def __init__(self):
        self.clear()
        self.full = 0
        self.ring_break = 0

    def clear(self):
        self.sets = [[None] * WAYS for _ in range(SETS)]

    def count(self):
        return sum(1 for row in self.sets for entry in row if entry is not None)

    def find(self, mac):
        row = self.sets[set_of(mac)]
        for way, entry in enumerate(row):
            if entry is not None and entry.mac == mac:
                return way, entry
        return None, None

    def _allocate(self, mac, proxy, now):
        row = self.sets[set_of(mac)]
        for way in range(WAYS):
            if row[way] is None:
                row[way] = Entry(mac, proxy, now)
                return True
        self.full += 1
        return False

    def supervision(self, port, mac, now):
        _, entry = self.find(mac)
        if entry is None:
            return self._allocate(mac, False, now)
        entry.seen[port] = now
        entry.proxy = False
        return True

    def learn(self, mac, now):
        _, entry = self.find(mac)
        if entry is None:
            return self._allocate(mac, True, now)
        if entry.proxy:
            entry.seen = [now, now]
        return True

    def visit(self, index, now, forget, brk):
        """One sweep visit of a set; returns the flags that rose."""
        rose = 0
        row = self.sets[index]
        for way, entry in enumerate(row):
            if entry is None:
                continue
            ages = [age(now, entry.seen[0]), age(now, entry.seen[1])]
            if entry.proxy:
                if ages[0] > forget:
                    row[way] = None
                continue
            if ages[0] > forget and ages[1] > forget:
                row[way] = None
                continue
            recent = [a <= brk for a in ages]
            if recent[0] != recent[1]:
                if not entry.one_path:
                    rose += 1
                entry.one_path = True
            elif recent[0] and recent[1]:
                entry.one_path = False
        self.ring_break += rose
        return rose

    def sweep_all(self, now, forget, brk):
        return sum(self.visit(index, now, forget, brk) for index in range(SETS))

    def proxies(self):
        """Proxy MACs in walker order, entry index set x 4 + way."""
        out = []
        for index in range(SETS):
            for way in range(WAYS):
                entry = self.sets[index][way]
                if entry is not None and entry.proxy:
                    out.append(entry.mac)
        return out


class OwnRecords:
    """Own frames seen coming back on A and B, judged like an entry."""

    def __init__(self):
        self.seen = [0, 0]
        self.flag = False
        self.ring_break = 0

    def enable(self, now):
        self.seen = [now, now]

    def judge(self, now, brk):
        recent = [age(now, s) <= brk for s in self.seen]
        if recent[0] != recent[1]:
            if not self.flag:
                self.ring_break += 1
            self.flag = True
        elif recent[0] and recent[1]:
            self.flag = False
