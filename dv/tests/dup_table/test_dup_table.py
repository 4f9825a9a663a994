# =============================================================================
# test_dup_table.py : unit tests of the duplicate-discard table
# =============================================================================
import os

import cocotb
from cocotb.triggers import Edge, FallingEdge, First, ReadOnly, Timer
from cocotb.utils import get_sim_time

import dup_model as dm
import dup_scenarios as sc
from tm_clock import start_clock

PERIOD_PS = 3200
FAST_FORWARD = 200
QUIET_TAIL = 80
SOAK = os.environ.get("TM_DUP_SOAK") is not None

SIGNALS_IN = ("rst", "lk_valid", "lk_src", "lk_seq", "lk_final", "fate_valid", "fate_ok", "mk_valid", "mk_src",
              "mk_seq")


# -----------------------------------------------------------------------------
# Pin access
# -----------------------------------------------------------------------------
def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


def value(handle):
    sample = handle.value
    return sample.to_unsigned() if hasattr(sample, "to_unsigned") else int(sample)


def unpack(word, width):
    return [(word >> (index * width)) & ((1 << width) - 1) for index in range(dm.REQUESTERS)]


class Pins:
    def __init__(self, dut):
        self.dut = dut
        self.written = {}

    def write(self, values):
        words = {
            "rst": values["rst"],
            "lk_valid": pack(values["lk_valid"], 1),
            "lk_src": pack(values["lk_src"], 48),
            "lk_seq": pack(values["lk_seq"], 16),
            "lk_final": pack(values["lk_final"], 1),
            "fate_valid": pack(values["fate_valid"], 1),
            "fate_ok": pack(values["fate_ok"], 1),
            "mk_valid": values["mk_valid"],
            "mk_src": values["mk_src"],
            "mk_seq": values["mk_seq"],
        }
        for name, word in words.items():
            if self.written.get(name) != word:
                getattr(self.dut, name).value = word
                self.written[name] = word

    def idle(self):
        return all(self.written.get(name, 0) == 0 for name in ("lk_valid", "fate_valid", "mk_valid"))

    def read(self):
        dut = self.dut
        out = {
            "init_done": value(dut.init_done),
            "lk_ready": unpack(value(dut.lk_ready), 1),
            "mk_ready": value(dut.mk_ready),
            "ev_evict": value(dut.ev_evict),
            "settle_valid": value(dut.settle_valid),
        }
        valid = value(dut.vd_valid)
        out["vd_valid"] = unpack(valid, 1)
        if valid:
            out["vd_code"] = unpack(value(dut.vd_code), 2)
            out["vd_forward"] = unpack(value(dut.vd_forward), 1)
            out["vd_gen"] = unpack(value(dut.vd_gen), dm.GEN_BITS)
            out["vd_wait_port"] = unpack(value(dut.vd_wait_port), 2)
            out["vd_wait_gen"] = unpack(value(dut.vd_wait_gen), dm.GEN_BITS)
        if out["settle_valid"]:
            out["settle_port"] = value(dut.settle_port)
            out["settle_gen"] = value(dut.settle_gen)
            out["settle_ok"] = value(dut.settle_ok)
        return out


# -----------------------------------------------------------------------------
# Runner
# -----------------------------------------------------------------------------
async def run_bench(dut, bench, max_cycles=400000):
    dut.cfg_aging.value = bench.aging
    dut.cfg_suppress_age.value = bench.suppress_age
    dut.cfg_skew_time.value = 0
    dut.sweep_start.value = 0
    pins = Pins(dut)
    await FallingEdge(dut.clk)
    origin = int(get_sim_time("ps")) // PERIOD_PS
    quiet = 0
    idle_since = None
    while True:
        cycle = int(get_sim_time("ps")) // PERIOD_PS - origin
        init_done = value(dut.init_done) if bench.reset_release is not None else 0
        pins.write(bench.drive(cycle, init_done))
        await ReadOnly()
        bench.sample(cycle, pins.read())
        if len(bench.errors) >= 50 or bench.abort or cycle > max_cycles:
            bench.error("run stopped at cycle %d" % cycle)
            break
        if bench.finished():
            quiet += 1
            if quiet > QUIET_TAIL:
                break
        else:
            quiet = 0

        # skip long idle stretches, watching the outputs that must stay low
        if not bench.busy() and pins.idle():
            idle_since = cycle if idle_since is None else idle_since
            upcoming = bench.next_event()
            if upcoming is not None and cycle - idle_since > 64 and upcoming - cycle > FAST_FORWARD:
                skip = upcoming - cycle - 2
                wake = await First(Timer(skip * PERIOD_PS, unit="ps"), Edge(dut.vd_valid),
                                   Edge(dut.settle_valid), Edge(dut.ev_evict), Edge(dut.init_done))
                if not isinstance(wake, Timer):
                    bench.error("output activity while the bench was idle")
        else:
            idle_since = None
        await FallingEdge(dut.clk)

    # leave the read-only phase so that the next bench can drive the inputs
    await FallingEdge(dut.clk)
    errors = bench.finish()
    dut._log.info("%s: %s", bench.name, dict(bench.stats))
    for line in errors[:20]:
        dut._log.error("%s: %s", bench.name, line)
    return errors


