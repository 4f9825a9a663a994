# =============================================================================
# test_ram.py : RAM wrappers and synchronizer against dictionary models
# =============================================================================
import random

import cocotb
from cocotb.triggers import FallingEdge

from tm_clock import start_clock

# name, kind, depth, width (the instances of tm_common)
RAMS = [
    ("cell", "sp", 256, 512),
    ("link", "sp", 2048, 39),
    ("dup", "sp", 256, 820),
    ("deep", "sp", 4096, 20),
    ("small", "sp", 64, 32),
    ("rf", "1r1w", 256, 72),
    ("small_rf", "1r1w", 32, 32),
    ("narrow_rf", "1r1w", 2048, 2),
]


class RamModel:
    """Read-first single port, or 1R1W returning old data on a collision."""

    def __init__(self, name, kind, depth, width):
        self.name, self.kind, self.depth, self.width = name, kind, depth, width
        self.mem = {}
        self.expect = None  # value due on the read port in the next cycle
        self.held = None

    def step(self, rd, wr, rng, rng_addr):
        """Return the port values of this cycle and update the model."""
        values = {}
        expect_next = self.held
        if self.kind == "sp":
            en = rng.random() < 0.7
            we = en and rng.random() < 0.5
            addr = rng_addr()
            data = rng.getrandbits(self.width)
            values = {"en": int(en), "we": int(we), "addr": addr, "wdata": data}
            if en:
                expect_next = self.mem.get(addr)
                if we:
                    self.mem[addr] = data
        else:
            wr_en = rng.random() < 0.5
            rd_en = rng.random() < 0.6
            wr_addr = rng_addr()
            rd_addr = wr_addr if rng.random() < 0.2 else rng_addr()
            data = rng.getrandbits(self.width)
            values = {"wr_en": int(wr_en), "wr_addr": wr_addr, "wr_data": data,
                      "rd_en": int(rd_en), "rd_addr": rd_addr}
            if rd_en:
                expect_next = self.mem.get(rd_addr)
            if wr_en:
                self.mem[wr_addr] = data
        return values, expect_next


def drive(dut, name, values):
    for port, value in values.items():
        getattr(dut, "%s_%s" % (name, port)).value = value


def read_port(dut, name, kind):
    return getattr(dut, name + ("_rdata" if kind == "sp" else "_rd_data")).value


async def start(dut):
    start_clock(dut.clk, 3200, "ps")
    for name, kind, _, _ in RAMS:
        if kind == "sp":
            drive(dut, name, {"en": 0, "we": 0, "addr": 0, "wdata": 0})
        else:
            drive(dut, name, {"wr_en": 0, "wr_addr": 0, "wr_data": 0, "rd_en": 0, "rd_addr": 0})
    dut.sync_d.value = 0
    dut.rst.value = 1
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst.value = 0


async def random_traffic(dut, seed, cycles, hot_addresses):
    rng = random.Random(seed)
    models = [RamModel(*r) for r in RAMS]
    checked = 0
    for _ in range(cycles):
        due = []
        for model in models:
            if hot_addresses:
                pool = [0, 1, model.depth - 1, model.depth // 2, rng.randrange(model.depth)]
                addr_fn = lambda pool=pool: rng.choice(pool)
            else:
                addr_fn = lambda depth=model.depth: rng.randrange(depth)
            values, expect_next = model.step(None, None, rng, addr_fn)
            drive(dut, model.name, values)
            due.append(expect_next)
        await FallingEdge(dut.clk)
        for model, expect in zip(models, due):
            model.held = expect
            if expect is None:
                continue
            got = read_port(dut, model.name, model.kind)
            assert got.is_resolvable, "%s read data unknown" % model.name
            assert int(got) == expect, "%s read %x, model %x" % (model.name, int(got), expect)
            checked += 1
    assert checked > cycles, "too few reads were checked (%d)" % checked


@cocotb.test()
async def random_access(dut):
    """Random reads and writes over the whole depth of every wrapper."""
    await start(dut)
    await random_traffic(dut, 5, 3000, hot_addresses=False)


@cocotb.test()
async def colliding_access(dut):
    """Few addresses: read during write, 1R1W collisions, row and column edges."""
    await start(dut)
    await random_traffic(dut, 7, 2000, hot_addresses=True)


@cocotb.test()
async def synchronizer(dut):
    """Two-flop synchronizer: the input shows two edges later, zero through reset."""
    await start(dut)
    rng = random.Random(3)
    first = second = 0
    for cycle in range(200):
        value = rng.getrandbits(3)
        reset = cycle in (100, 101)
        dut.sync_d.value = value
        dut.rst.value = int(reset)
        await FallingEdge(dut.clk)
        first, second = (0, 0) if reset else (value, first)
        assert int(dut.sync_q.value) == second, "cycle %d q=%d model %d" % (cycle, int(dut.sync_q.value), second)
