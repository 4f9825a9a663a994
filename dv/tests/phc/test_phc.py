# =============================================================================
# test_phc.py : PHC time bus against the cycle model
# =============================================================================
import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time

from phc_model import NS_PER_SEC, CaptureFifo, PhcModel, PpsModel
from tm_clock import start_clock

NOMINAL = (3 << 32) | 0x33333333
PERIOD_PS = 3200
INPUTS = 3
TIME_MASK = (1 << 96) - 1


class PhcBench:
    def __init__(self, dut):
        self.dut = dut
        self.model = PhcModel()
        self.pps = PpsModel()
        self.fifos = [CaptureFifo() for _ in range(INPUTS)]
        self.addend = NOMINAL
        self.addend_applied = NOMINAL
        self.srv_active = 0
        self.srv_addend = 0
        self.step_last = False
        self.pps_prev = (0, 0)
        self.pps_seen = 0
        self.clock_state = 0
        self.pps_enable = 0
        self.pps_width = 0
        self.cycles = 0
        self.pulses = []
        self.pin = [0] * INPUTS
        self.edges = []
        self.shown = {}
        self.pops = 0
        self.pop_rate = 0.0
        self.rng = random.Random(5)
        self.captured = 0
        self.lost = 0
        self.rises = 0
        self.phase = 0
        self.armed_from = None

    async def start(self):
        start_clock(self.dut.clk, PERIOD_PS, "ps")
        self.idle_inputs()
        self.dut.rst.value = 1
        await RisingEdge(self.dut.clk)
        self.phase = get_sim_time("ps") % PERIOD_PS
        await FallingEdge(self.dut.clk)
        await self.reset(4)

    def idle_inputs(self):
        dut = self.dut
        dut.cfg_addend.value = self.addend
        dut.set_valid.value = 0
        dut.set_sec.value = 0
        dut.set_ns.value = 0
        dut.step_valid.value = 0
        dut.step_sec.value = 0
        dut.step_ns.value = 0
        dut.cfg_clock_state.value = self.clock_state
        dut.cfg_pps_enable.value = self.pps_enable
        dut.cfg_pps_width.value = self.pps_width
        dut.cap_in.value = 0
        dut.cap_pop.value = 0
        dut.srv_active.value = 0
        dut.srv_addend.value = 0
        dut.srv_step_valid.value = 0
        dut.srv_step_sec.value = 0
        dut.srv_step_ns.value = 0

    async def reset(self, cycles):
        self.dut.rst.value = 1
        self.dut.cap_pop.value = 0
        self.dut.cfg_addend.value = self.addend
        self.dut.srv_active.value = self.srv_active
        self.dut.srv_addend.value = self.srv_addend
        self.addend_applied = self.srv_addend if self.srv_active else self.addend
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            assert int(self.dut.time_bus.value) == 0, "time_bus not zero in reset"
            assert int(self.dut.raw_bus.value) == 0, "raw_bus not zero in reset"
            assert int(self.dut.pps_out.value) == 0, "pps_out high in reset"
            assert int(self.dut.cap_count.value) == 0, "capture FIFO not empty in reset"
        self.dut.rst.value = 0
        self.pps_prev = (0, 0)
        self.model.reset()
        self.pps.reset()
        self.fifos = [CaptureFifo() for _ in range(INPUTS)]
        self.pops = 0
        # an input first sampled at the clock edge opening the first cycle after
        # reset is compared with a sample taken in reset, so it is never an edge
        now = get_sim_time("ps")
        self.armed_from = now + PERIOD_PS // 2
        self.edges = [edge for edge in self.edges if edge[0] > now]

    # -- capture inputs --------------------------------------------------------
    def next_clock_edge(self, when):
        """First rising edge of clk strictly after when (ps)."""
        offset = (when - self.phase) % PERIOD_PS
        assert offset != 0, "capture input changed on a clock edge"
        return when + PERIOD_PS - offset

    def drive_pin(self, index, value):
        self.pin[index] = value
        self.dut.cap_in.value = sum(bit << n for n, bit in enumerate(self.pin))
        if value:
            edge = self.next_clock_edge(get_sim_time("ps"))
            self.edges.append((edge, index))
            self.rises += 1

    async def pulse_pin(self, index, delay_ps, high_ps):
        """Raise input index delay_ps from now and lower it high_ps later."""
        await Timer(delay_ps, unit="ps")
        self.drive_pin(index, 1)
        await Timer(high_ps, unit="ps")
        self.drive_pin(index, 0)

    def capture_step(self, edge_now):
        """Model the FIFOs for the cycle whose opening edge is edge_now: the
        pops of the cycle before and the edges it detected (sampled high at the
        edge two before this one) take effect now."""
        sampled = edge_now - 2 * PERIOD_PS
        captures = [None] * INPUTS
        for edge, index in self.edges:
            if edge == sampled and (self.armed_from is None or edge > self.armed_from):
                captures[index] = self.shown[edge]
        self.edges = [edge for edge in self.edges if edge[0] > sampled]
        lost = 0
        for index in range(INPUTS):
            if self.fifos[index].step(self.pops >> index & 1, captures[index]):
                lost |= 1 << index
            elif captures[index] is not None:
                self.captured += 1
        self.lost += bin(lost).count("1")
        # the servo sees each pps_in capture that enters its FIFO, one cycle before the count shows it
        want = captures[2] if not lost >> 2 & 1 else None
        got_valid, got_time = self.pps_prev
        assert got_valid == int(want is not None), "cycle %d pps_cap_valid %d, model %s" % (
            self.cycles, got_valid, want)
        if want is not None:
            assert got_time == want, "cycle %d pps_cap_time %s, model %s" % (
                self.cycles, fmt_time(got_time), fmt_time(want))
            self.pps_seen += 1
        return lost

    def check_capture(self, lost):
        dut = self.dut
        counts = int(dut.cap_count.value)
        got_lost = int(dut.ev_cap_overflow.value)
        assert got_lost == lost, "cycle %d overflow %s, model %s" % (self.cycles, bin(got_lost), bin(lost))
        heads = int(dut.cap_head.value) if counts else 0
        for index in range(INPUTS):
            want = self.fifos[index].entries
            count = counts >> (3 * index) & 7
            assert count == len(want), "cycle %d input %d holds %d, model %d" % (
                self.cycles, index, count, len(want))
            if want:
                head = heads >> (96 * index) & TIME_MASK
                assert head == want[0], "cycle %d input %d head %s, model %s" % (
                    self.cycles, index, fmt_time(head), fmt_time(want[0]))

    async def cycle(self, set_req=None, step_req=None, pops=None, srv_step=None):
        """One clock cycle: inputs set and outputs checked at its falling edge.
        While srv_active is set the servo's addend and step count and the
        host's set and step are ignored, and the other way round."""
        # the unit takes a step at least two cycles after a set or a step, as
        # the register block and the servo send them, so a step right behind
        # one waits a cycle
        step_now = srv_step if self.srv_active else (None if set_req is not None else step_req)
        if step_now is not None and self.step_last:
            await self.cycle()
        self.step_last = step_now is not None or (not self.srv_active and set_req is not None)
        dut = self.dut
        dut.cfg_addend.value = self.addend
        dut.set_valid.value = int(set_req is not None)
        dut.step_valid.value = int(step_req is not None)
        if set_req is not None:
            dut.set_sec.value, dut.set_ns.value = set_req
        if step_req is not None:
            dut.step_sec.value = step_req[0] & 0xFFFFFFFF
            dut.step_ns.value = step_req[1]
        dut.srv_active.value = self.srv_active
        dut.srv_addend.value = self.srv_addend
        dut.srv_step_valid.value = int(srv_step is not None)
        if srv_step is not None:
            dut.srv_step_sec.value = srv_step[0] & 0xFFFFFFFF
            dut.srv_step_ns.value = srv_step[1]
        if self.srv_active:
            set_req, step_req = None, srv_step
        dut.cfg_clock_state.value = self.clock_state
        dut.cfg_pps_enable.value = self.pps_enable
        dut.cfg_pps_width.value = self.pps_width
        # the PHC registers its addend select, so a new addend counts from the next cycle
        want_time, want_raw = self.model.cycle(self.addend_applied, set_req, step_req)
        self.addend_applied = self.srv_addend if self.srv_active else self.addend
        got_time = int(dut.time_bus.value)
        got_raw = int(dut.raw_bus.value)
        assert got_time == want_time, "cycle %d time_bus %s, model %s" % (
            self.cycles, fmt_time(got_time), fmt_time(want_time))
        assert got_raw == want_raw, "cycle %d raw_bus %x, model %x" % (self.cycles, got_raw, want_raw)
        want_pps = self.pps.cycle(self.model.shown_tick, self.clock_state, self.pps_enable, self.pps_width)
        got_pps = int(dut.pps_out.value)
        assert got_pps == want_pps, "cycle %d pps_out %d, model %d at %s" % (
            self.cycles, got_pps, want_pps, fmt_time(want_time))
        if want_pps and not (self.pulses and self.pulses[-1][1] == self.cycles - 1):
            self.pulses.append([self.cycles, self.cycles, want_time])
        elif want_pps:
            self.pulses[-1][1] = self.cycles
        edge_now = get_sim_time("ps") - PERIOD_PS // 2
        self.shown[edge_now] = want_time
        self.shown.pop(edge_now - 8 * PERIOD_PS, None)
        self.check_capture(self.capture_step(edge_now))
        self.pps_prev = (int(dut.pps_cap_valid.value), int(dut.pps_cap_time.value))
        self.pops = 0
        if pops is not None:
            self.pops = pops
        elif self.pop_rate:
            for index in range(INPUTS):
                if self.rng.random() < self.pop_rate:
                    self.pops |= 1 << index
        dut.cap_pop.value = self.pops
        self.cycles += 1
        await FallingEdge(dut.clk)

    async def run(self, cycles):
        for _ in range(cycles):
            await self.cycle()


