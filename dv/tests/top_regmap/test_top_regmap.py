# =============================================================================
# test_top_regmap.py : register map at the top level
# =============================================================================
import os
import re
import subprocess

import cocotb
from cocotb.triggers import RisingEdge, Timer

import node_model as nm
import pdelay_model as pm
import ptp_regs_model as pr
import regs_model as rm
import tm_topframes as tf
from ptp_regs_model import PtpRegsModel
from tm_env import TopEnv, build_dir
from tm_tc_env import TcEnv
from tm_ring import CLOCK_STEPS

PEER = bytes.fromhex("02BB00000071")
PATTERNS = (0xFFFFFFFF, 0x5A5A5A5A, 0xA5A5A5A5, 0x00000000)
FOLLOW_UP = 8

# holes of the release-2 and release-3 blocks that must read 0 and ignore writes
UNDEFINED = ([0x0034, 0x0038, 0x003C, 0x0238, 0x023C, 0x024C, 0x025C, 0x02C0, 0x02FC, 0x0308, 0x030C, 0x0328,
              0x0408, 0x04FC, 0x0580, 0x07FC, 0x080C, 0x081C, 0x0854, 0x0858, 0x085C, 0x0894, 0x08FC, 0x0938,
              0x09FC, 0x1628, 0x1658, 0x16FC, 0x1730, 0x173C, 0x1770, 0x17FC, 0x1870, 0x187C, 0x18B0, 0x18FC]
             + [0x0274 + 0x20 * i + 4 * k for i in range(3) for k in range(3)]
             + [0x0520 + 0x40 * p + 4 * k for p in range(2) for k in range(8)])


async def start(dut, seed, configure=False):
    env = TopEnv(dut, seed=seed)
    await env.start(configure=configure)
    model = PtpRegsModel()
    model.set_init_done(1)
    return env, model


async def pulse(dut, channel, state):
    """One rising edge on a capture input, off the clock grid."""
    await Timer(CLOCK_STEPS + 917, unit="step")
    state[0] |= 1 << channel
    dut.event_in.value = state[0] & 3
    dut.pps_in.value = state[0] >> 2
    await Timer(4 * CLOCK_STEPS + 311, unit="step")
    state[0] &= ~(1 << channel)
    dut.event_in.value = state[0] & 3
    dut.pps_in.value = state[0] >> 2
    await Timer(4 * CLOCK_STEPS, unit="step")


# -----------------------------------------------------------------------------
# Reset values and masks
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_version_and_id(dut):
    """ID and VERSION read the release-3 values and ignore writes."""
    env, _ = await start(dut, 101)
    assert await env.read(rm.ID) == 0x544D4852
    version = await env.read(rm.VERSION)
    assert version == pr.VERSION_VALUE, "VERSION reads %08X" % version
    await env.write(rm.VERSION, 0x12345678)
    assert await env.read(rm.VERSION) == pr.VERSION_VALUE


@cocotb.test()
async def test_reset_values(dut):
    """Every register of the map reads its reset value once initialization is done."""
    env, model = await start(dut, 102)
    wrong = []
    offsets = model.defined_offsets()
    for offset in offsets:
        got = await env.read(offset)
        want = model.read(offset)
        if got != want:
            wrong.append("%04X reads %08X, reset %08X" % (offset, got, want))
    env.log.info("%d registers read after reset", len(offsets))
    assert not wrong, "%d registers off their reset value: %s" % (len(wrong), "; ".join(wrong[:8]))


