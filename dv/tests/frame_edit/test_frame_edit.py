# =============================================================================
# test_frame_edit.py : tag and trailer edits of every mode against scapy and tshark
# =============================================================================

import os
import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import hsr_frames as hf
import prp_frames as pf
import tm_defs
from tm_clock import start_clock

GOOSE = "01:0c:cd:01:00:01"
NODE = "02:00:5e:10:00:01"
PEER = "02:00:5e:10:00:02"

DANH = tm_defs.DEFS["TM_MODE_DANH"]
DANP = tm_defs.DEFS["TM_MODE_DANP"]
REDBOX_SAN = tm_defs.DEFS["TM_MODE_REDBOX_SAN"]
REDBOX_PRP = tm_defs.DEFS["TM_MODE_REDBOX_PRP"]
QUADBOX = tm_defs.DEFS["TM_MODE_QUADBOX"]
MODES = [DANH, DANP, REDBOX_SAN, REDBOX_PRP, QUADBOX]
MODE_NAMES = {DANH: "DANH", DANP: "DANP", REDBOX_SAN: "HSR-SAN RedBox", REDBOX_PRP: "HSR-PRP RedBox", QUADBOX: "QuadBox"}
TRUNC = 1 << tm_defs.DEFS["TM_STAT_TRUNC"]


# -----------------------------------------------------------------------------
# Reference rules
# -----------------------------------------------------------------------------
def insert_tag(frame, path, seq):
    """HSR tag after the addresses or the VLAN tag, LSDU size of the frame as
    the ring MAC pads it, by byte slicing of the scapy frame."""
    cut = pf.header_bytes(frame) - 2
    tagged_len = len(frame) + 6
    size = hf.lsdu_size(tagged_len, cut == 16)
    inner = int.from_bytes(frame[cut : cut + 2], "big")
    return frame[:cut] + hf.hsr_tag(path, size, seq, inner) + frame[cut + 2 :]


class Config:
    def __init__(self, mode, keep=0, netid=0, lan_b=0):
        self.mode = mode
        self.keep = keep
        self.netid = netid
        self.lan_b = lan_b

    def apply(self, dut):
        dut.cfg_mode.value = self.mode
        dut.cfg_prp_keep.value = self.keep
        dut.cfg_netid.value = self.netid
        dut.cfg_redbox_lan.value = self.lan_b


class Item:
    """One input frame with its descriptor fields and the frame the rules give."""

    def __init__(self, frame, tag_new=0, hsr_in=0, rct=0, path=0, seq=0, status=0, ptp=0):
        self.frame = frame
        self.ptp = ptp
        self.tag_new = tag_new
        self.hsr_in = hsr_in
        self.rct = rct
        self.path = path
        self.seq = seq
        self.status = status
        self.vlan = len(frame) >= 14 and frame[12:14] == b"\x81\x00"
        self.stamp = (0, 0)
        self.want = None
        self.tag = None  # (path, seq) of an expected HSR tag
        self.trailer = None  # (seq, lan) of an expected trailer
        self.redbox = None  # (NetId, LanId) tshark must read from the path field

    def desc(self):
        return tm_defs.pack(
            "TM_DESC",
            TAG_NEW=self.tag_new,
            HSR_IN=self.hsr_in,
            VLAN_IN=int(self.vlan),
            RCT=self.rct,
            PTP=self.ptp,
            PATH=self.path,
            SEQ=self.seq,
            LEN=len(self.frame),
            DEST=15,
        )


def expect_ring(item, cfg):
    """Ring egress: the descriptor's PATH is the port (0 for A, 1 for B)."""
    item.want = item.frame
    if not item.tag_new:
        return
    if cfg.mode == DANP:
        lan = pf.LAN_B if item.path == 1 else pf.LAN_A
        item.want = pf.append_trailer(item.frame, item.seq, lan)
        item.trailer = (item.seq, lan)
    elif cfg.mode == REDBOX_PRP and item.rct:
        path = (cfg.netid << 1) | cfg.lan_b
        item.want = insert_tag(pf.strip_trailer(item.frame), path, item.seq)
        item.tag = (path, item.seq)
        item.redbox = (cfg.netid, cfg.lan_b)
    else:
        item.want = insert_tag(item.frame, item.path, item.seq)
        item.tag = (item.path, item.seq)


