# =============================================================================
# sup_bench.py : supervision testbench around the top level
# =============================================================================
import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import node_model as nm
import regs_model as rm
import sup_model as su
from sup_model import SupModel
from tm_env import TopEnv, build_dir
from tm_supring import SupRing, decode

SEEN_TOLERANCE = 1

# cycles a frame's end may take to reach a counter
COUNT_LATENCY = 32


class SupBench:
    """Top-level environment, testbench ring and supervision model, with the register views of section 3.15.

    The model takes every frame that entered a ring port in end order and sweeps the whole table at
    each unit boundary; tests choose SUP_SWEEP so that a whole sweep fits in one unit, and check the
    table away from any threshold crossing.
    """

    def __init__(self, dut, seed, mode=su.MODE_DANH, unit=256, sweep=4, forget=40, brk=12, interval=1024,
                 loop=True):
        self.dut = dut
        self.env = TopEnv(dut, seed=seed)
        self.mode = mode
        self.unit = unit
        self.sweep = sweep
        self.forget = forget
        self.brk = brk
        self.interval = interval
        self.loop = loop
        self.anchor = 0
        self.model = None
        self.ring = None
        self.fed = 0
        self.model_time = 0
        self.after = -1
        self.learns = []
        self.irq_rises = []
        self.errors = []
        self.late_reads = 0

    @property
    def log(self):
        return self.env.log

    def now(self):
        return self.env.now()

    # -- start ---------------------------------------------------------------
    async def start(self):
        env = self.env
        await env.start(configure=False)
        await self.configure()
        self.ring = SupRing(env, self.mode, loop=self.loop)
        cocotb.start_soon(self._watch_irq())

    async def configure(self):
        env = self.env
        own = nm.mac_int(env.own_mac)
        await env.write(0x0010, own & 0xFFFFFFFF)
        await env.write(0x0014, own >> 32)
        await env.write(rm.CTRL, self.mode << rm.CTRL_MODE_SHIFT | rm.CTRL_ENABLES)
        if self.mode != su.MODE_DANH:
            await self.wait_init("mode %d" % self.mode)
        # a ring port takes frames only once enabled
        self.after = max(self.after, self.now())
        self.model = SupModel(own, self.mode)
        await env.write(su.SUP_FORGET, self.forget)
        await env.write(su.SUP_BREAK, self.brk)
        await env.write(su.SUP_SWEEP, self.sweep)
        await env.write(su.SUP_INTERVAL, self.interval)
        await env.write(su.SUP_UNIT, self.unit)
        self.anchor = self.now()
        self.model.set_times(self.forget, self.brk)
        self.fed = 0
        self.learns = [item for item in self.learns if item[0] > self.after]
        await self.calibrate()
        await env.write(rm.IRQ_STATUS, rm.IRQ_MASK)
        await env.write(0x0304, su.IRQ_RING_BREAK | su.IRQ_NODE_FULL)

    async def wait_init(self, label):
        issued = self.now()
        while not await self.env.read(rm.STATUS) & rm.STATUS_INIT_DONE:
            assert self.now() - issued <= nm.INIT_CYCLES_MAX + 64, "%s: STATUS bit 0 low %d cycles after the write" % (
                label, self.now() - issued)
            await self.env.cycles(16)

    async def _watch_irq(self):
        dut = self.dut
        level = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            now = int(dut.irq.value)
            if now and not level:
                self.irq_rises.append(self.now())
            level = now

    # -- time ----------------------------------------------------------------
    async def calibrate(self):
        """Take the phase of the unit counter from SUP_TIME, which the specification leaves free.

        Only the phase is taken: the model then counts units on its own, and SUP_TIME must follow it.
        """
        env = self.env
        first = await env.read(su.SUP_TIME)
        issued = self.now()
        while True:
            value = await env.read(su.SUP_TIME)
            if value != first:
                self.anchor = self.now() - value * self.unit
                break
            if self.now() - issued > 2 * self.unit + 16:
                self.errors.append("SUP_TIME still %d %d cycles after SUP_UNIT = %d was written" % (
                    first, self.now() - issued, self.unit))
                break
        self.model_time = self.units(self.now())

    async def check_time(self):
        """SUP_TIME against the model's count of units since the calibration, within one unit."""
        got = await self.env.read(su.SUP_TIME)
        want = self.units(self.now())
        assert min((got - want) % su.TIME_MOD, (want - got) % su.TIME_MOD) <= 1, \
            "SUP_TIME reads %d, model %d units of %d cycles" % (got, want, self.unit)

    async def mid_unit(self, fraction=0.25):
        """Wait for the next point a fraction into a unit, so that frames end away from a unit boundary."""
        phase = (self.now() - self.anchor) % self.unit
        target = int(self.unit * fraction)
        wait = (target - phase) % self.unit
        if wait:
            await self.env.cycles(wait)

    def units(self, cycle):
        return max(0, cycle - self.anchor) // self.unit % su.TIME_MOD

    async def set_ctrl(self, value):
        await self.env.write(su.SUP_CTRL, value)
        self.advance(self.now())
        self.model.set_ctrl(value, self.units(self.now()))

    async def change_mode(self, mode):
        env = self.env
        await env.write(rm.CTRL, self.mode << rm.CTRL_MODE_SHIFT)
        await env.cycles(64)
        await env.write(rm.CTRL, mode << rm.CTRL_MODE_SHIFT | rm.CTRL_ENABLES)
        self.advance(self.now())
        self.model.change_mode(mode)
        self.after = self.now()
        self.fed = 0
        self.learns = []
        self.mode = mode
        self.ring.mode = mode
        for node in self.ring.nodes:
            node.mode = mode
        await self.wait_init("mode %d" % mode)

    # -- model ---------------------------------------------------------------
    def advance(self, until):
        """Feed the model every frame that ended by cycle until, sweeping at each unit boundary."""
        frames = self.ring.received_by_node(self.after) if self.ring else []
        learns = sorted(self.learns)
        events = [(end, 0, port, data, good) for end, port, data, good in frames]
        events += [(cycle, 1, None, mac, True) for cycle, mac in learns]
        events.sort(key=lambda item: (item[0], item[1]))
        pending = events[self.fed:]
        for cycle, kind, port, data, good in pending:
            if cycle > until:
                break
            self._sweep_to(self.units(cycle))
            if kind == 0:
                self.model.receive(port, data, self.units(cycle), good)
            else:
                self.model.learn(data, self.units(cycle))
            self.fed += 1
        self._sweep_to(self.units(until))

    def _sweep_to(self, time):
        # a counter read looks back COUNT_LATENCY cycles, which may be behind the last sweep
        if (time - self.model_time) % su.TIME_MOD >= su.TIME_MOD // 2:
            return
        while self.model_time != time:
            self.model_time = (self.model_time + 1) % su.TIME_MOD
            self.model.sweep(self.model_time)

    # -- registers -----------------------------------------------------------
    async def read_counter(self, offset):
        low = await self.env.read(offset)
        return (await self.env.read(offset + 4) & 0xFFFF) << 32 | low

    async def sup_counters(self):
        return [await self.read_counter(su.counter_offset(k)) for k in range(len(su.COUNTER_NAMES))]

    async def read_entry(self, index):
        """NODE_INFO, NODE_MAC_LO and NODE_SEEN of an entry; bit 31 must rise within 64 cycles."""
        env = self.env
        await env.write(su.NODE_INDEX, index)
        written = self.now()
        while True:
            info = await env.read(su.NODE_INFO)
            if info & su.INFO_LATCHED:
                break
            if self.now() - written > su.READ_LIMIT + 8:
                self.late_reads += 1
                if self.late_reads == 1:
                    self.errors.append("NODE_INFO bit 31 still low %d cycles after NODE_INDEX = %d" % (
                        self.now() - written, index))
                break
        return info, await env.read(su.NODE_MAC_LO), await env.read(su.NODE_SEEN)

    async def read_table(self, indices=range(su.ENTRIES)):
        return {index: await self.read_entry(index) for index in indices}

    def compare_table(self, read, tolerance=SEEN_TOLERANCE):
        """Differences between entries read and the model; seen times within the tolerance in units."""
        errors = []
        for index, (info, mac_lo, seen) in read.items():
            entry = self.model.table.entries[index]
            valid = bool(info & su.INFO_VALID)
            if entry is None:
                if valid:
                    errors.append("entry %d valid (MAC %04X%08X), model free" % (index, info & 0xFFFF, mac_lo))
                continue
            if not valid:
                errors.append("entry %d free, model holds %012X" % (index, entry.mac))
                continue
            want_info, want_lo, want_seen = self.model.node_fields(index)
            if info != want_info or mac_lo != want_lo:
                errors.append("entry %d NODE_INFO %08X MAC_LO %08X, model %08X %08X" % (
                    index, info, mac_lo, want_info, want_lo))
            for path in range(2):
                got = seen >> (16 * path) & 0xFFFF
                want = want_seen >> (16 * path) & 0xFFFF
                if min((got - want) % su.TIME_MOD, (want - got) % su.TIME_MOD) > tolerance:
                    errors.append("entry %d last-seen %s %d, model %d" % (index, "AB"[path], got, want))
        return errors

    async def check_counters(self, names=su.COUNTER_NAMES):
        """Counters against the model; a frame that ends while a counter is read may or may not be in it."""
        got = []
        errors = []
        for index, name in enumerate(su.COUNTER_NAMES):
            self.advance(self.now() - COUNT_LATENCY)
            before = self.model.counters[index]
            got.append(await self.read_counter(su.counter_offset(index)))
            self.advance(self.now())
            after = self.model.counters[index]
            if name in names and not before <= got[-1] <= after:
                errors.append("%s reads %d, model %s" % (name, got[-1], before if before == after else
                                                         "%d to %d" % (before, after)))
        return got, errors

    # -- traffic -------------------------------------------------------------
    async def settle(self, cycles=200):
        await self.env.wait_sources()
        await self.env.cycles(cycles)

    def pcap_folder(self):
        return build_dir() + "/pcap"

    def decode(self, frames, name):
        return decode(frames, self.pcap_folder(), name)
