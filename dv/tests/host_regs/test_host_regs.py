# =============================================================================
# test_host_regs.py : register block tests against the register map model
# =============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from cocotbext.axi import AxiLiteBus, AxiLiteMaster

import ptp_regs_model as pr
import regs_model as rm
import sup_model as su
from tm_clock import start_clock

CLOCK_NS = 3.2
LENGTH_ERROR = 13
PORT_COUNTERS = 14
R3_PORT_COUNTERS = 2
BUF_FREE = 0x0028
PRP_CFG = 0x002C
SKEW_TIME = 0x0030
N_PORT_EVENTS = rm.PORTS * PORT_COUNTERS
N_DROP_EVENTS = rm.PORTS * rm.CLASSES
N_PD_EVENTS = rm.RING_PORTS * rm.PD_COUNTERS
N_R3_PORT_EVENTS = rm.PORTS * R3_PORT_COUNTERS


# -----------------------------------------------------------------------------
# Register map additions of the interface specification, sections 4.2 and 4.8
# -----------------------------------------------------------------------------
def counter_offsets():
    result = rm.counter_offsets()
    for port in range(rm.PORTS):
        result["LENGTH_ERROR_%d" % port] = rm.port_counter_offset(port, LENGTH_ERROR)
    for index, name in enumerate(pr.SERVO_COUNTER_NAMES):
        result[name] = pr.servo_counter_offset(index)
    for index, name in enumerate(su.COUNTER_NAMES):
        result[name] = su.counter_offset(index)
    return result


class RegsModel(rm.RegsModel):
    """The register model with counter 13 of each port and BUF_FREE. BUF_FREE reads 0
    here, which holds while the free-cell input is 0, as in every test but test_buf_free."""

    def reset(self):
        super().reset()
        for offset in counter_offsets().values():
            self.counters.setdefault(offset, 0)
            self.latched.setdefault(offset, 0)

    def defined_offsets(self):
        return sorted(set(super().defined_offsets()) | {BUF_FREE})


# -----------------------------------------------------------------------------
# Bench helpers
# -----------------------------------------------------------------------------
def idle_inputs(dut):
    dut.init_done.value = 0
    dut.buf_free.value = 0
    dut.time_bus.value = 0
    dut.ts_valid.value = 0
    dut.ts_tag.value = 0
    dut.ts_time.value = 0
    dut.ev_port.value = 0
    dut.ev_tail_drop.value = 0
    dut.ev_evict.value = 0
    dut.ev_orphan.value = 0
    dut.ev_replace.value = 0
    dut.ev_pd.value = 0
    dut.ev_cap_overflow.value = 0
    dut.cap_count.value = 0
    dut.cap_head.value = 0
    dut.pd_delay.value = 0
    dut.pd_nrr.value = 0
    dut.pd_delay_valid.value = 0
    dut.pd_nrr_valid.value = 0
    dut.pd_pending.value = 0
    dut.servo_active.value = 0
    dut.servo_clock_state.value = 0
    dut.servo_rd_hit.value = 0
    dut.servo_rd_data.value = 0
    dut.sup_rd_hit.value = 0
    dut.sup_rd_data.value = 0
    dut.ev_port_r3.value = 0
    dut.ev_servo.value = 0
    dut.ev_sup.value = 0
    dut.ev_ring_break.value = 0
    dut.ev_servo_reject.value = 0
    dut.ev_servo_state.value = 0
    dut.ev_node_full.value = 0


def axil_idle(dut):
    for name in ("awvalid", "wvalid", "arvalid"):
        getattr(dut, "s_axil_" + name).value = 0
    dut.s_axil_bready.value = 1
    dut.s_axil_rready.value = 1


async def start(dut, cycles=5):
    start_clock(dut.clk, CLOCK_NS, "ns")
    idle_inputs(dut)
    axil_idle(dut)
    dut.rst.value = 1
    await ClockCycles(dut.clk, cycles)
    dut.rst.value = 0


def master(dut):
    return AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst)


async def read(axil, address):
    return int.from_bytes(bytes((await axil.read(address, 4)).data), "little")


async def write(axil, address, value, strb=0xF):
    data = value.to_bytes(4, "little")
    if strb == 0xF:
        await axil.write(address, data)
        return
    # cocotbext-axi sets the strobes from the byte range, so a sparse strobe is
    # written one byte run at a time
    byte = 0
    while byte < 4:
        if strb & (1 << byte):
            end = byte
            while end < 4 and strb & (1 << end):
                end += 1
            await axil.write(address + byte, data[byte:end])
            byte = end
        else:
            byte += 1


async def compare_map(axil, model, offsets):
    for offset in offsets:
        got = await read(axil, offset)
        want = model.read(offset)
        assert got == want, "offset %04X read %08X, model %08X" % (offset, got, want)


def undefined_offsets(rng, model, count):
    defined = set(model.defined_offsets()) | {rm.PHC_CMD, rm.TS_FRAC}
    defined |= {rm.evt_offset(index, 4) for index in range(rm.CAPTURE_INPUTS)}
    result = []
    while len(result) < count:
        offset = rng.randrange(0x2000) & ~3
        if offset not in defined:
            result.append(offset)
    return result


