# =============================================================================
# test_ptp_frames.py : PTP frame builder checked against tshark
# =============================================================================
import os
import sys

import pytest

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "lib"))

import hsr_frames as hf  # noqa: E402
import tm_ptp as tp  # noqa: E402

SOURCE = bytes.fromhex("02BB00000002")
FIELDS = ["hsr.path", "hsr.sequence_nr", "hsr.lsdu_size", "vlan.id", "vlan.priority",
          "ptp.v2.messagetype", "ptp.v2.versionptp", "ptp.v2.majorsdoid", "ptp.v2.domainnumber",
          "ptp.v2.flags.twostep", "ptp.v2.correction.ns", "ptp.v2.correction.subns",
          "ptp.v2.sequenceid", "ptp.v2.clockidentity", "ptp.v2.sourceportid", "ptp.v2.controlfield",
          "ptp.v2.messagelength", "ptp.v2.sdr.origintimestamp.seconds",
          "ptp.v2.sdr.origintimestamp.nanoseconds", "ptp.v2.fu.preciseorigintimestamp.seconds",
          "ptp.v2.fu.preciseorigintimestamp.nanoseconds", "ptp.v2.pdrq.origintimestamp.seconds",
          "ptp.v2.pdrs.requestreceipttimestamp.seconds", "ptp.v2.pdrs.requestreceipttimestamp.nanoseconds",
          "ptp.v2.pdrs.requestingportidentity", "ptp.v2.pdrs.requestingsourceportid",
          "ptp.v2.pdfu.responseorigintimestamp.seconds", "ptp.v2.pdfu.responseorigintimestamp.nanoseconds",
          "ptp.v2.pdfu.requestingportidentity", "ptp.v2.pdfu.requestingsourceportid",
          "ptp.v2.an.priority1", "ptp.v2.an.grandmasterclockidentity",
          "ptp.v2.an.origintimestamp.seconds", "_ws.expert.message"]

REQUESTER = (0x0A0B0CFFFE0D0E0F, 2)


def messages():
    when = (0x1_2345_6789, 987_654_321)
    return [
        tp.sync(17, domain=3, correction=0x1234_5678_9ABC, timestamp=when),
        tp.sync(18, two_step=True, domain=3, correction=-(5 << 16) - 0x8000),
        tp.follow_up(18, domain=3, correction=(1000 << 16) + 0x4000, timestamp=when),
        tp.pdelay_req(0xFFFF, minor_sdo=1, timestamp=(3, 0)),
        tp.pdelay_resp(0xFFFF, REQUESTER, timestamp=(7, 123)),
        tp.pdelay_resp_follow_up(0xFFFF, REQUESTER, timestamp=(7, 456), correction=0x7FFF),
        tp.announce(300, domain=3, announce={"priority1": 100}, timestamp=(5, 6)),
    ]


def frames():
    out = []
    for number, message in enumerate(messages()):
        for vlan in (None, 0x8000 | 1588):
            out.append((message, vlan, True, tp.ptp_frame(message, SOURCE, vlan=vlan, hsr=(1, 0x100 + number))))
            out.append((message, vlan, False, tp.ptp_frame(message, SOURCE, vlan=vlan)))
    return out


@pytest.fixture(scope="module")
def decoded():
    items = frames()
    rows = hf.tshark_fields([f for _, _, _, f in items], FIELDS)
    return list(zip(items, rows))


def correction_from(row):
    ns = int(row["ptp.v2.correction.ns"])
    sub = float(row["ptp.v2.correction.subns"] or 0)
    return ns, sub


