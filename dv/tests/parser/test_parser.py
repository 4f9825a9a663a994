# =============================================================================
# test_parser.py : tm_parser against tshark decoding
# =============================================================================

import binascii
import os
import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import hsr_frames as hf
import prp_frames as pf
import tm_defs
from tm_clock import start_clock

HDR_FIELDS = {
    "DA": (0, 48),
    "SA": (48, 48),
    "VLAN": (96, 1),
    "PCP": (97, 3),
    "VID": (100, 12),
    "HSR": (112, 1),
    "PATH": (113, 4),
    "SIZE": (117, 12),
    "SEQ": (129, 16),
    "ETYPE": (145, 16),
    "PTP": (161, 1),
    "PTP_TYPE": (162, 4),
    "PTP_DOMAIN": (166, 8),
    "TWO_STEP": (174, 1),
    "SUP": (175, 1),
    "PDELAY": (176, 1),
    "SHORT": (177, 1),
}

TSHARK_FIELDS = [
    "frame.protocols",
    "eth.dst",
    "eth.src",
    "eth.type",
    "vlan.priority",
    "vlan.id",
    "vlan.etype",
    "hsr.path",
    "hsr.lsdu_size",
    "hsr.sequence_nr",
    "hsr.type",
    "ptp.v2.messagetype",
    "ptp.v2.domainnumber",
    "ptp.v2.flags.twostep",
    "ptp.v2.sequenceid",
]

NODE = "02:00:5e:10:00:01"
PEER = "02:00:5e:10:00:02"
GOOSE = "01:0c:cd:01:00:01"
PTP_MC = "01:1b:19:00:00:00"
SUP_MC = "01:15:4e:00:01:00"


def with_source(body, source):
    """PTP message with its 10-byte sourcePortIdentity replaced."""
    return body[:20] + source + body[30:]


def source_crc(frame, vlan, hsr):
    """CRC-16 of sourcePortIdentity computed by Python, poly 0x1021 from 0xFFFF."""
    start = 14 + 4 * vlan + 6 * hsr + 20
    return binascii.crc_hqx(frame[start : start + 10], 0xFFFF)


def unpack_hdr(value):
    return {name: (value >> lo) & ((1 << width) - 1) for name, (lo, width) in HDR_FIELDS.items()}


def unpack_rct(value):
    """Trailer record in the order of prp_frames.record."""
    fields = tm_defs.unpack("TM_RCT", value, ["VALID", "SUFFIX", "LAN", "SEQ", "SIZE"])
    return (fields["VALID"], fields["SUFFIX"], fields["LAN"], fields["SEQ"], fields["SIZE"])


def expected_from_tshark(frame, row):
    """Expected header fields from tshark's decode; None where tshark has no value."""
    protocols = row["frame.protocols"].split(":")
    exp = {}
    exp["DA"] = hf.mac_int(row["eth.dst"]) if row["eth.dst"] else None
    exp["SA"] = hf.mac_int(row["eth.src"]) if row["eth.src"] else None
    vlan = "vlan" in protocols
    hsr = "hsr" in protocols
    exp["VLAN"] = int(vlan)
    exp["PCP"] = hf.tshark_int(row["vlan.priority"]) if vlan else 0
    exp["VID"] = hf.tshark_int(row["vlan.id"]) if vlan else 0
    exp["HSR"] = int(hsr)
    exp["PATH"] = hf.tshark_int(row["hsr.path"]) if hsr else 0
    exp["SIZE"] = hf.tshark_int(row["hsr.lsdu_size"]) if hsr else 0
    exp["SEQ"] = hf.tshark_int(row["hsr.sequence_nr"]) if hsr else 0
    if hsr:
        etype = hf.tshark_int(row["hsr.type"])
    elif vlan:
        etype = hf.tshark_int(row["vlan.etype"])
    else:
        etype = hf.tshark_int(row["eth.type"])
    exp["ETYPE"] = etype
    ptp = etype == hf.ETYPE_PTP
    exp["PTP"] = int(ptp)
    if "ptp" in protocols:
        exp["PTP_TYPE"] = hf.tshark_int(row["ptp.v2.messagetype"])
        exp["PTP_DOMAIN"] = hf.tshark_int(row["ptp.v2.domainnumber"])
        exp["TWO_STEP"] = hf.tshark_int(row["ptp.v2.flags.twostep"])
    elif etype is not None and not ptp:
        exp["PTP_TYPE"] = exp["PTP_DOMAIN"] = exp["TWO_STEP"] = 0
    exp["SUP"] = int(etype == hf.ETYPE_SUP) if etype is not None else None
    exp["PDELAY"] = int(row["eth.dst"] == hf.MAC_PDELAY) if row["eth.dst"] else None
    # the frame ends before byte 14 or inside a tag tshark recognized
    tag_end = 14 + (4 if vlan else 0) + (4 if hsr else 0)
    if len(frame) < 14:
        exp["SHORT"] = 1
    elif len(frame) < 32:
        exp["SHORT"] = int(len(frame) < tag_end)
    else:
        exp["SHORT"] = 0
    seq = hf.tshark_int(row["ptp.v2.sequenceid"]) if "ptp" in protocols else None
    return exp, seq, ptp


