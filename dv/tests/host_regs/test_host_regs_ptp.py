# =============================================================================
# test_host_regs_ptp.py : capture, peer-delay and clock registers
# =============================================================================
import random
from collections import deque

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

import regs_model as rm
from test_host_regs import RegsModel, master, read, start, write


class CaptureFifos:
    """The PHC's capture FIFOs as the register block sees them: count and head
    registered, a pop takes effect at the clock edge that samples it and is
    ignored when the FIFO is empty."""

    def __init__(self, dut, stale=None):
        self.dut = dut
        self.stale = stale
        self.entries = [deque() for _ in range(rm.CAPTURE_INPUTS)]
        self.arriving = []
        self.pops = [0] * rm.CAPTURE_INPUTS
        self.pop_cycles = 0
        cocotb.start_soon(self.run())

    def push(self, index, time):
        self.arriving.append((index, time))

    async def run(self):
        dut = self.dut
        while True:
            await ReadOnly()
            pop = int(dut.cap_pop.value)
            assert bin(pop).count("1") <= 1, "pops %s in one cycle" % bin(pop)
            await RisingEdge(dut.clk)
            if pop:
                self.pop_cycles += 1
            for index in range(rm.CAPTURE_INPUTS):
                if pop >> index & 1 and self.entries[index]:
                    self.entries[index].popleft()
                    self.pops[index] += 1
            for index, time in self.arriving:
                self.entries[index].append(time)
            self.arriving = []
            count = 0
            head = 0
            for index in range(rm.CAPTURE_INPUTS):
                count |= len(self.entries[index]) << (3 * index)
                if self.entries[index]:
                    head |= self.entries[index][0] << (96 * index)
                elif self.stale:
                    head |= self.stale[index] << (96 * index)
            dut.cap_count.value = count
            dut.cap_head.value = head


async def check(axil, model, offset, note=""):
    got = await read(axil, offset)
    want = model.read(offset)
    assert got == want, "%s offset %04X read %08X, model %08X" % (note, offset, got, want)
    return got


@cocotb.test()
async def test_capture_reads(dut):
    """Capture fields read whole in any order and interleaved across inputs; EVT_FRAC pops, nothing else does."""
    await start(dut)
    axil = master(dut)
    model = RegsModel()
    fifos = CaptureFifos(dut)
    rng = random.Random(61)

    # an empty FIFO: every field 0, an EVT_FRAC read pops nothing
    for index in range(rm.CAPTURE_INPUTS):
        for field in range(5):
            assert await check(axil, model, rm.evt_offset(index, field)) == 0
    await ClockCycles(dut.clk, 2)
    assert fifos.pops == [0, 0, 0] and fifos.pop_cycles == 3

    for _ in range(6):
        # fill each input with up to four captures
        for index in range(rm.CAPTURE_INPUTS):
            for _ in range(rng.randint(0, 4 - len(model.captures[index]))):
                time = rng.getrandbits(96)
                fifos.push(index, time)
                model.capture(index, time)
        await ClockCycles(dut.clk, 2)
        for index in range(rm.CAPTURE_INPUTS):
            await check(axil, model, rm.evt_offset(index, 0), "info")

        # fields of all inputs in a random interleaving, each input's FRAC last
        pending = {index: rng.sample(range(4), 4) + [4] for index in range(rm.CAPTURE_INPUTS)
                   if model.captures[index]}
        while pending:
            index = rng.choice(sorted(pending))
            field = pending[index].pop(0)
            if not pending[index]:
                del pending[index]
            await check(axil, model, rm.evt_offset(index, field), "input %d field %d" % (index, field))
        await ClockCycles(dut.clk, 2)
        assert [len(entries) for entries in fifos.entries] == [len(entries) for entries in model.captures]

        # repeated head reads leave the head in place
        for index in range(rm.CAPTURE_INPUTS):
            for field in (3, 1, 3, 2, 0):
                await check(axil, model, rm.evt_offset(index, field), "repeat")

    # drain
    for index in range(rm.CAPTURE_INPUTS):
        while model.captures[index]:
            await check(axil, model, rm.evt_offset(index, 4), "drain")
    await ClockCycles(dut.clk, 2)
    assert all(not entries for entries in fifos.entries)


