# =============================================================================
# test_host_regs_r3.py : modes, servo ownership and unit registers
# =============================================================================
import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

import ptp_regs_model as pr
import regs_model as rm
import sup_model as su
from test_host_regs import (PORT_COUNTERS, PRP_CFG, R3_PORT_COUNTERS, SKEW_TIME, EventDriver, RegsModel,
                            check_mode_outputs, master, read, start, write)

IRQ_ENABLE = 0x0304
CLOCK_STATE = 0x0240
PHC_ADDEND_NS = 0x0230
PHC_ADDEND_FRAC = 0x0234
PHC_SEC_HI = 0x0204
PHC_SEC_LO = 0x0208
PHC_NS = 0x020C
CMD_SET = 1 << 0
CMD_STEP = 1 << 1
CMD_LATCH = 1 << 2
SERVO_REGION = 0x08
SUP_REGION = 0x09

# cycles the top holds init_done low after a mode change; any value up to
# 4,096 cycles is allowed
SWEEP_CYCLES = 40


# -----------------------------------------------------------------------------
# Bench pieces
# -----------------------------------------------------------------------------
class ServoRegsModel(RegsModel):
    """The register model with the servo owning the clock while servo_active is high (section 3.16.4)."""

    GUARDED = (CLOCK_STATE, PHC_ADDEND_NS, PHC_ADDEND_FRAC)

    def reset(self):
        super().reset()
        self.servo_active = 0
        self.servo_clock_state = 0

    def write(self, address, data, strb=0xF):
        address &= 0xFFFC
        if self.servo_active and address in self.GUARDED:
            self.irq_status |= rm.IRQ_IGNORED
            return
        if self.servo_active and address == rm.PHC_CMD and strb & 1 and data & (CMD_SET | CMD_STEP):
            self.irq_status |= rm.IRQ_IGNORED
            data &= ~(CMD_SET | CMD_STEP)
        super().write(address, data, strb)

    def read(self, address):
        if address & 0xFFFC == CLOCK_STATE and self.servo_active:
            return self.servo_clock_state
        return super().read(address)

    def clock_state(self):
        return self.read(CLOCK_STATE)


class ModeInit:
    """Drives init_done as the top does: low from each mode_sweep pulse for a while, then high."""

    def __init__(self, dut):
        self.dut = dut
        self.pulses = 0
        self.long_pulses = 0
        self.hold = 0
        self.raised = 0
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        previous = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            level = int(dut.mode_sweep.value)
            await FallingEdge(dut.clk)
            if level:
                if previous:
                    self.long_pulses += 1
                else:
                    self.pulses += 1
                self.hold = SWEEP_CYCLES
                dut.init_done.value = 0
            elif self.hold:
                self.hold -= 1
                if not self.hold:
                    dut.init_done.value = 1
                    self.raised += 1
            previous = level

    async def settle(self):
        for _ in range(SWEEP_CYCLES + 16):
            if not self.hold:
                break
            await RisingEdge(self.dut.clk)
        assert not self.hold, "init_done still held"