async def run_all(dut, benches):
    start_clock(dut.clk, PERIOD_PS, "ps")
    failures = []
    for bench in benches:
        errors = await run_bench(dut, bench)
        if errors:
            failures.append("%s: %d errors, first: %s" % (bench.name, len(errors), errors[0]))
    assert not failures, "\n".join(failures)


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def many_sources_no_eviction(dut):
    seeds = range(1, 9) if SOAK else (1, 2, 3)
    await run_all(dut, [sc.many_sources(seed) for seed in seeds])


# bit offsets of two 5-bit address fields
FIELD_LAYOUTS = ((0, 16), (8, 16), (16, 8), (24, 8), (24, 16), (30, 5), (30, 8), (30, 16), (42, 8), (42, 20),
                 (42, 26))
LOCAL_BASE = 0x020000000000


@cocotb.test()
async def grid_sources_line_rate(dut):
    # 02-00-00-00-0x-0y, 4,000 numbers, ring B 12 frames behind
    sources = sc.field_sources(LOCAL_BASE, 8, 0, 4)
    await run_all(dut, [sc.fields_line_rate("grid_4x4", sources, 1)])


@cocotb.test()
async def field_layouts_no_eviction(dut):
    # 02-00-00-00-xx-yy with xx and yy below 32, then the other layouts
    benches = [sc.fields_a_then_b("fields_8_0", sc.field_sources(LOCAL_BASE, 8, 0, 5), 1)]
    for first, second in FIELD_LAYOUTS:
        sources = sc.field_sources(LOCAL_BASE, first, second, 5)
        benches.append(sc.fields_a_then_b("fields_%d_%d" % (first, second), sources, first + second))
    await run_all(dut, benches)


@cocotb.test()
async def nibble_fields_no_eviction(dut):
    benches = []
    for first, second in ((0, 8), (4, 36), (12, 44), (20, 28)):
        sources = sc.field_sources(LOCAL_BASE, first, second, 4)
        benches.append(sc.fields_a_then_b("nibbles_%d_%d" % (first, second), sources, first))
    await run_all(dut, benches)


@cocotb.test()
async def churn_hot_sets(dut):
    await run_all(dut, [sc.churn(seed) for seed in (1, 2)])


@cocotb.test()
async def random_traffic(dut):
    seeds = range(1, 21) if SOAK else (1, 2, 3, 4)
    await run_all(dut, [sc.random_traffic(seed) for seed in seeds])


@cocotb.test()
async def same_cycle_copies(dut):
    await run_all(dut, [sc.same_cycle()])


@cocotb.test()
async def skew_63_64_early_corrupt(dut):
    await run_all(dut, [sc.skew_boundary(skew, early) for skew in (63, 64) for early in (dm.PORT_A, dm.PORT_B)])


@cocotb.test()
async def skew_beyond_window(dut):
    await run_all(dut, [sc.skew_beyond(early) for early in (dm.PORT_A, dm.PORT_B)])


@cocotb.test()
async def sequence_wrap(dut):
    await run_all(dut, [sc.wrap(seed) for seed in (1, 2, 3)])


@cocotb.test()
async def corrupt_sequence_ahead(dut):
    await run_all(dut, [sc.corrupt_sequence()])


@cocotb.test()
async def suppression_list(dut):
    await run_all(dut, [sc.suppression()])


@cocotb.test()
async def mark_returns_late(dut):
    await run_all(dut, [sc.mark_late()])


@cocotb.test()
async def fate_races_lookup(dut):
    await run_all(dut, [sc.fate_race(64), sc.fate_race(1522)])


@cocotb.test()
async def reset_in_traffic(dut):
    await run_all(dut, [sc.reset_in_traffic(seed) for seed in (1, 2)])


@cocotb.test()
async def aging_with_live_traffic(dut):
    await run_all(dut, [sc.aging(1)])


@cocotb.test()
async def churn_by_aging(dut):
    await run_all(dut, [sc.aging_churn(1)])


@cocotb.test()
async def danp_final_line_rate(dut):
    await run_all(dut, [sc.danp_line_rate(seed) for seed in (1, 2)])


@cocotb.test()
async def danp_final_with_scrub(dut):
    await run_all(dut, [sc.danp_with_scrub(1)])
