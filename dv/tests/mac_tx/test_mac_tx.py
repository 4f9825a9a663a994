# =============================================================================
# test_mac_tx.py : transmit MAC framing, gap, FCS, padding and timestamps
# =============================================================================
import random
import zlib

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.eth import XgmiiSink
from scapy.layers.l2 import Ether

from xgmii_util import LANE_OFFSET, ERROR, IDLE, START, TERM, raw_add, time_add
from tm_clock import start_clock

UNITS_PER_CYCLE = 209715
START_LATENCY = 1     # first sof beat offered to Start on the pins, idle MAC
TS_DELAY = 3          # Start on the pins to ts_valid
REPORT_DELAY = 3      # first beat taken to ts_valid
MIN_GAP = 12
START_HOLD = 63       # cycles after the enable falls in which a frame still starts


TIME_BASE = [999_990_000 * 65536]


def time_of(cycle):
    units = TIME_BASE[0] + cycle * UNITS_PER_CYCLE
    sec = 5 + units // (10**9 * 65536)
    units %= 10**9 * 65536
    return (sec << 48) | ((units >> 16) << 16) | (units & 0xFFFF)


def raw_of(cycle):
    return ((1 << 64) - 5000 * 65536 + cycle * UNITS_PER_CYCLE) % (1 << 64)


class TxFrame:
    def __init__(self, data, status=0, tag=0, underrun_at=None, gap_before=0):
        self.data = bytes(data)
        self.status = status
        self.tag = tag
        self.underrun_at = underrun_at
        self.gap_before = gap_before
        self.offered = None
        self.taken = None


class TxBench:
    def __init__(self, dut, latency=0):
        self.dut = dut
        self.latency = latency
        self.cycle = 0
        self.lanes = []       # (byte, ctrl, cycle) of every output lane
        self.ts = []          # (cycle, time, raw, tag)
        self.ev_frame = 0
        self.ev_underrun = 0
        self.queue = []
        self.beats = None
        self.beat_pos = 0
        self.wait = 0
        self.sent = []

    async def start(self):
        dut = self.dut
        start_clock(dut.clk, 3200, "ps")
        dut.cfg_enable.value = 1
        dut.sweep_start.value = 0
        dut.cfg_tx_latency.value = self.latency
        self.idle_source()
        dut.rst.value = 1
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst.value = 0

    def idle_source(self):
        dut = self.dut
        dut.s_valid.value = 0
        dut.s_data.value = 0
        dut.s_keep.value = 0
        dut.s_sof.value = 0
        dut.s_eof.value = 0
        dut.s_status.value = 0
        dut.s_tag.value = 0

    def present(self):
        """Drive the source for this cycle; returns True if a beat is offered."""
        dut = self.dut
        if self.beats is None:
            if not self.queue:
                self.idle_source()
                return False
            frame = self.queue[0]
            if self.wait < frame.gap_before:
                self.wait += 1
                self.idle_source()
                return False
            self.queue.pop(0)
            self.wait = 0
            self.current = frame
            frame.offered = self.cycle
            data = frame.data
            self.beats = [data[i:i + 4] for i in range(0, len(data), 4)]
            self.beat_pos = 0
        frame = self.current
        if frame.underrun_at is not None and self.beat_pos == frame.underrun_at and not self.underran:
            self.underran = True
            self.idle_source()
            return False
        chunk = self.beats[self.beat_pos]
        last = self.beat_pos == len(self.beats) - 1
        dut.s_valid.value = 1
        dut.s_data.value = int.from_bytes(chunk.ljust(4, b"\0"), "little")
        dut.s_keep.value = (1 << len(chunk)) - 1
        dut.s_sof.value = int(self.beat_pos == 0)
        dut.s_eof.value = int(last)
        dut.s_status.value = frame.status if last else 0
        dut.s_tag.value = frame.tag if self.beat_pos == 0 else 0
        return True

    async def run(self, cycles, time_fn=time_of, raw_fn=raw_of, until_empty=True):
        dut = self.dut
        self.underran = False
        for _ in range(cycles):
            offered = self.present()
            dut.time_bus.value = time_fn(self.cycle)
            dut.raw_bus.value = raw_fn(self.cycle)
            # let s_ready settle on this cycle's inputs, then sample the cycle
            await Timer(1, "ps")
            self.sample()
            if offered and int(dut.s_ready.value):
                if self.beat_pos == 0:
                    self.current.taken = self.cycle
                self.beat_pos += 1
                if self.beat_pos == len(self.beats):
                    self.sent.append(self.current)
                    self.beats = None
                    self.underran = False
            await FallingEdge(dut.clk)
            self.cycle += 1
            if until_empty and not self.queue and self.beats is None and self.quiet(40):
                break

    def quiet(self, cycles):
        tail = self.lanes[-4 * cycles:]
        return len(tail) == 4 * cycles and all(c and b == IDLE for b, c, _ in tail)

    def sample(self):
        dut = self.dut
        data = int(dut.xgmii_txd.value)
        ctl = int(dut.xgmii_txc.value)
        for lane in range(4):
            self.lanes.append((data >> (8 * lane) & 0xFF, ctl >> lane & 1, self.cycle))
        report = (int(dut.ts_time.value), int(dut.ts_raw.value), int(dut.ts_tag.value))
        if int(dut.ts_valid.value):
            self.ts.append((self.cycle,) + report)
        elif self.ts:
            # the editor reads the report after its cycle, so it must hold
            assert report == self.ts[-1][1:], "report changed at cycle %d before the next one" % self.cycle
        self.ev_frame += int(dut.ev_frame.value)
        self.ev_underrun += int(dut.ev_underrun.value)