def expect_interlink(item, cfg):
    frame = item.frame
    if cfg.mode == DANP and item.rct and not cfg.keep:
        frame = pf.strip_trailer(frame)
    if item.hsr_in and cfg.mode != QUADBOX:
        frame = hf.strip_tag(frame, item.vlan)
    if cfg.mode == REDBOX_PRP and item.hsr_in and not item.ptp:
        lan = pf.LAN_B if cfg.lan_b else pf.LAN_A
        frame = pf.append_trailer(frame, item.seq, lan)
        item.trailer = (item.seq, lan)
    item.want = frame


def expect_host(item, cfg):
    item.want = hf.strip_tag(item.frame, item.vlan) if item.hsr_in else item.frame


EXPECT = {"ring": expect_ring, "il": expect_interlink, "host": expect_host}


# -----------------------------------------------------------------------------
# Frames
# -----------------------------------------------------------------------------
def plain_frame(rng, length, vlan):
    """Frame of length bytes which tshark delimits, so a trailer behind it shows:
    802.3 up to 200 bytes, IPv4 beyond, whose length field could not state it."""
    tag = (rng.randrange(8), rng.randrange(1, 4095)) if vlan else None
    dst = rng.choice([GOOSE, NODE])
    if length > 200:
        return pf.ip_frame(length, tag, dst=dst, src=PEER, fill=rng.randrange(256))
    return pf.llc_frame(length, tag, dst=dst, src=PEER, fill=rng.randrange(256))


def prp_frame(rng, length, vlan, lan=None):
    """A LAN frame with a valid trailer, length bytes before the trailer and padding."""
    lan = lan if lan is not None else rng.choice([pf.LAN_A, pf.LAN_B])
    return pf.append_trailer(plain_frame(rng, length, vlan), rng.randrange(65536), lan)


def hsr_frame(rng, length, vlan, seq):
    return insert_tag(plain_frame(rng, length, vlan), rng.randrange(16), seq)


def random_stamp(rng):
    return (rng.getrandbits(tm_defs.DEFS["TM_TIME_W"]), rng.getrandbits(tm_defs.DEFS["TM_RAW_W"]))


def ring_items(rng, lengths, port=None):
    """Interlink or host frames bound for a ring port, some with a valid trailer."""
    items = []
    for length in lengths:
        vlan = rng.random() < 0.5 and length >= 18
        seq = rng.randrange(65536)
        path = port if port is not None else rng.randrange(2)
        if rng.random() < 0.4:
            items.append(Item(prp_frame(rng, length, vlan), tag_new=1, rct=1, path=path, seq=seq))
        else:
            items.append(Item(plain_frame(rng, length, vlan), tag_new=int(rng.random() < 0.85), path=path, seq=seq))
    return items


def interlink_items(rng, lengths):
    """Ring or LAN frames bound for the interlink or the host."""
    items = []
    for length in lengths:
        vlan = rng.random() < 0.5 and length >= 18
        seq = rng.randrange(65536)
        kind = rng.randrange(3)
        if kind == 0:
            ptp = int(rng.random() < 0.2)
            items.append(Item(hsr_frame(rng, length, vlan, seq), hsr_in=1, seq=seq, path=rng.randrange(16), ptp=ptp))
        elif kind == 1:
            items.append(Item(prp_frame(rng, length, vlan), rct=1, seq=seq))
        else:
            items.append(Item(plain_frame(rng, length, vlan), seq=seq))
    return items


# -----------------------------------------------------------------------------
# Stream driver and monitor
# -----------------------------------------------------------------------------
class Source:
    def __init__(self, dut, prefix, rng, gaps=0.0):
        self.dut = dut
        self.p = prefix
        self.rng = rng
        self.gaps = gaps
        self.queue = []
        self.idle()

    def sig(self, name):
        return getattr(self.dut, "%s_%s" % (self.p, name))

    def idle(self):
        for name in ("valid", "data", "keep", "sof", "eof", "status", "desc", "ts", "raw"):
            self.sig("s_" + name).value = 0

    async def run(self):
        clk = self.dut.clk
        while True:
            if not self.queue:
                self.idle()
                await RisingEdge(clk)
                continue
            item = self.queue.pop(0)
            frame = item.frame
            words = [frame[i : i + 4] for i in range(0, len(frame), 4)]
            desc = item.desc()
            index = 0
            while index < len(words):
                if self.rng.random() < self.gaps:
                    self.sig("s_valid").value = 0
                    await RisingEdge(clk)
                    continue
                word = words[index]
                last = index == len(words) - 1
                self.sig("s_valid").value = 1
                self.sig("s_data").value = int.from_bytes(word.ljust(4, b"\0"), "little")
                self.sig("s_keep").value = (1 << len(word)) - 1
                self.sig("s_sof").value = int(index == 0)
                self.sig("s_eof").value = int(last)
                self.sig("s_status").value = item.status if last else 0
                self.sig("s_desc").value = desc if index == 0 else 0
                self.sig("s_ts").value = item.stamp[0] if index == 0 else 0
                self.sig("s_raw").value = item.stamp[1] if index == 0 else 0
                await ReadOnly()
                taken = int(self.sig("s_ready").value) and not int(self.dut.rst.value)
                await RisingEdge(clk)
                if taken:
                    index += 1
            self.sig("s_valid").value = 0