class EventDriver:
    """Drives random counter events and keeps the model's counts."""

    def __init__(self, dut, model, rng, density):
        self.dut = dut
        self.model = model
        self.rng = rng
        self.density = density
        self.running = True

    def _bits(self, width):
        value = 0
        for bit in range(width):
            if self.rng.random() < self.density:
                value |= 1 << bit
        return value

    async def run(self, cycles=None):
        dut = self.dut
        cycle = 0
        while self.running and (cycles is None or cycle < cycles):
            port_bits = self._bits(N_PORT_EVENTS)
            drop_bits = self._bits(N_DROP_EVENTS)
            evict = int(self.rng.random() < self.density)
            orphan = self._bits(rm.RING_PORTS)
            replace = self._bits(rm.RING_PORTS)
            pd_bits = self._bits(N_PD_EVENTS)
            overflow = self._bits(rm.CAPTURE_INPUTS)
            r3_bits = self._bits(N_R3_PORT_EVENTS)
            servo_bits = self._bits(pr.SERVO_COUNTERS)
            sup_bits = self._bits(len(su.COUNTER_NAMES))
            dut.ev_port_r3.value = r3_bits
            dut.ev_servo.value = servo_bits
            dut.ev_sup.value = sup_bits
            dut.ev_port.value = port_bits
            dut.ev_tail_drop.value = drop_bits
            dut.ev_evict.value = evict
            dut.ev_orphan.value = orphan
            dut.ev_replace.value = replace
            dut.ev_pd.value = pd_bits
            dut.ev_cap_overflow.value = overflow
            await RisingEdge(dut.clk)
            for port in range(rm.PORTS):
                for index in range(PORT_COUNTERS):
                    if port_bits >> (PORT_COUNTERS * port + index) & 1:
                        self.model.count(rm.port_counter_offset(port, index))
            for egress in range(rm.PORTS):
                for cls in range(rm.CLASSES):
                    if drop_bits >> (8 * egress + cls) & 1:
                        self.model.tail_drop(egress, cls)
            if evict:
                self.model.evict()
            for egress in range(rm.RING_PORTS):
                if orphan >> egress & 1:
                    self.model.orphan(egress)
                if replace >> egress & 1:
                    self.model.replace(egress)
            for port in range(rm.RING_PORTS):
                for index in range(rm.PD_COUNTERS):
                    if pd_bits >> (rm.PD_COUNTERS * port + index) & 1:
                        self.model.pd_event(port, index)
            for index in range(rm.CAPTURE_INPUTS):
                if overflow >> index & 1:
                    self.model.capture_overflow(index)
            for port in range(rm.PORTS):
                for index in range(R3_PORT_COUNTERS):
                    if r3_bits >> (R3_PORT_COUNTERS * port + index) & 1:
                        self.model.count(rm.port_counter_offset(port, PORT_COUNTERS + index))
            for index in range(pr.SERVO_COUNTERS):
                if servo_bits >> index & 1:
                    self.model.count(pr.servo_counter_offset(index))
            for index in range(len(su.COUNTER_NAMES)):
                if sup_bits >> index & 1:
                    self.model.count(su.counter_offset(index))
            cycle += 1
        dut.ev_port_r3.value = 0
        dut.ev_servo.value = 0
        dut.ev_sup.value = 0
        dut.ev_port.value = 0
        dut.ev_tail_drop.value = 0
        dut.ev_evict.value = 0
        dut.ev_orphan.value = 0
        dut.ev_replace.value = 0
        dut.ev_pd.value = 0
        dut.ev_cap_overflow.value = 0


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_first_cycle_after_reset(dut):
    """A read and a write offered in the first cycle after reset are taken at once."""
    start_clock(dut.clk, CLOCK_NS, "ns")
    idle_inputs(dut)
    axil_idle(dut)
    dut.rst.value = 1
    await ClockCycles(dut.clk, 4)
    await RisingEdge(dut.clk)
    dut.rst.value = 0
    dut.s_axil_araddr.value = 0x0000
    dut.s_axil_arvalid.value = 1
    dut.s_axil_awaddr.value = 0x0010
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wdata.value = 0xA5A55A5A
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_wvalid.value = 1
    await ReadOnly()
    assert int(dut.s_axil_arready.value) and int(dut.s_axil_awready.value) and int(dut.s_axil_wready.value), \
        "not ready in the first cycle after reset"
    await RisingEdge(dut.clk)
    axil_idle(dut)
    rdata = None
    bvalid = False
    for _ in range(20):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.s_axil_rvalid.value):
            rdata = int(dut.s_axil_rdata.value)
        bvalid |= bool(int(dut.s_axil_bvalid.value))
        if rdata is not None and bvalid:
            break
    assert rdata == RegsModel().read(rm.ID), "ID read %r" % rdata
    assert bvalid, "no write response"
    await RisingEdge(dut.clk)
    axil = master(dut)
    model = RegsModel()
    model.write(0x0010, 0xA5A55A5A)
    await compare_map(axil, model, [0x0010])


async def check_reset_values(dut):
    """Every defined register and a sample of undefined ones read their reset values."""
    await start(dut)
    axil = master(dut)
    model = RegsModel()
    await compare_map(axil, model, model.defined_offsets())
    await compare_map(axil, model, undefined_offsets(random.Random(41), model, 60))


@cocotb.test()
async def test_reset_values(dut):
    await check_reset_values(dut)


