# =============================================================================
# test_mac_rx.py : receive MAC against the reference model
# =============================================================================
import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge
from cocotbext.eth import XgmiiFrame, XgmiiSource
from scapy.layers.l2 import Ether

from rx_model import STAT_FCS, STAT_OVERSIZE, STAT_TRUNC, STAT_XGMII, run_model
from xgmii_util import (ERROR, IDLE, PREAMBLE, START, TERM, StreamBuilder, ctrl, data_bytes, wire_frame,
                        with_fcs)
from tm_clock import start_clock

UNITS_PER_CYCLE = 209715  # 3.2 ns in 2^-16 ns
SFD_TO_SOF_LATENCY = 6    # Start cycle to first beat, every lane
IDLE_WORD = (0x07070707, 0xF)


def time_series(count, start_sec, start_ns, start_frac=0):
    """Per-cycle {sec, ns, frac16} values stepping 3.2 ns, rolling over seconds."""
    units = start_ns * 65536 + start_frac
    sec = start_sec
    out = []
    for _ in range(count):
        while units >= 10**9 * 65536:
            units -= 10**9 * 65536
            sec += 1
        out.append((sec << 48) | ((units >> 16) << 16) | (units & 0xFFFF))
        units += UNITS_PER_CYCLE
    return out


def raw_series(count, start):
    return [(start + n * UNITS_PER_CYCLE) % (1 << 64) for n in range(count)]


def frame_bytes(rng, length):
    """A frame of `length` bytes including a correct FCS."""
    head = bytes(Ether(dst="01:15:4e:00:01:00", src="02:00:00:00:00:%02x" % rng.randrange(256), type=0x88B8))
    body = head + bytes(rng.getrandbits(8) for _ in range(max(0, length - 4 - len(head))))
    return with_fcs(body[:length - 4])


class RxBench:
    def __init__(self, dut, max_len=1522, latency=0):
        self.dut = dut
        self.max_len = max_len
        self.latency = latency
        self.got = []
        self.events = {k: 0 for k in ("frame", "fcs", "runt", "oversize", "preamble", "xgmii")}
        self.open = None
        self.cycle = 0

    async def start(self):
        dut = self.dut
        start_clock(dut.clk, 3200, "ps")
        dut.cfg_enable.value = 1
        dut.cfg_max_len.value = self.max_len
        dut.cfg_rx_latency.value = self.latency
        dut.time_bus.value = 0
        dut.raw_bus.value = 0
        dut.xgmii_rxd.value = 0x07070707
        dut.xgmii_rxc.value = 0xF
        dut.rst.value = 1
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst.value = 0

    def sample(self):
        dut = self.dut
        for name, signal in (("frame", dut.ev_frame), ("fcs", dut.ev_fcs_err), ("runt", dut.ev_runt),
                             ("oversize", dut.ev_oversize), ("preamble", dut.ev_bad_preamble),
                             ("xgmii", dut.ev_xgmii_err)):
            self.events[name] += int(signal.value)
        if not int(dut.m_valid.value):
            assert self.open is None, "gap inside a frame at cycle %d" % self.cycle
            return
        data = int(dut.m_data.value)
        keep = int(dut.m_keep.value)
        if int(dut.m_sof.value):
            assert self.open is None, "sof inside a frame"
            self.open = {"data": bytearray(), "ts": int(dut.m_ts.value), "raw": int(dut.m_raw.value),
                         "sof_cycle": self.cycle}
        assert self.open is not None, "beat without sof at cycle %d" % self.cycle
        for lane in range(4):
            if keep >> lane & 1:
                self.open["data"].append(data >> (8 * lane) & 0xFF)
        if int(dut.m_eof.value):
            self.open["status"] = int(dut.m_status.value)
            self.got.append(self.open)
            self.open = None

    async def play(self, words, enable=None, times=None, raws=None, tail=12, max_lens=None):
        """Drive one cycle list and return the model's expectation for it."""
        dut = self.dut
        words = list(words) + [IDLE_WORD] * tail
        count = len(words)
        enable = enable or [1] * count
        enable = enable + [1] * (count - len(enable))
        max_lens = list(max_lens or [self.max_len] * count)
        max_lens = max_lens + [max_lens[-1]] * (count - len(max_lens))
        times = times or time_series(count, 1000, 500_000_000)
        raws = raws or raw_series(count, 0x123456789A)
        first_cycle = self.cycle
        for n in range(count):
            data, ctl = words[n]
            dut.xgmii_rxd.value = data
            dut.xgmii_rxc.value = ctl
            dut.cfg_enable.value = enable[n]
            dut.cfg_max_len.value = max_lens[n]
            dut.time_bus.value = times[n]
            dut.raw_bus.value = raws[n]
            await FallingEdge(dut.clk)
            self.cycle += 1
            self.sample()
        frames, events = run_model(words, enable, times, raws, max_lens, self.latency)
        self.max_len = max_lens[-1]
        for frame in frames:
            frame.start_cycle += first_cycle
        return frames, events

    def check(self, frames, events):
        got = self.got
        self.got = []
        assert len(got) == len(frames), "%d frames out, model %d: %s" % (len(got), len(frames), frames[:8])
        for n, (g, w) in enumerate(zip(got, frames)):
            assert bytes(g["data"]) == w.data, "frame %d data (len %d, model %d)" % (n, len(g["data"]), len(w.data))
            assert g["status"] == w.status, "frame %d status %#x model %#x" % (n, g["status"], w.status)
            assert g["ts"] == w.ts, "frame %d ts %x model %x" % (n, g["ts"], w.ts)
            assert g["raw"] == w.raw, "frame %d raw %x model %x" % (n, g["raw"], w.raw)
            assert g["sof_cycle"] - w.start_cycle == SFD_TO_SOF_LATENCY, \
                "frame %d latency %d" % (n, g["sof_cycle"] - w.start_cycle)
        assert self.events == events, "events %s model %s" % (self.events, events)
        self.events = {k: 0 for k in self.events}
        return len(got)


