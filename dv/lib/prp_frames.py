# =============================================================================
# prp_frames.py : PRP redundancy control trailers and their tshark decoding
# =============================================================================
"""Trailers are built and judged here from IEC 62439-3 as tshark checks them,
never from the design. tshark runs with eth.padding:Never, so that zero bytes
before a trailer are not taken for Ethernet padding and the trailer is always
the last six bytes of the frame as written to the pcap (no FCS)."""

import os
import struct
import subprocess
import tempfile
import xml.etree.ElementTree as ET

from scapy.all import IP, UDP, Dot1Q, Ether, Raw, wrpcap

ETYPE_VLAN = 0x8100
SUFFIX = 0x88FB
LAN_A = 0xA
LAN_B = 0xB
RCT_BYTES = 6
PAD_TO = 54  # bytes before an appended trailer, so the frame reaches 60


def header_bytes(frame):
    """Bytes the LSDU size leaves out: 18 with a VLAN tag at byte 12, else 14."""
    return 18 if len(frame) >= 14 and struct.unpack("!H", frame[12:14])[0] == ETYPE_VLAN else 14


def trailer(seq, lan, size, suffix=SUFFIX):
    return struct.pack("!HHH", seq & 0xFFFF, ((lan & 0xF) << 12) | (size & 0xFFF), suffix)


def with_trailer(body, seq, lan, size_delta=0, suffix=SUFFIX):
    """body followed by a trailer whose size is right, or off by size_delta."""
    total = len(body) + RCT_BYTES
    return body + trailer(seq, lan, total - header_bytes(body) + size_delta, suffix)


def append_trailer(frame, seq, lan):
    """Trailer appended as a sender must: zero padding to 54 bytes first."""
    padded = frame + bytes(max(0, PAD_TO - len(frame)))
    return with_trailer(padded, seq, lan)


def strip_trailer(frame):
    return frame[:-RCT_BYTES]


def record(frame):
    """The trailer record of a frame by the rule: (valid, suffix, lan, seq, size),
    all zero when the frame has no six bytes after its header."""
    head = header_bytes(frame)
    if len(frame) < head + RCT_BYTES:
        return (0, 0, 0, 0, 0)
    seq, lan_size, suffix = struct.unpack("!HHH", frame[-RCT_BYTES:])
    size = lan_size & 0xFFF
    suffix_ok = int(suffix == SUFFIX)
    valid = int(suffix_ok and size == len(frame) - head)
    return (valid, suffix_ok, lan_size >> 12, seq, size)


def ip_frame(length, vlan=None, dst="01:0c:cd:01:00:01", src="02:00:5e:10:00:02", fill=0x5A):
    """IPv4/UDP frame of exactly length bytes, which tshark delimits by its
    total length, so bytes added behind it are an Ethernet trailer."""
    base = Ether(dst=dst, src=src)
    if vlan is not None:
        base = base / Dot1Q(prio=vlan[0], vlan=vlan[1])
    head = len(base) + 28
    payload = bytes((fill + n) & 0xFF for n in range(max(0, length - head)))
    frame = bytes(base / IP(src="10.0.0.1", dst="10.0.0.2") / UDP(sport=102, dport=102) / Raw(payload))
    assert len(frame) == length or length < head, "length %d below an IPv4 frame" % length
    return frame


def llc_frame(length, vlan=None, dst="01:0c:cd:01:00:01", src="02:00:5e:10:00:02", fill=0x5A):
    """IEEE 802.3 frame of exactly length bytes whose length field covers the
    whole payload, so tshark delimits it. A frame without payload states one
    byte, because tshark decodes no trailer behind an empty payload."""
    head = 14 if vlan is None else 18
    size = max(0, length - head)
    payload = bytes((fill + n) & 0xFF for n in range(size))
    stated = max(1, size)
    if vlan is None:
        frame = bytes(Ether(dst=dst, src=src, type=stated) / Raw(payload))
    else:
        frame = bytes(Ether(dst=dst, src=src) / Dot1Q(prio=vlan[0], vlan=vlan[1], type=stated) / Raw(payload))
    return frame[:length]


def tshark_trailers(frames, build_dir=None):
    """tshark's view of each frame's trailer: None, or a dict with seq, lan,
    size, suffix and size_ok (tshark's [correct] mark)."""
    handle, path = tempfile.mkstemp(suffix=".pcap", dir=build_dir)
    os.close(handle)
    try:
        wrpcap(path, [Raw(f) for f in frames], linktype=1)
        out = subprocess.run(
            ["tshark", "-o", "eth.padding:Never", "-r", path, "-T", "pdml"], capture_output=True, text=True, check=True
        ).stdout
    finally:
        os.unlink(path)
    packets = ET.fromstring(out).findall("packet")
    if len(packets) != len(frames):
        raise RuntimeError("tshark decoded %d of %d frames" % (len(packets), len(frames)))
    result = []
    for packet in packets:
        fields = {f.get("name"): f for f in packet.iter("field")}
        if "prp.trailer.prp1_suffix" not in fields:
            result.append(None)
            continue
        size_field = fields["prp.trailer.prp_size"]
        result.append(
            {
                "seq": int(fields["prp.trailer.prp_sequence_nr"].get("show")),
                "lan": int(fields["prp.trailer.prp_lan"].get("show")),
                "size": int(size_field.get("show")),
                "suffix": int(fields["prp.trailer.prp1_suffix"].get("show"), 0),
                "size_ok": "[correct]" in size_field.get("showname"),
            }
        )
    return result


def check_with_tshark(frames, records, build_dir=None):
    """Each record against tshark's decode of its frame. tshark shows a trailer
    only for LAN identifiers 0xA and 0xB, so for others only the absence is
    checked. Returns the number of trailers tshark decoded."""
    decoded = tshark_trailers(frames, build_dir)
    count = 0
    for n, (frame, rec, seen) in enumerate(zip(frames, records, decoded)):
        valid, suffix, lan, seq, size = rec
        shown = suffix and lan in (LAN_A, LAN_B)
        if seen is None:
            assert not shown, "frame %d (%d bytes): tshark sees no trailer, record %s" % (n, len(frame), rec)
            continue
        count += 1
        assert shown, "frame %d (%d bytes): tshark sees a trailer, record %s" % (n, len(frame), rec)
        assert (seen["seq"], seen["lan"], seen["size"]) == (seq, lan, size), "frame %d: tshark %s, record %s" % (n, seen, rec)
        assert seen["size_ok"] == bool(valid), "frame %d (%d bytes): tshark size_ok %s, record %s" % (n, len(frame), seen["size_ok"], rec)
    return count