class UnitResponder:
    """The servo and supervision units on the register bus: they answer reads of their own offsets
    in the cycle of reg_rd_valid and drive noise on the data otherwise; writes are recorded."""

    def __init__(self, dut, rng, servo, sup):
        self.dut = dut
        self.rng = rng
        self.servo = servo
        self.sup = sup
        self.writes = []
        self.reads = []
        cocotb.start_soon(self.answer())
        cocotb.start_soon(self.watch_writes())

    async def answer(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            valid = int(dut.reg_rd_valid.value)
            address = int(dut.reg_rd_addr.value) & 0xFFFC if valid else None
            if valid:
                self.reads.append(address)
            servo_hit = address in self.servo
            sup_hit = address in self.sup
            dut.servo_rd_hit.value = int(servo_hit)
            dut.servo_rd_data.value = self.servo[address] if servo_hit else self.rng.getrandbits(32)
            dut.sup_rd_hit.value = int(sup_hit)
            dut.sup_rd_data.value = self.sup[address] if sup_hit else self.rng.getrandbits(32)

    async def watch_writes(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.reg_wr_valid.value):
                strb = int(dut.reg_wr_strb.value)
                self.writes.append((int(dut.reg_wr_addr.value) & 0xFFFC, int(dut.reg_wr_data.value)
                                    & rm.strobe_mask(strb), strb))


async def check(axil, model, offset, note=""):
    got = await read(axil, offset)
    want = model.read(offset)
    assert got == want, "%s: offset %04X read %08X, model %08X" % (note, offset, got, want)
    return got


async def clear_irq(axil, model):
    await write(axil, rm.IRQ_STATUS, rm.IRQ_MASK)
    model.write(rm.IRQ_STATUS, rm.IRQ_MASK)


# -----------------------------------------------------------------------------
# Modes
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_ctrl_rule_and_mode_sweep(dut):
    """Random CTRL writes: the acceptance rule, STATUS bits 0 to 2, IRQ bits 0 and 13, one mode_sweep pulse per change."""
    await start(dut)
    axil = master(dut)
    model = RegsModel()
    init = ModeInit(dut)
    rng = random.Random(71)
    dut.init_done.value = 1
    model.set_init_done(1)
    await ClockCycles(dut.clk, 2)
    await check(axil, model, rm.STATUS, "after initialization")
    await check(axil, model, rm.IRQ_STATUS, "after initialization")
    await clear_irq(axil, model)
    await write(axil, IRQ_ENABLE, rm.IRQ_INIT | rm.IRQ_IGNORED)
    model.write(IRQ_ENABLE, rm.IRQ_INIT | rm.IRQ_IGNORED)

    kinds = {"changed": 0, "ignored": 0, "kept": 0}
    for step in range(80):
        mode = rng.choice([0, 1, 2, 3, 4, 0, 1, 2, 3, 4, 5, 6, 7]) if rng.random() < 0.6 else model.mode()
        enables = 0 if rng.random() < 0.6 else rng.getrandbits(4)
        value = (mode << rm.CTRL_MODE_SHIFT | enables) | rng.getrandbits(32) & ~rm.RW[rm.CTRL][0]
        strb = rng.choice([0xF, 0xF, 0xF, 0x1, 0xE])
        changes = model.mode_changes
        ignored = model.irq_status & rm.IRQ_IGNORED
        await write(axil, rm.CTRL, value, strb)
        model.write(rm.CTRL, value, strb)
        note = "write %d of CTRL %08X strobe %X" % (step, value, strb)
        if model.mode_changes != changes:
            kinds["changed"] += 1
            for _ in range(8):
                if init.hold:
                    break
                await RisingEdge(dut.clk)
            await check(axil, model, rm.STATUS, note + ", sweep running")
            await init.settle()
            model.set_init_done(1)
        elif model.ctrl_ignored:
            kinds["ignored"] += 1
        else:
            kinds["kept"] += 1
        await ClockCycles(dut.clk, 2)
        assert init.pulses == model.mode_changes and not init.long_pulses, \
            "%s: %d mode_sweep pulses (%d longer than a cycle), model %d changes" % (
                note, init.pulses, init.long_pulses, model.mode_changes)
        await check(axil, model, rm.CTRL, note)
        await check(axil, model, rm.STATUS, note)
        status = await check(axil, model, rm.IRQ_STATUS, note)
        assert int(dut.irq.value) == bool(status & model.regs[IRQ_ENABLE]), "%s: irq pin" % note
        assert int(dut.cfg_mode.value) == model.mode(), note
        assert int(dut.cfg_port_enable.value) == model.regs[rm.CTRL] & rm.CTRL_ENABLES, note
        if status and rng.random() < 0.5 or ignored:
            await clear_irq(axil, model)
    dut._log.info("CTRL writes: %s", kinds)
    assert min(kinds.values()) >= 8, "stimulus: %s" % kinds


@cocotb.test()
async def test_prp_cfg_and_skew_time(dut):
    """PRP_CFG and SKEW_TIME: reset values, masked writes with strobes, and their outputs."""
    await start(dut)
    axil = master(dut)
    model = RegsModel()
    rng = random.Random(72)
    await ClockCycles(dut.clk, 2)
    check_mode_outputs(dut, model)
    for step in range(40):
        offset = rng.choice([PRP_CFG, SKEW_TIME])
        value = rng.getrandbits(32)
        strb = rng.choice([0xF, 0x1, 0x2, 0x3, 0xC])
        await write(axil, offset, value, strb)
        model.write(offset, value, strb)
        await check(axil, model, offset, "write %d strobe %X" % (step, strb))
        check_mode_outputs(dut, model)


# -----------------------------------------------------------------------------
# Servo ownership of the clock
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_clock_writes_while_servo_active(dut):
    """While servo_active, clock writes are ignored with IRQ bit 13, latch works and CLOCK_STATE follows the servo."""
    await start(dut)
    axil = master(dut)
    model = ServoRegsModel()
    rng = random.Random(73)
    commands = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.phc_set_valid.value):
                commands.append("set")
            if int(dut.phc_step_valid.value):
                commands.append("step")

    cocotb.start_soon(watch())

    async def both(offset, value):
        await write(axil, offset, value)
        model.write(offset, value)

    async def outputs(note):
        await ClockCycles(dut.clk, 2)
        state = int(dut.cfg_clock_state.value)
        assert state == model.clock_state(), "%s: cfg_clock_state %d, model %d" % (note, state, model.clock_state())
        addend = int(dut.cfg_phc_addend.value)
        want = model.regs[PHC_ADDEND_NS] << 32 | model.regs[PHC_ADDEND_FRAC]
        assert addend == want, "%s: cfg_phc_addend %010X, model %010X" % (note, addend, want)
        for offset in (CLOCK_STATE, PHC_ADDEND_NS, PHC_ADDEND_FRAC, rm.IRQ_STATUS):
            await check(axil, model, offset, note)

    await both(IRQ_ENABLE, rm.IRQ_IGNORED)
    await both(CLOCK_STATE, 2)
    await both(PHC_ADDEND_NS, 4)
    await both(PHC_ADDEND_FRAC, 0x12345678)
    await outputs("servo idle")

    # the servo takes the clock
    dut.servo_active.value = 1
    model.servo_active = 1
    for state in (1, 3, 0, 2, 1):
        dut.servo_clock_state.value = state
        model.servo_clock_state = state
        await outputs("servo state %d" % state)
    assert not int(dut.irq.value)

    # every guarded write alone sets bit 13 and changes nothing
    for offset in (CLOCK_STATE, PHC_ADDEND_NS, PHC_ADDEND_FRAC):
        await both(offset, rng.getrandbits(32))
        await outputs("write of %04X" % offset)
        assert int(dut.irq.value), "irq low after an ignored write of %04X" % offset
        await clear_irq(axil, model)
    for offset, value in ((PHC_SEC_HI, 0x12), (PHC_SEC_LO, 0x3456), (PHC_NS, 789)):
        await both(offset, value)
    for command in (CMD_SET, CMD_STEP, CMD_SET | CMD_LATCH, CMD_STEP | CMD_LATCH, CMD_LATCH):
        commands.clear()
        now = rng.getrandbits(96)
        dut.time_bus.value = now
        await both(rm.PHC_CMD, command)
        if command & CMD_LATCH:
            model.latch(now)
        dut.time_bus.value = rng.getrandbits(96)
        await ClockCycles(dut.clk, 3)
        assert not commands, "PHC_CMD %d while servo_active gave %s" % (command, commands)
        for offset in rm.PHC_LATCH:
            await check(axil, model, offset, "PHC_CMD %d" % command)
        await outputs("PHC_CMD %d" % command)
        await clear_irq(axil, model)

    # the host has the clock again
    dut.servo_active.value = 0
    model.servo_active = 0
    await outputs("servo released")
    commands.clear()
    await both(rm.PHC_CMD, CMD_SET)
    await both(CLOCK_STATE, 1)
    await outputs("host writes after release")
    await ClockCycles(dut.clk, 2)
    assert commands == ["set"], "set command after release gave %s" % commands


