# =============================================================================
# test_axis.py : AXI4-Stream adapter tests
# =============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer

from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSink, AxiStreamSource

from axis_buffer import SHORTEST_DELAY, StartBuffer
from axis_model import TUSER_BAD, TUSER_SOF, Beat, IngressModel, host_kind
from tm_stream import StreamDriver, StreamFrame
from tm_clock import start_clock

CLOCK_NS = 3.2
MAX_LEN = 1528

DESC_INGRESS = 0
DESC_HSR_IN = 9
DESC_PTP = 29
DESC_PTP_TYPE = 49
DESC_SUP = 30


# -----------------------------------------------------------------------------
# Bench helpers
# -----------------------------------------------------------------------------
async def start(dut, max_len=MAX_LEN, init=True):
    start_clock(dut.clk, CLOCK_NS, "ns")
    dut.init_done.value = 0
    dut.sweep_start.value = 0
    dut.cfg_enable.value = 1
    dut.cfg_max_len.value = max_len
    dut.rx_axis_tvalid.value = 0
    dut.rx_start_grant.value = 0
    for prefix in ("htx", "itx"):
        getattr(dut, prefix + "_valid").value = 0
        getattr(dut, prefix + "_sof").value = 0
        getattr(dut, prefix + "_eof").value = 0
        getattr(dut, prefix + "_status").value = 0
        getattr(dut, prefix + "_desc").value = 0
        getattr(dut, prefix + "_ts").value = 0
    dut.htx_axis_tready.value = 1
    dut.itx_axis_tready.value = 1
    dut.rx_ready.value = 1
    dut.rst.value = 1
    await ClockCycles(dut.clk, 4)
    dut.rst.value = 0
    if init:
        dut.init_done.value = 1


def pause_generator(rng, prob):
    while True:
        yield 1 if rng.random() < prob else 0


class BeatMonitor:
    """Records the ingress beats that the adapter accepts."""

    def __init__(self, dut):
        self.dut = dut
        self.beats = []
        self.ready_in_reset = 0

    async def run(self):
        dut = self.dut
        past_reset = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            ready = int(dut.rx_axis_tready.value)
            reset = int(dut.rst.value)
            # tready is a register, so it drops at the first edge of a reset
            if past_reset or (not reset and not int(dut.init_done.value)):
                self.ready_in_reset += ready
            past_reset = reset
            if reset or not int(dut.init_done.value):
                continue
            if not (ready and int(dut.rx_axis_tvalid.value)):
                continue
            keep = int(dut.rx_axis_tkeep.value)
            last = int(dut.rx_axis_tlast.value)
            count = 4 if not last else bin(keep).count("1")
            data = int(dut.rx_axis_tdata.value).to_bytes(4, "little")[:count]
            self.beats.append(Beat(data, last, int(dut.rx_axis_tuser.value)))


class ReportMonitor:
    """Records start and end reports and counter events of the ingress adapter."""

    def __init__(self, dut):
        self.dut = dut
        self.sides = []
        self.ends = []
        self.counts = {"rx": 0, "fcs_error": 0, "runt": 0, "oversize": 0, "bad_preamble": 0}

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.rst.value):
                continue
            if int(dut.rx_start_valid.value):
                self.sides.append(int(dut.rx_start_side.value))
            if int(dut.rx_end_valid.value):
                self.ends.append((int(dut.rx_end_status.value), int(dut.rx_end_len.value)))
            for name in self.counts:
                self.counts[name] += int(getattr(dut, "rx_ev_" + name).value)


def segment(rng, kind, length, cut_at=None):
    """Bytes and per-byte tuser of one source transfer ending in tlast."""
    data = bytes(rng.randrange(256) for _ in range(length))
    beats = (length + 3) // 4
    users = []
    for index in range(beats):
        user = rng.randrange(1 << 19) & ~(TUSER_SOF | TUSER_BAD)
        if kind != "junk" and (index == 0 or index == cut_at):
            user |= TUSER_SOF
        if index == beats - 1 and kind == "bad":
            user |= TUSER_BAD
        width = min(4, length - 4 * index)
        users += [user] * width
    return AxiStreamFrame(data, tuser=users)