@cocotb.test()
async def test_capture_empty_reads_zero(dut):
    """An empty FIFO reads 0 in every field, though its head still shows an old entry."""
    await start(dut)
    axil = master(dut)
    model = RegsModel()
    rng = random.Random(64)

    # A FIFO in RAM keeps showing the entry at its read pointer after the last pop.
    stale = [rng.getrandbits(96) | 1 << 95 for _ in range(rm.CAPTURE_INPUTS)]
    fifos = CaptureFifos(dut, stale)
    for _ in range(5):
        for index in range(rm.CAPTURE_INPUTS):
            for field in rng.sample(range(5), 5):
                assert await check(axil, model, rm.evt_offset(index, field), "empty") == 0
        for index in range(rm.CAPTURE_INPUTS):
            for _ in range(rng.randint(1, 4)):
                time = rng.getrandbits(96)
                fifos.push(index, time)
                model.capture(index, time)
                stale[index] = time
        await ClockCycles(dut.clk, 2)
        for index in range(rm.CAPTURE_INPUTS):
            while model.captures[index]:
                for field in range(5):
                    await check(axil, model, rm.evt_offset(index, field), "input %d field %d" % (index, field))
        await ClockCycles(dut.clk, 2)
        assert all(not entries for entries in fifos.entries)


@cocotb.test()
async def test_peer_delay_status(dut):
    """PD_STATUS, PD_DELAY and PD_NRR of each port follow the peer-delay engine's outputs."""
    await start(dut)
    axil = master(dut)
    model = RegsModel()
    rng = random.Random(62)
    for _ in range(8):
        delay = [rng.getrandbits(32) for _ in range(rm.RING_PORTS)]
        nrr = [rng.getrandbits(32) for _ in range(rm.RING_PORTS)]
        valid = [rng.getrandbits(3) for _ in range(rm.RING_PORTS)]
        dut.pd_delay.value = delay[0] | delay[1] << 32
        dut.pd_nrr.value = nrr[0] | nrr[1] << 32
        dut.pd_delay_valid.value = (valid[0] & 1) | (valid[1] & 1) << 1
        dut.pd_nrr_valid.value = (valid[0] >> 1 & 1) | (valid[1] >> 1 & 1) << 1
        dut.pd_pending.value = (valid[0] >> 2) | (valid[1] >> 2) << 1
        model.pd_delay, model.pd_nrr, model.pd_status = delay, nrr, valid
        await RisingEdge(dut.clk)
        for port in range(rm.RING_PORTS):
            for field in (5, 6, 7):
                await check(axil, model, rm.pd_offset(port, field))


@cocotb.test()
async def test_peer_delay_restart(dut):
    """pd_restart pulses for one cycle on every write to a port's latency or asymmetry register, whatever its strobes."""
    await start(dut)
    axil = master(dut)
    model = RegsModel()
    rng = random.Random(63)
    pulses = [0, 0]
    pulse_cycles = []

    async def watch():
        cycle = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle += 1
            value = int(dut.pd_restart.value)
            for port in range(rm.RING_PORTS):
                pulses[port] += value >> port & 1
            if value:
                pulse_cycles.append(cycle)

    cocotb.start_soon(watch())
    targets = [0x0180, 0x0184, 0x0188, 0x0190, 0x0194, 0x0198, 0x0500, 0x0540, 0x000C, 0x0248, 0x018C]
    for _ in range(80):
        offset = rng.choice(targets)
        value = rng.getrandbits(32)
        strb = rng.choice([0xF, 0x1, 0x8, 0x6])
        await write(axil, offset, value, strb)
        model.write(offset, value, strb)
    await ClockCycles(dut.clk, 3)
    assert pulses == model.pd_restarts, "restart pulses %s, model %s" % (pulses, model.pd_restarts)
    assert all(later - earlier >= 2 for earlier, later in zip(pulse_cycles, pulse_cycles[1:])), \
        "restart pulse longer than one cycle"
    for offset in (0x0188, 0x0198):
        await check(axil, model, offset)