@cocotb.test()
async def test_writable_masks(dut):
    """Every read-write register keeps exactly its field bits, byte strobes honoured (CTRL apart)."""
    env, model = await start(dut, 103)
    wrong = []
    for offset in sorted(set(pr.RW) - {rm.CTRL}):
        for pattern in PATTERNS:
            await env.write(offset, pattern)
            model.write(offset, pattern)
            got = await env.read(offset)
            if got != model.read(offset):
                wrong.append("%04X after %08X reads %08X, model %08X" % (offset, pattern, got, model.read(offset)))
        for strb in (0b0001, 0b0100, 0b1010):
            await env.write(offset, 0xC3C3C3C3, strb=strb)
            model.write(offset, 0xC3C3C3C3, strb=strb)
            got = await env.read(offset)
            if got != model.read(offset):
                wrong.append("%04X after strobes %X reads %08X, model %08X" % (offset, strb, got, model.read(offset)))
        await env.write(offset, pr.RW[offset][1])
        model.write(offset, pr.RW[offset][1])
    env.log.info("%d read-write registers written", len(pr.RW))
    offsets = sorted({line[:4] for line in wrong})
    assert not wrong, "%d mismatches at %s, first: %s" % (len(wrong), " ".join(offsets), "; ".join(wrong[:3]))


@cocotb.test()
async def test_read_only_and_holes(dut):
    """Writes to read-only registers and to holes of the new blocks are ignored; holes read 0."""
    env, model = await start(dut, 104)
    read_only = [offset for offset in model.defined_offsets()
                 if offset not in pr.RW and offset not in (rm.IRQ_STATUS, rm.BUF_FREE)]
    wrong = []
    for offset in read_only + UNDEFINED:
        await env.write(offset, 0xFFFFFFFF)
        got = await env.read(offset)
        want = model.read(offset) if offset in read_only else 0
        if got != want:
            wrong.append("%04X reads %08X after a write, expected %08X" % (offset, got, want))
    assert not wrong, "%d mismatches: %s" % (len(wrong), "; ".join(wrong[:8]))


# -----------------------------------------------------------------------------
# Interrupt bits 5 to 9
# -----------------------------------------------------------------------------
async def expect_status(env, model, label):
    got = await env.read(rm.IRQ_STATUS)
    want = model.read(rm.IRQ_STATUS)
    assert got == want, "%s: IRQ_STATUS %03X, model %03X" % (label, got, want)
    await RisingEdge(env.dut.clk)
    assert int(env.dut.irq.value) == int(model.irq()), "%s: irq pin %d, model %d" % (
        label, int(env.dut.irq.value), int(model.irq()))


async def read_counter(env, offset):
    low = await env.read(offset)
    return (await env.read(offset + 4) & 0xFFFF) << 32 | low


@cocotb.test()
async def test_irq_capture_bits(dut):
    """Bit 5 follows the capture FIFOs as a level, bit 6 is set by a lost edge; both W1C."""
    env, model = await start(dut, 105)
    await env.write(pr.IRQ_ENABLE, 0x3E0)
    model.write(pr.IRQ_ENABLE, 0x3E0)
    await env.write(rm.IRQ_STATUS, 1)
    model.write(rm.IRQ_STATUS, 1)
    await expect_status(env, model, "after reset")

    inputs = [0]
    for _ in range(5):
        await pulse(dut, 0, inputs)
        model.capture(0, 0)
    await pulse(dut, 2, inputs)
    model.capture(2, 0)
    await expect_status(env, model, "five edges on event_in[0]")
    assert await read_counter(env, pr.evt_ovf_offset(0)) == 1, "EVT_OVF_0 after one lost edge"
    assert await read_counter(env, pr.evt_ovf_offset(2)) == 0

    for bit in (pr.IRQ_CAPTURE_OVERFLOW, pr.IRQ_CAPTURE_READY):
        await env.write(rm.IRQ_STATUS, bit)
        model.write(rm.IRQ_STATUS, bit)
        await expect_status(env, model, "clear %03X with entries queued" % bit)

    for channel, entries in ((0, 4), (2, 1)):
        for _ in range(entries):
            await env.read(pr.evt_offset(channel, 4))
            model.read(pr.evt_offset(channel, 4))
    await expect_status(env, model, "FIFOs emptied")
    await env.write(rm.IRQ_STATUS, pr.IRQ_CAPTURE_READY)
    model.write(rm.IRQ_STATUS, pr.IRQ_CAPTURE_READY)
    await expect_status(env, model, "bit 5 cleared once empty")