def random_segment(rng, max_bytes):
    roll = rng.random()
    if roll < 0.08:
        return segment(rng, "junk", rng.randint(1, 24))
    if roll < 0.18:
        length = rng.randint(8, max_bytes)
        return segment(rng, "good", length, cut_at=rng.randint(1, (length - 1) // 4 + 1))
    if roll < 0.28:
        return segment(rng, "bad", rng.randint(1, max_bytes))
    if roll < 0.36:
        return segment(rng, "good", rng.randint(1, 13))
    return segment(rng, "good", rng.randint(14, max_bytes))


def check_starts(buffer):
    """Every grant used by a first beat or returned once, and no return
    without a withdrawn first beat."""
    dut = buffer.dut
    dut._log.info("start handshake: %d requests, %d grants, %d cancels, %d returns" %
                  (buffer.requests, len(buffer.grants), buffer.cancels, buffer.returns))
    problems = buffer.check()
    for line in problems:
        dut._log.error(line)
    assert not problems, "%d start handshake problems, first: %s" % (len(problems), problems[0])


def check_ingress(dut, beats, monitor, reports, max_len):
    model = IngressModel(max_len)
    for beat in beats:
        model.beat(beat)
    assert not monitor.errors, monitor.errors
    assert len(monitor.frames) == len(model.frames), \
        "frames out %d, model %d" % (len(monitor.frames), len(model.frames))
    for index, (got, want) in enumerate(zip(monitor.frames, model.frames)):
        assert got.data == want.data, "frame %d data differs (%d, %d bytes)" % (index, len(got.data), len(want.data))
        assert got.status == want.status, "frame %d status %#x, model %#x" % (index, got.status, want.status)
    assert reports.sides == [frame.side for frame in model.frames], "start sideband differs"
    assert reports.ends == [(frame.status, len(frame.data)) for frame in model.frames], "end reports differ"
    assert reports.counts == model.counts, "counters %s, model %s" % (reports.counts, model.counts)
    check_starts(monitor)
    return model


async def run_ingress(dut, rng, count, max_bytes, gap_prob, ready_prob, max_len, longest=40):
    source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "rx_axis"), dut.clk, dut.rst)
    if gap_prob:
        source.set_pause_generator(pause_generator(rng, gap_prob))
    beats = BeatMonitor(dut)
    monitor = StartBuffer(dut, ready_prob=ready_prob, seed=rng.randrange(1 << 30), longest=longest)
    reports = ReportMonitor(dut)
    for task in (beats, monitor, reports):
        cocotb.start_soon(task.run())
    for _ in range(count):
        await source.send(random_segment(rng, max_bytes))
    await source.wait()
    await ClockCycles(dut.clk, 40)
    model = check_ingress(dut, beats.beats, monitor, reports, max_len)
    assert beats.ready_in_reset == 0, "tready high in reset or before initialization"
    return model


# -----------------------------------------------------------------------------
# Ingress tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_rx_first_cycle_after_reset(dut):
    """A frame offered from the first cycle after reset is taken whole."""
    await start(dut)
    rng = random.Random(11)
    source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "rx_axis"), dut.clk, dut.rst)
    beats = BeatMonitor(dut)
    monitor = StartBuffer(dut)
    reports = ReportMonitor(dut)
    for task in (beats, monitor, reports):
        cocotb.start_soon(task.run())
    await source.send(segment(rng, "good", 64))
    await source.wait()
    await ClockCycles(dut.clk, 20)
    model = check_ingress(dut, beats.beats, monitor, reports, MAX_LEN)
    assert len(model.frames) == 1 and model.frames[0].status == 0


@cocotb.test()
async def test_rx_random_traffic(dut):
    """Random good, bad, runt, cut and stray frames with gaps and backpressure."""
    await start(dut)
    model = await run_ingress(dut, random.Random(21), 300, 200, 0.2, 0.7, MAX_LEN)
    assert model.counts["bad_preamble"] > 5 and model.counts["runt"] > 5 and model.counts["fcs_error"] > 5


@cocotb.test()
async def test_rx_full_rate(dut):
    """Back-to-back frames with no gaps and no backpressure, every grant at
    the shortest delay."""
    await start(dut)
    await run_ingress(dut, random.Random(22), 150, 120, 0.0, 1.0, MAX_LEN, longest=SHORTEST_DELAY)