def test_header_fields(decoded):
    for (message, vlan, hsr, frame), row in decoded:
        assert int(row["ptp.v2.messagetype"], 0) == message.message_type
        assert int(row["ptp.v2.versionptp"]) == 2
        assert int(row["ptp.v2.majorsdoid"], 0) == message.major_sdo
        assert int(row["ptp.v2.domainnumber"]) == message.domain
        assert int(row["ptp.v2.sequenceid"]) == message.sequence_id
        assert int(row["ptp.v2.clockidentity"], 0) == message.clock_identity
        assert int(row["ptp.v2.sourceportid"]) == message.port_number
        assert int(row["ptp.v2.messagelength"]) == message.length
        assert int(row["ptp.v2.controlfield"], 0) == message.control
        assert (row["ptp.v2.flags.twostep"] in ("1", "True")) == message.two_step
        if vlan is not None:
            assert int(row["vlan.id"]) == 1588 and int(row["vlan.priority"], 0) == 4


def test_correction_as_dissected(decoded):
    for (message, _, _, _), row in decoded:
        ns, sub = correction_from(row)
        assert ns == message.correction >> 16
        assert sub == pytest.approx((message.correction & 0xFFFF) / 65536.0)


def test_hsr_tag(decoded):
    for (_, vlan, hsr, frame), row in decoded:
        if not hsr:
            assert row["hsr.path"] == ""
            continue
        view = tp.PtpView(frame)
        assert int(row["hsr.path"]) == view.hsr[0] == 1
        assert int(row["hsr.sequence_nr"]) == view.hsr[1]
        assert int(row["hsr.lsdu_size"]) == view.hsr[2]
        assert "wrong" not in row["_ws.expert.message"].lower()


def test_timestamps(decoded):
    for (message, _, _, _), row in decoded:
        seconds, nanoseconds = message.timestamp
        prefix = {tp.SYNC: "sdr.origintimestamp", tp.FOLLOW_UP: "fu.preciseorigintimestamp",
                  tp.PDELAY_REQ: "pdrq.origintimestamp", tp.PDELAY_RESP: "pdrs.requestreceipttimestamp",
                  tp.PDELAY_RESP_FOLLOW_UP: "pdfu.responseorigintimestamp",
                  tp.ANNOUNCE: "an.origintimestamp"}[message.message_type]
        assert int(row["ptp.v2.%s.seconds" % prefix]) == seconds
        if prefix != "an.origintimestamp" and prefix != "pdrq.origintimestamp":
            assert int(row["ptp.v2.%s.nanoseconds" % prefix]) == nanoseconds
        if message.message_type in (tp.PDELAY_RESP, tp.PDELAY_RESP_FOLLOW_UP):
            kind = "pdrs" if message.message_type == tp.PDELAY_RESP else "pdfu"
            assert int(row["ptp.v2.%s.requestingportidentity" % kind], 0) == REQUESTER[0]
            assert int(row["ptp.v2.%s.requestingsourceportid" % kind]) == REQUESTER[1]
        if message.message_type == tp.ANNOUNCE:
            assert int(row["ptp.v2.an.priority1"]) == 100
            assert int(row["ptp.v2.an.grandmasterclockidentity"], 0) == message.clock_identity


def test_view_round_trip():
    for message, vlan, hsr, frame in frames():
        view = tp.PtpView(frame)
        assert view.is_ptp
        assert view.offset == 14 + (4 if vlan is not None else 0) + (6 if hsr else 0)
        assert view.correction == message.correction
        assert view.key == (message.domain, message.sequence_id, message.source_port_identity)
        parsed = view.message
        assert parsed.to_bytes() == message.to_bytes()
        edited = tp.PtpView(view.with_correction(-1))
        assert edited.correction == -1 and len(edited.frame) == len(frame)


def test_specified_offsets():
    message = tp.sync(0x1234, domain=9, two_step=True, correction=0x0102030405060708)
    for vlan, shift in ((None, 0), (0x0001, 4)):
        frame = tp.ptp_frame(message, SOURCE, vlan=vlan, hsr=(0, 5))
        assert frame[20 + shift] & 0xF == tp.SYNC
        assert frame[24 + shift] == 9
        assert frame[26 + shift:28 + shift] == bytes([0x02, 0x00])
        assert frame[28 + shift:36 + shift] == bytes.fromhex("0102030405060708")
        assert frame[50 + shift:52 + shift] == bytes.fromhex("1234")
