# =============================================================================
# tm_ptp.py : PTP v2 messages in plain and HSR frames
# =============================================================================
import struct
import zlib

ETYPE_VLAN = 0x8100
ETYPE_HSR = 0x892F
ETYPE_PTP = 0x88F7
PTP_GROUP = bytes.fromhex("011B19000000")
PDELAY_GROUP = bytes.fromhex("0180C200000E")
MIN_FRAME = 60

# message types
SYNC = 0x0
DELAY_REQ = 0x1
PDELAY_REQ = 0x2
PDELAY_RESP = 0x3
FOLLOW_UP = 0x8
DELAY_RESP = 0x9
PDELAY_RESP_FOLLOW_UP = 0xA
ANNOUNCE = 0xB
SIGNALING = 0xC
MANAGEMENT = 0xD

MESSAGE_NAMES = {
    SYNC: "Sync",
    DELAY_REQ: "Delay_Req",
    PDELAY_REQ: "Pdelay_Req",
    PDELAY_RESP: "Pdelay_Resp",
    FOLLOW_UP: "Follow_Up",
    DELAY_RESP: "Delay_Resp",
    PDELAY_RESP_FOLLOW_UP: "Pdelay_Resp_Follow_Up",
    ANNOUNCE: "Announce",
}

# message lengths and controlField values of IEEE 1588-2019, tables 35 and 42
LENGTHS = {
    SYNC:                  44,
    DELAY_REQ:             44,
    PDELAY_REQ:            54,
    PDELAY_RESP:           54,
    FOLLOW_UP:             44,
    DELAY_RESP:            54,
    PDELAY_RESP_FOLLOW_UP: 54,
    ANNOUNCE:              64,
}
CONTROL = {
    SYNC:      0,
    DELAY_REQ: 1,
    FOLLOW_UP: 2,
    DELAY_RESP: 3,
    MANAGEMENT: 4,
}

HEADER_LENGTH = 34
FLAG_TWO_STEP = 0x0200
FLAG_UNICAST = 0x0400

# field offsets inside the message
OFS_TYPE = 0
OFS_LENGTH = 2
OFS_DOMAIN = 4
OFS_FLAGS = 6
OFS_CORRECTION = 8
OFS_SOURCE = 20
OFS_SEQUENCE = 30
OFS_CONTROL = 32
OFS_BODY = 34

CORRECTION_MAX = (1 << 63) - 1
CORRECTION_MIN = -(1 << 63)
NS_PER_SEC = 10**9


def signed64(value):
    value &= (1 << 64) - 1
    return value - (1 << 64) if value >> 63 else value


def pack_timestamp(seconds, nanoseconds):
    return struct.pack(">HIL", seconds >> 32 & 0xFFFF, seconds & 0xFFFFFFFF, nanoseconds)


def unpack_timestamp(data):
    high, low, nanoseconds = struct.unpack(">HIL", data[:10])
    return high << 32 | low, nanoseconds


def port_identity(clock_identity, port_number):
    return struct.pack(">QH", clock_identity, port_number)