# -----------------------------------------------------------------------------
# Counters and interrupts
# -----------------------------------------------------------------------------
def r3_counter_offsets():
    offsets = {}
    for port in range(rm.PORTS):
        for index in range(R3_PORT_COUNTERS):
            name = "%s_%d" % (rm.PORT_COUNTER_NAMES[PORT_COUNTERS + index], port)
            offsets[name] = rm.port_counter_offset(port, PORT_COUNTERS + index)
    for index, name in enumerate(pr.SERVO_COUNTER_NAMES):
        offsets[name] = pr.servo_counter_offset(index)
    for index, name in enumerate(su.COUNTER_NAMES):
        offsets[name] = su.counter_offset(index)
    return offsets


@cocotb.test()
async def test_release3_counters(dut):
    """Port counters 14 and 15, servo and supervision counters: every event in one cycle, then random ones."""
    await start(dut)
    axil = master(dut)
    model = RegsModel()
    offsets = r3_counter_offsets()
    for offset in offsets.values():
        model.counters.setdefault(offset, 0)
        model.latched.setdefault(offset, 0)

    # all events at once for a run of cycles
    cycles = 37
    dut.ev_port_r3.value = (1 << rm.PORTS * R3_PORT_COUNTERS) - 1
    dut.ev_servo.value = (1 << pr.SERVO_COUNTERS) - 1
    dut.ev_sup.value = (1 << len(su.COUNTER_NAMES)) - 1
    await ClockCycles(dut.clk, cycles)
    dut.ev_port_r3.value = 0
    dut.ev_servo.value = 0
    dut.ev_sup.value = 0
    for offset in offsets.values():
        model.count(offset, cycles)
    await ClockCycles(dut.clk, 4)
    for name, offset in offsets.items():
        got = await read(axil, offset)
        assert got == model.read(offset), "%s is %d after %d cycles of every event" % (name, got, cycles)

    # random events, with the release-2 events alongside
    driver = EventDriver(dut, model, random.Random(74), 0.6)
    await driver.run(cycles=300)
    await ClockCycles(dut.clk, 4)
    for name, offset in offsets.items():
        low = await read(axil, offset)
        assert low == model.read(offset), "%s low %d, model %d" % (name, low, model.counters[offset])
        high = await read(axil, offset + 4)
        assert high == model.read(offset + 4), "%s high %d" % (name, high)