@cocotb.test()
async def test_rx_oversize(dut):
    """A short MAX_LEN cuts long frames and discards their tails."""
    max_len = 64
    await start(dut, max_len=max_len)
    model = await run_ingress(dut, random.Random(23), 200, 140, 0.1, 0.8, max_len)
    assert model.counts["oversize"] > 20


class LimitBeatMonitor(BeatMonitor):
    """Accepted beats, each with cfg_max_len as it stood in the cycle before it."""

    def __init__(self, dut):
        super().__init__(dut)
        self.limits = []
        self.previous = int(dut.cfg_max_len.value)

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            count = len(self.beats)
            taken = (not int(dut.rst.value) and int(dut.init_done.value) and int(dut.rx_axis_tready.value)
                     and int(dut.rx_axis_tvalid.value))
            if taken:
                keep = int(dut.rx_axis_tkeep.value)
                last = int(dut.rx_axis_tlast.value)
                width = 4 if not last else bin(keep).count("1")
                data = int(dut.rx_axis_tdata.value).to_bytes(4, "little")[:width]
                self.beats.append(Beat(data, last, int(dut.rx_axis_tuser.value)))
                self.limits.append(self.previous)
            assert len(self.beats) - count in (0, 1)
            self.previous = int(dut.cfg_max_len.value)


@cocotb.test()
async def test_rx_max_len_writes_inside_frames(dut):
    """MAX_LEN moved between 1,528 and 100 at random points inside frames of 60 to 200 bytes.

    The adapter registers cfg_max_len, so a frame is handled wholly with the
    value that stood in the cycle before its first beat was taken."""
    await start(dut)
    rng = random.Random(26)
    values = (1528, 100)
    source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "rx_axis"), dut.clk, dut.rst)
    source.set_pause_generator(pause_generator(rng, 0.15))
    beats = LimitBeatMonitor(dut)
    monitor = StartBuffer(dut, ready_prob=0.8, seed=rng.randrange(1 << 30))
    reports = ReportMonitor(dut)
    for task in (beats, monitor, reports):
        cocotb.start_soon(task.run())

    async def writes():
        value = 0
        while True:
            await ClockCycles(dut.clk, rng.randint(1, 60))
            value ^= 1
            dut.cfg_max_len.value = values[value]

    writer = cocotb.start_soon(writes())
    for _ in range(300):
        await source.send(segment(rng, "good", rng.randint(60, 200)))
    await source.wait()
    writer.cancel()
    await ClockCycles(dut.clk, 40)

    # the ingress model takes its limit afresh at every first beat
    model = IngressModel(values[0])
    straddled = {"lowered": 0, "raised": 0}
    frame_limits = []
    for beat, limit in zip(beats.beats, beats.limits):
        if beat.sof:
            model.limit = max(limit - 4, 0)
            frame_limits.append(limit)
        model.beat(beat)
    assert len(model.frames) == len(frame_limits) == 300
    assert not monitor.errors, monitor.errors
    assert len(monitor.frames) == len(model.frames), \
        "frames out %d, model %d" % (len(monitor.frames), len(model.frames))
    for index, (got, want) in enumerate(zip(monitor.frames, model.frames)):
        assert got.data == want.data, "frame %d data differs (%d, %d bytes)" % (index, len(got.data), len(want.data))
        assert got.status == want.status, "frame %d status %#x, model %#x" % (index, got.status, want.status)
    assert reports.ends == [(frame.status, len(frame.data)) for frame in model.frames], "end reports differ"
    assert reports.counts == model.counts, "counters %s, model %s" % (reports.counts, model.counts)

    # frames whose outcome depends on the value: the value moved inside them both ways
    position = 0
    for limit in frame_limits:
        first = position
        position += 1
        while position < len(beats.beats) and not beats.beats[position].sof:
            position += 1
        inside = set(beats.limits[first:position])
        if len(inside) > 1:
            straddled["lowered" if limit == values[0] else "raised"] += 1
    assert straddled["lowered"] > 20 and straddled["raised"] > 20, "too few frames with a write inside: %s" % straddled
    assert model.counts["oversize"] > 20 and model.counts["oversize"] < 280
    check_starts(monitor)