# -----------------------------------------------------------------------------
# Messages
# -----------------------------------------------------------------------------
class PtpMessage:
    """One PTP v2 message; timestamps are (seconds, nanoseconds) pairs."""

    def __init__(self, message_type, sequence_id=0, domain=0, two_step=False, correction=0,
                 clock_identity=0x001122FFFE334455, port_number=1, major_sdo=0, minor_sdo=0,
                 flags=0, log_interval=0, timestamp=(0, 0), requesting=(0, 0), announce=None,
                 control=None, minor_version=0):
        self.message_type = message_type
        self.sequence_id = sequence_id
        self.domain = domain
        self.two_step = two_step
        self.correction = correction
        self.clock_identity = clock_identity
        self.port_number = port_number
        self.major_sdo = major_sdo
        self.minor_sdo = minor_sdo
        self.flags = flags
        self.log_interval = log_interval
        self.timestamp = timestamp
        self.requesting = requesting
        self.announce = announce or {}
        self.control = CONTROL.get(message_type, 5) if control is None else control
        self.minor_version = minor_version

    @property
    def length(self):
        return LENGTHS.get(self.message_type, 44)

    @property
    def flag_field(self):
        return self.flags | (FLAG_TWO_STEP if self.two_step else 0)

    @property
    def source_port_identity(self):
        return port_identity(self.clock_identity, self.port_number)

    def to_bytes(self):
        header = struct.pack(
            ">BBHBBHq4s10sHBb",
            (self.major_sdo & 0xF) << 4 | (self.message_type & 0xF),
            (self.minor_version & 0xF) << 4 | 2,
            self.length,
            self.domain,
            self.minor_sdo,
            self.flag_field,
            signed64(self.correction),
            bytes(4),
            self.source_port_identity,
            self.sequence_id & 0xFFFF,
            self.control,
            self.log_interval,
        )
        body = pack_timestamp(*self.timestamp)

        if self.message_type in (PDELAY_RESP, PDELAY_RESP_FOLLOW_UP, DELAY_RESP):
            body += port_identity(*self.requesting)
        elif self.message_type == ANNOUNCE:
            a = self.announce
            body += struct.pack(">hBBBBHBQHB",
                                a.get("utc_offset", 37), 0,
                                a.get("priority1", 128),
                                a.get("clock_class", 248), a.get("clock_accuracy", 0xFE),
                                a.get("variance", 0xFFFF),
                                a.get("priority2", 128),
                                a.get("grandmaster", self.clock_identity),
                                a.get("steps_removed", 0),
                                a.get("time_source", 0xA0))
        message = header + body
        return message + bytes(self.length - len(message))

    @classmethod
    def from_bytes(cls, data):
        (type_byte, version_byte, _length, domain, minor_sdo, flags, correction, _specific, source,
         sequence_id, control, log_interval) = struct.unpack(">BBHBBHq4s10sHBb", data[:HEADER_LENGTH])
        clock_identity, port_number = struct.unpack(">QH", source)
        message = cls(type_byte & 0xF, sequence_id=sequence_id, domain=domain,
                      two_step=bool(flags & FLAG_TWO_STEP), correction=correction,
                      clock_identity=clock_identity, port_number=port_number, major_sdo=type_byte >> 4,
                      minor_sdo=minor_sdo, flags=flags & ~FLAG_TWO_STEP, log_interval=log_interval,
                      control=control, minor_version=version_byte >> 4)
        message.version = version_byte & 0xF
        if len(data) >= OFS_BODY + 10:
            message.timestamp = unpack_timestamp(data[OFS_BODY:OFS_BODY + 10])
        if message.message_type in (PDELAY_RESP, PDELAY_RESP_FOLLOW_UP, DELAY_RESP) and len(data) >= 54:
            message.requesting = struct.unpack(">QH", data[44:54])
        if message.message_type == ANNOUNCE and len(data) >= 64:
            values = struct.unpack(">hBBBBHBQHB", data[44:64])
            names = ("utc_offset", None, "priority1", "clock_class", "clock_accuracy", "variance",
                     "priority2", "grandmaster", "steps_removed", "time_source")
            message.announce = {n: v for n, v in zip(names, values) if n is not None}
        return message


def sync(sequence_id, two_step=False, **fields):
    return PtpMessage(SYNC, sequence_id, two_step=two_step, **fields)


def follow_up(sequence_id, **fields):
    return PtpMessage(FOLLOW_UP, sequence_id, **fields)


def pdelay_req(sequence_id, **fields):
    return PtpMessage(PDELAY_REQ, sequence_id, **fields)


def pdelay_resp(sequence_id, requesting, two_step=True, **fields):
    fields.setdefault("log_interval", 0x7F)
    return PtpMessage(PDELAY_RESP, sequence_id, two_step=two_step, requesting=requesting, **fields)