class ParserBench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.hdrs = []
        self.ptps = []
        self.ends = []
        self.rcts = []
        self.events = []

    async def start(self):
        start_clock(self.dut.clk, 3.2, "ns")
        self.idle()
        cocotb.start_soon(self.monitor())

    def idle(self):
        d = self.dut
        d.s_valid.value = 0
        d.s_ready.value = 1
        d.s_data.value = 0
        d.s_keep.value = 0
        d.s_sof.value = 0
        d.s_eof.value = 0
        d.s_status.value = 0

    async def reset(self, cycles=4):
        self.dut.rst.value = 1
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst.value = 0

    async def monitor(self):
        d = self.dut
        while True:
            await RisingEdge(d.clk)
            await ReadOnly()
            self.cycle += 1
            if int(d.rst.value):
                continue
            if int(d.hdr_valid.value):
                self.hdrs.append((self.cycle, int(d.hdr.value)))
                self.events.append(("hdr", self.cycle))
            if int(d.ptp_valid.value):
                self.ptps.append((self.cycle, int(d.ptp_seq_id.value), int(d.ptp_src_crc.value)))
                self.events.append(("ptp", self.cycle))
            if int(d.end_valid.value):
                self.ends.append((self.cycle, int(d.end_status.value), int(d.end_len.value)))
                self.rcts.append(unpack_rct(int(d.end_rct.value)))
                self.events.append(("end", self.cycle))

    async def send(self, frame, status=0, rng=None, gaps=0.0, ready=1.0, beats_log=None):
        """Send one frame. Returns the cycle of each accepted beat."""
        d = self.dut
        words = [frame[i : i + 4] for i in range(0, len(frame), 4)]
        accepted = []
        index = 0
        while index < len(words):
            word = words[index]
            valid = 1 if (rng is None or rng.random() >= gaps) else 0
            rdy = 1 if (rng is None or rng.random() < ready) else 0
            d.s_valid.value = valid
            d.s_ready.value = rdy
            d.s_data.value = int.from_bytes(word.ljust(4, b"\0"), "little")
            d.s_keep.value = (1 << len(word)) - 1
            d.s_sof.value = int(index == 0)
            d.s_eof.value = int(index == len(words) - 1)
            d.s_status.value = status if index == len(words) - 1 else 0
            await RisingEdge(d.clk)
            if valid and rdy:
                accepted.append(self.cycle + 1)
                index += 1
        self.idle()
        return accepted