def decode(lanes):
    """Frames on the wire: start cycle, SFD cycle, body with FCS, flags, gap before."""
    frames = []
    i = 0
    last_term = None
    while i < len(lanes):
        b, c, cycle = lanes[i]
        if not (c and b == START):
            assert c and b in (IDLE, TERM), "stray byte %#x ctrl %d at cycle %d" % (b, c, cycle)
            i += 1
            continue
        assert i % 4 == 0, "Start outside lane 0"
        gap = None if last_term is None else i - last_term
        pre = lanes[i + 1:i + 8]
        assert [x[0] for x in pre] == [0x55] * 6 + [0xD5] and not any(x[1] for x in pre), "bad preamble"
        j = i + 8
        body = []
        error = False
        while j < len(lanes) and not (lanes[j][1] and lanes[j][0] == TERM):
            if lanes[j][1]:
                assert lanes[j][0] == ERROR, "control %#x inside a frame" % lanes[j][0]
                error = True
            body.append(lanes[j][0])
            j += 1
        frames.append({"start": cycle, "sfd": pre[-1][2], "body": bytes(body), "error": error, "gap": gap,
                       "end": j})
        last_term = j
        i = j + 1
    return frames


def expected_wire(frame):
    data = frame.data
    if len(data) < 60:
        data = data + bytes(60 - len(data))
    good = zlib.crc32(data).to_bytes(4, "little")
    if frame.status:
        good = bytes(x ^ 0xFF for x in good)
    return data + good


def random_frame(rng, length, **kw):
    head = bytes(Ether(dst="01:15:4e:00:01:00", src="02:00:00:00:00:07", type=0x88B8))
    data = (head + bytes(rng.getrandbits(8) for _ in range(length)))[:length]
    return TxFrame(data, **kw)


def check_frames(bench, frames, back_to_back=True):
    wire = decode(bench.lanes)
    assert len(wire) == len(frames), "%d frames on the wire, %d sent" % (len(wire), len(frames))
    for n, (w, f) in enumerate(zip(wire, frames)):
        assert w["body"] == expected_wire(f), "frame %d (len %d) body differs" % (n, len(f.data))
        assert not w["error"]
        if w["gap"] is not None:
            assert w["gap"] >= MIN_GAP, "frame %d gap %d" % (n, w["gap"])
            if back_to_back and f.gap_before == 0:
                assert w["gap"] < MIN_GAP + 4, "frame %d gap %d above the minimum pacing" % (n, w["gap"])
    assert bench.ev_frame == len(frames)
    return wire


def check_timestamps(bench, wire, frames, latency):
    assert len(bench.ts) == len(wire)
    for (cycle, t, r, tag), w, f in zip(bench.ts, wire, frames):
        assert cycle == w["start"] + TS_DELAY, "ts_valid at +%d" % (cycle - w["start"])
        assert cycle == f.taken + REPORT_DELAY, "ts_valid %d cycles after the first beat" % (cycle - f.taken)
        assert t == time_add(time_of(w["sfd"]), LANE_OFFSET[3] + latency), "ts %x" % t
        assert r == raw_add(raw_of(w["sfd"]), LANE_OFFSET[3] + latency)
        assert tag == f.tag


@cocotb.test()
async def lengths_and_gaps(dut):
    """Every length mod 4, padding below 60, back-to-back at minimum pacing, timestamps."""
    bench = TxBench(dut, latency=0x0001_8000)
    await bench.start()
    rng = random.Random(31)
    lengths = list(range(1, 70)) + [124, 125, 126, 127, 1000, 1514, 1515, 1516, 1517, 1518]
    frames = [random_frame(rng, n, tag=rng.randrange(1024)) for n in lengths]
    bench.queue = list(frames)
    await bench.run(20000)
    wire = check_frames(bench, frames)
    check_timestamps(bench, wire, frames, 0x0001_8000)
    # 64-byte frames leave every 21 cycles
    starts = [w["start"] for w in wire if len(w["body"]) == 64]
    assert starts[1] - starts[0] == 21


