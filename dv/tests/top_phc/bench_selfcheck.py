# =============================================================================
# bench_selfcheck.py : PHC bench checks against model-made pin traces
# =============================================================================
import asyncio
import logging
import os
import random
import sys

import pytest

HERE = os.path.dirname(__file__)
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "lib"))
sys.path.insert(0, HERE)

import ptp_regs_model as pr  # noqa: E402
import test_top_phc as bench_module  # noqa: E402
from ptp_regs_model import PtpRegsModel  # noqa: E402
from tm_ring import CLOCK_STEPS  # noqa: E402

NS = 10**9


class Clock:
    def __init__(self, cycle):
        self.cycle = cycle

    def now(self):
        return self.cycle


class FakeBench(bench_module.PhcBench):
    """The bench's checks with its pins replaced by lists and its registers by the model."""

    def __init__(self, events, stop, seed=5):
        self.random = random.Random(seed)
        self.log = logging.getLogger("selfcheck")
        self.events = events
        self.first_cycle = 0
        self.env = Clock(stop)
        self.levels = {}
        self.regs = PtpRegsModel()

    async def read(self, offset):
        return self.regs.read(offset)


def gate_events():
    return {2: [("ctrl", 1), ("state", 1), ("width", 30)], 20: [("set", 7, NS - 500)],
            400: [("set", 8, NS - 300)], 520: [("step", 2, NS - 100)], 900: [("set", 20, NS - 2000)]}


# -----------------------------------------------------------------------------
# PPS trace check
# -----------------------------------------------------------------------------
def test_pps_check_accepts_model_trace():
    bench = FakeBench(gate_events(), 2000)
    bench.levels = dict(bench.model(bench_module.SET_READING).levels)
    assert bench.check_pps()[1] == bench_module.SET_READING


def test_pps_check_refuses_other_set_reading():
    bench = FakeBench(gate_events(), 2000)
    other = bench.model(1 - bench_module.SET_READING)
    assert other.levels != bench.model(bench_module.SET_READING).levels
    bench.levels = dict(other.levels)
    with pytest.raises(AssertionError):
        bench.check_pps()


@pytest.mark.parametrize("fault", ["wide", "missing", "extra", "late"])
def test_pps_check_finds_faults(fault):
    bench = FakeBench(gate_events(), 2000)
    levels = dict(bench.model(0).levels)
    edges = bench.model(0).rising_edges()
    assert len(edges) >= 3
    if fault == "wide":
        levels[edges[1] + 30] = 1
    elif fault == "missing":
        for cycle in range(edges[2], edges[2] + 30):
            levels[cycle] = 0
    elif fault == "extra":
        for cycle in range(524, 530):
            levels[cycle] = 1
    else:
        levels[edges[0]] = 0
        levels[edges[0] + 30] = 1
    bench.levels = levels
    with pytest.raises(AssertionError):
        bench.check_pps()


# -----------------------------------------------------------------------------
# Capture check and interleaved reads
# -----------------------------------------------------------------------------
def capture_run(fault=None):
    bench = FakeBench({20: [("set", 66, NS - 1500)]}, 3000, seed=9)
    rng = random.Random(3)
    pending = {0: [], 1: [], 2: []}
    model = bench.model(0)
    for number in range(10):
        channel = number % 3
        rise = (30 + 150 * number) * CLOCK_STEPS + rng.randrange(1, CLOCK_STEPS)
        time = model.time_at(bench.capture_cycle(rise))
        if fault == "late" and number == 4:
            time += 7 << 16
        pending[channel].append(rise)
        bench.regs.capture(channel, time)
    if fault == "order":
        fifo = bench.regs.captures[1]
        fifo[0], fifo[1] = fifo[1], fifo[0]
    captured = []
    asyncio.run(bench_module.drain_entries(bench, pending, captured))
    assert not any(bench.regs.captures)
    bench_module.check_captures(bench, captured, "selfcheck")
    return captured


def test_capture_check_accepts_model_times():
    captured = capture_run()
    assert len(captured) == 10
    assert {time >> 48 for _, _, time in captured} == {66, 67}


@pytest.mark.parametrize("fault", ["late", "order"])
def test_capture_check_finds_faults(fault):
    with pytest.raises(AssertionError):
        capture_run(fault)


def test_drain_finds_changed_head():
    bench = FakeBench({20: [("set", 1, 0)]}, 200)
    bench.regs.capture(0, 1 << 48)
    bench.regs.capture(0, 2 << 48)
    real_read = bench.regs.read

    def unstable(offset):
        value = real_read(offset)
        if offset == pr.evt_offset(0, 2):
            bench.regs.captures[0].rotate()
        return value
    bench.regs.read = unstable
    with pytest.raises(AssertionError):
        for seed in range(20):
            bench.random = random.Random(seed)
            bench.regs.captures[0].clear()
            bench.regs.capture(0, 1 << 48)
            bench.regs.capture(0, 2 << 48)
            asyncio.run(bench_module.drain_entries(bench, {0: [1, 2], 1: [], 2: []}, []))