@cocotb.test()
async def test_interrupt_bits_5_to_9(dut):
    """Capture-ready level, capture overflow, peer-delay faults per port and orphan Follow_Ups."""
    await start(dut)
    axil = master(dut)
    model = RegsModel()
    fifos = CaptureFifos(dut)
    await write(axil, 0x0304, 0x3E0)
    model.write(0x0304, 0x3E0)

    async def pulse(name, value):
        getattr(dut, name).value = value
        await RisingEdge(dut.clk)
        getattr(dut, name).value = 0
        await ClockCycles(dut.clk, 2)

    async def status(note):
        got = await check(axil, model, rm.IRQ_STATUS, note)
        await ClockCycles(dut.clk, 2)
        want_irq = int(bool(got & model.read(0x0304)))
        assert int(dut.irq.value) == want_irq, "%s: irq %d with status %03X" % (note, int(dut.irq.value), got)
        return got

    async def clear(bits):
        await write(axil, rm.IRQ_STATUS, bits)
        model.write(rm.IRQ_STATUS, bits)

    # bit 5 follows the capture FIFOs
    fifos.push(2, 0x1234)
    model.capture(2, 0x1234)
    await ClockCycles(dut.clk, 3)
    assert await status("capture queued") == rm.IRQ_CAP_READY
    await clear(rm.IRQ_CAP_READY)
    assert await status("cleared while queued") == rm.IRQ_CAP_READY
    await check(axil, model, rm.evt_offset(2, 4))
    await ClockCycles(dut.clk, 2)
    await clear(rm.IRQ_CAP_READY)
    assert await status("cleared when empty") == 0

    # bits 6 to 9, each event alone, with the replacement and answered counters raising none
    await pulse("ev_replace", 0b11)
    await pulse("ev_pd", 1 << 5 | 1 << 11)
    for port in range(rm.RING_PORTS):
        model.replace(port)
        model.pd_event(port, 5)
    assert await status("replace and answered") == 0
    cases = [("ev_cap_overflow", 0b100, lambda: model.capture_overflow(2)),
             ("ev_pd", 1 << 0, lambda: model.pd_event(0, 0)),
             ("ev_pd", 1 << 3, lambda: model.pd_event(0, 3)),
             ("ev_pd", 1 << (6 + 1), lambda: model.pd_event(1, 1)),
             ("ev_pd", 1 << (6 + 2), lambda: model.pd_event(1, 2)),
             ("ev_pd", 1 << (6 + 4), lambda: model.pd_event(1, 4)),
             ("ev_orphan", 0b10, lambda: model.orphan(1)),
             ("ev_orphan", 0b01, lambda: model.orphan(0))]
    for name, value, event in cases:
        await pulse(name, value)
        event()
        got = await status("%s %s" % (name, bin(value)))
        assert got
        await clear(got)
        assert await status("cleared") == 0

    # an event in the cycle of the clearing write leaves its bit set
    await pulse("ev_orphan", 0b01)
    model.orphan(0)
    dut.s_axil_awaddr.value = rm.IRQ_STATUS
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wdata.value = rm.IRQ_ORPHAN
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_wvalid.value = 1
    await RisingEdge(dut.clk)
    dut.s_axil_awvalid.value = 0
    dut.s_axil_wvalid.value = 0
    dut.ev_orphan.value = 0b10
    await RisingEdge(dut.clk)
    dut.ev_orphan.value = 0
    await ClockCycles(dut.clk, 4)
    model.write(rm.IRQ_STATUS, rm.IRQ_ORPHAN)
    model.orphan(1)
    assert await status("event with the clear") == rm.IRQ_ORPHAN
    for name in ("ORPHAN_0", "ORPHAN_1", "REPLACE_0", "REPLACE_1", "EVT_OVF_2", "PD_LOST_0", "PD_BUSY_0",
                 "PD_DOUBLE_1", "PD_BOUND_1", "PD_RESTART_1", "PD_ANSWERED_0", "PD_ANSWERED_1"):
        await check(axil, model, rm.counter_offsets()[name], name)