class Sink:
    """Collects output frames with a random ready and counts gaps inside frames."""

    def __init__(self, dut, prefix, rng, ready=1.0):
        self.dut = dut
        self.p = prefix
        self.rng = rng
        self.ready = ready
        self.frames = []
        self.current = None
        self.gaps = 0

    def sig(self, name):
        return getattr(self.dut, "%s_%s" % (self.p, name))

    async def run(self):
        clk = self.dut.clk
        while True:
            self.sig("m_ready").value = int(self.rng.random() < self.ready)
            await ReadOnly()
            if int(self.dut.rst.value):
                self.current = None
                await RisingEdge(clk)
                continue
            valid = int(self.sig("m_valid").value)
            ready = int(self.sig("m_ready").value)
            if self.current is not None and not valid:
                self.gaps += 1
            if valid and ready:
                data = int(self.sig("m_data").value).to_bytes(4, "little")
                keep = int(self.sig("m_keep").value)
                if int(self.sig("m_sof").value):
                    assert self.current is None, "start of frame inside a frame"
                    stamp = (int(self.sig("m_ts").value), int(self.sig("m_raw").value))
                    self.current = [b"", int(self.sig("m_desc").value), stamp]
                assert self.current is not None, "beat outside a frame"
                self.current[0] += data[: bin(keep).count("1")]
                if int(self.sig("m_eof").value):
                    self.frames.append(tuple(self.current) + (int(self.sig("m_status").value),))
                    self.current = None
            await RisingEdge(clk)


async def setup(dut, cfg):
    start_clock(dut.clk, 3.2, "ns")
    cfg.apply(dut)
    dut.rst.value = 1
    for prefix in ("ring", "il", "host"):
        getattr(dut, prefix + "_m_ready").value = 0
        getattr(dut, prefix + "_s_valid").value = 0
    for _ in range(4):
        await RisingEdge(dut.clk)
    dut.rst.value = 0