def check_frames(bench, frames, statuses, beat_cycles, log):
    rows = hf.tshark_fields(frames, TSHARK_FIELDS, os.environ.get("TM_BUILD_DIR"))
    assert len(bench.hdrs) == len(frames), "headers %d, frames %d" % (len(bench.hdrs), len(frames))
    assert len(bench.ends) == len(frames), "ends %d, frames %d" % (len(bench.ends), len(frames))
    ptp_index = 0
    checked_fields = 0
    for n, frame in enumerate(frames):
        exp, seq, ptp = expected_from_tshark(frame, rows[n])
        cycle, value = bench.hdrs[n]
        got = unpack_hdr(value)
        for name, want in exp.items():
            if want is None:
                continue
            checked_fields += 1
            assert got[name] == want, "frame %d (%d bytes) field %s: got %#x, tshark %#x" % (
                n,
                len(frame),
                name,
                got[name],
                want,
            )
        # registered at the edge that takes byte 31 or the last beat
        beats = beat_cycles[n]
        due = beats[min(7, len(beats) - 1)]
        assert cycle == due, "frame %d header at %d, due %d" % (n, cycle, due)
        end_cycle, end_status, end_len = bench.ends[n]
        assert end_cycle == beats[-1]
        assert end_status == statuses[n]
        assert end_len == len(frame), "frame %d length %d, sent %d" % (n, end_len, len(frame))
        assert bench.rcts[n] == pf.record(frame), "frame %d trailer %s, expected %s" % (n, bench.rcts[n], pf.record(frame))
        if got["PTP"]:
            pcycle, pseq, pcrc = bench.ptps[ptp_index]
            ptp_index += 1
            assert cycle <= pcycle <= end_cycle
            if seq is not None:
                assert pseq == seq, "frame %d sequenceId %d, tshark %d" % (n, pseq, seq)
                checked_fields += 1
                offset = 14 + 4 * got["VLAN"] + 6 * got["HSR"] + 30
                assert pcycle == beats[offset // 4], "frame %d sequenceId late" % n
                want_crc = source_crc(frame, got["VLAN"], got["HSR"])
                assert pcrc == want_crc, "frame %d source CRC %#06x, expected %#06x" % (n, pcrc, want_crc)
                checked_fields += 1
    assert ptp_index == len(bench.ptps), "extra PTP pulses"
    log.info("%d frames, %d fields compared with tshark", len(frames), checked_fields)
    return checked_fields


def directed_frames():
    frames = []
    payload = bytes(range(46))
    sync = with_source(hf.ptp_message(hf.PTP_SYNC, domain=0, two_step=True, seq_id=0x1234), bytes(range(1, 11)))
    follow = with_source(hf.ptp_message(hf.PTP_FOLLOW_UP, domain=4, two_step=False, seq_id=0xBEEF), bytes.fromhex("0011 22ff fe33 4455 0002"))
    announce = with_source(hf.ptp_message(hf.PTP_ANNOUNCE, domain=93, seq_id=7), bytes([0xFF] * 10))
    pdreq = with_source(hf.ptp_message(hf.PTP_PDELAY_REQ, seq_id=0x8001), bytes.fromhex("a0b1c2d3e4f5a6b70001"))
    pdresp = hf.ptp_message(hf.PTP_PDELAY_RESP, two_step=True, seq_id=0x8002)
    sup = bytes.fromhex("0000") + bytes.fromhex("0017") + bytes.fromhex("1706") + bytes.fromhex(NODE.replace(":", "")) + bytes(20)
    for vlan in (None, (4, 92), (7, 1588)):
        for hsr in (None, (0, 1), (1, 0xFFFF)):
            frames.append(hf.build_frame(GOOSE, PEER, payload, hf.ETYPE_IPV4, vlan, hsr))
            frames.append(hf.build_frame(PTP_MC, PEER, sync, hf.ETYPE_PTP, vlan, hsr))
            frames.append(hf.build_frame(PTP_MC, PEER, follow, hf.ETYPE_PTP, vlan, hsr))
            frames.append(hf.build_frame(PTP_MC, NODE, announce, hf.ETYPE_PTP, vlan, hsr))
            frames.append(hf.build_frame(SUP_MC, PEER, sup, hf.ETYPE_SUP, vlan, hsr))
    frames.append(hf.build_frame(hf.MAC_PDELAY, PEER, pdreq, hf.ETYPE_PTP))
    frames.append(hf.build_frame(hf.MAC_PDELAY, PEER, pdresp, hf.ETYPE_PTP))
    frames.append(hf.build_frame(hf.MAC_PDELAY, PEER, pdresp, hf.ETYPE_PTP, (6, 1)))
    # long frame and a unicast with an odd length
    frames.append(hf.build_frame(NODE, PEER, bytes(1500), hf.ETYPE_IPV4, None, (0, 300)))
    frames.append(hf.build_frame(NODE, PEER, bytes(range(61)), 0x88B8, (3, 5), (1, 301)))
    return frames


@cocotb.test()
async def test_tag_combinations(dut):
    """Every tag combination and PTP kind, ring-style stream without gaps."""
    bench = ParserBench(dut)
    await bench.start()
    await bench.reset()
    frames = directed_frames()
    beats = []
    for frame in frames:
        beats.append(await bench.send(frame))
        for _ in range(3):
            await RisingEdge(dut.clk)
    for _ in range(4):
        await RisingEdge(dut.clk)
    check_frames(bench, frames, [0] * len(frames), beats, dut._log)


@cocotb.test()
async def test_short_frames(dut):
    """Frames of 1 to 60 bytes, cut inside every tag, back to back."""
    bench = ParserBench(dut)
    await bench.start()
    await bench.reset()
    rng = random.Random(11)
    full = [
        hf.build_frame(GOOSE, PEER, bytes(range(40)), hf.ETYPE_IPV4, None, None),
        hf.build_frame(GOOSE, PEER, bytes(range(40)), hf.ETYPE_IPV4, (2, 10), (1, 9)),
        hf.build_frame(GOOSE, PEER, bytes(range(40)), hf.ETYPE_IPV4, None, (0, 10)),
        hf.build_frame(PTP_MC, PEER, with_source(hf.ptp_message(hf.PTP_SYNC, 3, True, 555), bytes(range(0x90, 0x9A))), hf.ETYPE_PTP, (1, 2), (1, 11)),
        hf.build_frame(PTP_MC, PEER, with_source(hf.ptp_message(hf.PTP_SYNC, 3, True, 556), bytes(range(0x31, 0x3B))), hf.ETYPE_PTP, None, None),
    ]
    frames = []
    statuses = []
    beats = []
    for length in range(1, 61):
        frame = rng.choice(full)[:length]
        frames.append(frame)
        statuses.append(rng.choice([0, 0, 2, 1]))
        beats.append(await bench.send(frame, statuses[-1]))
    for _ in range(4):
        await RisingEdge(dut.clk)
    rows = hf.tshark_fields(frames, TSHARK_FIELDS, os.environ.get("TM_BUILD_DIR"))
    assert len(bench.hdrs) == len(frames) and len(bench.ends) == len(frames)
    for n, frame in enumerate(frames):
        got = unpack_hdr(bench.hdrs[n][1])
        exp, _, _ = expected_from_tshark(frame, rows[n])
        assert got["SHORT"] == exp["SHORT"], "length %d short %d" % (len(frame), got["SHORT"])
        if len(frame) >= 14:
            assert got["DA"] == exp["DA"] and got["SA"] == exp["SA"]
        else:
            # the destination bytes that arrived, also for a frame of one beat
            known = min(len(frame), 6)
            assert got["DA"] >> (8 * (6 - known)) == int.from_bytes(frame[:known], "big"), "length %d" % len(frame)
            assert not got["PTP"] and not got["HSR"], "length %d" % len(frame)
        assert bench.ends[n][1:] == (statuses[n], len(frame))
        # header and end together below 32 bytes
        if len(frame) <= 32:
            assert bench.hdrs[n][0] == bench.ends[n][0]
    # one PTP pulse per PTP frame, at the sequenceId beat or with zero at the end
    ptp_frames = [n for n in range(len(frames)) if unpack_hdr(bench.hdrs[n][1])["PTP"]]
    assert len(bench.ptps) == len(ptp_frames)
    for n, (cycle, seq, crc) in zip(ptp_frames, bench.ptps):
        got = unpack_hdr(bench.hdrs[n][1])
        offset = 14 + 4 * got["VLAN"] + 6 * got["HSR"] + 30
        frame = frames[n]
        if len(frame) >= offset + 2:
            want = hf.tshark_int(rows[n]["ptp.v2.sequenceid"])
            if want is None:
                want = int.from_bytes(frame[offset : offset + 2], "big")
            want_crc = source_crc(frame, got["VLAN"], got["HSR"])
            assert (cycle, seq, crc) == (beats[n][offset // 4], want, want_crc), "length %d" % len(frame)
        else:
            assert (cycle, seq, crc) == (bench.ends[n][0], 0, 0), "length %d" % len(frame)
    dut._log.info("%d short frames, %d with the PTP flag", len(frames), len(ptp_frames))


@cocotb.test()
async def test_random_backpressure(dut):
    """Random frames with gaps and a stalling ready, as on the interlink."""
    bench = ParserBench(dut)
    await bench.start()
    await bench.reset()
    rng = random.Random(5)
    frames = []
    beats = []
    statuses = []
    for _ in range(120):
        vlan = rng.choice([None, (rng.randrange(8), rng.randrange(4096))])
        hsr = rng.choice([None, (rng.randrange(16), rng.randrange(65536))])
        kind = rng.randrange(4)
        if kind == 0:
            msg = rng.choice(list(hf.PTP_LENGTHS))
            body = hf.ptp_message(msg, rng.randrange(256), rng.random() < 0.5, rng.randrange(65536), rng.randrange(16))
            body = with_source(body, bytes(rng.randrange(256) for _ in range(10)))
            frame = hf.build_frame(PTP_MC, PEER, body, hf.ETYPE_PTP, vlan, hsr)
        elif kind == 1:
            frame = hf.build_frame(SUP_MC, PEER, bytes(rng.randrange(256) for _ in range(30)), hf.ETYPE_SUP, vlan, hsr)
        else:
            size = rng.randrange(20, 200)
            frame = hf.build_frame(GOOSE, NODE, bytes(rng.randrange(256) for _ in range(size)), rng.randrange(0x600, 0x10000), vlan, hsr)
        frames.append(frame)
        statuses.append(rng.choice([0] * 6 + [1, 4, 16, 24]))
        beats.append(await bench.send(frame, statuses[-1], rng, gaps=0.3, ready=0.7))
        for _ in range(rng.randrange(3)):
            await RisingEdge(dut.clk)
    for _ in range(4):
        await RisingEdge(dut.clk)
    check_frames(bench, frames, statuses, beats, dut._log)


@cocotb.test()
async def test_reset_mid_frame(dut):
    """Reset inside a frame, the rest of it ignored, a frame in the first cycle after reset."""
    bench = ParserBench(dut)
    await bench.start()
    await bench.reset()
    sync = hf.ptp_message(hf.PTP_SYNC, 1, True, 4321)
    first = hf.build_frame(PTP_MC, PEER, sync, hf.ETYPE_PTP, (5, 7), (0, 100))
    d = dut
    # 5 beats of the frame, then reset while the rest keeps coming
    words = [first[i : i + 4] for i in range(0, len(first), 4)]
    for index, word in enumerate(words):
        d.s_valid.value = 1
        d.s_data.value = int.from_bytes(word.ljust(4, b"\0"), "little")
        d.s_keep.value = (1 << len(word)) - 1
        d.s_sof.value = int(index == 0)
        d.s_eof.value = int(index == len(words) - 1)
        d.rst.value = int(5 <= index < 8)
        await RisingEdge(d.clk)
    bench.idle()
    d.rst.value = 1
    await RisingEdge(d.clk)
    # next frame starts in the first cycle after reset
    d.rst.value = 0
    assert not bench.hdrs and not bench.ptps and not bench.ends, "pulses from the frame cut by reset"
    second = hf.build_frame(PTP_MC, NODE, hf.ptp_message(hf.PTP_FOLLOW_UP, 2, False, 999), hf.ETYPE_PTP, None, (1, 101))
    beats = [await bench.send(second)]
    for _ in range(4):
        await RisingEdge(d.clk)
    check_frames(bench, [second], [0], beats, dut._log)


def trailer_frames(rng):
    """Trailers for every end lane, VLAN and not, right and wrong, padded and too short."""
    frames = []
    for vlan in (None, (3, 92)):
        head = 18 if vlan else 14
        lengths = list(range(head + 7, head + 19)) + list(range(58, 71)) + [1514, 1515, 1516, 1517, 1518 + (4 if vlan else 0)]
        for length in lengths:
            body = pf.llc_frame(length - 6, vlan) if length < 76 else pf.ip_frame(length - 6, vlan)
            seq = rng.randrange(65536)
            frames.append(pf.with_trailer(body, seq, pf.LAN_A))
            frames.append(pf.with_trailer(body, seq, pf.LAN_B))
            frames.append(pf.with_trailer(body, seq, rng.choice([0, 1, 5, 0xC, 0xF])))
            frames.append(pf.with_trailer(body, seq, pf.LAN_A, suffix=rng.choice([0x88FA, 0x89FB, 0x892F, 0x0000])))
            frames.append(pf.with_trailer(body, seq, pf.LAN_B, size_delta=rng.choice([-1, 1, 2, -16, 64])))
            # the size of the other tag form: 4 off
            frames.append(pf.with_trailer(body, seq, pf.LAN_A, size_delta=-4 if vlan else 4))
        # padded short frames, and a trailer followed by padding
        for length in range(head + 1, 54):
            frames.append(pf.append_trailer(pf.llc_frame(length, vlan), rng.randrange(65536), rng.choice([pf.LAN_A, pf.LAN_B])))
        for length in (42, 46, 53):
            frames.append(pf.append_trailer(pf.ip_frame(length, vlan), rng.randrange(65536), pf.LAN_B))
            late = pf.with_trailer(pf.ip_frame(length, vlan), 7, pf.LAN_A)
            frames.append(late + bytes(60 - len(late)))
    return frames


def too_short_frames():
    """Frames without six bytes after their header, ending in the suffix anyway."""
    frames = []
    for length in range(2, 24):
        plain = pf.llc_frame(max(length, 14))[:length]
        frames.append(plain[:-2] + bytes.fromhex("88fb"))
        if length >= 18:
            tagged = pf.llc_frame(length, (1, 2))
            frames.append(tagged[:-4] + bytes([0xA0, length - 18]) + bytes.fromhex("88fb"))
    return frames


@cocotb.test()
async def test_trailers(dut):
    """Trailer records against the rule and tshark, every end lane, with gaps and a stalling ready."""
    bench = ParserBench(dut)
    await bench.start()
    await bench.reset()
    rng = random.Random(31)
    frames = trailer_frames(rng) + too_short_frames()
    beats = []
    for n, frame in enumerate(frames):
        if n % 2:
            beats.append(await bench.send(frame))
        else:
            beats.append(await bench.send(frame, 0, rng, gaps=0.3, ready=0.7))
    for _ in range(4):
        await RisingEdge(dut.clk)
    assert len(bench.ends) == len(frames)
    valid = 0
    for n, frame in enumerate(frames):
        assert bench.ends[n][0] == beats[n][-1], "frame %d: end pulse not on its last beat" % n
        assert bench.rcts[n] == pf.record(frame), "frame %d (%d bytes): trailer %s, expected %s" % (n, len(frame), bench.rcts[n], pf.record(frame))
        valid += bench.rcts[n][0]
    # tshark shows no trailer behind an empty 802.3 payload, so the 20-byte untagged frames stay out
    shown = [n for n, frame in enumerate(frames) if not (len(frame) == 20 and pf.header_bytes(frame) == 14)]
    decoded = pf.check_with_tshark([frames[n] for n in shown], [bench.rcts[n] for n in shown], os.environ.get("TM_BUILD_DIR"))
    ends = {len(frame) % 4 for frame in frames if pf.record(frame)[0]}
    assert ends == {0, 1, 2, 3}, "valid trailers ended in lanes %s only" % sorted(ends)
    dut._log.info("%d frames, %d valid trailers, %d decoded by tshark", len(frames), valid, decoded)