def fmt_time(value):
    return "%d.%09d+%d/65536" % (value >> 48, (value >> 16) & 0xFFFFFFFF, value & 0xFFFF)


@cocotb.test()
async def nominal_count(dut):
    """Nominal addend from reset: 3.2 ns a cycle, bus three cycles behind the counter."""
    bench = PhcBench(dut)
    await bench.start()
    await bench.run(200)
    # independent of the model: 200 cycles at 3.2 ns, value shown is 197 cycles of count
    value = int(dut.time_bus.value)
    assert value >> 48 == 0
    ns = (value >> 16) & 0xFFFFFFFF
    assert ns in (630, 631), "after 200 cycles ns=%d" % ns


@cocotb.test()
async def addend_trims(dut):
    """Addend changes every few cycles, fractions carried exactly."""
    bench = PhcBench(dut)
    await bench.start()
    rng = random.Random(11)
    for _ in range(300):
        bench.addend = NOMINAL + rng.randint(-(1 << 28), 1 << 28)
        if rng.random() < 0.1:
            bench.addend = rng.randint(0, (1 << 40) - 1)
        await bench.run(rng.randint(1, 8))


@cocotb.test()
async def set_and_second_wrap(dut):
    """Set just below a second boundary, wrap of the 48-bit seconds, set in the first cycle after reset."""
    bench = PhcBench(dut)
    await bench.start()
    await bench.cycle(set_req=(5, NS_PER_SEC - 20))
    for _ in range(12):
        await bench.cycle()
        # the set shows exactly four cycles after it was presented
    await bench.cycle(set_req=((1 << 48) - 1, NS_PER_SEC - 7))
    await bench.run(10)
    # largest addend crosses a second with a wrap in one cycle
    bench.addend = (1 << 40) - 1
    await bench.cycle(set_req=(9, NS_PER_SEC - 100))
    await bench.run(10)
    bench.addend = NOMINAL
    await bench.reset(2)
    await bench.cycle(set_req=(77, 123456789))
    await bench.run(10)


