# =============================================================================
# hsr_frames.py : HSR, VLAN and PTP test frames and tshark decoding
# =============================================================================
"""Frames are built with scapy and decoded by tshark, never by the design."""

import os
import struct
import subprocess
import tempfile

from scapy.all import Dot1Q, Ether, Raw, wrpcap
from scapy.contrib.ptp_v2 import PTP

ETYPE_VLAN = 0x8100
ETYPE_HSR = 0x892F
ETYPE_SUP = 0x88FB
ETYPE_PTP = 0x88F7
ETYPE_IPV4 = 0x0800
MAC_PDELAY = "01:80:c2:00:00:0e"
MIN_FRAME = 60  # bytes without FCS, after padding by the transmitter

# PTP message types
PTP_SYNC = 0x0
PTP_DELAY_REQ = 0x1
PTP_PDELAY_REQ = 0x2
PTP_PDELAY_RESP = 0x3
PTP_FOLLOW_UP = 0x8
PTP_PDELAY_RESP_FU = 0xA
PTP_ANNOUNCE = 0xB

PTP_LENGTHS = {
    PTP_SYNC: 44,
    PTP_DELAY_REQ: 44,
    PTP_PDELAY_REQ: 54,
    PTP_PDELAY_RESP: 54,
    PTP_FOLLOW_UP: 44,
    PTP_PDELAY_RESP_FU: 54,
    PTP_ANNOUNCE: 64,
}


def ptp_message(msg_type, domain=0, two_step=False, seq_id=0, sdo=1):
    """PTPv2 message of the natural length for its type."""
    length = PTP_LENGTHS.get(msg_type, 44)
    head = PTP(
        transportSpecific=sdo,
        messageType=msg_type,
        messageLength=length,
        domainNumber=domain,
        flags=0x0200 if two_step else 0,
        sequenceId=seq_id,
    )
    body = bytes(head)[:34]
    return body + bytes(length - len(body))


def lsdu_size(tagged_len, vlan):
    """LSDU size as tshark checks it: path field to the end of the padded frame."""
    return max(tagged_len, MIN_FRAME) - (18 if vlan else 14)


def hsr_tag(path, size, seq, inner_type):
    return struct.pack("!HHHH", ETYPE_HSR, ((path & 0xF) << 12) | (size & 0xFFF), seq & 0xFFFF, inner_type)


def build_frame(da, sa, payload, ether_type=ETYPE_IPV4, vlan=None, hsr=None, pad=True):
    """Frame without FCS. vlan is (pcp, vid), hsr is (path, seq) or (path, seq, size)."""
    if vlan is not None:
        base = Ether(dst=da, src=sa, type=ETYPE_VLAN) / Dot1Q(prio=vlan[0], vlan=vlan[1], type=ether_type)
    else:
        base = Ether(dst=da, src=sa, type=ether_type)
    plain = bytes(base / Raw(payload))
    if hsr is None:
        frame = plain
    else:
        cut = 16 if vlan is not None else 12
        tagged_len = len(plain) + 6
        size = hsr[2] if len(hsr) > 2 else lsdu_size(tagged_len, vlan is not None)
        frame = plain[:cut] + hsr_tag(hsr[0], size, hsr[1], ether_type) + plain[cut + 2 :]
    if pad and len(frame) < MIN_FRAME:
        frame += bytes(MIN_FRAME - len(frame))
    return frame


def insert_tag(frame, path, seq):
    """Reference HSR tag insertion done with scapy byte slicing."""
    vlan = Ether(frame).type == ETYPE_VLAN
    cut = 16 if vlan else 12
    inner = struct.unpack("!H", frame[cut : cut + 2])[0]
    size = lsdu_size(len(frame) + 6, vlan)
    return frame[:cut] + hsr_tag(path, size, seq, inner) + frame[cut + 2 :]


def strip_tag(frame, vlan):
    cut = 16 if vlan else 12
    return frame[:cut] + frame[cut + 6 :]


def tshark_fields(frames, fields, build_dir=None):
    """Decode frames with tshark and return one dict of field strings per frame."""
    handle, path = tempfile.mkstemp(suffix=".pcap", dir=build_dir)
    os.close(handle)
    try:
        wrpcap(path, [Raw(f) for f in frames], linktype=1)
        args = ["tshark", "-r", path, "-T", "fields", "-E", "separator=|", "-E", "occurrence=f"]
        for name in fields:
            args += ["-e", name]
        out = subprocess.run(args, capture_output=True, text=True, check=True).stdout
    finally:
        os.unlink(path)
    rows = []
    for line in out.splitlines():
        values = line.split("|")
        rows.append(dict(zip(fields, values)))
    if len(rows) != len(frames):
        raise RuntimeError("tshark decoded %d of %d frames" % (len(rows), len(frames)))
    return rows


def tshark_int(text):
    if text is None or text == "":
        return None
    if text in ("True", "False"):
        return int(text == "True")
    return int(text, 0)


def mac_int(text):
    return int(text.replace(":", ""), 16)