def peer_delay_state(env, model):
    """Bits 7 and 8 and the peer-delay counters as the peer-delay model gives them for the writes so far."""
    events = [pm.Event(cycle, "write", offset, value) for cycle, offset, value, _ in env.writes]
    events += [pm.Event(cycle, "reset") for cycle in env.resets]
    for port, bit in ((0, pr.IRQ_PD_FAULT_A), (1, pr.IRQ_PD_FAULT_B)):
        engine = pm.PortModel(port).run(events)
        if engine.errors:
            raise AssertionError("peer-delay model: %s" % engine.errors[0])
        model.irq_status = model.irq_status | bit if engine.irq else model.irq_status & ~bit
        for index in range(pr.PD_COUNTERS):
            model.counters[pr.pd_counter_offset(port, index)] = engine.counters[index]


async def expect_peer_delay_counters(env, model, label):
    for port in range(2):
        for index in range(pr.PD_COUNTERS):
            offset = pr.pd_counter_offset(port, index)
            got = await read_counter(env, offset)
            want = model.counters[offset]
            assert got == want, "%s: %s of port %d reads %d, model %d" % (label, pr.PD_COUNTER_NAMES[index], port,
                                                                          got, want)


@cocotb.test()
async def test_irq_peer_delay_restart_bits(dut):
    """Enabling an initiator from 0 restarts its filters: bit 7 or 8 and PD_RESTART as the peer-delay model gives."""
    env, model = await start(dut, 106)
    await env.write(pr.IRQ_ENABLE, 0x3FF)
    model.write(pr.IRQ_ENABLE, 0x3FF)
    await env.write(rm.IRQ_STATUS, 1)
    model.write(rm.IRQ_STATUS, 1)
    peer_delay_state(env, model)
    await expect_status(env, model, "before any initiator write")

    # a write that leaves bit 1 set is no restart
    for port in (0, 1):
        for value in (0x2, 0x2, 0x3, 0x0):
            await env.write(0x0500 + 0x40 * port, value)
            await env.cycles(16)
        peer_delay_state(env, model)
        await expect_status(env, model, "initiator %d enabled" % port)
        await expect_peer_delay_counters(env, model, "initiator %d enabled" % port)
    for bit, label in ((pr.IRQ_PD_FAULT_A, "bit 7 cleared"), (pr.IRQ_PD_FAULT_B, "bit 8 cleared")):
        await env.write(rm.IRQ_STATUS, bit)
        model.write(rm.IRQ_STATUS, bit)
        peer_delay_state(env, model)
        await expect_status(env, model, label)

    # enabled again from 0, a second restart
    await env.write(0x0500, 0x2)
    await env.cycles(16)
    await env.write(0x0500, 0x0)
    peer_delay_state(env, model)
    await expect_status(env, model, "initiator 0 enabled again")
    await expect_peer_delay_counters(env, model, "initiator 0 enabled again")
    restarts = [model.counters[pr.pd_counter_offset(port, pm.RESTART)] for port in (0, 1)]
    assert restarts == [2, 1], "stimulus: the model counts restarts %s, the test meant two on A and one on B" % (
        restarts,)