@cocotb.test()
async def set_exact_cycle(dut):
    """A set presented in cycle t is on time_bus in cycle t+4 (checked against the datasheet rule)."""
    bench = PhcBench(dut)
    await bench.start()
    await bench.run(5)
    dut.set_valid.value = 1
    dut.set_sec.value = 1234
    dut.set_ns.value = 999_999_999
    seen = []
    for _ in range(6):
        await FallingEdge(dut.clk)
        dut.set_valid.value = 0
        seen.append(int(dut.time_bus.value))
    assert seen[3] == (1234 << 48) | (999_999_999 << 16), "t+4 shows %s" % fmt_time(seen[3])
    assert seen[2] >> 48 != 1234
    assert seen[4] == (1235 << 48) | (2 << 16) | 0x3333, "t+5 shows %s" % fmt_time(seen[4])


@cocotb.test()
async def steps(dut):
    """Positive and negative steps, back to back, with sets mixed in and seconds borrowing."""
    bench = PhcBench(dut)
    await bench.start()
    rng = random.Random(23)
    # two second carries in one cycle, landing exactly on 2 s and just below
    for start_ns, step_ns in ((999_999_998, 999_999_999), (999_999_997, 999_999_999), (999_999_999, 999_999_999)):
        await bench.cycle(set_req=(10, start_ns))
        await bench.cycle(step_req=(0, step_ns))
        await bench.run(5)
    await bench.cycle(set_req=(1000, 500_000_000))
    for _ in range(400):
        roll = rng.random()
        if roll < 0.25:
            step = (rng.choice([0, 1, -1, -2, 5, -1000, rng.randint(-(1 << 31), (1 << 31) - 1)]),
                    rng.choice([0, 1, NS_PER_SEC - 1, rng.randint(0, NS_PER_SEC - 1)]))
            await bench.cycle(step_req=step)
        elif roll < 0.3:
            await bench.cycle(set_req=(rng.randint(0, (1 << 48) - 1), rng.randint(0, NS_PER_SEC - 1)))
        elif roll < 0.33:
            # set and step together: the set wins
            await bench.cycle(set_req=(rng.randint(0, 1 << 20), rng.randint(0, NS_PER_SEC - 1)),
                              step_req=(3, 3))
        else:
            await bench.cycle()
        if rng.random() < 0.05:
            bench.addend = NOMINAL + rng.randint(-(1 << 30), 1 << 30)