def place(builder, lane, items, gap=12):
    builder.idle_to_lane(lane, gap)
    builder.add(items)


@cocotb.test()
async def lanes_and_sizes(dut):
    """Every Start lane with sizes 64 to 1,522 (every Terminate lane), minimum gaps."""
    bench = RxBench(dut)
    await bench.start()
    rng = random.Random(101)
    builder = StreamBuilder()
    sizes = [64, 65, 66, 67, 68, 69, 70, 71, 127, 128, 255, 256, 1000, 1518, 1519, 1520, 1521, 1522]
    for lane in range(4):
        for size in sizes:
            place(builder, lane, wire_frame(frame_bytes(rng, size)), gap=rng.choice([5, 8, 12]))
    for _ in range(40):
        place(builder, rng.randrange(4), wire_frame(frame_bytes(rng, rng.randint(64, 1522))), gap=12)
    frames, events = await bench.play(builder.words())
    assert bench.check(frames, events) == 4 * len(sizes) + 40
    assert all(f.status == 0 for f in frames)


@cocotb.test()
async def runts_and_oversize(dut):
    """Runts, frames too short to reach the stream, and every length around cfg_max_len."""
    bench = RxBench(dut, max_len=300)
    await bench.start()
    rng = random.Random(202)
    builder = StreamBuilder()
    for lane in range(4):
        for size in (1, 2, 3, 4, 5, 6, 7, 8, 9, 12, 20, 60, 63, 64):
            body = frame_bytes(rng, max(size, 5))[:size] if size < 5 else frame_bytes(rng, size)
            place(builder, lane, wire_frame(body))
        for size in range(296, 310):
            place(builder, lane, wire_frame(frame_bytes(rng, size)))
        # no Terminate for a long time, then a Start cuts the discarded tail
        place(builder, lane, wire_frame(frame_bytes(rng, 700), terminate=False))
        place(builder, (lane + 1) % 4, wire_frame(frame_bytes(rng, 100)), gap=0)
    frames, events = await bench.play(builder.words())
    count = bench.check(frames, events)
    assert count > 60
    assert sum(1 for f in frames if f.status & STAT_OVERSIZE) >= 40