@cocotb.test()
async def test_irq_orphan_bit(dut):
    """A Follow_Up forwarded ring to ring with no Sync: ORPHAN, REPLACE and bit 9 as the transparent-clock model gives."""
    env = TcEnv(dut, seed=107)
    await env.start(configure=True)
    model = PtpRegsModel()
    model.set_init_done(1)
    await env.write(pr.IRQ_ENABLE, pr.IRQ_ORPHAN)
    model.write(pr.IRQ_ENABLE, pr.IRQ_ORPHAN)
    await env.write(rm.IRQ_STATUS, 1)
    model.write(rm.IRQ_STATUS, 1)
    await env.write(0x0400, 1)
    await expect_status(env, model, "transparent clock enabled")

    frame = tf.hsr_ptp_frame(PEER, 40, 0, 0x321, message_type=FOLLOW_UP, ident=7)
    env.rings[0].send(frame, ident=("follow_up", 0))
    await env.wait_sources()
    await env.cycles(400)

    # the scoreboard leaves out what the model drops and reads ORPHAN and REPLACE of both egresses
    board = await env.check_tc("irq_orphan_bit")
    result = env.tc_result
    assert result.orphans == [0, 1], "stimulus: the model makes orphans %s, the test meant one at B" % (
        result.orphans,)
    for egress in range(2):
        model.counters[pr.orphan_offset(egress)] = result.orphans[egress]
        model.counters[pr.replace_offset(egress)] = result.replaced[egress]
    if any(result.orphans):
        model.irq_status |= pr.IRQ_ORPHAN
    await expect_status(env, model, "orphan Follow_Up")
    for egress in range(2):
        for offset in (pr.orphan_offset(egress), pr.replace_offset(egress)):
            got = await read_counter(env, offset)
            assert got == model.counters[offset], "counter %04X reads %d, model %d" % (offset, got,
                                                                                     model.counters[offset])
    assert not board.matched(nm.PORT_B), "the orphan Follow_Up left ring B"
    await env.write(rm.IRQ_STATUS, pr.IRQ_ORPHAN)
    model.write(rm.IRQ_STATUS, pr.IRQ_ORPHAN)
    await expect_status(env, model, "bit 9 cleared")


# -----------------------------------------------------------------------------
# Release 3: CTRL mode rule, MISS_LIMIT and the servo's clock-write rule
# -----------------------------------------------------------------------------
async def expect_registers(env, model, offsets, label):
    wrong = []
    for offset in offsets:
        got = await env.read(offset)
        want = model.read(offset)
        if got != want:
            wrong.append("%04X reads %08X, model %08X" % (offset, got, want))
    assert not wrong, "%s: %s" % (label, "; ".join(wrong))


async def wait_mode_sweep(env, model, label):
    """STATUS bit 0 must rise again within the initialization bound after a mode change."""
    issued = env.now()
    while not await env.read(rm.STATUS) & rm.STATUS_INIT_DONE:
        assert env.now() - issued <= 4096 + 64, "%s: STATUS bit 0 still low %d cycles after the write" % (
            label, env.now() - issued)
    model.set_init_done(1)


@cocotb.test()
async def test_ctrl_mode_rule(dut):
    """A mode change is taken only with every enable clear and a defined mode; others are ignored and flagged."""
    env, model = await start(dut, 108)
    await env.write(pr.IRQ_ENABLE, pr.IRQ_IGNORED)
    model.write(pr.IRQ_ENABLE, pr.IRQ_IGNORED)
    await env.write(rm.IRQ_STATUS, 0x7FFF)
    model.write(rm.IRQ_STATUS, 0x7FFF)
    watched = (rm.CTRL, rm.STATUS, rm.IRQ_STATUS)

    # enables clear: mode and enables in one write, the sweep runs
    steps = [(0x2F, 0xF, "mode 2 from reset with enables"), (0x2F, 0xF, "same value again"),
             (0x3F, 0xF, "mode 3 while enabled"), (0x2A, 0xF, "same mode, fewer enables"),
             (0x4A, 0x1, "mode 4 by byte 0 while enabled"), (0x20, 0xF, "every enable cleared"),
             (0x50, 0xF, "reserved mode 5"), (0x60, 0xF, "reserved mode 6"), (0x7F, 0xF, "reserved mode 7"),
             (0x11, 0x1, "mode 1 by byte 0"), (0x14, 0x2, "byte 1 only"), (0x00, 0xF, "mode 0 while enabled")]
    for value, strb, label in steps:
        sweeps = model.mode_changes
        await env.write(rm.CTRL, value, strb=strb)
        model.write(rm.CTRL, value, strb=strb)
        await expect_registers(env, model, watched, label)
        await RisingEdge(dut.clk)
        assert int(dut.irq.value) == int(model.irq()), "%s: irq pin %d, model %d" % (label, int(dut.irq.value),
                                                                                      int(model.irq()))
        if model.mode_changes != sweeps:
            await wait_mode_sweep(env, model, label)
            await expect_registers(env, model, watched, label + ", sweep done")
        await env.write(rm.IRQ_STATUS, 0x7FFF)
        model.write(rm.IRQ_STATUS, 0x7FFF)