@cocotb.test()
async def test_rx_reset_mid_frame(dut):
    """Reset inside a frame: its tail is discarded, the next frame is taken."""
    await start(dut)
    rng = random.Random(24)
    beats = BeatMonitor(dut)
    monitor = StartBuffer(dut, ready_prob=0.8, seed=5)
    reports = ReportMonitor(dut)
    for task in (beats, monitor, reports):
        cocotb.start_soon(task.run())
    source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "rx_axis"), dut.clk)
    first = segment(rng, "good", 80)
    cut = segment(rng, "good", 400)
    after = segment(rng, "good", 60)
    await source.send(first)
    await source.send(cut)

    # reset ten beats into the cut frame, whenever its grant came
    while len(beats.beats) < len(first.tdata) // 4 + 10:
        await RisingEdge(dut.clk)
    dut.rst.value = 1
    await ClockCycles(dut.clk, 3)
    dut.rst.value = 0
    await source.send(after)
    await source.wait()
    await ClockCycles(dut.clk, 30)

    # the cut frame's tail carries no start bit and must be discarded
    assert beats.ready_in_reset == 0, "tready high in reset"
    assert not monitor.errors, monitor.errors
    got = [(bytes(frame.data), frame.status) for frame in monitor.frames]
    assert got == [(bytes(first.tdata), 0), (bytes(after.tdata), 0)], \
        "frames %s" % [(len(data), status) for data, status in got]
    check_starts(monitor)


@cocotb.test()
async def test_rx_disable(dut):
    """A disabled port holds tready low between frames, not inside one."""
    await start(dut)
    rng = random.Random(25)
    source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "rx_axis"), dut.clk, dut.rst)
    monitor = StartBuffer(dut)
    cocotb.start_soon(monitor.run())
    await source.send(segment(rng, "good", 200))
    await ClockCycles(dut.clk, 10)
    dut.cfg_enable.value = 0
    await source.wait()
    await ClockCycles(dut.clk, 5)
    assert len(monitor.frames) == 1 and len(monitor.frames[0].data) == 200
    await ReadOnly()
    assert not int(dut.rx_axis_tready.value), "tready high while disabled"
    await RisingEdge(dut.clk)
    await source.send(segment(rng, "good", 40))
    await ClockCycles(dut.clk, 30)
    assert len(monitor.frames) == 1, "frame taken while disabled"
    dut.cfg_enable.value = 1
    await source.wait()
    await ClockCycles(dut.clk, 30)
    assert len(monitor.frames) == 2 and len(monitor.frames[1].data) == 40
    check_starts(monitor)


@cocotb.test()
async def test_rx_wait_for_init(dut):
    """tready stays low until initialization is done."""
    await start(dut, init=False)
    rng = random.Random(26)
    source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "rx_axis"), dut.clk, dut.rst)
    monitor = StartBuffer(dut)
    beats = BeatMonitor(dut)
    cocotb.start_soon(monitor.run())
    cocotb.start_soon(beats.run())
    await source.send(segment(rng, "good", 100))
    await ClockCycles(dut.clk, 50)
    assert beats.ready_in_reset == 0 and not monitor.frames
    dut.init_done.value = 1
    await source.wait()
    await ClockCycles(dut.clk, 20)
    assert len(monitor.frames) == 1 and len(monitor.frames[0].data) == 100
    check_starts(monitor)