@cocotb.test()
async def timestamp_second_carry(dut):
    """Egress latency that carries the timestamp into the next second, on every frame."""
    latency = 0xFFFF_FFFF
    bench = TxBench(dut, latency=latency)
    await bench.start()
    rng = random.Random(37)
    # SFD times fall from 70 us to 10 us before a second boundary
    TIME_BASE[0] = (10**9 - 70_000) * 65536 + 1234
    frames = [random_frame(rng, 1514, tag=n) for n in range(10)]
    bench.queue = list(frames)
    await bench.run(8000)
    wire = check_frames(bench, frames)
    check_timestamps(bench, wire, frames, latency)
    TIME_BASE[0] = 999_990_000 * 65536
    carried = [t for _, t, _, _ in bench.ts if t >> 48 == 6]
    assert 0 < len(carried) < len(frames), "%d of %d carried" % (len(carried), len(frames))


@cocotb.test()
async def stomp_and_status(dut):
    """Non-zero status on the last beat sends the inverted FCS, padded frames included."""
    bench = TxBench(dut)
    await bench.start()
    rng = random.Random(32)
    frames = []
    for n in range(40):
        frames.append(random_frame(rng, rng.choice([20, 59, 60, 61, 62, 63, 64, 200, 1514]),
                                   status=rng.choice([0, 1, 2, 4, 8, 16, 0x1F])))
    bench.queue = list(frames)
    await bench.run(20000)
    check_frames(bench, frames)


@cocotb.test()
async def latency_and_backpressure(dut):
    """Start one cycle after an offered frame on an idle MAC; source gaps and ready low in the gap."""
    bench = TxBench(dut, latency=3 << 16)
    await bench.start()
    rng = random.Random(33)
    frames = [random_frame(rng, rng.randint(1, 300), gap_before=rng.choice([0, 0, 1, 3, 30]), tag=n)
              for n in range(60)]
    bench.queue = list(frames)
    await bench.run(30000)
    wire = check_frames(bench, frames, back_to_back=False)
    check_timestamps(bench, wire, frames, 3 << 16)
    idle_offers = [(f.offered, w["start"]) for f, w in zip(frames, wire) if f.gap_before >= 30]
    assert idle_offers
    for offered, start in idle_offers:
        assert start - offered == START_LATENCY, "Start %d cycles after the offer" % (start - offered)


@cocotb.test()
async def underrun_defence(dut):
    """A source that underruns gets /E/, a stomped FCS and ev_underrun; the next frame is clean."""
    bench = TxBench(dut)
    await bench.start()
    dut.u_chk.allow_underrun.value = 1
    rng = random.Random(34)
    bad = random_frame(rng, 200, underrun_at=10)
    good = random_frame(rng, 100)
    bench.queue = [bad, good]
    await bench.run(2000)
    dut.u_chk.allow_underrun.value = 0
    wire = decode(bench.lanes)
    assert len(wire) == 2
    assert wire[0]["error"], "no /E/ in the underrun frame"
    body = wire[0]["body"]
    assert zlib.crc32(body[:-4]).to_bytes(4, "little") != body[-4:]
    assert body[:40] == bad.data[:40]
    assert wire[1]["body"] == expected_wire(good)
    assert bench.ev_underrun == 1


@cocotb.test()
async def reset_and_disable(dut):
    """Reset in mid-frame, a frame in the first cycle after reset, frames dropped while disabled."""
    bench = TxBench(dut)
    await bench.start()
    rng = random.Random(35)
    bench.queue = [random_frame(rng, 800)]
    await bench.run(60, until_empty=False)
    dut.rst.value = 1
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert int(dut.xgmii_txc.value) == 0xF and int(dut.xgmii_txd.value) == 0x07070707
    dut.rst.value = 0
    # the source restarts too: the frame cut by reset is abandoned
    bench.beats = None
    bench.cycle = 0
    bench.lanes = []
    bench.ts = []
    bench.ev_frame = 0
    first = random_frame(rng, 64)
    bench.queue = [first]
    await bench.run(200)
    wire = check_frames(bench, [first])
    assert first.offered == 0 and wire[0]["start"] == START_LATENCY
    # disabled past the start hold: frames are taken and dropped
    dut.cfg_enable.value = 0
    await bench.run(START_HOLD + 8, until_empty=False)
    bench.lanes = []
    bench.ev_frame = 0
    bench.queue = [random_frame(rng, 100), random_frame(rng, 30)]
    await bench.run(400)
    assert not bench.queue and bench.beats is None
    assert decode(bench.lanes) == [] and bench.ev_frame == 0
    dut.cfg_enable.value = 1


