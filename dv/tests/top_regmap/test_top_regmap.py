# =============================================================================
# test_top_regmap.py : release-2 register map at the top level
# =============================================================================
import os
import re
import subprocess

import cocotb
from cocotb.triggers import RisingEdge, Timer

import ptp_regs_model as pr
import regs_model as rm
import tm_topframes as tf
from ptp_regs_model import PtpRegsModel
from tm_env import TopEnv, build_dir
from tm_ring import CLOCK_STEPS

PEER = bytes.fromhex("02BB00000071")
PATTERNS = (0xFFFFFFFF, 0x5A5A5A5A, 0xA5A5A5A5, 0x00000000)
FOLLOW_UP = 8

# holes of the release-2 blocks that must read 0 and ignore writes
UNDEFINED = ([0x0238, 0x023C, 0x024C, 0x025C, 0x02C0, 0x02FC, 0x0308, 0x030C, 0x0328, 0x0408, 0x04FC,
              0x0580, 0x1628, 0x1658, 0x16FC, 0x1730, 0x173C, 0x1770, 0x17FC]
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
    """ID and VERSION read the release-2 values and ignore writes."""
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
    """Every read-write register keeps exactly its field bits, byte strobes honoured."""
    env, model = await start(dut, 103)
    wrong = []
    for offset in sorted(pr.RW):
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


@cocotb.test()
async def test_irq_peer_delay_restart_bits(dut):
    """Enabling an initiator from 0 restarts its filters: bit 7 or 8 set, PD_RESTART counted, W1C clears."""
    env, model = await start(dut, 106)
    await env.write(pr.IRQ_ENABLE, 0x3FF)
    model.write(pr.IRQ_ENABLE, 0x3FF)
    await env.write(rm.IRQ_STATUS, 1)
    model.write(rm.IRQ_STATUS, 1)

    # a write that leaves bit 1 set is no restart
    for port, bit in ((0, pr.IRQ_PD_FAULT_A), (1, pr.IRQ_PD_FAULT_B)):
        for value in (0x2, 0x2, 0x3, 0x0):
            await env.write(0x0500 + 0x40 * port, value)
            await env.cycles(16)
        model.irq_status |= bit
        model.count(pr.pd_counter_offset(port, 4))
        await expect_status(env, model, "initiator %d enabled" % port)
        for index in range(pr.PD_COUNTERS):
            offset = pr.pd_counter_offset(port, index)
            got = await read_counter(env, offset)
            want = model.counters[offset]
            assert got == want, "%s of port %d reads %d, model %d" % (pr.PD_COUNTER_NAMES[index], port, got, want)
    await env.write(rm.IRQ_STATUS, pr.IRQ_PD_FAULT_A)
    model.write(rm.IRQ_STATUS, pr.IRQ_PD_FAULT_A)
    await expect_status(env, model, "bit 7 cleared")
    await env.write(rm.IRQ_STATUS, pr.IRQ_PD_FAULT_B)
    model.write(rm.IRQ_STATUS, pr.IRQ_PD_FAULT_B)
    await expect_status(env, model, "bit 8 cleared")

    # enabled again from 0, a second restart
    await env.write(0x0500, 0x2)
    await env.cycles(16)
    await env.write(0x0500, 0x0)
    model.irq_status |= pr.IRQ_PD_FAULT_A
    model.count(pr.pd_counter_offset(0, 4))
    await expect_status(env, model, "initiator 0 enabled again")
    assert await read_counter(env, pr.pd_counter_offset(0, 4)) == 2, "PD_RESTART of ring A after two enables"
    assert await read_counter(env, pr.pd_counter_offset(1, 4)) == 1


@cocotb.test()
async def test_irq_orphan_bit(dut):
    """A Follow_Up forwarded ring to ring with no Sync is dropped, counted in ORPHAN of B and sets bit 9."""
    env, model = await start(dut, 107, configure=True)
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
    model.irq_status |= pr.IRQ_ORPHAN
    model.count(pr.orphan_offset(1))
    await expect_status(env, model, "orphan Follow_Up")
    for egress in range(2):
        for offset in (pr.orphan_offset(egress), pr.replace_offset(egress)):
            got = await read_counter(env, offset)
            assert got == model.counters[offset], "counter %04X reads %d, model %d" % (offset, got,
                                                                                     model.counters[offset])
    env.collect()
    assert not env.rings[1].received, "the orphan Follow_Up left ring B"
    await env.write(rm.IRQ_STATUS, pr.IRQ_ORPHAN)
    model.write(rm.IRQ_STATUS, pr.IRQ_ORPHAN)
    await expect_status(env, model, "bit 9 cleared")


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
    """The software header names every register of the map at its offset, and the release-2 values."""
    root = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
    include = os.path.join(root, "sw", "include")
    build = build_dir()
    checks = pr.header_names() + [("TM_VERSION_VALUE", pr.VERSION_VALUE), ("TM_IRQ_MASK", pr.IRQ_BITS)]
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