@cocotb.test()
async def test_miss_limit_reads_at_least_two(dut):
    """MISS_LIMIT values below 2 are taken and read back as 2."""
    env, model = await start(dut, 109)
    for value in (0, 1, 2, 3, 0x80, 0xFF, 0x100, 0xFFFFFF01):
        await env.write(pr.MISS_LIMIT, value)
        model.write(pr.MISS_LIMIT, value)
        got = await env.read(pr.MISS_LIMIT)
        assert got == model.read(pr.MISS_LIMIT), "MISS_LIMIT written %08X reads %08X, model %08X" % (
            value, got, model.read(pr.MISS_LIMIT))
    await env.write(pr.MISS_LIMIT, 0x00, strb=0b0010)
    model.write(pr.MISS_LIMIT, 0x00, strb=0b0010)
    assert await env.read(pr.MISS_LIMIT) == model.read(pr.MISS_LIMIT)


async def latched_seconds(env):
    await env.write(rm.PHC_CMD, 0x4)
    await env.cycles(8)
    return (await env.read(0x0220) & 0xFFFF) << 32 | await env.read(0x0224)


@cocotb.test()
async def test_clock_writes_while_servo_runs(dut):
    """With SERVO_CTRL bit 0 set, CLOCK_STATE follows the servo and host clock writes are ignored with bit 13."""
    env, model = await start(dut, 110)
    await env.write(pr.IRQ_ENABLE, pr.IRQ_IGNORED)
    model.write(pr.IRQ_ENABLE, pr.IRQ_IGNORED)
    await env.write(rm.IRQ_STATUS, 0x7FFF)
    model.write(rm.IRQ_STATUS, 0x7FFF)
    clock = (pr.CLOCK_STATE, pr.PHC_ADDEND_NS, pr.PHC_ADDEND_FRAC, pr.SERVO_STATE, pr.SERVO_ADDEND_HI,
             pr.SERVO_ADDEND_LO, rm.IRQ_STATUS)

    # servo off: the host owns the clock
    for offset, value in ((pr.CLOCK_STATE, 2), (pr.PHC_ADDEND_NS, 3), (pr.PHC_ADDEND_FRAC, 0x33333334)):
        await env.write(offset, value)
        model.write(offset, value)
    await expect_registers(env, model, clock, "servo disabled")

    # servo on, no source: FREE_RUN, CLOCK_STATE 0
    await env.write(pr.SERVO_CTRL, 1)
    model.write(pr.SERVO_CTRL, 1)
    await env.cycles(16)
    await expect_registers(env, model, clock, "servo enabled")
    for offset, value in ((pr.CLOCK_STATE, 1), (pr.CLOCK_STATE, 3), (pr.PHC_ADDEND_NS, 4),
                          (pr.PHC_ADDEND_FRAC, 0x12345678)):
        await env.write(offset, value)
        model.write(offset, value)
        await expect_registers(env, model, clock, "write %04X = %X with the servo enabled" % (offset, value))
        await RisingEdge(dut.clk)
        assert int(dut.irq.value) == int(model.irq()), "irq pin after an ignored write to %04X" % offset
        await env.write(rm.IRQ_STATUS, pr.IRQ_IGNORED)
        model.write(rm.IRQ_STATUS, pr.IRQ_IGNORED)
        await expect_registers(env, model, (rm.IRQ_STATUS,), "bit 13 cleared")

    # set and step ignored, latch still served
    await env.write(0x0204, 0)
    await env.write(0x0208, 1000)
    await env.write(0x020C, 0)
    for command in (0x1, 0x2):
        await env.write(rm.PHC_CMD, command)
        model.write(rm.PHC_CMD, command)
        await expect_registers(env, model, (rm.IRQ_STATUS,), "PHC_CMD %X with the servo enabled" % command)
        await env.write(rm.IRQ_STATUS, pr.IRQ_IGNORED)
        model.write(rm.IRQ_STATUS, pr.IRQ_IGNORED)
    seconds = await latched_seconds(env)
    assert seconds < 1000, "a set or step took effect while the servo ran: PHC at %d s" % seconds
    await expect_registers(env, model, (rm.IRQ_STATUS,), "latch with the servo enabled")

    # servo off again: a set takes effect
    await env.write(pr.SERVO_CTRL, 0)
    model.write(pr.SERVO_CTRL, 0)
    await env.write(rm.PHC_CMD, 0x1)
    model.write(rm.PHC_CMD, 0x1)
    await env.cycles(8)
    seconds = await latched_seconds(env)
    assert seconds == 1000, "PHC at %d s after a set with the servo disabled" % seconds
    await expect_registers(env, model, (pr.PHC_ADDEND_NS, pr.PHC_ADDEND_FRAC, rm.IRQ_STATUS), "servo disabled again")