@cocotb.test()
async def reset_mid_run(dut):
    """Reset while counting and stepping, then a step in the first cycle after reset."""
    bench = PhcBench(dut)
    await bench.start()
    await bench.cycle(set_req=(42, 999_999_990))
    await bench.cycle(step_req=(-1, 7))
    await bench.reset(1)
    await bench.cycle(step_req=(-3, 999_999_999))
    await bench.run(20)


# -----------------------------------------------------------------------------
# PPS output
# -----------------------------------------------------------------------------
def ppm_addend(ppm):
    """The nominal 3.2 ns addend trimmed by ppm parts per million."""
    return round(3.2 * (1 + ppm * 1e-6) * (1 << 32))


async def cross_second(bench, sec, margin_ns=900, cycles=400):
    """Set the clock margin_ns below second sec + 1 and count through it."""
    await bench.cycle(set_req=(sec, NS_PER_SEC - margin_ns))
    await bench.run(cycles)


def check_pulse_edges(bench, first):
    """Every pulse from index first rose in a cycle whose time is a whole
    second plus less than one addend: an independent check of the model."""
    for start, _, shown in bench.pulses[first:]:
        ns = (shown >> 16) & 0xFFFFFFFF
        assert ns < 8, "pulse at cycle %d rose at %s" % (start, fmt_time(shown))


@cocotb.test()
async def pps_counted_seconds(dut):
    """PPS edges at the nominal addend and trimmed by tens of ppm, in the model's cycles."""
    bench = PhcBench(dut)
    await bench.start()
    bench.clock_state, bench.pps_enable, bench.pps_width = 1, 1, 40
    second = 100
    for ppm in (0, 10, -10, 50, -50, 99, -99):
        bench.addend = ppm_addend(ppm)
        for margin in (900, 3, 1):
            await cross_second(bench, second, margin_ns=margin)
            second += 1
    assert len(bench.pulses) == 21, "%d pulses for 21 counted seconds" % len(bench.pulses)
    for start, end, _ in bench.pulses:
        assert end - start + 1 == 40, "pulse of %d cycles" % (end - start + 1)
    check_pulse_edges(bench, 0)