@cocotb.test()
async def disable_start_hold(dut):
    """A frame whose first beat arrives within the start hold after the
    enable falls is sent whole, as is one behind a frame leaving at the
    fall. One offered after the hold is taken and dropped, and the enable
    rising again starts frames at once."""
    bench = TxBench(dut)
    await bench.start()
    rng = random.Random(36)
    cases = ((0, 1), (20, 1), (START_HOLD - 1, 1), (START_HOLD, 0), (START_HOLD + 30, 0))
    for offset, sent in cases:
        bench.lanes = []
        bench.ev_frame = 0
        dut.cfg_enable.value = 1
        await bench.run(30, until_empty=False)
        dut.cfg_enable.value = 0
        fall = bench.cycle
        frame = random_frame(rng, 200, gap_before=offset)
        bench.queue = [frame]
        await bench.run(offset + 200)
        assert frame.offered - fall == offset, "frame offered %d cycles after the fall" % (frame.offered - fall)
        wire = decode(bench.lanes)
        dut._log.info("offered %d cycles after the enable fell: %d frames sent", offset, len(wire))
        if sent:
            check_frames(bench, [frame])
        else:
            assert wire == [] and bench.ev_frame == 0, "frame offered %d cycles after the fall was sent" % offset

    # a frame committed behind one that is leaving when the enable falls
    bench.lanes = []
    bench.ev_frame = 0
    dut.cfg_enable.value = 1
    await bench.run(30, until_empty=False)
    frames = [random_frame(rng, 600), random_frame(rng, 100)]
    bench.queue = list(frames)
    await bench.run(100, until_empty=False)
    dut.cfg_enable.value = 0
    await bench.run(400)
    check_frames(bench, frames)

    # enabled again: the next frame starts without delay
    bench.lanes = []
    bench.ev_frame = 0
    dut.cfg_enable.value = 1
    frame = random_frame(rng, 64)
    bench.queue = [frame]
    start = bench.cycle
    await bench.run(200)
    wire = check_frames(bench, [frame])
    assert wire[0]["start"] - start == START_LATENCY


@cocotb.test()
async def sweep_ends_start_hold(dut):
    """A mode change ends the start hold: a frame whose first beat arrives
    after the sweep pulse, inside what would have been the hold, is taken and
    dropped and reported once on ev_drop. One that started before the pulse
    is sent whole."""
    bench = TxBench(dut)
    await bench.start()
    rng = random.Random(37)
    drops = []

    async def count_drops():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.ev_drop.value):
                drops.append(bench.cycle)

    cocotb.start_soon(count_drops())
    for offset, sent in ((4, 1), (12, 0), (40, 0)):
        bench.lanes = []
        bench.ev_frame = 0
        drops.clear()
        dut.cfg_enable.value = 1
        await bench.run(30, until_empty=False)
        dut.cfg_enable.value = 0
        frame = random_frame(rng, 200, gap_before=offset)
        bench.queue = [frame]
        await bench.run(8, until_empty=False)
        dut.sweep_start.value = 1
        await bench.run(1, until_empty=False)
        dut.sweep_start.value = 0
        await bench.run(offset + 200)
        wire = decode(bench.lanes)
        dut._log.info("offered %d cycles after the enable fell, sweep at 8: %d sent, %d dropped",
                      offset, len(wire), len(drops))
        if sent:
            check_frames(bench, [frame])
            assert not drops, "a sent frame was reported dropped"
        else:
            assert wire == [] and bench.ev_frame == 0, "frame offered after the sweep pulse was sent"
            assert len(drops) == 1, "%d drop reports for one frame" % len(drops)
    dut.cfg_enable.value = 1


@cocotb.test()
async def cocotbext_sink(dut):
    """The cocotbext-eth XGMII sink decodes the frames with good FCS."""
    bench = TxBench(dut)
    await bench.start()
    sink = XgmiiSink(dut.xgmii_txd, dut.xgmii_txc, dut.clk, dut.rst)
    rng = random.Random(36)
    frames = [random_frame(rng, rng.randint(60, 400)) for _ in range(10)]
    bench.queue = list(frames)
    await bench.run(5000)
    for f in frames:
        rx = await sink.recv()
        assert rx.check_fcs()
        assert rx.get_payload() == f.data
