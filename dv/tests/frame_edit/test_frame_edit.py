# =============================================================================
# test_frame_edit.py : HSR tag insertion and removal against scapy and tshark
# =============================================================================

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

import hsr_frames as hf
import tm_defs

GOOSE = "01:0c:cd:01:00:01"
NODE = "02:00:5e:10:00:01"
PEER = "02:00:5e:10:00:02"


class Source:
    """Drives one editor input; beats are offered with an optional gap rate."""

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

    def put(self, frame, desc, status=0, stamp=(0, 0)):
        self.queue.append((frame, desc, status, stamp))

    async def run(self):
        clk = self.dut.clk
        while True:
            if not self.queue:
                self.idle()
                await RisingEdge(clk)
                continue
            frame, desc, status, stamp = self.queue.pop(0)
            words = [frame[i : i + 4] for i in range(0, len(frame), 4)]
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
                self.sig("s_status").value = status if last else 0
                self.sig("s_desc").value = desc if index == 0 else 0
                self.sig("s_ts").value = stamp[0] if index == 0 else 0
                self.sig("s_raw").value = stamp[1] if index == 0 else 0
                await ReadOnly()
                taken = int(self.sig("s_ready").value) and not int(self.dut.rst.value)
                await RisingEdge(clk)
                if taken:
                    index += 1
            self.sig("s_valid").value = 0


class Sink:
    """Collects editor output with a random ready and notes gaps inside frames."""

    def __init__(self, dut, prefix, rng, ready=1.0):
        self.dut = dut
        self.p = prefix
        self.rng = rng
        self.ready = ready
        self.frames = []
        self.stamps = []
        self.current = None
        self.gaps = 0

    def sig(self, name):
        return getattr(self.dut, "%s_%s" % (self.p, name))

    async def run(self):
        clk = self.dut.clk
        self.sig("m_ready").value = 0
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
                count = bin(keep).count("1")
                if int(self.sig("m_sof").value):
                    assert self.current is None, "start of frame inside a frame"
                    self.current = [b"", int(self.sig("m_desc").value)]
                    self.stamps.append((int(self.sig("m_ts").value), int(self.sig("m_raw").value)))
                assert self.current is not None, "beat outside a frame"
                self.current[0] += data[:count]
                if int(self.sig("m_eof").value):
                    self.frames.append((self.current[0], self.current[1], int(self.sig("m_status").value)))
                    self.current = None
            await RisingEdge(clk)


async def setup(dut):
    cocotb.start_soon(Clock(dut.clk, 3.2, unit="ns").start())
    dut.rst.value = 1
    for name in ("ring", "strip"):
        getattr(dut, name + "_m_ready").value = 0
        getattr(dut, name + "_s_valid").value = 0
    for _ in range(4):
        await RisingEdge(dut.clk)
    dut.rst.value = 0


def ring_desc(frame, tag_new, path, seq):
    vlan = hf.Ether(frame).type == hf.ETYPE_VLAN
    return tm_defs.pack("TM_DESC", TAG_NEW=int(tag_new), VLAN_IN=int(vlan), PATH=path, SEQ=seq, LEN=len(frame), DEST=3)


def random_stamp(rng):
    """Ingress PHC and raw timestamps of one frame."""
    return (rng.getrandbits(tm_defs.DEFS["TM_TIME_W"]), rng.getrandbits(tm_defs.DEFS["TM_RAW_W"]))


def random_frame(rng, length, vlan, hsr=None):
    """A frame of exactly length bytes (before any tag), VLAN tagged or not."""
    header = 18 if vlan else 14
    payload = bytes(rng.randrange(256) for _ in range(max(0, length - header)))
    vl = (rng.randrange(8), rng.randrange(1, 4095)) if vlan else None
    frame = hf.build_frame(GOOSE, PEER, payload, rng.choice([0x0800, 0x88B8, 0x88F7]), vl, hsr, pad=False)
    return frame


def tshark_check(frames, log):
    """Decode tagged outputs, padded as the MAC pads them, and check the tag."""
    padded = [f + bytes(max(0, hf.MIN_FRAME - len(f))) for f, _, _ in frames]
    rows = hf.tshark_fields(padded, ["frame.protocols", "hsr.path", "hsr.lsdu_size", "hsr.sequence_nr"], os.environ.get("TM_BUILD_DIR"))
    for (frame, path, seq), data, row in zip(frames, padded, rows):
        assert "hsr" in row["frame.protocols"].split(":"), "tshark finds no HSR tag"
        vlan = "vlan" in row["frame.protocols"].split(":")
        assert int(row["hsr.path"]) == path
        assert int(row["hsr.sequence_nr"]) == seq
        assert int(row["hsr.lsdu_size"]) == len(data) - (18 if vlan else 14), "LSDU size tshark would flag"
    log.info("%d tagged frames decoded by tshark", len(frames))


