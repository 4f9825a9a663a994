# =============================================================================
# test_host_regs_irq.py : timestamp interrupt bits raised and cleared
# =============================================================================
import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

import regs_model as rm
from test_host_regs import master, read, start, write

IRQ_ENABLE = 0x0304


async def push(dut, model, rng, port):
    tag = rng.getrandbits(8)
    time = rng.getrandbits(96)
    dut.ts_valid.value = 1 << port
    dut.ts_tag.value = (tag | (1 << 8)) << (9 * port)
    dut.ts_time.value = time << (96 * port)
    await RisingEdge(dut.clk)
    dut.ts_valid.value = 0
    model.timestamp(port, 1, tag, time)


async def check_status(axil, model, note):
    got = await read(axil, rm.IRQ_STATUS)
    want = model.read(rm.IRQ_STATUS)
    assert got == want, "%s: IRQ_STATUS %02X, model %02X" % (note, got, want)
    return got


@cocotb.test()
async def test_timestamp_bits_cleared(dut):
    """FIFO-ready bit survives a clear until the FIFO is empty, overflow bit clears at once."""
    await start(dut)
    axil = master(dut)
    model = rm.RegsModel()
    rng = random.Random(53)
    await write(axil, IRQ_ENABLE, rm.IRQ_TS_READY | rm.IRQ_TS_OVERFLOW)
    model.write(IRQ_ENABLE, rm.IRQ_TS_READY | rm.IRQ_TS_OVERFLOW)

    # one entry: the level bit stays set through a clear while the entry waits
    await push(dut, model, rng, 0)
    await ClockCycles(dut.clk, 2)
    await check_status(axil, model, "one entry")
    await write(axil, rm.IRQ_STATUS, rm.IRQ_TS_READY)
    model.write(rm.IRQ_STATUS, rm.IRQ_TS_READY)
    status = await check_status(axil, model, "clear with an entry")
    assert status & rm.IRQ_TS_READY and int(dut.irq.value)

    # pop the entry, then the clear takes
    for offset in (rm.TS_INFO, rm.TS_SEC_HI, rm.TS_SEC_LO, rm.TS_NS, rm.TS_FRAC):
        assert await read(axil, offset) == model.read(offset)
    await write(axil, rm.IRQ_STATUS, rm.IRQ_TS_READY)
    model.write(rm.IRQ_STATUS, rm.IRQ_TS_READY)
    status = await check_status(axil, model, "clear after the pop")
    assert not status & rm.IRQ_TS_READY
    await ClockCycles(dut.clk, 2)
    assert not int(dut.irq.value)

    # overflow: 17 entries, then both bits cleared with the FIFO drained
    for index in range(17):
        await push(dut, model, rng, index % 2)
    await ClockCycles(dut.clk, 2)
    status = await check_status(axil, model, "overflow")
    assert status & rm.IRQ_TS_OVERFLOW
    await write(axil, rm.IRQ_STATUS, rm.IRQ_TS_OVERFLOW)
    model.write(rm.IRQ_STATUS, rm.IRQ_TS_OVERFLOW)
    status = await check_status(axil, model, "overflow cleared")
    assert not status & rm.IRQ_TS_OVERFLOW and status & rm.IRQ_TS_READY
    while model.fifo:
        for offset in (rm.TS_INFO, rm.TS_FRAC):
            assert await read(axil, offset) == model.read(offset)
    await write(axil, rm.IRQ_STATUS, rm.IRQ_TS_READY)
    model.write(rm.IRQ_STATUS, rm.IRQ_TS_READY)
    assert await check_status(axil, model, "drained and cleared") == 0