# -----------------------------------------------------------------------------
# C header
# -----------------------------------------------------------------------------
def header_macros(path):
    """Macro names of the header, each with True when it takes arguments."""
    macros = {}
    with open(path) as handle:
        for line in handle:
            match = re.match(r"\s*#\s*define\s+(\w+)(\()?", line)
            if match:
                macros[match.group(1)] = bool(match.group(2))
    return macros


@cocotb.test()
async def test_c_header(dut):
    """The software header names every register of the map at its offset, the version, the interrupt mask and
    the reset value of PRP_CFG."""
    root = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
    include = os.path.join(root, "sw", "include")
    build = build_dir()
    checks = pr.header_names() + [("TM_VERSION_VALUE", pr.VERSION_VALUE), ("TM_IRQ_MASK", pr.IRQ_BITS),
                                  ("TM_PRP_CFG_RESET", pr.RW[rm.PRP_CFG][1])]
    macros = header_macros(os.path.join(include, "tm_hsr_regs.h"))

    # an indexed register needs a macro with arguments, a single one a plain macro
    missing, form, present = [], [], []
    for expression, want in checks:
        name = expression.split("(")[0]
        if name not in macros:
            missing.append(expression)
        elif macros[name] != ("(" in expression):
            form.append(expression)
        else:
            present.append((expression, want))

    source = os.path.join(build, "regmap_header_check.c")
    binary = os.path.join(build, "regmap_header_check")
    with open(source, "w") as handle:
        handle.write('#include <stdio.h>\n#include "tm_hsr_regs.h"\nint main(void) {\n')
        for expression, _ in present:
            handle.write('    printf("%%lu\\n", (unsigned long)(%s));\n' % expression)
        handle.write("    return 0;\n}\n")
    subprocess.run(["cc", "-std=c99", "-Wall", "-Werror", "-I", include, "-o", binary, source], check=True)
    values = [int(line) for line in subprocess.run([binary], check=True, capture_output=True,
                                                   text=True).stdout.split()]
    assert len(values) == len(present)
    wrong = ["%s is %#x, model %#x" % (expression, got, want)
             for (expression, want), got in zip(present, values) if got != want]
    dut._log.info("%d header names checked, %d found", len(checks), len(present))
    assert not missing and not form and not wrong, \
        "%d names missing (first %s), %d of the wrong form (%s), %d wrong (%s)" % (
            len(missing), missing[:6], len(form), form[:4], len(wrong), wrong[:4])