async def ring_traffic(dut, rng, count, gaps, ready, lengths=None, tag_rate=0.7):
    src = Source(dut, "ring", rng, gaps)
    sink = Sink(dut, "ring", rng, ready)
    cocotb.start_soon(src.run())
    cocotb.start_soon(sink.run())
    expected = []
    tagged = []
    stamps = []
    for n in range(count):
        length = lengths[n] if lengths else rng.randrange(14, 140)
        vlan = rng.random() < 0.5 and length >= 18
        frame = random_frame(rng, length, vlan)
        tag_new = rng.random() < tag_rate
        path = rng.randrange(16)
        seq = rng.randrange(65536)
        status = rng.choice([0] * 5 + [1, 8])
        desc = ring_desc(frame, tag_new, path, seq)
        stamp = random_stamp(rng)
        src.put(frame, desc, status, stamp)
        stamps.append(stamp)
        want = hf.insert_tag(frame, path, seq) if tag_new else frame
        expected.append((want, desc, status))
        if tag_new:
            tagged.append((want, path, seq))
    timeout = 0
    while len(sink.frames) < count and timeout < 200 * count:
        await RisingEdge(dut.clk)
        timeout += 1
    assert len(sink.frames) == count, "%d of %d frames out" % (len(sink.frames), count)
    for n, (got, want) in enumerate(zip(sink.frames, expected)):
        assert got[0] == want[0], "frame %d: got %s want %s" % (n, got[0].hex(), want[0].hex())
        assert got[1] == want[1], "frame %d descriptor" % n
        assert got[2] == want[2], "frame %d status" % n
    assert sink.stamps == stamps, "timestamps do not follow their frames"
    return sink, tagged


@cocotb.test()
async def test_insert_every_length(dut):
    """Lengths 14 to 80 and long ones, every length mod 4, VLAN and not, full rate."""
    await setup(dut)
    rng = random.Random(21)
    lengths = list(range(14, 81)) + [1514, 1515, 1516, 1517, 1518]
    sink, tagged = await ring_traffic(dut, rng, len(lengths), gaps=0.0, ready=1.0, lengths=lengths, tag_rate=1.0)
    assert sink.gaps == 0, "output gaps inside frames at full rate"
    tshark_check(tagged, dut._log)


@cocotb.test()
async def test_insert_backpressure(dut):
    """Random ready on the output and random gaps on the input."""
    await setup(dut)
    rng = random.Random(22)
    _, tagged = await ring_traffic(dut, rng, 150, gaps=0.3, ready=0.6)
    tshark_check(tagged, dut._log)


@cocotb.test()
async def test_insert_no_underrun(dut):
    """Input never starved and a random output ready: valid never drops inside a frame."""
    await setup(dut)
    rng = random.Random(23)
    sink, tagged = await ring_traffic(dut, rng, 120, gaps=0.0, ready=0.7)
    assert sink.gaps == 0, "%d output gaps inside frames" % sink.gaps
    dut._log.info("%d frames, no output gap", len(tagged))


@cocotb.test()
async def test_strip(dut):
    """Interlink instance removes the tag of HSR frames, passes others, with backpressure."""
    await setup(dut)
    rng = random.Random(24)
    src = Source(dut, "strip", rng, 0.25)
    sink = Sink(dut, "strip", rng, 0.6)
    cocotb.start_soon(src.run())
    cocotb.start_soon(sink.run())
    expected = []
    stamps = []
    count = 200
    for n in range(count):
        vlan = rng.random() < 0.5
        hsr = rng.random() < 0.8
        length = rng.choice([rng.randrange(14, 90), rng.randrange(90, 400)])
        frame = random_frame(rng, length, vlan, (rng.randrange(16), rng.randrange(65536)) if hsr else None)
        status = rng.choice([0] * 5 + [1, 24])
        desc = tm_defs.pack("TM_DESC", HSR_IN=int(hsr), VLAN_IN=int(vlan), LEN=len(frame), DEST=4, INGRESS=rng.randrange(2))
        stamp = random_stamp(rng)
        src.put(frame, desc, status, stamp)
        stamps.append(stamp)
        expected.append((hf.strip_tag(frame, vlan) if hsr else frame, desc, status))
    timeout = 0
    while len(sink.frames) < count and timeout < 300 * count:
        await RisingEdge(dut.clk)
        timeout += 1
    assert len(sink.frames) == count
    for n, (got, want) in enumerate(zip(sink.frames, expected)):
        assert got == want, "frame %d: got %s want %s" % (n, got[0].hex(), want[0].hex())
    assert sink.stamps == stamps, "timestamps do not follow their frames"
    # tshark sees no HSR tag left in any output
    rows = hf.tshark_fields([f + bytes(max(0, 60 - len(f))) for f, _, _ in sink.frames], ["frame.protocols"], os.environ.get("TM_BUILD_DIR"))
    assert not any("hsr" in r["frame.protocols"].split(":") for r in rows)
    dut._log.info("%d frames through the stripping instance", count)