@cocotb.test()
async def test_random_access(dut):
    """Random writes with random strobes, read back against the model."""
    await start(dut)
    axil = master(dut)
    model = RegsModel()
    rng = random.Random(42)
    writable = sorted(rm.RW)
    read_only = [rm.ID, rm.VERSION, rm.STATUS, rm.TS_COUNT, 0x1000, 0x1404, 0x1610, 0x1700]
    read_only += [rm.pd_offset(port, field) for port in range(rm.RING_PORTS) for field in (5, 6, 7)]
    read_only += [rm.evt_offset(index, field) for index in range(rm.CAPTURE_INPUTS) for field in (0, 4)]
    for _ in range(400):
        roll = rng.random()
        if roll < 0.7:
            offset = rng.choice(writable)
        elif roll < 0.85:
            offset = rng.choice(read_only)
        else:
            offset = undefined_offsets(rng, model, 1)[0]
        value = rng.getrandbits(32)
        strb = rng.choice([0xF, 0xF, 0x1, 0x2, 0x4, 0x8, 0x3, 0xC, 0x5, 0xA])
        await write(axil, offset, value, strb)
        model.write(offset, value, strb)
        if rng.random() < 0.4:
            check = rng.choice(writable)
            got = await read(axil, check)
            assert got == model.read(check), "offset %04X read %08X, model %08X" % (check, got, model.read(check))
    await compare_map(axil, model, writable)


@cocotb.test()
async def test_write_and_read_together(dut):
    """A write and a read of one register in the same cycle return the written value."""
    await start(dut)
    axil = master(dut)
    model = RegsModel()
    rng = random.Random(43)
    for _ in range(30):
        offset = rng.choice(sorted(rm.RW))
        value = rng.getrandbits(32)
        model.write(offset, value)
        write_task = cocotb.start_soon(axil.write(offset, value.to_bytes(4, "little")))
        read_task = cocotb.start_soon(axil.read(offset, 4))
        await write_task
        result = await read_task
        got = int.from_bytes(bytes(result.data), "little")
        assert got == model.read(offset), "offset %04X read %08X, model %08X" % (offset, got, model.read(offset))


@cocotb.test()
async def test_counters(dut):
    """Dense events on every counter, then every counter and its high half."""
    await start(dut)
    axil = master(dut)
    model = RegsModel()
    rng = random.Random(44)
    driver = EventDriver(dut, model, rng, 0.7)
    await driver.run(cycles=600)
    await ClockCycles(dut.clk, 4)
    offsets = counter_offsets()
    for name, offset in offsets.items():
        low = await read(axil, offset)
        assert low == model.read(offset), "%s low %d, model %d" % (name, low, model.counters[offset])
        high = await read(axil, offset + 4)
        assert high == model.read(offset + 4), "%s high %d" % (name, high)


@cocotb.test()
async def test_counters_while_counting(dut):
    """Reads during events return a value between the counts before and after the read."""
    await start(dut)
    axil = master(dut)
    model = RegsModel()
    rng = random.Random(45)
    driver = EventDriver(dut, model, rng, 1.0)
    cocotb.start_soon(driver.run())
    offsets = list(counter_offsets().values())
    for _ in range(60):
        offset = rng.choice(offsets)
        before = model.counters[offset]
        got = await read(axil, offset)
        after = model.counters[offset]
        assert before <= got <= after, "read %d outside [%d, %d]" % (got, before, after)
    driver.running = False
    await ClockCycles(dut.clk, 4)
    for offset in offsets:
        assert await read(axil, offset) == model.counters[offset]


@cocotb.test()
async def test_counter_high_half(dut):
    """The high half returned is the one latched by the low-half read of the same counter."""
    await start(dut)
    axil = master(dut)
    rng = random.Random(46)
    model = RegsModel()
    driver = EventDriver(dut, model, rng, 0.5)
    await driver.run(cycles=50)
    offsets = counter_offsets()

    # without a low-half read, a high half returns what was latched last (zero)
    for offset in list(offsets.values())[:10]:
        assert await read(axil, offset + 4) == model.read(offset + 4)

    # interleaved pairs of different counters keep their own latches
    first, second = offsets["RX_0"], offsets["DROP_3_7"]
    await read(axil, first)
    model.read(first)
    await read(axil, second)
    model.read(second)
    assert await read(axil, first + 4) == model.read(first + 4)
    assert await read(axil, second + 4) == model.read(second + 4)