@cocotb.test()
async def errors_mid_frame(dut):
    """/E/ and other control characters, bad FCS, bad preamble and SFD, Start inside a frame."""
    bench = RxBench(dut)
    await bench.start()
    rng = random.Random(303)
    builder = StreamBuilder()
    for lane in range(4):
        # /E/ at several depths, idle inside a frame
        for where in (0, 1, 5, 30, 63, 200):
            items = wire_frame(frame_bytes(rng, 256))
            items[8 + where] = (ERROR, 1)
            place(builder, lane, items)
        items = wire_frame(frame_bytes(rng, 128))
        items[8 + 70] = (IDLE, 1)
        place(builder, lane, items)
        # bad FCS, one bit in the data or in the FCS
        for flip in (0, 50, 124, 127):
            body = bytearray(frame_bytes(rng, 128))
            body[flip] ^= 0x10
            place(builder, lane, wire_frame(bytes(body)))
        # preamble and SFD faults
        for k in range(7):
            bad = bytearray(PREAMBLE)
            bad[k] ^= 0x01
            place(builder, lane, wire_frame(frame_bytes(rng, 80), preamble=bytes(bad)))
        place(builder, lane, ctrl(START) + data_bytes(PREAMBLE[:3]) + ctrl(TERM))
        items = wire_frame(frame_bytes(rng, 80))
        items[4] = (ERROR, 1)
        place(builder, lane, items)
        # Start inside a frame after various numbers of bytes
        for cut in (0, 2, 5, 9, 12, 16, 21, 40, 41, 42, 43, 100):
            items = wire_frame(frame_bytes(rng, 200), terminate=False)[:8 + cut]
            place(builder, lane, items)
            builder.add(wire_frame(frame_bytes(rng, 90)))
        # Start inside the preamble
        place(builder, lane, ctrl(START) + data_bytes(PREAMBLE[:4]))
        builder.add(wire_frame(frame_bytes(rng, 70)))
    frames, events = await bench.play(builder.words())
    bench.check(frames, events)
    assert events["preamble"] >= 30 and events["xgmii"] >= 40 and events["fcs"] >= 16
    assert sum(1 for f in frames if f.status & STAT_TRUNC) >= 20


@cocotb.test()
async def random_traffic(dut):
    """Random lanes, sizes, gaps and faults, with enable toggling at random."""
    bench = RxBench(dut, max_len=1522, latency=0x12345)
    await bench.start()
    rng = random.Random(404)
    builder = StreamBuilder()
    for _ in range(150):
        size = rng.choice([rng.randint(64, 200), rng.randint(64, 1530), rng.randint(5, 70)])
        items = wire_frame(frame_bytes(rng, max(size, 5)))
        fault = rng.random()
        if fault < 0.05:
            items[rng.randrange(1, len(items) - 1)] = (ERROR, 1)
        elif fault < 0.1:
            k = rng.randrange(8, len(items) - 1)
            items[k] = (items[k][0] ^ 0x80, 0)
        elif fault < 0.13:
            items = items[:rng.randrange(2, len(items))]
        place(builder, rng.randrange(4), items, gap=rng.choice([0, 1, 5, 12, 20]))
    words = builder.words()
    enable = []
    state = 1
    for _ in words:
        if rng.random() < 0.003:
            state ^= 1
        enable.append(state)
    frames, events = await bench.play(words, enable=enable)
    assert bench.check(frames, events) >= 60