@cocotb.test()
async def test_interrupt_bits_10_to_14(dut):
    """Ring break, servo reject, servo state and node full events, and the ignored CTRL write, each set its bit."""
    await start(dut)
    axil = master(dut)
    model = RegsModel()
    sources = [("ev_ring_break", rm.IRQ_RING_BREAK), ("ev_servo_reject", rm.IRQ_SOURCE),
               ("ev_servo_state", rm.IRQ_SERVO_STATE), ("ev_node_full", rm.IRQ_NODE_FULL)]

    async def pulse(names):
        for name in names:
            getattr(dut, name).value = 1
        await RisingEdge(dut.clk)
        for name in names:
            getattr(dut, name).value = 0
        await ClockCycles(dut.clk, 2)

    for name, bit in sources:
        await write(axil, IRQ_ENABLE, 0)
        model.write(IRQ_ENABLE, 0)
        await pulse([name])
        model.irq_status |= bit
        await check(axil, model, rm.IRQ_STATUS, name)
        assert not int(dut.irq.value), "%s: irq high with nothing enabled" % name
        await write(axil, IRQ_ENABLE, bit)
        model.write(IRQ_ENABLE, bit)
        await RisingEdge(dut.clk)
        assert int(dut.irq.value), "%s: irq low with its bit enabled" % name
        await write(axil, IRQ_ENABLE, rm.IRQ_MASK & ~bit)
        model.write(IRQ_ENABLE, rm.IRQ_MASK & ~bit)
        await RisingEdge(dut.clk)
        assert not int(dut.irq.value), "%s: irq high with only other bits enabled" % name
        await clear_irq(axil, model)
        await check(axil, model, rm.IRQ_STATUS, name + " cleared")

    # a CTRL write that changes the mode while a port is enabled
    await write(axil, rm.CTRL, 0x1)
    model.write(rm.CTRL, 0x1)
    await write(axil, rm.CTRL, 0x21)
    model.write(rm.CTRL, 0x21)
    await check(axil, model, rm.IRQ_STATUS, "ignored CTRL write")
    await check(axil, model, rm.STATUS, "ignored CTRL write")
    await clear_irq(axil, model)

    # all four events in one cycle
    await pulse([name for name, _ in sources])
    for _, bit in sources:
        model.irq_status |= bit
    await check(axil, model, rm.IRQ_STATUS, "four events at once")

    # an event in the cycle of the clearing write wins
    await write(axil, IRQ_ENABLE, rm.IRQ_MASK)
    model.write(IRQ_ENABLE, rm.IRQ_MASK)
    for name, bit in sources:
        getattr(dut, name).value = 1
        await write(axil, rm.IRQ_STATUS, bit)
        await RisingEdge(dut.clk)
        getattr(dut, name).value = 0
        model.irq_status |= bit
        await check(axil, model, rm.IRQ_STATUS, name + " held across its clear")