@cocotb.test()
async def test_interrupts(dut):
    """Status bits set by events, cleared by writing one, and the irq level."""
    await start(dut)
    axil = master(dut)
    model = RegsModel()
    dut.init_done.value = 1
    model.set_init_done(1)
    await ClockCycles(dut.clk, 3)
    assert await read(axil, rm.IRQ_STATUS) == model.read(rm.IRQ_STATUS)
    assert not int(dut.irq.value)

    await write(axil, 0x0304, 0x1F)
    model.write(0x0304, 0x1F)
    await RisingEdge(dut.clk)
    assert int(dut.irq.value), "irq low with an enabled status bit"

    # one eviction and one tail drop
    dut.ev_evict.value = 1
    await RisingEdge(dut.clk)
    dut.ev_evict.value = 0
    dut.ev_tail_drop.value = 1 << 13
    await RisingEdge(dut.clk)
    dut.ev_tail_drop.value = 0
    model.evict()
    model.tail_drop(1, 5)
    await ClockCycles(dut.clk, 2)
    assert await read(axil, rm.IRQ_STATUS) == model.read(rm.IRQ_STATUS)

    # clear two bits by writing one
    await write(axil, rm.IRQ_STATUS, rm.IRQ_INIT | rm.IRQ_EVICT)
    model.write(rm.IRQ_STATUS, rm.IRQ_INIT | rm.IRQ_EVICT)
    assert await read(axil, rm.IRQ_STATUS) == model.read(rm.IRQ_STATUS)

    # an event held across the clearing write leaves its bit set
    dut.ev_evict.value = 1
    await write(axil, rm.IRQ_STATUS, 0x1F)
    dut.ev_evict.value = 0
    model.write(rm.IRQ_STATUS, 0x1F)
    model.evict()
    await RisingEdge(dut.clk)
    got = await read(axil, rm.IRQ_STATUS)
    assert got == model.read(rm.IRQ_STATUS) == rm.IRQ_EVICT, "status %02X after clear with event" % got

    # enable masks the pin
    await write(axil, 0x0304, rm.IRQ_TAIL_DROP)
    await ClockCycles(dut.clk, 2)
    assert not int(dut.irq.value), "irq high with its bit disabled"
    await write(axil, 0x0304, rm.IRQ_EVICT)
    await ClockCycles(dut.clk, 2)
    assert int(dut.irq.value)
    await write(axil, rm.IRQ_STATUS, rm.IRQ_EVICT)
    await ClockCycles(dut.clk, 2)
    assert not int(dut.irq.value)


@cocotb.test()
async def test_timestamp_fifo(dut):
    """Entries from both ports, tag filter, order, pop by TS_FRAC, overflow."""
    await start(dut)
    axil = master(dut)
    model = RegsModel()
    rng = random.Random(47)

    async def push(valid_a, valid_b, request_a=1, request_b=1):
        tags = [rng.getrandbits(8), rng.getrandbits(8)]
        times = [rng.getrandbits(96), rng.getrandbits(96)]
        dut.ts_valid.value = valid_a | (valid_b << 1)
        dut.ts_tag.value = (tags[0] | (request_a << 8)) | ((tags[1] | (request_b << 8)) << 9)
        dut.ts_time.value = times[0] | (times[1] << 96)
        await RisingEdge(dut.clk)
        dut.ts_valid.value = 0
        if valid_a:
            model.timestamp(0, request_a, tags[0], times[0])
        if valid_b:
            model.timestamp(1, request_b, tags[1], times[1])

    await push(1, 0)
    await push(1, 1)
    await push(0, 1, request_b=0)
    await push(1, 0, request_a=0)
    await push(0, 1)
    await ClockCycles(dut.clk, 3)
    assert await read(axil, rm.TS_COUNT) == model.read(rm.TS_COUNT) == 4
    while model.fifo:
        for offset in (rm.TS_INFO, rm.TS_SEC_HI, rm.TS_SEC_LO, rm.TS_NS, rm.TS_FRAC):
            got = await read(axil, offset)
            want = model.read(offset)
            assert got == want, "offset %04X read %08X, model %08X" % (offset, got, want)
    assert await read(axil, rm.TS_INFO) == 0

    # fill past 16 entries, pairs in one cycle included
    for _ in range(7):
        await push(1, 1)
    await push(1, 0)
    await push(1, 1)
    await push(1, 1)
    await ClockCycles(dut.clk, 3)
    assert await read(axil, rm.TS_COUNT) == model.read(rm.TS_COUNT) == 16
    status = await read(axil, rm.IRQ_STATUS)
    assert status == model.read(rm.IRQ_STATUS), "status %02X" % status
    assert status & rm.IRQ_TS_OVERFLOW and status & rm.IRQ_TS_READY
    for _ in range(16):
        for offset in (rm.TS_INFO, rm.TS_FRAC):
            assert await read(axil, offset) == model.read(offset)
    assert await read(axil, rm.TS_COUNT) == 0


@cocotb.test()
async def test_phc_access(dut):
    """Set and step commands carry the register values, latch samples the time bus."""
    await start(dut)
    axil = master(dut)
    model = RegsModel()
    rng = random.Random(48)
    commands = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.phc_set_valid.value):
                commands.append(("set", int(dut.phc_set_sec.value), int(dut.phc_set_ns.value)))
            if int(dut.phc_step_valid.value):
                commands.append(("step", int(dut.phc_step_sec.value), int(dut.phc_step_ns.value)))

    cocotb.start_soon(watch())
    for _ in range(5):
        sec_hi, sec_lo, nanoseconds = rng.getrandbits(16), rng.getrandbits(32), rng.randrange(10 ** 9)
        for offset, value in ((0x0204, sec_hi), (0x0208, sec_lo), (0x020C, nanoseconds)):
            await write(axil, offset, value)
            model.write(offset, value)
        commands.clear()
        await write(axil, rm.PHC_CMD, 0x1)
        await write(axil, rm.PHC_CMD, 0x2)
        await ClockCycles(dut.clk, 3)
        assert commands == [("set", (sec_hi << 32) | sec_lo, nanoseconds), ("step", sec_lo, nanoseconds)], commands

        now = rng.getrandbits(96)
        dut.time_bus.value = now
        await write(axil, rm.PHC_CMD, 0x4)
        model.latch(now)
        dut.time_bus.value = rng.getrandbits(96)
        await compare_map(axil, model, list(rm.PHC_LATCH) + [rm.PHC_CMD])

    addend_ns, addend_frac = rng.getrandbits(8), rng.getrandbits(32)
    await write(axil, 0x0230, addend_ns)
    await write(axil, 0x0234, addend_frac)
    await RisingEdge(dut.clk)
    assert int(dut.cfg_phc_addend.value) == (addend_ns << 32) | addend_frac