@cocotb.test()
async def pps_set_and_step(dut):
    """A set or step never makes an edge, also when it lands on or jumps over a second."""
    bench = PhcBench(dut)
    await bench.start()
    bench.clock_state, bench.pps_enable, bench.pps_width = 2, 1, 6
    # set exactly onto a second, and a step across one
    await bench.cycle(set_req=(7, 0))
    await bench.run(20)
    await bench.cycle(set_req=(8, 500))
    await bench.cycle(step_req=(0, NS_PER_SEC - 100))
    await bench.run(20)
    await bench.cycle(step_req=(3, 0))
    await bench.run(20)
    await bench.cycle(step_req=(-2, 999_999_000))
    await bench.run(20)
    assert not bench.pulses, "pulse after a set or step"
    # a step in the cycle whose count reaches the second, small and zero
    for step in ((0, 1), (0, 0), (-1, 0)):
        await bench.cycle(set_req=(20, NS_PER_SEC - 10))
        await bench.run(3)
        await bench.cycle(step_req=step)
        await bench.run(20)
    assert not bench.pulses, "pulse for a second reached with a step"
    # a step one cycle before the count reaches the second leaves that edge
    await bench.cycle(set_req=(30, NS_PER_SEC - 20))
    await bench.run(2)
    await bench.cycle(step_req=(0, 4))
    await bench.run(20)
    assert len(bench.pulses) == 1
    check_pulse_edges(bench, 0)
    # steps and sets at random around seconds
    rng = random.Random(31)
    for _ in range(60):
        await bench.cycle(set_req=(rng.randint(0, 1 << 40), NS_PER_SEC - rng.randint(1, 40)))
        for _ in range(rng.randint(2, 30)):
            roll = rng.random()
            if roll < 0.15:
                await bench.cycle(step_req=(rng.choice([0, 1, -1]), rng.randint(0, NS_PER_SEC - 1)))
            elif roll < 0.2:
                await bench.cycle(set_req=(rng.randint(0, 1 << 40), NS_PER_SEC - rng.randint(1, 30)))
            else:
                await bench.cycle()


@cocotb.test()
async def pps_widths_and_gate(dut):
    """Widths from 0 up, the gate opened and closed mid-pulse and between pulses, a restart while high."""
    bench = PhcBench(dut)
    await bench.start()
    bench.pps_enable = 1
    second = 1000
    for width in (1, 2, 7, 250):
        bench.clock_state, bench.pps_width = 1, width
        await cross_second(bench, second, cycles=width + 300)
        second += 1
        assert bench.pulses[-1][1] - bench.pulses[-1][0] + 1 == width
    count = len(bench.pulses)

    # zero width, unsynchronized, holdover past its limit and a disabled output make no pulse
    for state, enable, width in ((1, 1, 0), (0, 1, 20), (3, 1, 20), (1, 0, 20), (2, 0, 20)):
        bench.clock_state, bench.pps_enable, bench.pps_width = state, enable, width
        await cross_second(bench, second)
        second += 1
    assert len(bench.pulses) == count, "pulse with the gate closed"

    # the gate closed mid-pulse by each of its inputs: the pulse completes
    for state, enable in ((0, 1), (3, 1), (1, 0)):
        bench.clock_state, bench.pps_enable, bench.pps_width = 1, 1, 80
        await bench.cycle(set_req=(second, NS_PER_SEC - 60))
        second += 1
        await bench.run(40)
        bench.clock_state, bench.pps_enable = state, enable
        await bench.run(150)
        assert bench.pulses[-1][1] - bench.pulses[-1][0] + 1 == 80
    # the gate opened mid-second and in the very cycle before the edge
    bench.clock_state, bench.pps_enable, bench.pps_width = 0, 1, 30
    for lead in (5, 2, 1, 0):
        bench.clock_state = 0
        await bench.cycle(set_req=(second, NS_PER_SEC - 60))
        second += 1
        target = bench.cycles + 3 + 19 - lead
        while bench.cycles < target:
            await bench.cycle()
        bench.clock_state = 2
        await bench.run(60)
    # a width change during a pulse applies to the next one
    bench.clock_state, bench.pps_width = 1, 50
    await bench.cycle(set_req=(second, NS_PER_SEC - 40))
    second += 1
    await bench.run(20)
    bench.pps_width = 5
    await bench.run(100)
    # a new second while the pulse is high restarts its width
    bench.pps_width = 400
    await cross_second(bench, second, margin_ns=100, cycles=100)
    await cross_second(bench, second + 1, margin_ns=100, cycles=600)
    second += 2
    assert bench.pulses[-1][1] - bench.pulses[-1][0] + 1 > 400, "pulse not restarted"
    check_pulse_edges(bench, 0)