# -----------------------------------------------------------------------------
# Unit register bus
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_unit_register_reads_and_writes(dut):
    """Reads in the servo and supervision regions return the unit's data when it hits, 0 otherwise; writes are broadcast."""
    await start(dut)
    axil = master(dut)
    rng = random.Random(75)
    servo = {offset: rng.getrandbits(32) for offset in range(SERVO_REGION << 8, (SERVO_REGION + 1) << 8, 4)
             if rng.random() < 0.6}
    sup = {offset: rng.getrandbits(32) for offset in range(SUP_REGION << 8, (SUP_REGION + 1) << 8, 4)
           if rng.random() < 0.6}
    units = UnitResponder(dut, rng, servo, sup)
    model = RegsModel()

    offsets = list(range(SERVO_REGION << 8, (SUP_REGION + 1) << 8, 4))
    rng.shuffle(offsets)
    for offset in offsets[:120] + [rm.ID, rm.CTRL, 0x0404]:
        got = await read(axil, offset)
        want = servo.get(offset, sup.get(offset, model.read(offset)))
        assert got == want, "offset %04X read %08X, expected %08X" % (offset, got, want)
        if offset >> 8 in (SERVO_REGION, SUP_REGION):
            assert offset in units.reads, "no reg_rd_valid for a read of %04X" % offset

    # writes of both regions reach the bus with their strobes
    expected = []
    for _ in range(40):
        offset = rng.choice(offsets)
        value = rng.getrandbits(32)
        if rng.random() < 0.25:
            await axil.write(offset + 2, (value >> 16).to_bytes(2, "little"))
            expected.append((offset, value & 0xFFFF0000, 0xC))
        else:
            await write(axil, offset, value)
            expected.append((offset, value, 0xF))
    await ClockCycles(dut.clk, 2)
    seen = [item for item in units.writes if item[0] >> 8 in (SERVO_REGION, SUP_REGION)]
    assert seen == expected, "unit bus writes %s, expected %s" % (
        ["%04X:%08X/%X" % item for item in seen[:4]], ["%04X:%08X/%X" % item for item in expected[:4]])