@cocotb.test()
async def test_config_outputs(dut):
    """Configuration outputs follow the registers with the documented packing."""
    await start(dut)
    axil = master(dut)
    model = RegsModel()
    rng = random.Random(49)
    for offset in sorted(rm.RW):
        value = rng.getrandbits(32)
        await write(axil, offset, value)
        model.write(offset, value)
    await ClockCycles(dut.clk, 2)
    ctrl = model.regs[0x000C]
    assert int(dut.cfg_port_enable.value) == ctrl & 0xF
    assert int(dut.cfg_mode.value) == ctrl >> 4
    assert int(dut.cfg_own_mac.value) == model.own_mac()
    assert int(dut.cfg_max_len.value) == model.regs[0x0018]
    assert int(dut.cfg_aging.value) == model.regs[0x001C]
    assert int(dut.cfg_suppress_age.value) == model.regs[0x0020]
    assert int(dut.cfg_ptp_class.value) == model.regs[0x0024] & 0x7
    assert int(dut.cfg_sup_class.value) == model.regs[0x0024] >> 4
    host = int(dut.cfg_host_addr.value)
    pcp = int(dut.cfg_pcp_map.value)
    strict = int(dut.cfg_strict.value)
    for index in range(4):
        valid, mac = model.host_addr(index)
        assert (host >> (49 * index)) & ((1 << 49) - 1) == (valid << 48) | mac
        assert (pcp >> (27 * index)) & ((1 << 27) - 1) == model.regs[0x0060 + 4 * index]
        assert (strict >> (4 * index)) & 0xF == model.regs[0x0070 + 4 * index]
    quantum = int(dut.cfg_quantum.value)
    reserve = int(dut.cfg_reserve.value)
    limit = int(dut.cfg_limit.value)
    for egress in range(4):
        for cls in range(8):
            slot = 8 * egress + cls
            assert (quantum >> (16 * slot)) & 0xFFFF == model.quantum(egress, cls)
            want_reserve, want_limit = model.queue(egress, cls)
            assert (reserve >> (12 * slot)) & 0xFFF == want_reserve
            assert (limit >> (12 * slot)) & 0xFFF == want_limit
    rx = int(dut.cfg_phy_rx_lat.value)
    tx = int(dut.cfg_phy_tx_lat.value)
    assert rx == model.regs[0x0180] | (model.regs[0x0190] << 32)
    assert tx == model.regs[0x0184] | (model.regs[0x0194] << 32)
    check_ptp_outputs(dut, model)
    check_mode_outputs(dut, model)


def check_mode_outputs(dut, model):
    """PRP_CFG and SKEW_TIME fields, section 4.2."""
    prp_cfg = model.regs[PRP_CFG]
    assert int(dut.cfg_prp_keep.value) == prp_cfg & 1, "cfg_prp_keep, PRP_CFG %02X" % prp_cfg
    assert int(dut.cfg_redbox_lan.value) == prp_cfg >> 1 & 1, "cfg_redbox_lan, PRP_CFG %02X" % prp_cfg
    assert int(dut.cfg_netid.value) == prp_cfg >> 4 & 0x7, "cfg_netid, PRP_CFG %02X" % prp_cfg
    assert int(dut.cfg_skew_time.value) == model.regs[SKEW_TIME], "cfg_skew_time"