@cocotb.test()
async def test_reset_mid_frame(dut):
    """Reset inside a tagged frame on both instances, then a frame in the first cycle after it."""
    await setup(dut)
    rng = random.Random(25)
    for prefix in ("ring", "strip"):
        getattr(dut, prefix + "_m_ready").value = 1
    long_frame = random_frame(rng, 300, True)
    tagged_long = hf.build_frame(GOOSE, PEER, bytes(280), 0x0800, (1, 5), (0, 77))
    first = [(long_frame, ring_desc(long_frame, True, 1, 5)), (tagged_long, tm_defs.pack("TM_DESC", HSR_IN=1, VLAN_IN=1, LEN=len(tagged_long)))]
    words = [[f[i : i + 4] for i in range(0, len(f), 4)] for f, _ in first]
    for index in range(40):
        for (prefix, (frame, desc), word_list) in zip(("ring", "strip"), first, words):
            word = word_list[index]
            getattr(dut, prefix + "_s_valid").value = 1
            getattr(dut, prefix + "_s_data").value = int.from_bytes(word, "little")
            getattr(dut, prefix + "_s_keep").value = 15
            getattr(dut, prefix + "_s_sof").value = int(index == 0)
            getattr(dut, prefix + "_s_eof").value = 0
            getattr(dut, prefix + "_s_desc").value = desc if index == 0 else 0
        dut.rst.value = int(index >= 30)
        await RisingEdge(dut.clk)
    dut.rst.value = 0
    # the next frames start in the first cycle after reset
    ring_frame = random_frame(rng, 61, False)
    strip_frame = hf.build_frame(NODE, PEER, bytes(range(50)), 0x0800, None, (1, 78), pad=False)
    ring_src = Source(dut, "ring", rng)
    strip_src = Source(dut, "strip", rng)
    ring_src.put(ring_frame, ring_desc(ring_frame, True, 0, 9))
    strip_src.put(strip_frame, tm_defs.pack("TM_DESC", HSR_IN=1, LEN=len(strip_frame)))
    ring_sink = Sink(dut, "ring", rng)
    strip_sink = Sink(dut, "strip", rng)
    cocotb.start_soon(ring_src.run())
    cocotb.start_soon(strip_src.run())
    cocotb.start_soon(ring_sink.run())
    cocotb.start_soon(strip_sink.run())
    for _ in range(60):
        await RisingEdge(dut.clk)
    assert [f for f, _, _ in ring_sink.frames] == [hf.insert_tag(ring_frame, 0, 9)]
    assert [f for f, _, _ in strip_sink.frames] == [hf.strip_tag(strip_frame, False)]


@cocotb.test()
async def test_timestamps_follow_frames(dut):
    """Short frames back to back on both instances with a slow output: each keeps its own timestamps."""
    await setup(dut)
    rng = random.Random(26)
    sources = {prefix: Source(dut, prefix, rng) for prefix in ("ring", "strip")}
    sinks = {prefix: Sink(dut, prefix, rng, 0.4) for prefix in ("ring", "strip")}
    for prefix in ("ring", "strip"):
        cocotb.start_soon(sources[prefix].run())
        cocotb.start_soon(sinks[prefix].run())
    expected = {"ring": [], "strip": []}
    count = 120
    for n in range(count):
        # ring: 14 to 24 bytes, tagged, so the tail beat meets the next frame in the hold stage
        frame = random_frame(rng, rng.randrange(14, 25), False)
        desc = ring_desc(frame, True, n % 2, n)
        stamp = random_stamp(rng)
        sources["ring"].put(frame, desc, 0, stamp)
        expected["ring"].append((hf.insert_tag(frame, n % 2, n), stamp))
        # interlink: tagged frames of 20 to 30 bytes lose their tag
        vlan = rng.random() < 0.5
        frame = random_frame(rng, rng.randrange(24 if vlan else 20, 31), vlan, (rng.randrange(16), n))
        desc = tm_defs.pack("TM_DESC", HSR_IN=1, VLAN_IN=int(vlan), LEN=len(frame), DEST=4)
        stamp = random_stamp(rng)
        sources["strip"].put(frame, desc, 0, stamp)
        expected["strip"].append((hf.strip_tag(frame, vlan), stamp))
    timeout = 0
    while min(len(sinks[p].frames) for p in sinks) < count and timeout < 100 * count:
        await RisingEdge(dut.clk)
        timeout += 1
    for prefix in ("ring", "strip"):
        sink = sinks[prefix]
        assert len(sink.frames) == count, "%s: %d of %d frames out" % (prefix, len(sink.frames), count)
        for n, ((data, _, _), stamp, (want, want_stamp)) in enumerate(zip(sink.frames, sink.stamps, expected[prefix])):
            assert data == want, "%s frame %d: got %s want %s" % (prefix, n, data.hex(), want.hex())
            assert stamp == want_stamp, "%s frame %d: timestamp of another frame" % (prefix, n)
    dut._log.info("%d short frames per instance, timestamps in order", count)