@cocotb.test()
async def test_rx_sweep_inside_frame(dut):
    """A mode sweep starts 60 to 75 cycles into a 1,400-byte frame offered at full rate. init_done
    falls in the cycle after the sweep start, as at the top, and tready must be low in every cycle
    with init_done low, the first one included. The frame after the sweep is taken whole."""
    await start(dut)
    rng = random.Random(27)
    beats = BeatMonitor(dut)
    monitor = StartBuffer(dut)
    cocotb.start_soon(beats.run())
    cocotb.start_soon(monitor.run())
    source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "rx_axis"), dut.clk, dut.rst)
    taken_low = []
    for phase in range(60, 76):
        frames = len(monitor.frames)
        await source.send(segment(rng, "good", 1400))
        while not (int(dut.rx_axis_tvalid.value) and int(dut.rx_axis_tready.value)):
            await RisingEdge(dut.clk)
        await ClockCycles(dut.clk, phase)
        dut.sweep_start.value = 1
        await RisingEdge(dut.clk)
        dut.sweep_start.value = 0
        dut.init_done.value = 0
        await ReadOnly()
        if int(dut.rx_axis_tready.value):
            taken_low.append(phase)
        await ClockCycles(dut.clk, 40)
        dut.init_done.value = 1
        await source.wait()
        after = segment(rng, "good", 100)
        await source.send(after)
        await source.wait()
        await ClockCycles(dut.clk, 20)
        assert monitor.frames[-1].data == bytes(after.tdata) and monitor.frames[-1].status == 0, \
            "phase %d: the frame after the sweep was not taken whole" % phase
        assert len(monitor.frames) > frames
    assert not taken_low, "tready high in the first cycle without init_done at phases %s" % taken_low
    assert beats.ready_in_reset == 0, "tready high in %d cycles without init_done" % beats.ready_in_reset
    check_starts(monitor)