def check_ptp_outputs(dut, model):
    """Clock, PPS, identity, transparent-clock and peer-delay outputs, section 7 of the datasheet."""
    regs = model.regs
    assert int(dut.cfg_clock_state.value) == regs[0x0240]
    assert int(dut.cfg_pps_enable.value) == regs[0x0244]
    assert int(dut.cfg_pps_width.value) == regs[0x0248]
    assert int(dut.cfg_clock_id.value) == (regs[0x0250] << 32) | regs[0x0254]
    assert int(dut.cfg_ptp_domain.value) == regs[0x0258] & 0xFF
    assert int(dut.cfg_ptp_sdo.value) == (regs[0x0258] >> 8) & 0xF
    assert int(dut.cfg_ptp_log_interval.value) == (regs[0x0258] >> 16) & 0xFF
    assert int(dut.cfg_tc_enable.value) == regs[0x0400]
    assert int(dut.cfg_tc_age.value) == regs[0x0404]
    assert int(dut.cfg_asym.value) == regs[0x0188] | (regs[0x0198] << 32)
    for port in range(rm.RING_PORTS):
        ctrl = regs[0x0500 + 0x40 * port]
        assert int(dut.cfg_pd_resp_enable.value) >> port & 1 == ctrl & 1
        assert int(dut.cfg_pd_init_enable.value) >> port & 1 == ctrl >> 1 & 1
        assert int(dut.cfg_pd_one_step.value) >> port & 1 == ctrl >> 2 & 1
        assert int(dut.cfg_pd_avg_depth.value) >> (4 * port) & 0xF == ctrl >> 8 & 0xF
        for name, field in (("cfg_pd_interval", 1), ("cfg_pd_max_delay", 2), ("cfg_pd_min_delay", 3)):
            got = int(getattr(dut, name).value) >> (32 * port) & 0xFFFFFFFF
            assert got == regs[0x0500 + 0x40 * port + 4 * field], "%s port %d" % (name, port)
        assert int(dut.cfg_pd_loss_limit.value) >> (8 * port) & 0xFF == regs[0x0510 + 0x40 * port]


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset during writes, reads and events, then reset values and a first access."""
    await start(dut)
    axil = master(dut)
    model = RegsModel()
    rng = random.Random(50)
    driver = EventDriver(dut, model, rng, 0.5)
    events = cocotb.start_soon(driver.run())

    async def traffic():
        while True:
            offset = rng.choice(sorted(rm.RW))
            await write(axil, offset, rng.getrandbits(32))
            await read(axil, rng.choice(sorted(rm.RW)))

    task = cocotb.start_soon(traffic())
    await ClockCycles(dut.clk, 157)
    dut.rst.value = 1
    task.cancel()
    driver.running = False
    await events
    await ClockCycles(dut.clk, 3)
    dut.rst.value = 0
    fresh = RegsModel()
    await compare_map(axil, fresh, sorted(rm.RW) + list(counter_offsets().values())[:20])


@cocotb.test()
async def test_event_wins_over_clear(dut):
    """An event in the exact cycle of the clearing write leaves its bit set."""
    await start(dut)
    model = RegsModel()

    async def pin_write(address, value, event_at_fire):
        dut.s_axil_awaddr.value = address
        dut.s_axil_awvalid.value = 1
        dut.s_axil_wdata.value = value
        dut.s_axil_wstrb.value = 0xF
        dut.s_axil_wvalid.value = 1
        await RisingEdge(dut.clk)
        dut.s_axil_awvalid.value = 0
        dut.s_axil_wvalid.value = 0

        # the write takes effect in the cycle after both channels were taken
        dut.ev_evict.value = int(event_at_fire)
        await RisingEdge(dut.clk)
        dut.ev_evict.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)

    async def pin_read(address):
        dut.s_axil_araddr.value = address
        dut.s_axil_arvalid.value = 1
        await RisingEdge(dut.clk)
        dut.s_axil_arvalid.value = 0
        for _ in range(10):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.s_axil_rvalid.value):
                value = int(dut.s_axil_rdata.value)
                await RisingEdge(dut.clk)
                return value
        raise AssertionError("no read response")

    dut.ev_evict.value = 1
    await RisingEdge(dut.clk)
    dut.ev_evict.value = 0
    model.evict()
    await pin_write(rm.IRQ_STATUS, rm.IRQ_EVICT, event_at_fire=False)
    model.write(rm.IRQ_STATUS, rm.IRQ_EVICT)
    assert await pin_read(rm.IRQ_STATUS) == model.read(rm.IRQ_STATUS) == 0

    dut.ev_evict.value = 1
    await RisingEdge(dut.clk)
    dut.ev_evict.value = 0
    model.evict()
    await pin_write(rm.IRQ_STATUS, rm.IRQ_EVICT, event_at_fire=True)
    model.write(rm.IRQ_STATUS, rm.IRQ_EVICT)
    model.evict()
    got = await pin_read(rm.IRQ_STATUS)
    assert got == model.read(rm.IRQ_STATUS) == rm.IRQ_EVICT, "status %02X" % got


@cocotb.test()
async def test_length_error_counter(dut):
    """Counter 13 of each port takes event bit 14p + 13 and no other counter moves."""
    await start(dut)
    axil = master(dut)
    for port in range(rm.PORTS):
        for _ in range(port + 1):
            dut.ev_port.value = 1 << (PORT_COUNTERS * port + LENGTH_ERROR)
            await RisingEdge(dut.clk)
            dut.ev_port.value = 0
            await RisingEdge(dut.clk)
    await ClockCycles(dut.clk, 4)
    for port in range(rm.PORTS):
        for index in range(PORT_COUNTERS):
            got = await read(axil, rm.port_counter_offset(port, index))
            want = port + 1 if index == LENGTH_ERROR else 0
            assert got == want, "port %d counter %d reads %d, want %d" % (port, index, got, want)


async def check_buf_free(dut):
    """BUF_FREE against the register model in the build under test: the free
    cells and their low-water mark since the last read, each in its 12-bit
    field, and both 0 until initialization is done."""
    await start(dut)
    axil = master(dut)
    model = RegsModel()
    full = rm.NCELL
    assert len(dut.buf_free) == full.bit_length(), "buf_free is %d bits, the model's build has %d cells" % (
        len(dut.buf_free), full)

    async def settle(value, cycles=6):
        dut.buf_free.value = value
        await ClockCycles(dut.clk, cycles)

    def count(value):
        if value < model.free_cells:
            model.take_cells(model.free_cells - value)
        else:
            model.return_cells(value - model.free_cells)

    async def check(label):
        got = await read(axil, BUF_FREE)
        want = model.read(BUF_FREE)
        assert got == want, "%s: BUF_FREE %08X, model %08X" % (label, got, want)

    await settle(full // 2 + 3)
    await check("before initialization")
    dut.init_done.value = 1
    model.set_init_done(1)
    await settle(full)
    await check("empty buffer")

    # a dip between reads is kept, a dip before the last read is not
    for value in (full - 48, full // 2 + 11, full - 6):
        await settle(value)
        count(value)
    await check("after three counts")
    await check("read again")

    # a dip of one cycle
    dut.buf_free.value = full // 16
    count(full // 16)
    await RisingEdge(dut.clk)
    await settle(full - 148)
    count(full - 148)
    await check("after a one-cycle dip")
    await check("dip read again")
    await settle(0)
    count(0)
    await check("full buffer")
    await settle(full)
    count(full)
    await check("drained")

    dut.init_done.value = 0
    await settle(full)
    assert await read(axil, BUF_FREE) == 0, "BUF_FREE after initialization fell"


@cocotb.test()
async def test_buf_free(dut):
    await check_buf_free(dut)


async def check_c_header(dut):
    """The software header gives the model's offsets, masks and reset values,
    compiled for the cell count of the build under test."""
    import os
    import subprocess
    root = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
    build = os.environ.get("TM_BUILD_DIR", "/tmp")
    checks = [("TM_REG_%s" % name, offset) for name, offset in (
        ("ID", rm.ID), ("VERSION", rm.VERSION), ("STATUS", rm.STATUS), ("CTRL", 0x000C),
        ("OWN_MAC_LO", 0x0010), ("OWN_MAC_HI", 0x0014), ("MAX_LEN", 0x0018), ("AGING", 0x001C),
        ("SUPPRESS_AGE", 0x0020), ("SPECIAL_CLASS", 0x0024), ("PHY_RX_LAT_A", 0x0180),
        ("PHY_TX_LAT_A", 0x0184), ("PHY_RX_LAT_B", 0x0190), ("PHY_TX_LAT_B", 0x0194),
        ("PHC_CMD", rm.PHC_CMD), ("PHC_SEC_HI", 0x0204), ("PHC_SEC_LO", 0x0208), ("PHC_NS", 0x020C),
        ("PHC_LATCH_SEC_HI", rm.PHC_LATCH[0]), ("PHC_LATCH_FRAC", rm.PHC_LATCH[3]),
        ("PHC_ADDEND_NS", 0x0230), ("PHC_ADDEND_FRAC", 0x0234), ("IRQ_STATUS", rm.IRQ_STATUS),
        ("IRQ_ENABLE", 0x0304), ("TS_COUNT", rm.TS_COUNT), ("TS_INFO", rm.TS_INFO), ("TS_FRAC", rm.TS_FRAC),
        ("EVICT_LO", rm.EVICT_OFFSET), ("BUF_FREE", BUF_FREE), ("ASYM_A", 0x0188), ("ASYM_B", 0x0198),
        ("CLOCK_STATE", 0x0240), ("PPS_CTRL", 0x0244), ("PPS_WIDTH", 0x0248), ("CLOCK_ID_HI", 0x0250),
        ("CLOCK_ID_LO", 0x0254), ("PTP_CFG", 0x0258), ("TC_CTRL", 0x0400), ("TC_AGE", 0x0404))]
    for egress in range(rm.RING_PORTS):
        checks.append(("TM_REG_ORPHAN_LO(%d)" % egress, rm.orphan_offset(egress)))
        checks.append(("TM_REG_REPLACE_LO(%d)" % egress, rm.replace_offset(egress)))
        for counter in range(rm.PD_COUNTERS):
            checks.append(("TM_REG_PD_CNT_LO(%d, %d)" % (egress, counter), rm.pd_counter_offset(egress, counter)))
        for field, name in enumerate(("PD_CTRL", "PD_INTERVAL", "PD_MAX_DELAY", "PD_MIN_DELAY", "PD_LOSS_LIMIT",
                                      "PD_STATUS", "PD_DELAY", "PD_NRR")):
            checks.append(("TM_REG_%s(%d)" % (name, egress), rm.pd_offset(egress, field)))
    for index in range(rm.CAPTURE_INPUTS):
        checks.append(("TM_REG_EVT_OVF_LO(%d)" % index, rm.evt_overflow_offset(index)))
        for field, name in enumerate(("EVT_INFO", "EVT_SEC_HI", "EVT_SEC_LO", "EVT_NS", "EVT_FRAC")):
            checks.append(("TM_REG_%s(%d)" % (name, index), rm.evt_offset(index, field)))
    for index in range(4):
        checks.append(("TM_REG_HOST_ADDR_HI(%d)" % index, 0x0044 + 8 * index))
        checks.append(("TM_REG_PCP_MAP(%d)" % index, 0x0060 + 4 * index))
        checks.append(("TM_REG_STRICT(%d)" % index, 0x0070 + 4 * index))
        for cls in range(8):
            checks.append(("TM_REG_QUANTUM(%d, %d)" % (index, cls), 0x0080 + 0x20 * index + 4 * cls))
            checks.append(("TM_REG_QUEUE(%d, %d)" % (index, cls), 0x0100 + 0x20 * index + 4 * cls))
            checks.append(("TM_REG_DROP_LO(%d, %d)" % (index, cls), rm.drop_counter_offset(index, cls)))
        for counter in range(PORT_COUNTERS):
            checks.append(("TM_REG_CNT_LO(%d, %d)" % (index, counter), rm.port_counter_offset(index, counter)))
    for name, (mask, reset) in (("MAX_LEN", rm.RW[0x0018]), ("AGING", rm.RW[0x001C]),
                                ("SUPPRESS_AGE", rm.RW[0x0020]), ("SPECIAL_CLASS", rm.RW[0x0024]),
                                ("PCP_MAP", rm.RW[0x0060]), ("STRICT", rm.RW[0x0070]),
                                ("QUANTUM", rm.RW[0x0080]), ("PPS_WIDTH", rm.RW[0x0248]),
                                ("TC_AGE", rm.RW[0x0404]), ("PD_INTERVAL", rm.RW[0x0504]),
                                ("PD_MAX_DELAY", rm.RW[0x0508]), ("PD_MIN_DELAY", rm.RW[0x050C]),
                                ("PD_LOSS_LIMIT", rm.RW[0x0510]), ("PRP_CFG", rm.RW[0x002C]),
                                ("SKEW_TIME", rm.RW[0x0030])):
        checks.append(("TM_%s_RESET" % name, reset))
    checks += [("TM_CLOCK_STATE_MASK", rm.RW[0x0240][0]), ("TM_PPS_CTRL_ENABLE", rm.RW[0x0244][0]),
               ("TM_PPS_WIDTH_MASK", rm.RW[0x0248][0]), ("TM_TC_CTRL_ENABLE", rm.RW[0x0400][0]),
               ("TM_TC_AGE_MASK", rm.RW[0x0404][0]),
               ("TM_PTP_CFG_DOMAIN_MASK | TM_PTP_CFG_SDO_MASK | TM_PTP_CFG_LOG_INTERVAL_MASK", rm.RW[0x0258][0]),
               ("TM_PD_CTRL_RESP_EN | TM_PD_CTRL_INIT_EN | TM_PD_CTRL_ONE_STEP | TM_PD_CTRL_DEPTH_MASK",
                rm.RW[0x0500][0]),
               ("TM_PD_LOSS_LIMIT_MASK", rm.RW[0x0510][0]),
               ("TM_IRQ_CAP_READY", rm.IRQ_CAP_READY), ("TM_IRQ_CAP_OVERFLOW", rm.IRQ_CAP_OVERFLOW),
               ("TM_IRQ_PD_FAULT_A", rm.IRQ_PD_FAULT[0]), ("TM_IRQ_PD_FAULT_B", rm.IRQ_PD_FAULT[1]),
               ("TM_IRQ_ORPHAN", rm.IRQ_ORPHAN), ("TM_EVT_DEPTH", rm.CAPTURE_DEPTH),
               ("TM_PD_CNT_PER_PORT", rm.PD_COUNTERS)]
    for index, name in enumerate(rm.PD_COUNTER_NAMES):
        checks.append(("TM_CNT_%s" % name, index))
    checks += [("TM_QUEUE_RESET", rm.RW[0x0100][1]), ("TM_QUEUE_TOP_CLASS_RESET", rm.RW[0x011C][1]),
               ("TM_PHC_ADDEND_NS_RESET", rm.RW[0x0230][1]), ("TM_PHC_ADDEND_FRAC_RESET", rm.RW[0x0234][1]),
               ("TM_HOST_ADDR_HI_VALID_MASK | TM_HOST_ADDR_HI_MAC_MASK", rm.RW[0x0044][0]),
               ("TM_QUEUE_RESERVE_MASK | TM_QUEUE_LIMIT_MASK", rm.RW[0x0100][0]),
               ("TM_CTRL_RING_A_EN_MASK | TM_CTRL_RING_B_EN_MASK | TM_CTRL_INTERLINK_EN_MASK | "
                "TM_CTRL_HOST_EN_MASK | TM_CTRL_MODE_MASK", rm.RW[0x000C][0]),
               ("TM_PCP_MAP_CLASS_MASK(7) | TM_PCP_MAP_DEFAULT_MASK", 0x07E00000),
               ("TM_SPECIAL_CLASS_PTP_MASK | TM_SPECIAL_CLASS_SUP_MASK", rm.RW[0x0024][0]),
               ("TM_PRP_CFG_KEEP_MASK | TM_PRP_CFG_LAN_MASK | TM_PRP_CFG_NETID_MASK", rm.RW[0x002C][0]),
               ("TM_IRQ_MASK", rm.IRQ_MASK), ("TM_BUF_FREE_NOW_MASK", 0x00000FFF), ("TM_BUF_FREE_LOW_MASK", 0x0FFF0000),
               ("TM_BUF_FREE_LOW_SHIFT", 16), ("TM_BUF_CELLS", rm.NCELL), ("TM_CNT_LENGTH_ERROR", LENGTH_ERROR),
               ("TM_CNT_PER_PORT", len(rm.PORT_COUNTER_NAMES)), ("TM_ID_VALUE", 0x544D4852), ("TM_VERSION_VALUE", rm.VERSION_VALUE)]
    source = os.path.join(build, "header_check.c")
    binary = os.path.join(build, "header_check")
    with open(source, "w") as handle:
        handle.write('#include <stdio.h>\n#include "tm_hsr_regs.h"\nint main(void) {\n')
        for expression, _ in checks:
            handle.write('    printf("%%lu\\n", (unsigned long)(%s));\n' % expression)
        handle.write("    return 0;\n}\n")
    cells = [] if rm.NCELL == 2048 else ["-DTM_BUF_CELLS=%du" % rm.NCELL]
    subprocess.run(["cc", "-std=c99", "-Wall", "-Werror", "-I", os.path.join(root, "sw", "include")] + cells +
                   ["-o", binary, source], check=True)
    values = [int(line) for line in subprocess.run([binary], check=True, capture_output=True,
                                                   text=True).stdout.split()]
    for (expression, want), got in zip(checks, values):
        assert got == want, "%s is %#x, model %#x" % (expression, got, want)
    assert len(values) == len(checks)


@cocotb.test()
async def test_c_header(dut):
    await check_c_header(dut)
