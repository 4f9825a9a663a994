# =============================================================================
# xgmii_util.py : XGMII byte streams, frames and CRC for the MAC tests
# =============================================================================
import struct
import zlib

START = 0xFB
TERM = 0xFD
IDLE = 0x07
ERROR = 0xFE
PREAMBLE = bytes([0x55] * 6 + [0xD5])

NS_PER_SEC = 10**9
FRAC_PER_NS = 1 << 16
# SFD lane offsets in 2^-16 ns: 0.8 ns a lane, rounded to nearest
LANE_OFFSET = [round(lane * 0.8 * FRAC_PER_NS) for lane in range(4)]


def fcs(data):
    return struct.pack("<I", zlib.crc32(data) & 0xFFFFFFFF)


def with_fcs(data):
    return bytes(data) + fcs(data)


def data_bytes(data):
    return [(b, 0) for b in data]


def ctrl(code, count=1):
    return [(code, 1)] * count


def wire_frame(frame, preamble=PREAMBLE, terminate=True):
    """Start, preamble and frame bytes (FCS included), then Terminate."""
    out = ctrl(START) + data_bytes(preamble) + data_bytes(frame)
    if terminate:
        out += ctrl(TERM)
    return out


class StreamBuilder:
    """Builds a per-cycle XGMII word list from bytes placed in lanes."""

    def __init__(self):
        self.lanes = []

    def idle_to_lane(self, lane, minimum=0):
        self.lanes += ctrl(IDLE, minimum)
        while len(self.lanes) % 4 != lane:
            self.lanes += ctrl(IDLE)

    def add(self, items):
        first = len(self.lanes)
        self.lanes += items
        return first

    def idle_cycles(self, count):
        self.idle_to_lane(0)
        self.lanes += ctrl(IDLE, 4 * count)

    def words(self):
        self.idle_to_lane(0)
        out = []
        for i in range(0, len(self.lanes), 4):
            group = self.lanes[i:i + 4]
            data = sum(b << (8 * n) for n, (b, _) in enumerate(group))
            ctl = sum(c << n for n, (_, c) in enumerate(group))
            out.append((data, ctl))
        return out


def time_add(time_value, offset):
    """Add a signed offset in 2^-16 ns to a {sec48, ns32, frac16} value."""
    sec = time_value >> 48
    ns_frac = time_value & ((1 << 48) - 1)
    ns_frac = (ns_frac >> 16) * FRAC_PER_NS + (ns_frac & 0xFFFF) + offset
    one_sec = NS_PER_SEC * FRAC_PER_NS
    while ns_frac < 0:
        ns_frac += one_sec
        sec -= 1
    while ns_frac >= one_sec:
        ns_frac -= one_sec
        sec += 1
    return ((sec % (1 << 48)) << 48) | ((ns_frac >> 16) << 16) | (ns_frac & 0xFFFF)


def raw_add(raw_value, offset):
    return (raw_value + offset) % (1 << 64)