# -----------------------------------------------------------------------------
# Start grants of withdrawn first beats
# -----------------------------------------------------------------------------
# The bench plays the buffer's side of the start protocol (interface
# specification, section 3.3): it delivers grants as single-cycle pulses, and
# a grant that reaches the adapter must be used by a first beat or returned.
# A grant scheduled after the cancel is masked by the buffer and is then not
# delivered, unless the test delivers it on purpose as a stray grant.
class StartLog:
    """Per-cycle record of the start signals and of the start bits taken.

    The bench drives its inputs at the falling edge, so after edge n the
    inputs read are those of cycle n, and registered outputs those of cycle
    n + 1. Both are logged as n. A beat is taken in cycle n when tvalid is
    high with the ready read after edge n - 1."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.waits = []
        self.cancels = []
        self.returns = []
        self.grants = []
        self.starts = []
        self.ready_prev = 0

    def clear(self):
        for record in (self.waits, self.cancels, self.returns, self.grants, self.starts):
            record.clear()

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            if int(dut.rst.value):
                self.ready_prev = 0
                continue
            if int(dut.rx_start_wait.value):
                self.waits.append(self.cycle)
            if int(dut.rx_start_cancel.value):
                self.cancels.append(self.cycle)
            if int(dut.rx_start_return.value):
                self.returns.append(self.cycle)
            if int(dut.rx_start_grant.value):
                self.grants.append(self.cycle)
            taken = int(dut.rx_axis_tvalid.value) and self.ready_prev
            self.ready_prev = int(dut.rx_axis_tready.value)
            user = int(dut.rx_axis_tuser.value)
            if taken and user & TUSER_SOF:
                self.starts.append(self.cycle)


async def falling(dut):
    await RisingEdge(dut.clk)
    await ReadOnly()
    await Timer(CLOCK_NS / 2, "ns")


def offer_first_beat(dut, on, user=TUSER_SOF):
    """A one-beat frame, offered until taken or withdrawn."""
    dut.rx_axis_tdata.value = 0x03020100
    dut.rx_axis_tkeep.value = 0xF
    dut.rx_axis_tlast.value = 1
    dut.rx_axis_tuser.value = user
    dut.rx_axis_tvalid.value = 1 if on else 0


async def send_beats(dut, users):
    """Offers a frame of full beats with the given tuser values and returns
    once its last beat is taken."""
    for index, user in enumerate(users):
        dut.rx_axis_tdata.value = index
        dut.rx_axis_tkeep.value = 0xF
        dut.rx_axis_tlast.value = int(index == len(users) - 1)
        dut.rx_axis_tuser.value = user
        dut.rx_axis_tvalid.value = 1
        # tready is a register, read in the middle of the cycle it holds in
        while True:
            ready = int(dut.rx_axis_tready.value)
            await falling(dut)
            if ready:
                break
    dut.rx_axis_tvalid.value = 0


async def take_offered(dut, cycles):
    """Ends the offer once tready has taken it, within `cycles` cycles."""
    for _ in range(cycles):
        ready = int(dut.rx_axis_tready.value)
        await falling(dut)
        if ready:
            break
    dut.rx_axis_tvalid.value = 0


async def granted_frame(dut, log, users):
    """Sends a frame whose first beat asks for a grant and gets it."""
    waits = len(log.waits)
    sent = cocotb.start_soon(send_beats(dut, users))
    while len(log.waits) == waits:
        await falling(dut)
    await pulse_grant(dut)
    await sent


async def reset_case(dut, log):
    dut.rx_axis_tvalid.value = 0
    dut.rx_start_grant.value = 0
    dut.cfg_enable.value = 1
    dut.sweep_start.value = 0
    dut.rx_ready.value = 1
    dut.rst.value = 1
    await ClockCycles(dut.clk, 3)
    await Timer(CLOCK_NS / 2, "ns")
    dut.rst.value = 0
    dut.init_done.value = 1
    await falling(dut)
    log.clear()


async def pulse_grant(dut):
    dut.rx_start_grant.value = 1
    await falling(dut)
    dut.rx_start_grant.value = 0


async def withdraw_case(dut, log, kind, offset, stray, held):
    """A first beat waits for its grant and is withdrawn in cycle w by `kind`
    (source valid low, port disable or mode sweep), with its grant scheduled
    for cycle w + offset. With `held`, the adapter's output is stalled behind
    an earlier frame, so a grant 12 cycles before the withdrawal is held.
    Log cycles are edges: inputs set after edge n hold in cycle n + 1, and a
    registered output read after edge n is logged as n."""
    await reset_case(dut, log)
    if held:
        dut.rx_ready.value = 0
        await granted_frame(dut, log, [TUSER_SOF, 0])
    waits = len(log.waits)
    offer_first_beat(dut, True)
    while len(log.waits) == waits:
        await falling(dut)
    for _ in range(3):
        await falling(dut)
    withdraw = log.cycle + 16
    grant_at = withdraw + offset
    delivered = offset <= 0 or stray
    starts = len(log.starts)
    while log.cycle + 1 <= max(withdraw, grant_at) + 1:
        cycle = log.cycle + 1
        dut.rx_start_grant.value = int(cycle == grant_at and delivered)
        if cycle == withdraw:
            if kind == "valid":
                offer_first_beat(dut, False)
            elif kind == "enable":
                dut.cfg_enable.value = 0
            else:
                dut.sweep_start.value = 1
        if cycle == withdraw + 1 and kind == "sweep":
            dut.sweep_start.value = 0
            dut.init_done.value = 0
        await falling(dut)
    dut.rx_start_grant.value = 0
    assert len(log.starts) == starts, "bench: the first beat was taken before its withdrawal"
    return withdraw, grant_at


async def restore_and_retake(dut, log, kind):
    """Leaves the first beat withdrawn for 20 cycles, then offers it again.
    Returns the requests raised and the first beats taken before a new grant."""
    for _ in range(20):
        await falling(dut)
    dut.rx_ready.value = 1
    if kind == "valid":
        offer_first_beat(dut, True)
    elif kind == "enable":
        dut.cfg_enable.value = 1
    else:
        dut.init_done.value = 1
    waits = len(log.waits)
    starts = len(log.starts)
    for _ in range(12):
        await falling(dut)
    asked = len(log.waits) > waits
    early = log.starts[starts:]
    await pulse_grant(dut)
    await take_offered(dut, 8)
    return asked, early


@cocotb.test()
async def test_rx_withdrawn_grant_returned(dut):
    """A waiting first beat is withdrawn by its source, by a port disable or by
    a mode sweep, with its grant one cycle before (source only, else the beat
    is taken), in, or one to three cycles after the withdrawal, and with a
    grant held 12 cycles behind a stalled output. A grant delivered up to the
    withdrawal cycle is returned with the cancel in the next cycle. A later
    grant is masked by the buffer, and the cancel alone follows. Delivered
    anyway as a stray grant, it is returned with a cancel of its own two
    cycles after it arrives. The first beat offered again asks afresh and is
    taken only after a new grant, and every grant delivered is used by a
    first beat or returned."""
    await start(dut)
    log = StartLog(dut)
    cocotb.start_soon(log.run())
    cases = []
    for kind in ("valid", "enable", "sweep"):
        offsets = (-1, 0, 1, 2, 3) if kind == "valid" else (0, 1, 2, 3)
        for offset in offsets:
            for stray in ((False, True) if offset > 0 else (False,)):
                cases.append((kind, offset, stray, False))
        cases.append((kind, -12, False, True))
    failures = []
    for kind, offset, stray, held in cases:
        withdraw, grant_at = await withdraw_case(dut, log, kind, offset, stray, held)
        label = "%s, grant at %+d%s%s" % (kind, offset, ", stray" if stray else "", ", held" if held else "")
        # logged one edge earlier than the cycle they are high in
        want_cancels = [withdraw] + ([grant_at + 1] if stray else [])
        want_returns = ([withdraw] if offset <= 0 else []) + ([grant_at + 1] if stray else [])
        asked, early = await restore_and_retake(dut, log, kind)
        cancels = [cycle for cycle in log.cancels if cycle >= withdraw - 1]
        returns = [cycle for cycle in log.returns if cycle >= withdraw - 1]
        if cancels[:len(want_cancels)] != want_cancels or len(cancels) != len(want_cancels):
            failures.append("%s: cancels %s, want %s" % (label, cancels, want_cancels))
        if returns != want_returns:
            failures.append("%s: returns %s, want %s" % (label, returns, want_returns))
        if not asked:
            failures.append("%s: the first beat offered again raised no request" % label)
        if early:
            failures.append("%s: first beat taken at %s before its new grant" % (label, early))
        if len(log.grants) != len(log.starts) + len(log.returns):
            failures.append("%s: %d grants, %d first beats taken, %d returned" %
                            (label, len(log.grants), len(log.starts), len(log.returns)))
    for line in failures:
        dut._log.error(line)
    assert not failures, "%d of %d cases failed, first: %s" % (len(failures), len(cases), failures[0])


@cocotb.test()
async def test_rx_no_request_while_owed(dut):
    """A start bit inside an open frame is taken at once and owes its grant.
    A first beat that then waits raises no request until the owed grant has
    arrived, and takes the next grant for itself."""
    await start(dut)
    dut.rx_start_grant.value = 0
    log = StartLog(dut)
    cocotb.start_soon(log.run())
    await falling(dut)
    await granted_frame(dut, log, [TUSER_SOF, 0, TUSER_SOF, 0, 0])
    assert len(log.starts) == 2 and len(log.grants) == 1, "bench: cut frame not taken as two starts"
    owed_from = log.cycle
    offer_first_beat(dut, True)
    for _ in range(15):
        await falling(dut)
    asked = [cycle for cycle in log.waits if cycle > owed_from]
    assert not asked, "request raised at %s while a grant was owed" % asked
    await pulse_grant(dut)
    paid = log.grants[-1]
    for _ in range(4):
        await falling(dut)
    asked = [cycle for cycle in log.waits if cycle >= paid]
    assert asked and asked[0] <= paid + 1, "no request after the owed grant at %d: %s" % (paid, log.waits[-5:])
    assert len(log.starts) == 2, "waiting first beat taken with the owed grant"
    await pulse_grant(dut)
    await take_offered(dut, 8)
    assert len(log.starts) == 3, "waiting first beat not taken with its own grant"
    assert not log.cancels and not log.returns


# -----------------------------------------------------------------------------
# Egress tests
# -----------------------------------------------------------------------------
def random_egress_frame(rng):
    length = rng.randint(14, 160)
    data = bytes(rng.randrange(256) for _ in range(length))
    ingress = rng.randrange(3)
    hsr_in = rng.random() < 0.6
    ptp = rng.random() < 0.3
    sup = rng.random() < 0.2
    desc = rng.getrandbits(96)
    for bit, value in ((DESC_HSR_IN, hsr_in), (DESC_PTP, ptp), (DESC_SUP, sup)):
        desc = (desc & ~(1 << bit)) | (int(value) << bit)
    desc = (desc & ~0x3) | ingress
    status = rng.choice([0, 0, 0, 0, 1 << 0, 1 << 3, 1 << 2])
    ts = rng.getrandbits(96)
    frame = StreamFrame(data, status, {"desc": desc, "ts": ts})
    frame.kind = host_kind(ingress, hsr_in, ptp, sup, (desc >> DESC_PTP_TYPE) & 0xF)
    frame.ingress = ingress
    return frame


async def run_egress(dut, sink, prefix, host, rng, count, gap_prob, pause_prob):
    if pause_prob:
        sink.set_pause_generator(pause_generator(rng, pause_prob))
    else:
        sink.clear_pause_generator()
    driver = StreamDriver(dut, prefix, gap_prob=gap_prob, seed=rng.randrange(1 << 30))
    frames = [random_egress_frame(rng) for _ in range(count)]
    events = [0]
    sink.clear()

    async def count_events():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            events[0] += int(getattr(dut, prefix + "_ev_tx").value)

    counter = cocotb.start_soon(count_events())
    for frame in frames:
        await driver.send(frame)
    for index, frame in enumerate(frames):
        got = await sink.recv()
        assert bytes(got.tdata) == frame.data, "frame %d data differs" % index
        users = got.tuser if isinstance(got.tuser, list) else [got.tuser] * len(got.tdata)
        first, last = users[0], users[-1]
        middle = users[4:-4] if len(users) > 8 else []
        assert first & TUSER_SOF, "frame %d without start-of-frame bit" % index
        assert all(not (user & TUSER_SOF) for user in users[4:]), "start bit after first beat"
        assert bool(last & TUSER_BAD) == (frame.status != 0), "frame %d bad bit wrong" % index
        assert all(not (user & TUSER_BAD) for user in middle), "bad bit inside frame"
        if host:
            assert (first >> 2) & 0x3 == frame.ingress, "frame %d port" % index
            assert (first >> 4) & 0xF == frame.kind, "frame %d kind %d, model %d" % (index, (first >> 4) & 0xF, frame.kind)
            assert first >> 8 == frame.extra["ts"], "frame %d timestamp" % index
    await ClockCycles(dut.clk, 5)
    counter.cancel()
    assert events[0] == count, "TX events %d, frames %d" % (events[0], count)


@cocotb.test()
async def test_tx_host_random(dut):
    """Host egress: sideband on the first beat, gaps and backpressure."""
    await start(dut)
    sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "htx_axis"), dut.clk, dut.rst)
    await run_egress(dut, sink, "htx", True, random.Random(31), 150, 0.2, 0.3)


@cocotb.test()
async def test_tx_interlink_random(dut):
    """Interlink egress: start bit and bad bit, full rate and backpressure."""
    await start(dut)
    sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "itx_axis"), dut.clk, dut.rst)
    await run_egress(dut, sink, "itx", False, random.Random(32), 100, 0.0, 0.0)
    await run_egress(dut, sink, "itx", False, random.Random(33), 100, 0.1, 0.5)


@cocotb.test()
async def test_tx_reset_mid_frame(dut):
    """tvalid drops in reset and the next frame starts with the start bit."""
    await start(dut)
    rng = random.Random(34)
    sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "itx_axis"), dut.clk, dut.rst)
    driver = StreamDriver(dut, "itx", seed=3)
    long_frame = StreamFrame(bytes(rng.randrange(256) for _ in range(300)), 0, {"desc": 0, "ts": 0})
    task = cocotb.start_soon(driver.send(long_frame))
    await ClockCycles(dut.clk, 20)
    dut.rst.value = 1
    task.cancel()
    driver.idle()
    valid_in_reset = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
        await ReadOnly()
        valid_in_reset += int(dut.itx_axis_tvalid.value)
    await RisingEdge(dut.clk)
    dut.rst.value = 0
    assert valid_in_reset == 0, "tvalid high in reset"
    short = StreamFrame(bytes(rng.randrange(256) for _ in range(50)), 0, {"desc": 0, "ts": 0})
    sink.clear()
    await driver.send(short)
    got = await sink.recv()
    users = got.tuser if isinstance(got.tuser, list) else [got.tuser] * len(got.tdata)
    assert bytes(got.tdata) == short.data and users[0] & TUSER_SOF
