# =============================================================================
# test_axis_sweep.py : egress adapters across a mode sweep
# =============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from tm_clock import start_clock
from tm_stream import StreamDriver, StreamFrame

CLOCK_NS = 3.2
TUSER_SOF = 1 << 0
TUSER_BAD = 1 << 1
DESC_CLASS = 2
SWEEP_CYCLES = 40


# -----------------------------------------------------------------------------
# Bench helpers
# -----------------------------------------------------------------------------
def idle_inputs(dut):
    dut.init_done.value = 0
    dut.sweep_start.value = 0
    dut.cfg_enable.value = 1
    dut.cfg_max_len.value = 1528
    dut.rx_axis_tvalid.value = 0
    dut.rx_start_grant.value = 0
    dut.rx_ready.value = 1
    for prefix in ("htx", "itx"):
        for name in ("valid", "sof", "eof", "status", "desc", "ts"):
            getattr(dut, "%s_%s" % (prefix, name)).value = 0
        getattr(dut, prefix + "_axis_tready").value = 1


async def reset(dut):
    await RisingEdge(dut.clk)
    dut.rst.value = 1
    await ClockCycles(dut.clk, 3)
    dut.rst.value = 0
    dut.init_done.value = 1
    await RisingEdge(dut.clk)


class PinWatch:
    """Drives tready at random and records every cycle of the master side
    outside reset, counting cycles from the first one watched."""

    def __init__(self, dut, prefix, rng, ready_prob):
        self.dut = dut
        self.prefix = prefix
        self.rng = rng
        self.ready_prob = ready_prob
        self.cycle = -1
        self.frames = []
        self.drops = {}
        self.starts = []
        self.partial = None
        self.held = False

    def sig(self, name):
        return getattr(self.dut, "%s_%s" % (self.prefix, name))

    async def run(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.sig("axis_tready").value = int(self.rng.random() < self.ready_prob)
            await ReadOnly()
            self.cycle += 1
            if int(self.dut.rst.value):
                continue
            drop = int(self.sig("ev_drop").value)
            for klass in range(8):
                if drop >> klass & 1:
                    self.drops[klass] = self.drops.get(klass, 0) + 1
            valid = int(self.sig("axis_tvalid").value)
            ready = int(self.sig("axis_tready").value)
            user = int(self.sig("axis_tuser").value)
            if valid and user & TUSER_SOF and not self.held:
                self.starts.append(self.cycle)
            self.held = bool(valid and not ready)
            if not (valid and ready):
                continue
            last = int(self.sig("axis_tlast").value)
            keep = int(self.sig("axis_tkeep").value)
            data = int(self.sig("axis_tdata").value).to_bytes(4, "little")
            if user & TUSER_SOF:
                assert self.partial is None, "start inside an open frame at cycle %d" % self.cycle
                self.partial = (self.starts[-1], bytearray())
            assert self.partial is not None, "beat outside a frame at cycle %d" % self.cycle
            self.partial[1].extend(data[:bin(keep).count("1")] if last else data)
            if last:
                self.frames.append((self.partial[0], bytes(self.partial[1]), bool(user & TUSER_BAD)))
                self.partial = None


def make_frame(rng, index):
    length = rng.randint(14, 72)
    data = bytes([index]) + bytes(rng.randrange(256) for _ in range(length - 1))
    klass = rng.randrange(8)
    status = 1 << 3 if rng.random() < 0.2 else 0
    frame = StreamFrame(data, status, {"desc": klass << DESC_CLASS, "ts": rng.getrandbits(64)})
    frame.klass = klass
    return frame


# -----------------------------------------------------------------------------
# One sweep
# -----------------------------------------------------------------------------
async def one_run(dut, prefix, seed, ready_prob, gap_prob, offset=None):
    """Frames back to back into the adapter after a reset. With an offset a
    mode sweep starts that many cycles after the first frame is handed over,
    more frames follow during it and after it. The same seed gives the same
    frames, gaps and tready in every run. Returns what the pins showed."""
    rng = random.Random(seed)
    watch = PinWatch(dut, prefix, random.Random(rng.randrange(1 << 30)), ready_prob)
    driver = StreamDriver(dut, prefix, gap_prob=gap_prob, seed=rng.randrange(1 << 30))
    before = [make_frame(rng, index) for index in range(6)]
    after = [make_frame(rng, 100 + index) for index in range(3)]
    watcher = cocotb.start_soon(watch.run())
    await reset(dut)

    async def feed(frames):
        for frame in frames:
            await driver.send(frame)

    async def wait_for(frame):
        for _ in range(600):
            if watch.frames and watch.frames[-1][1] == frame.data:
                return
            await RisingEdge(dut.clk)

    feeder = cocotb.start_soon(feed(before))
    write = done = None
    if offset is None:
        await feeder
        await wait_for(before[-1])
    else:
        # After an edge and before its read-only phase the watch still holds
        # the number of the cycle before.
        await RisingEdge(dut.clk)
        first = watch.cycle + 1
        while watch.cycle + 1 < first + offset:
            await RisingEdge(dut.clk)
        dut.sweep_start.value = 1
        write = watch.cycle + 1
        await RisingEdge(dut.clk)
        dut.sweep_start.value = 0
        dut.init_done.value = 0
        await ClockCycles(dut.clk, SWEEP_CYCLES)
        await feeder
        await ClockCycles(dut.clk, 4)
        dut.init_done.value = 1
        await RisingEdge(dut.clk)
        await ReadOnly()
        done = watch.cycle
        await RisingEdge(dut.clk)
        await feed(after)
        await wait_for(after[-1])
    await ClockCycles(dut.clk, 4)
    watcher.cancel()
    return watch, before, after, write, done


def judge(reference, watch, before, after, write, done, label):
    """Interface specification, section 3.12. A frame whose first beat the
    run without a sweep offered by the write is sent whole, every later one is
    discarded and counted if it ended good, nothing starts until init_done
    rises, and frames after the sweep are sent."""
    first_offered = {data: start for start, data, bad in reference.frames}
    leaving = [frame for frame in before if first_offered[frame.data] <= write]
    late = [start for start in watch.starts if write < start <= done]
    assert not late, "%s: first beat offered at %s, after the write at %d and before init_done at %d" % (
        label, late, write, done)

    by_data = {frame.data: frame for frame in before + after}
    delivered = []
    for start, data, bad in watch.frames:
        frame = by_data.get(data)
        assert frame is not None, "%s: frame starting at %d matches no frame sent" % (label, start)
        assert bad == (frame.status != 0), "%s: bad bit of frame %d" % (label, data[0])
        delivered.append(frame)
    sent_early = [frame for frame in delivered if frame in before]
    assert sent_early == leaving, "%s: frames %s sent, frames %s offered by the write without a sweep" % (
        label, [f.data[0] for f in sent_early], [f.data[0] for f in leaving])
    assert [frame for frame in delivered if frame in after] == after, "%s: frames after the sweep lost" % label

    discarded = before[len(leaving):]
    expected = {}
    for frame in discarded:
        if frame.status == 0:
            expected[frame.klass] = expected.get(frame.klass, 0) + 1
    assert watch.drops == expected, "%s: tail drops by class %s, expected %s" % (label, watch.drops, expected)
    return len(discarded), write in first_offered.values()


async def sweep_positions(dut, prefix, seed):
    start_clock(dut.clk, CLOCK_NS, "ns")
    idle_inputs(dut)
    rng = random.Random(seed)
    dropped = 0
    offered_at_write = 0
    trials = 0
    for ready_prob, gap_prob in ((1.0, 0.0), (0.6, 0.0), (0.8, 0.3)):
        for offset in range(2, 50):
            trial = rng.randrange(1 << 30)
            label = "%s, tready %.1f, sweep %d cycles in" % (prefix, ready_prob, offset)
            reference = (await one_run(dut, prefix, trial, ready_prob, gap_prob))[0]
            watch, before, after, write, done = await one_run(dut, prefix, trial, ready_prob, gap_prob, offset)
            count, at_write = judge(reference, watch, before, after, write, done, label)
            dropped += count
            offered_at_write += at_write
            trials += 1
    dut._log.info("%s: %d sweeps, %d frames discarded, %d first beats offered in the write cycle",
                  prefix, trials, dropped, offered_at_write)
    assert dropped > trials, "too few frames discarded for the test to mean anything"
    assert offered_at_write > 0, "no first beat was offered in the write cycle"


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_tx_host_sweep_positions(dut):
    """Host egress: a mode sweep at every cycle across several frame starts."""
    await sweep_positions(dut, "htx", 41)


@cocotb.test()
async def test_tx_interlink_sweep_positions(dut):
    """Interlink egress: a mode sweep at every cycle across several frame starts."""
    await sweep_positions(dut, "itx", 42)