@cocotb.test()
async def pps_reset_mid_pulse(dut):
    """A reset ends the pulse, and the next counted second makes a full one."""
    bench = PhcBench(dut)
    await bench.start()
    bench.clock_state, bench.pps_enable, bench.pps_width = 1, 1, 100
    await cross_second(bench, 3, cycles=340)
    await bench.reset(3)
    await bench.run(5)
    await cross_second(bench, 4, cycles=450)
    assert [end - start + 1 for start, end, _ in bench.pulses][-1] == 100
    assert len(bench.pulses) == 2


# -----------------------------------------------------------------------------
# Event capture
# -----------------------------------------------------------------------------
def random_phase(rng):
    """A delay in ps that never lands on a clock edge."""
    while True:
        delay = rng.randint(1, 3 * PERIOD_PS)
        if delay % (PERIOD_PS // 2):
            return delay


async def pin_traffic(bench, rng, index, pulses, low_cycles=(2, 40), high_cycles=(2, 12)):
    """Pulses on one input at random phases, each level held at least two cycles."""
    for _ in range(pulses):
        low = rng.randint(*low_cycles) * PERIOD_PS + random_phase(rng)
        high = rng.randint(*high_cycles) * PERIOD_PS + random_phase(rng)
        await bench.pulse_pin(index, low, high)


async def run_until(bench, task, extra=12):
    while not task.done():
        await bench.cycle()
    await bench.run(extra)


@cocotb.test()
async def capture_random_phase(dut):
    """Edges at random phases on all three inputs, with pops at random, against the model."""
    bench = PhcBench(dut)
    await bench.start()
    bench.pop_rate = 0.02
    await bench.cycle(set_req=(12, NS_PER_SEC - 2000))
    tasks = [cocotb.start_soon(pin_traffic(bench, random.Random(100 + index), index, 60)) for index in range(INPUTS)]
    for task in tasks:
        await run_until(bench, task, 0)
    bench.pop_rate = 0.5
    await bench.run(60)
    assert bench.rises == 180 and bench.captured + bench.lost == 180, \
        "%d edges, %d captured, %d lost" % (bench.rises, bench.captured, bench.lost)
    assert bench.captured >= 60 and bench.lost > 0, "%d captured, %d lost" % (bench.captured, bench.lost)


@cocotb.test()
async def capture_full_and_overflow(dut):
    """Four captures fill a FIFO, the fifth is lost, a pop and a capture in one cycle are both served."""
    bench = PhcBench(dut)
    await bench.start()
    bench.addend = ppm_addend(-20)
    rng = random.Random(78)
    for index in range(INPUTS):
        task = cocotb.start_soon(pin_traffic(bench, rng, index, 6, low_cycles=(3, 6), high_cycles=(2, 3)))
        await run_until(bench, task)
    assert [len(fifo.entries) for fifo in bench.fifos] == [4, 4, 4]
    assert bench.lost == 6

    # a pop in the cycle the capture is stored: both inputs 0 and 1 in the same cycle
    for offset in range(-2, 3):
        phase = random_phase(rng) % PERIOD_PS
        await bench.cycle()
        for index in (0, 1):
            cocotb.start_soon(bench.pulse_pin(index, 2 * PERIOD_PS + phase, 3 * PERIOD_PS))
        target = bench.cycles + 3 + offset
        while bench.cycles < target:
            await bench.cycle()
        await bench.cycle(pops=0b011)
        await bench.run(12)
    assert all(bench.fifos[index].full_pop_and_capture for index in (0, 1)), \
        "no pop in the cycle of a capture into a full FIFO"
    # drain everything
    bench.pop_rate = 1.0
    await bench.run(10)
    assert all(not fifo.entries for fifo in bench.fifos)


@cocotb.test()
async def capture_same_cycle_and_reset(dut):
    """All three inputs in one cycle, a reset with entries queued, an input held high through reset."""
    bench = PhcBench(dut)
    await bench.start()
    rng = random.Random(79)
    for _ in range(3):
        phase = random_phase(rng)
        tasks = [cocotb.start_soon(bench.pulse_pin(index, phase + 7 * index, 4 * PERIOD_PS)) for index in range(INPUTS)]
        for task in tasks:
            await run_until(bench, task, 0)
        await bench.run(8)
    assert [len(fifo.entries) for fifo in bench.fifos] == [3, 3, 3]

    # reset with entries queued, input 2 raised before reset and held through it
    cocotb.start_soon(bench.pulse_pin(2, random_phase(rng), 40 * PERIOD_PS))
    await bench.run(8)
    assert len(bench.fifos[2].entries) == 4
    await bench.reset(3)
    await bench.run(45)
    assert [len(fifo.entries) for fifo in bench.fifos] == [0, 0, 0]
    # the first edges after reset are captured
    tasks = [cocotb.start_soon(bench.pulse_pin(index, random_phase(rng), 3 * PERIOD_PS)) for index in range(INPUTS)]
    for task in tasks:
        await run_until(bench, task, 0)
    await bench.run(8)
    assert [len(fifo.entries) for fifo in bench.fifos] == [1, 1, 1]


@cocotb.test()
async def servo_ports(dut):
    """Servo addend and steps while active, host set and step ignored then, servo ignored while inactive,
    and each pps_in capture passed to the servo as it enters its FIFO."""
    bench = PhcBench(dut)
    await bench.start()
    rng = random.Random(83)
    await bench.cycle(set_req=(50, NS_PER_SEC - 3000))
    await bench.run(4)
    # servo inputs are inert while inactive
    bench.srv_addend = (1 << 40) - 1
    await bench.cycle(srv_step=(7, 5))
    await bench.run(6)
    # the servo owns the clock: its addend, its steps; host requests ignored
    bench.srv_active = 1
    for _ in range(120):
        bench.srv_addend = NOMINAL + rng.randint(-(1 << 30), 1 << 30)
        choice = rng.random()
        if choice < 0.1:
            await bench.cycle(srv_step=(rng.choice([0, 1, -1, -5]), rng.randint(0, NS_PER_SEC - 1)))
        elif choice < 0.15:
            await bench.cycle(set_req=(rng.randint(0, 1 << 20), 0))
        elif choice < 0.2:
            await bench.cycle(step_req=(3, 0))
        elif choice < 0.25:
            await bench.cycle(step_req=(2, 10), srv_step=(-1, 999_999_999))
        else:
            await bench.cycle()
    # a servo step across a second with the PPS gate open makes no edge
    bench.clock_state, bench.pps_enable, bench.pps_width = 1, 1, 5
    await bench.cycle(srv_step=(0, NS_PER_SEC - 40))
    await bench.run(40)
    # back to the host in mid-run
    bench.srv_active = 0
    await bench.cycle(step_req=(1, 1))
    await bench.run(10)
    # pps_in edges with the FIFO left to fill: the servo sees the four that enter it, then one
    # more after a pop
    bench.pop_rate = 0.0
    for _ in range(6):
        task = cocotb.start_soon(bench.pulse_pin(2, random_phase(rng), 3 * PERIOD_PS))
        await run_until(bench, task, 6)
    assert bench.pps_seen == 4 and bench.lost >= 2, "servo saw %d pps_in captures" % bench.pps_seen
    await bench.cycle(pops=4)
    task = cocotb.start_soon(bench.pulse_pin(2, random_phase(rng), 3 * PERIOD_PS))
    await run_until(bench, task, 6)
    assert bench.pps_seen == 5 and len(bench.fifos[2].entries) == 4
