# =============================================================================
# test_phc.py : PHC time bus against the cycle model
# =============================================================================
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from phc_model import NS_PER_SEC, PhcModel

NOMINAL = (3 << 32) | 0x33333333


class PhcBench:
    def __init__(self, dut):
        self.dut = dut
        self.model = PhcModel()
        self.addend = NOMINAL
        self.cycles = 0
        self.checked = 0

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 3200, unit="ps").start())
        self.idle_inputs()
        self.dut.rst.value = 1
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

    async def reset(self, cycles):
        self.dut.rst.value = 1
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            assert int(self.dut.time_bus.value) == 0, "time_bus not zero in reset"
            assert int(self.dut.raw_bus.value) == 0, "raw_bus not zero in reset"
        self.dut.rst.value = 0
        self.model.reset()

    async def cycle(self, set_req=None, step_req=None):
        """One clock cycle: inputs set and outputs checked at its falling edge."""
        dut = self.dut
        dut.cfg_addend.value = self.addend
        dut.set_valid.value = int(set_req is not None)
        dut.step_valid.value = int(step_req is not None)
        if set_req is not None:
            dut.set_sec.value, dut.set_ns.value = set_req
        if step_req is not None:
            dut.step_sec.value = step_req[0] & 0xFFFFFFFF
            dut.step_ns.value = step_req[1]
        want_time, want_raw = self.model.cycle(self.addend, set_req, step_req)
        got_time = int(dut.time_bus.value)
        got_raw = int(dut.raw_bus.value)
        assert got_time == want_time, "cycle %d time_bus %s, model %s" % (
            self.cycles, fmt_time(got_time), fmt_time(want_time))
        assert got_raw == want_raw, "cycle %d raw_bus %x, model %x" % (self.cycles, got_raw, want_raw)
        assert int(dut.pps_out.value) == 0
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