@cocotb.test()
async def max_len_writes_inside_frames(dut):
    """cfg_max_len moved across a frame's length at offsets from 2 cycles before its Start to its end."""
    bench = RxBench(dut)
    await bench.start()
    rng = random.Random(808)
    low, high = 300, 600
    size = 450
    builder = StreamBuilder()
    max_lens = []
    starts = []
    for before, after in ((high, low), (low, high)):
        for offset in (-2, -1, 0, 1, 2, 3, 5, 20, 60, 74, 110, 116, 117, 120):
            lane = rng.randrange(4)
            builder.idle_to_lane(lane, 12)
            start = builder.add(wire_frame(frame_bytes(rng, size))) // 4
            starts.append(start)
            builder.idle_cycles(rng.randint(2, 8))
            end = len(builder.lanes) // 4
            max_lens += [before] * (end - len(max_lens))
            max_lens[start + offset:] = [after] * (end - start - offset)
    # random writes under random traffic, some frames near either value
    for _ in range(120):
        length = rng.choice([rng.randint(280, 320), rng.randint(580, 620), rng.randint(64, 700)])
        items = wire_frame(frame_bytes(rng, length))
        if rng.random() < 0.1:
            items[rng.randrange(8, len(items) - 1)] = (ERROR, 1)
        place(builder, rng.randrange(4), items, gap=rng.choice([5, 8, 12]))
    words = builder.words()
    value = max_lens[-1]
    while len(max_lens) < len(words) + 12:
        if rng.random() < 0.02:
            value = low if value == high else high
        max_lens.append(value)
    frames, events = await bench.play(words, max_lens=max_lens)
    assert bench.check(frames, events) == 148
    # the sweep is decided by the value of the Start cycle alone
    for n, frame in enumerate(frames[:28]):
        before, after = (high, low) if n < 14 else (low, high)
        offset = (-2, -1, 0, 1, 2, 3, 5, 20, 60, 74, 110, 116, 117, 120)[n % 14]
        used = after if offset <= 0 else before
        assert (frame.status == STAT_OVERSIZE) == (used == low), "sweep frame %d status %#x" % (n, frame.status)

@cocotb.test()
async def timestamps(dut):
    """Second rollover during a frame, PHY latency larger than the ns part, every SFD lane."""
    rng = random.Random(505)
    for latency, start_ns in ((0, 999_999_900), (1000 << 16, 10), (0xFFFF_FFFF, 30_000), (0x1_8000, 999_999_990)):
        bench = RxBench(dut, latency=latency)
        await bench.start()
        builder = StreamBuilder()
        for lane in range(4):
            place(builder, lane, wire_frame(frame_bytes(rng, 64)), gap=4)
            place(builder, lane, wire_frame(frame_bytes(rng, 300)), gap=4)
        words = builder.words()
        times = time_series(len(words) + 12, 77, start_ns, rng.randrange(65536))
        raws = raw_series(len(words) + 12, (1 << 64) - 40 * 65536)
        frames, events = await bench.play(words, times=times, raws=raws)
        assert bench.check(frames, events) == 8
        assert len(set(f.ts >> 48 for f in frames)) >= 1


@cocotb.test()
async def reset_mid_frame(dut):
    """Reset in the middle of a frame, then a Start in the first cycle after reset."""
    bench = RxBench(dut)
    await bench.start()
    rng = random.Random(606)
    for lane in range(4):
        builder = StreamBuilder()
        place(builder, lane, wire_frame(frame_bytes(rng, 400)))
        words = builder.words()[:40]
        frames, events = await bench.play(words, tail=0)
        # the frame is cut by reset: its beats so far are dropped by the monitor
        dut.rst.value = 1
        await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        assert int(dut.m_valid.value) == 0
        bench.open = None
        bench.got = []
        bench.events = {k: 0 for k in bench.events}
        dut.rst.value = 0
        builder = StreamBuilder()
        place(builder, lane, wire_frame(frame_bytes(rng, 100)), gap=0)
        place(builder, 0, wire_frame(frame_bytes(rng, 64)))
        frames, events = await bench.play(builder.words())
        assert bench.check(frames, events) == 2


@cocotb.test()
async def cocotbext_source(dut):
    """Back-to-back frames from the cocotbext-eth XGMII source, checked against scapy payloads."""
    bench = RxBench(dut)
    await bench.start()
    source = XgmiiSource(dut.xgmii_rxd, dut.xgmii_rxc, dut.clk, dut.rst)
    source.enable_dic = False
    rng = random.Random(707)
    payloads = []
    for n in range(20):
        pkt = Ether(dst="ff:ff:ff:ff:ff:ff", src="02:00:00:00:00:01", type=0x88B8) / bytes(
            rng.getrandbits(8) for _ in range(rng.randint(46, 600)))
        payloads.append(bytes(pkt))
        await source.send(XgmiiFrame.from_payload(bytes(pkt)))
    cycles = 0
    while len(bench.got) < 20 and cycles < 20000:
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        bench.cycle += 1
        bench.sample()
        cycles += 1
    assert [bytes(g["data"]) for g in bench.got] == payloads
    assert all(g["status"] == 0 for g in bench.got)
    assert bench.events["frame"] == 20 and bench.events["fcs"] == 0