def pdelay_resp_follow_up(sequence_id, requesting, **fields):
    fields.setdefault("log_interval", 0x7F)
    return PtpMessage(PDELAY_RESP_FOLLOW_UP, sequence_id, requesting=requesting, **fields)


def announce(sequence_id, **fields):
    fields.setdefault("log_interval", 1)
    return PtpMessage(ANNOUNCE, sequence_id, **fields)


# -----------------------------------------------------------------------------
# Frames
# -----------------------------------------------------------------------------
def ptp_frame(message, src, dst=PTP_GROUP, vlan=None, hsr=None, pad=True):
    """Frame without FCS. vlan is the 16-bit TCI, hsr is (path, sequence number)."""
    payload = message.to_bytes() if isinstance(message, PtpMessage) else bytes(message)
    head = bytes(dst) + bytes(src)
    if vlan is not None:
        head += struct.pack(">HH", ETYPE_VLAN, vlan)
    if hsr is not None:
        path, number = hsr
        tag_offset = len(head)
        total = max(len(head) + 6 + 2 + len(payload), MIN_FRAME)
        lsdu = total - (tag_offset + 2)
        head += struct.pack(">HHH", ETYPE_HSR, (path & 0xF) << 12 | (lsdu & 0xFFF), number & 0xFFFF)
    frame = head + struct.pack(">H", ETYPE_PTP) + payload
    if pad and len(frame) < MIN_FRAME:
        frame += bytes(MIN_FRAME - len(frame))
    return frame


def fcs(data):
    return struct.pack("<I", zlib.crc32(bytes(data)) & 0xFFFFFFFF)


class PtpView:
    """Locates the PTP message of a frame (with or without VLAN and HSR tag) and edits it."""

    def __init__(self, frame):
        self.frame = bytes(frame)
        self.vlan = None
        self.hsr = None
        self.offset = None
        position = 12
        ether_type = self._word(position)
        if ether_type == ETYPE_VLAN:
            self.vlan = self._word(position + 2)
            position += 4
            ether_type = self._word(position)
        if ether_type == ETYPE_HSR:
            word = self._word(position + 2)
            self.hsr = (word >> 12, self._word(position + 4), word & 0xFFF)
            position += 6
            ether_type = self._word(position)
        if ether_type == ETYPE_PTP and len(self.frame) >= position + 2 + HEADER_LENGTH:
            self.offset = position + 2

    def _word(self, position):
        if len(self.frame) < position + 2:
            return None
        return struct.unpack(">H", self.frame[position:position + 2])[0]

    @property
    def is_ptp(self):
        return self.offset is not None

    def _field(self, offset, size):
        start = self.offset + offset
        return self.frame[start:start + size]

    @property
    def message(self):
        return PtpMessage.from_bytes(self.frame[self.offset:])

    @property
    def message_type(self):
        return self.frame[self.offset] & 0xF

    @property
    def version(self):
        return self.frame[self.offset + 1] & 0xF

    @property
    def domain(self):
        return self.frame[self.offset + OFS_DOMAIN]

    @property
    def flags(self):
        return struct.unpack(">H", self._field(OFS_FLAGS, 2))[0]

    @property
    def two_step(self):
        return bool(self.flags & FLAG_TWO_STEP)

    @property
    def correction(self):
        return struct.unpack(">q", self._field(OFS_CORRECTION, 8))[0]

    @property
    def sequence_id(self):
        return struct.unpack(">H", self._field(OFS_SEQUENCE, 2))[0]

    @property
    def source_port_identity(self):
        return self._field(OFS_SOURCE, 10)

    @property
    def timestamp(self):
        return unpack_timestamp(self._field(OFS_BODY, 10))

    @property
    def key(self):
        return (self.domain, self.sequence_id, self.source_port_identity)

    def with_correction(self, value):
        """The frame with its correctionField replaced (value taken modulo 2^64)."""
        start = self.offset + OFS_CORRECTION
        return self.frame[:start] + struct.pack(">q", signed64(value)) + self.frame[start + 8:]


def correction_of(frame):
    return PtpView(frame).correction