async def run_items(dut, prefix, items, cfg, rng, gaps=0.0, ready=1.0):
    """Send items through one instance and compare every output with the rules."""
    for item in items:
        item.stamp = random_stamp(rng)
        EXPECT[prefix](item, cfg)
    source = Source(dut, prefix, rng, gaps)
    sink = Sink(dut, prefix, rng, ready)
    source.queue = list(items)
    tasks = [cocotb.start_soon(source.run()), cocotb.start_soon(sink.run())]
    limit = 40 * sum(len(item.frame) // 4 + 20 for item in items)
    cycles = 0
    while len(sink.frames) < len(items) and cycles < limit:
        await RisingEdge(dut.clk)
        cycles += 1
    for _ in range(4):
        await RisingEdge(dut.clk)
    for task in tasks:
        task.cancel()
    source.idle()
    getattr(dut, prefix + "_m_ready").value = 0
    assert len(sink.frames) == len(items), "%s: %d of %d frames out" % (prefix, len(sink.frames), len(items))
    for n, (item, (data, desc, stamp, status)) in enumerate(zip(items, sink.frames)):
        assert data == item.want, "%s frame %d (%d bytes in): got %s want %s" % (prefix, n, len(item.frame), data.hex(), item.want.hex())
        assert desc == item.desc(), "%s frame %d: descriptor changed" % (prefix, n)
        assert stamp == item.stamp, "%s frame %d: timestamps of another frame" % (prefix, n)
        assert status == item.status, "%s frame %d: status %d, sent %d" % (prefix, n, status, item.status)
    return sink


# -----------------------------------------------------------------------------
# tshark decoding of every tag and trailer
# -----------------------------------------------------------------------------
def mac_padded(frame):
    return frame + bytes(max(0, hf.MIN_FRAME - len(frame)))


def tshark_check(items, ring, log):
    """Tags and trailers of the outputs as tshark decodes them, after the ring
    MAC's padding where the output goes to a ring port."""
    build = os.environ.get("TM_BUILD_DIR")
    tagged = [item for item in items if item.tag]
    if tagged:
        frames = [mac_padded(item.want) for item in tagged]
        fields = ["frame.protocols", "hsr.path", "hsr.netid", "hsr.laneid", "hsr.lsdu_size", "hsr.sequence_nr"]
        rows = hf.tshark_fields(frames, fields, build)
        for item, frame, row in zip(tagged, frames, rows):
            assert "hsr" in row["frame.protocols"].split(":"), "tshark finds no HSR tag"
            assert (int(row["hsr.path"]), int(row["hsr.sequence_nr"])) == item.tag
            if item.redbox:
                assert (int(row["hsr.netid"]), int(row["hsr.laneid"])) == item.redbox, "NetId and LanId %s" % row
            assert int(row["hsr.lsdu_size"]) == len(frame) - pf.header_bytes(frame), "LSDU size tshark would flag"
    trailed = [item for item in items if item.trailer]
    if trailed:
        frames = [mac_padded(item.want) if ring else item.want for item in trailed]
        for item, frame, seen in zip(trailed, frames, pf.tshark_trailers(frames, build)):
            assert len(frame) >= hf.MIN_FRAME, "trailer frame of %d bytes would be padded behind its trailer" % len(frame)
            assert seen is not None, "tshark finds no trailer in %s" % frame.hex()
            assert (seen["seq"], seen["lan"]) == item.trailer and seen["size_ok"], "tshark trailer %s" % seen
    log.info("%d tags and %d trailers decoded by tshark", len(tagged), len(trailed))
    return len(tagged), len(trailed)


LENGTHS = list(range(14, 81)) + [127, 128, 129, 130, 1514, 1515, 1516, 1517, 1518]


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_ring_every_mode(dut):
    """Ring A and B in every mode, lengths 14 to 1,518, full rate with no output gap."""
    cfg = Config(DANH, netid=5, lan_b=1)
    await setup(dut, cfg)
    rng = random.Random(41)
    totals = [0, 0]
    for mode in MODES:
        cfg.mode = mode
        cfg.apply(dut)
        for port in (0, 1):
            items = ring_items(rng, LENGTHS, port)
            sink = await run_items(dut, "ring", items, cfg, rng)
            assert sink.gaps == 0, "%s port %d: %d output gaps inside frames" % (MODE_NAMES[mode], port, sink.gaps)
            found = tshark_check(items, True, dut._log)
            totals = [totals[0] + found[0], totals[1] + found[1]]
    dut._log.info("ring: %d tags and %d trailers over five modes", *totals)


@cocotb.test()
async def test_interlink_every_mode(dut):
    """Interlink in every mode, trailer kept and stripped, RedBox LAN A and B."""
    cfg = Config(DANH, netid=3)
    await setup(dut, cfg)
    rng = random.Random(42)
    for mode in MODES:
        for keep, lan_b in ((0, 0), (1, 1)):
            cfg.mode, cfg.keep, cfg.lan_b = mode, keep, lan_b
            cfg.apply(dut)
            items = interlink_items(rng, LENGTHS)
            await run_items(dut, "il", items, cfg, rng)
            tshark_check(items, False, dut._log)


@cocotb.test()
async def test_host_every_mode(dut):
    """The host instance removes the HSR tag in every mode and touches no trailer."""
    cfg = Config(DANH)
    await setup(dut, cfg)
    rng = random.Random(43)
    for mode in MODES:
        cfg.mode, cfg.keep = mode, 0
        cfg.apply(dut)
        items = interlink_items(rng, rng.sample(LENGTHS, 40))
        await run_items(dut, "host", items, cfg, rng)


@cocotb.test()
async def test_backpressure(dut):
    """Input gaps and a random output ready on all three instances in every mode."""
    cfg = Config(DANH, netid=6, lan_b=0)
    await setup(dut, cfg)
    rng = random.Random(44)
    for mode in MODES:
        cfg.mode = mode
        cfg.apply(dut)
        lengths = [rng.choice([rng.randrange(14, 90), rng.randrange(90, 1519)]) for _ in range(60)]
        ring = ring_items(rng, lengths)
        interlink = interlink_items(rng, lengths)
        host = interlink_items(rng, lengths)
        await cocotb.start_soon(run_items(dut, "il", interlink, cfg, rng, gaps=0.3, ready=0.6))
        await cocotb.start_soon(run_items(dut, "host", host, cfg, rng, gaps=0.3, ready=0.6))
        await run_items(dut, "ring", ring, cfg, rng, gaps=0.3, ready=0.6)
        tshark_check(ring, True, dut._log)
        tshark_check(interlink, False, dut._log)


@cocotb.test()
async def test_ring_no_underrun(dut):
    """Input never starved, random output ready: no gap inside a frame in any mode."""
    cfg = Config(REDBOX_PRP, netid=2, lan_b=1)
    await setup(dut, cfg)
    rng = random.Random(45)
    for mode in MODES:
        cfg.mode = mode
        cfg.apply(dut)
        items = ring_items(rng, [rng.randrange(14, 200) for _ in range(80)])
        sink = await run_items(dut, "ring", items, cfg, rng, ready=0.7)
        assert sink.gaps == 0, "%s: %d output gaps inside frames" % (MODE_NAMES[mode], sink.gaps)


@cocotb.test()
async def test_short_trailer_frames(dut):
    """Short frames: trailers appended after padding to 54 bytes, stripped from
    frames of 20 bytes on, and the truncated result of a frame too short to strip."""
    cfg = Config(DANP)
    await setup(dut, cfg)
    rng = random.Random(46)
    # appended on ring A and B, every length below the padding limit
    items = [Item(plain_frame(rng, n, n >= 18 and n % 2), tag_new=1, path=n % 2, seq=n) for n in range(14, 61)]
    await run_items(dut, "ring", items, cfg, rng, ready=0.8)
    tshark_check(items, True, dut._log)
    # stripped on the interlink, trailers right behind the header up to padded frames
    items = []
    for n in range(20, 70):
        vlan = n >= 24 and n % 3 == 0
        body = plain_frame(rng, n - 6, vlan)
        items.append(Item(pf.with_trailer(body, n, pf.LAN_A), rct=1, seq=n))
    await run_items(dut, "il", items, cfg, rng, gaps=0.2, ready=0.8)
    # frames of one to eight bytes with RCT set keep at least one byte, marked truncated
    items = [Item(bytes(range(1, n + 1)), rct=1, status=0) for n in range(1, 9)]
    for item in items:
        item.want_len = max(1, len(item.frame) - 6)
    for item in items:
        EXPECT["il"](item, cfg)
    source = Source(dut, "il", rng)
    sink = Sink(dut, "il", rng)
    source.queue = list(items)
    tasks = [cocotb.start_soon(source.run()), cocotb.start_soon(sink.run())]
    for _ in range(60):
        await RisingEdge(dut.clk)
    for task in tasks:
        task.cancel()
    source.idle()
    assert len(sink.frames) == len(items)
    for item, (data, _, _, status) in zip(items, sink.frames):
        if len(item.frame) > 6:
            assert (data, status) == (item.want, 0), "%d bytes: got %s" % (len(item.frame), data.hex())
        else:
            assert (data, status) == (item.frame[:1], TRUNC), "%d bytes: got %s status %d" % (len(item.frame), data.hex(), status)


@cocotb.test()
async def test_reset_mid_frame(dut):
    """Reset inside frames being stripped and tagged, and during trailer beats, then a frame in the first cycle after it."""
    cfg = Config(REDBOX_PRP, netid=1, lan_b=1)
    await setup(dut, cfg)
    rng = random.Random(47)
    for prefix in ("ring", "il", "host"):
        getattr(dut, prefix + "_m_ready").value = 1
    first = {
        "ring": Item(prp_frame(rng, 300, True), tag_new=1, rct=1, path=1, seq=5),
        "il": Item(hsr_frame(rng, 280, True, 77), hsr_in=1, seq=77),
        "host": Item(hsr_frame(rng, 280, False, 78), hsr_in=1, seq=78),
    }
    words = {p: [i.frame[k : k + 4] for k in range(0, len(i.frame), 4)] for p, i in first.items()}
    for index in range(40):
        for prefix, item in first.items():
            word = words[prefix][index]
            getattr(dut, prefix + "_s_valid").value = 1
            getattr(dut, prefix + "_s_data").value = int.from_bytes(word, "little")
            getattr(dut, prefix + "_s_keep").value = 15
            getattr(dut, prefix + "_s_sof").value = int(index == 0)
            getattr(dut, prefix + "_s_eof").value = 0
            getattr(dut, prefix + "_s_desc").value = item.desc() if index == 0 else 0
        dut.rst.value = int(index >= 30)
        await RisingEdge(dut.clk)
    dut.rst.value = 0
    # the next frames start in the first cycle after reset
    nxt = {
        "ring": [Item(prp_frame(rng, 61, False), tag_new=1, rct=1, path=0, seq=9)],
        "il": [Item(hsr_frame(rng, 50, False, 78), hsr_in=1, seq=78)],
        "host": [Item(hsr_frame(rng, 50, True, 79), hsr_in=1, seq=79)],
    }
    runs = [cocotb.start_soon(run_items(dut, prefix, nxt[prefix], cfg, rng)) for prefix in ("il", "host")]
    await run_items(dut, "ring", nxt["ring"], cfg, rng)
    for run in runs:
        await run
    tshark_check(nxt["ring"], True, dut._log)
    tshark_check(nxt["il"], False, dut._log)

    # reset while the interlink instance sends padding and trailer beats
    short = Item(hsr_frame(rng, 16, False, 80), hsr_in=1, seq=80)
    words = [short.frame[k : k + 4] for k in range(0, len(short.frame), 4)]
    dut.il_m_ready.value = 1
    for index, word in enumerate(words):
        dut.il_s_valid.value = 1
        dut.il_s_data.value = int.from_bytes(word.ljust(4, b"\0"), "little")
        dut.il_s_keep.value = (1 << len(word)) - 1
        dut.il_s_sof.value = int(index == 0)
        dut.il_s_eof.value = int(index == len(words) - 1)
        dut.il_s_desc.value = short.desc() if index == 0 else 0
        await RisingEdge(dut.clk)
    dut.il_s_valid.value = 0
    waited = 0
    while not int(dut.u_il.u_rct.tail_reg.value) and waited < 20:
        await RisingEdge(dut.clk)
        waited += 1
    assert int(dut.u_il.u_rct.tail_reg.value), "no trailer beats to cut"
    await RisingEdge(dut.clk)
    dut.rst.value = 1
    await RisingEdge(dut.clk)
    dut.rst.value = 0
    after = [Item(hsr_frame(rng, 40, True, 81), hsr_in=1, seq=81)]
    await run_items(dut, "il", after, cfg, rng)
    tshark_check(after, False, dut._log)


@cocotb.test()
async def test_timestamps_follow_frames(dut):
    """Short frames back to back with a slow output, every stage busy: each keeps its own timestamps."""
    cfg = Config(REDBOX_PRP, netid=4, lan_b=0)
    await setup(dut, cfg)
    rng = random.Random(48)
    ring = []
    interlink = []
    for n in range(100):
        if n % 2:
            ring.append(Item(prp_frame(rng, rng.randrange(14, 40), False), tag_new=1, rct=1, path=n % 2, seq=n))
        else:
            ring.append(Item(plain_frame(rng, rng.randrange(14, 25), False), tag_new=1, path=n % 2, seq=n))
        vlan = rng.random() < 0.5
        interlink.append(Item(hsr_frame(rng, rng.randrange(18 if vlan else 14, 31), vlan, n), hsr_in=1, seq=n))
    run = cocotb.start_soon(run_items(dut, "il", interlink, cfg, rng, ready=0.4))
    await run_items(dut, "ring", ring, cfg, rng, ready=0.4)
    await run


@cocotb.test()
async def test_end_inside_tag(dut):
    """HSR frames that end inside their tag leave the interlink and host instances truncated."""
    cfg = Config(REDBOX_SAN)
    await setup(dut, cfg)
    rng = random.Random(49)
    for prefix in ("il", "host"):
        items = []
        for vlan in (False, True):
            start = 16 if vlan else 12
            for length in range(start + 1, start + 6):
                frame = hsr_frame(rng, 30, vlan, length)[:length]
                items.append(Item(frame, hsr_in=1, seq=length))
        for item in items:
            item.stamp = random_stamp(rng)
        source = Source(dut, prefix, rng)
        sink = Sink(dut, prefix, rng, 0.7)
        source.queue = list(items)
        tasks = [cocotb.start_soon(source.run()), cocotb.start_soon(sink.run())]
        for _ in range(200):
            await RisingEdge(dut.clk)
        for task in tasks:
            task.cancel()
        source.idle()
        assert len(sink.frames) == len(items), "%s: %d of %d frames out" % (prefix, len(sink.frames), len(items))
        for item, (data, desc, stamp, status) in zip(items, sink.frames):
            cut = 16 if item.vlan else 12
            assert status & TRUNC, "%s: %d bytes ending in the tag not marked truncated" % (prefix, len(item.frame))
            assert data[:cut] == item.frame[:cut] and len(data) <= len(item.frame), "%s: %s" % (prefix, data.hex())
            assert (desc, stamp) == (item.desc(), item.stamp)


# -----------------------------------------------------------------------------
# Frame rate of the stream instances
# -----------------------------------------------------------------------------
WIRE_SIZES = (64, 65, 127, 1522)


def ring_slot(wire):
    """Cycles of a ring port frame of `wire` bytes with FCS: preamble, lane-0
    Start and the 12-byte minimum gap (interface specification, section 2.2)."""
    return (wire + 8 + 12 + 3) // 4


def stream_items(rng, cfg, prefix, wire):
    """Ring or LAN frames as the buffer holds them (FCS stripped) for one mode:
    HSR frames everywhere but on the LANs of DANP, which carry a trailer."""
    stored = wire - 4
    items = []
    for _ in range(12 if wire < 1000 else 4):
        seq = rng.randrange(65536)
        if cfg.mode == DANP:
            items.append(Item(prp_frame(rng, stored - 6, False), rct=1, seq=seq))
        else:
            items.append(Item(hsr_frame(rng, stored - 6, False, seq), hsr_in=1, seq=seq, path=rng.randrange(2)))
    for item in items:
        item.stamp = random_stamp(rng)
        EXPECT[prefix](item, cfg)
    return items


async def frame_starts(dut, prefix, count, limit):
    """Cycle of every output first beat with the output always ready."""
    starts = []
    cycle = 0
    while len(starts) < count and cycle < limit:
        await ReadOnly()
        if int(getattr(dut, prefix + "_m_valid").value) and int(getattr(dut, prefix + "_m_sof").value):
            starts.append(cycle)
        await RisingEdge(dut.clk)
        cycle += 1
    return starts


@cocotb.test()
async def test_stream_frame_rate(dut):
    """Interlink and host instances fed back to back in every mode with the
    output always ready: every frame of n output beats leaves within n + 2
    cycles of the one before, and well inside the ring pacing of its size."""
    cfg = Config(DANH, netid=4)
    await setup(dut, cfg)
    rng = random.Random(48)
    cases = [(mode, 0) for mode in MODES] + [(DANP, 1)]
    rows = []
    for mode, keep in cases:
        cfg.mode, cfg.keep = mode, keep
        cfg.apply(dut)
        for prefix in ("il", "host"):
            if prefix == "host" and keep:
                continue
            for wire in WIRE_SIZES:
                items = stream_items(rng, cfg, prefix, wire)
                source = Source(dut, prefix, rng)
                sink = Sink(dut, prefix, rng)
                source.queue = list(items)
                tasks = [cocotb.start_soon(source.run()), cocotb.start_soon(sink.run())]
                starts = await frame_starts(dut, prefix, len(items), 40 * len(items) * wire // 4 + 400)
                for _ in range(wire // 4 + 40):
                    await RisingEdge(dut.clk)
                for task in tasks:
                    task.cancel()
                source.idle()
                getattr(dut, prefix + "_m_ready").value = 0
                assert [f[0] for f in sink.frames] == [item.want for item in items], \
                    "%s %s %d bytes: frames differ from the rules" % (MODE_NAMES[mode], prefix, wire)
                beats = (len(items[0].want) + 3) // 4
                periods = [b - a for a, b in zip(starts, starts[1:])]
                rows.append("%-15s keep %d %-4s %4d bytes: %3d beats out, period %d to %d cycles, ring %d"
                            % (MODE_NAMES[mode], keep, prefix, wire, beats, min(periods), max(periods),
                               ring_slot(wire)))
                dut._log.info(rows[-1])
                assert max(periods) <= beats + 2, rows[-1]
                assert max(periods) < ring_slot(wire), rows[-1]
