# =============================================================================
# tm_topframes.py : frame builders for the top-level tests
# =============================================================================
import random
import struct

from scapy.all import Dot1Q, Ether, Packet, Raw, BitField, ShortField, XShortField, bind_layers
from scapy.contrib.ptp_v2 import PTP

import node_model as nm

PTP_GROUP = "01:1b:19:00:00:00"
PDELAY_GROUP = "01:80:c2:00:00:0e"
SUP_GROUP = "01:15:4e:00:01:00"
TEST_ETYPE = 0x88B5
MAGIC = b"TMTB"


class HsrTag(Packet):
    name = "HSR"
    fields_desc = [
        BitField("path", 0, 4),
        BitField("lsdu", 0, 12),
        ShortField("seq", 0),
        XShortField("type", TEST_ETYPE),
    ]


bind_layers(Ether, HsrTag, type=nm.ETYPE_HSR)
bind_layers(Dot1Q, HsrTag, type=nm.ETYPE_HSR)


def mac(text_or_bytes):
    if isinstance(text_or_bytes, (bytes, bytearray)):
        return ":".join("%02x" % b for b in text_or_bytes)
    return text_or_bytes


def filler(ident, length, seed=0):
    """Payload that starts with a unique identifier, then seeded bytes."""
    head = MAGIC + struct.pack(">I", ident & 0xFFFFFFFF)
    rng = random.Random(ident * 7919 + seed)
    body = bytes(rng.getrandbits(8) for _ in range(max(0, length - len(head))))
    return (head + body)[:max(length, 0)]


def _with_tag(frame_bytes):
    """Fill in the LSDU size the way the dissector counts it, padding included."""
    data = bytearray(frame_bytes)
    if len(data) < 60:
        data += bytes(60 - len(data))
    h = nm.parse(bytes(data))
    if h is not None and h.hsr:
        offset = h.hsr_offset + 2
        word = (h.path << 12) | ((len(data) - offset) & 0xFFF)
        data[offset:offset + 2] = struct.pack(">H", word)
    return bytes(data)


def hsr_frame(dst, src, seq, path, size, ident, vlan=None, etype=TEST_ETYPE):
    """HSR frame of size bytes on the wire with FCS, returned without FCS."""
    header = 14 + 6 + (4 if vlan is not None else 0)
    payload = filler(ident, size - 4 - header)
    if vlan is None:
        pkt = Ether(dst=mac(dst), src=mac(src)) / HsrTag(path=path, seq=seq, type=etype) / Raw(payload)
    else:
        pkt = (Ether(dst=mac(dst), src=mac(src)) / Dot1Q(prio=vlan >> 13, vlan=vlan & 0xFFF)
               / HsrTag(path=path, seq=seq, type=etype) / Raw(payload))
    return _with_tag(bytes(pkt))


def plain_frame(dst, src, size, ident, vlan=None, etype=TEST_ETYPE):
    """Untagged (no HSR) frame of size bytes without FCS, as the fabric or host sends it."""
    header = 14 + (4 if vlan is not None else 0)
    payload = filler(ident, size - header)
    if vlan is None:
        pkt = Ether(dst=mac(dst), src=mac(src), type=etype) / Raw(payload)
    else:
        pkt = (Ether(dst=mac(dst), src=mac(src)) / Dot1Q(prio=vlan >> 13, vlan=vlan & 0xFFF, type=etype)
               / Raw(payload))
    return bytes(pkt)


def ptp_message(message_type, sequence_id, domain=0, two_step=False, correction=0, ident=0):
    flags = 0x0200 if two_step else 0
    msg = PTP(messageType=message_type, sequenceId=sequence_id, domainNumber=domain,
              correctionField=correction, clockIdentity=0x0011_22FF_FE33_4455 + ident, portNumber=1)
    data = bytearray(bytes(msg))
    data[6:8] = struct.pack(">H", flags)
    return bytes(data)


def hsr_ptp_frame(src, seq, path, sequence_id, message_type=0, dst=PTP_GROUP, ident=0):
    body = ptp_message(message_type, sequence_id, ident=ident)
    pkt = Ether(dst=mac(dst), src=mac(src)) / HsrTag(path=path, seq=seq, type=nm.ETYPE_PTP) / Raw(body)
    return _with_tag(bytes(pkt))


def pdelay_frame(src, sequence_id, ident=0):
    body = ptp_message(2, sequence_id, ident=ident)
    pkt = Ether(dst=PDELAY_GROUP, src=mac(src), type=nm.ETYPE_PTP) / Raw(body)
    data = bytes(pkt)
    return data + bytes(max(0, 60 - len(data)))


def with_fcs(data):
    return bytes(data) + nm.fcs_bytes(bytes(data))


def corrupt_payload(wire, index=None):
    """Flip one byte past the headers so that only the FCS check can tell."""
    out = bytearray(wire)
    position = index if index is not None else max(24, len(out) - 20)
    out[position] ^= 0x5A
    return bytes(out)


def ident_of(data):
    position = data.find(MAGIC)
    if position < 0:
        return None
    return struct.unpack(">I", data[position + 4:position + 8])[0]


def tag_key(data):
    """Tagged frame with path and number cleared, a key also for frames too short to hold an identifier."""
    return nm.wildcard_seq(bytes(data))


def with_lsdu(data, lsdu):
    """The same HSR frame with its LSDU size field set to lsdu."""
    out = bytearray(data)
    h = nm.parse(bytes(out))
    offset = h.hsr_offset + 2
    out[offset:offset + 2] = struct.pack(">H", (h.path << 12) | (lsdu & 0xFFF))
    return bytes(out)


def true_lsdu(data):
    h = nm.parse(bytes(data))
    return max(len(data), 60) - (h.hsr_offset + 2)
