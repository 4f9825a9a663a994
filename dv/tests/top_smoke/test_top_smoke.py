# =============================================================================
# test_top_smoke.py : frames through the top level, end to end
# =============================================================================

import struct

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, with_timeout

from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiStreamBus, AxiStreamFrame, AxiStreamSink, AxiStreamSource
from cocotbext.eth import XgmiiFrame, XgmiiSink, XgmiiSource

import regs_model as rm
from tm_clock import start_clock

CLOCK_NS = 3.2
INIT_LIMIT = 4096
ETYPE_HSR = 0x892F
ETYPE_GOOSE = 0x88B8
XGMII_START = 0xFB

OWN_MAC = bytes.fromhex("020000000001")
GROUP = bytes.fromhex("01154e000100")
SOURCE_RING = bytes.fromhex("020000000011")
SOURCE_FABRIC = bytes.fromhex("020000000022")


# -----------------------------------------------------------------------------
# Frames
# -----------------------------------------------------------------------------
def hsr_frame(dst, src, path, seq, etype, payload):
    size = 6 + len(payload)
    return dst + src + struct.pack("!HHHH", ETYPE_HSR, (path << 12) | size, seq, etype) + payload


def plain_frame(dst, src, etype, payload):
    return dst + src + struct.pack("!H", etype) + payload


def hsr_fields(frame):
    etype, path_size, seq = struct.unpack("!HHH", frame[12:18])
    return etype, path_size >> 12, path_size & 0xFFF, seq


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------
class Bench:
    def __init__(self, dut):
        self.dut = dut
        start_clock(dut.clk, CLOCK_NS, "ns")
        self.ring_a_in = XgmiiSource(dut.xgmii_a_rxd, dut.xgmii_a_rxc, dut.clk, dut.rst)
        self.ring_b_in = XgmiiSource(dut.xgmii_b_rxd, dut.xgmii_b_rxc, dut.clk, dut.rst)
        for source in (self.ring_a_in, self.ring_b_in):
            source.enable_dic = False
        self.ring_a_out = XgmiiSink(dut.xgmii_a_txd, dut.xgmii_a_txc, dut.clk, dut.rst)
        self.ring_b_out = XgmiiSink(dut.xgmii_b_txd, dut.xgmii_b_txc, dut.clk, dut.rst)
        self.il_in = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_il"), dut.clk, dut.rst)
        self.il_out = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_il"), dut.clk, dut.rst)
        self.host_in = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_host"), dut.clk, dut.rst)
        self.host_out = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_host"), dut.clk, dut.rst)
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst)
        dut.pps_in.value = 0
        dut.event_in.value = 0
        self.cycle = 0
        self.starts = {"a_in": [], "b_out": [], "il_out": []}
        cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            if int(dut.rst.value):
                continue
            if int(dut.xgmii_a_rxc.value) & 1 and int(dut.xgmii_a_rxd.value) & 0xFF == XGMII_START:
                self.starts["a_in"].append(self.cycle)
            if int(dut.xgmii_b_txc.value) & 1 and int(dut.xgmii_b_txd.value) & 0xFF == XGMII_START:
                self.starts["b_out"].append(self.cycle)
            if int(dut.m_il_tvalid.value) and int(dut.m_il_tuser.value) & 1 and int(dut.m_il_tready.value):
                self.starts["il_out"].append(self.cycle)

    async def reset(self):
        self.dut.rst.value = 1
        await ClockCycles(self.dut.clk, 8)
        self.dut.rst.value = 0

    async def read(self, address):
        return int.from_bytes(bytes((await self.axil.read(address, 4)).data), "little")

    async def write(self, address, value):
        await self.axil.write(address, value.to_bytes(4, "little"))

    async def wait_init(self):
        for _ in range(INIT_LIMIT // 16 + 4):
            if await self.read(rm.STATUS) & 1:
                return
            await ClockCycles(self.dut.clk, 16)
        raise AssertionError("initialization not done within %d cycles" % INIT_LIMIT)

    async def configure(self):
        await self.write(0x0010, int.from_bytes(OWN_MAC[2:], "big"))
        await self.write(0x0014, int.from_bytes(OWN_MAC[:2], "big"))
        await self.write(0x000C, 0xF)

    async def counter(self, name):
        return await self.read(rm.counter_offsets()[name])


async def recv(sink, cycles=3000):
    return await with_timeout(sink.recv(), cycles * CLOCK_NS, "ns")


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_registers_after_reset(dut):
    """The register port answers from the first cycle after reset and init completes."""
    bench = Bench(dut)
    await bench.reset()
    assert await bench.read(rm.ID) == 0x544D4852
    assert await bench.read(rm.VERSION) == rm.VERSION_VALUE
    await bench.wait_init()
    status = await bench.read(rm.IRQ_STATUS)
    assert status & rm.IRQ_INIT, "init-done interrupt bit not set (%02X)" % status


@cocotb.test()
async def test_ring_to_ring_and_interlink(dut):
    """An HSR multicast frame from ring A goes on to ring B and, untagged, to the interlink."""
    bench = Bench(dut)
    await bench.reset()
    await bench.wait_init()
    await bench.configure()
    payload = bytes(range(60))
    frame = hsr_frame(GROUP, SOURCE_RING, 0, 0x1234, ETYPE_GOOSE, payload)
    await bench.ring_a_in.send(XgmiiFrame.from_payload(frame))

    forwarded = await recv(bench.ring_b_out)
    assert forwarded.check_fcs(), "bad FCS on ring B"
    assert forwarded.get_payload() == frame, "ring B frame differs"

    delivered = await recv(bench.il_out)
    assert bytes(delivered.tdata) == plain_frame(GROUP, SOURCE_RING, ETYPE_GOOSE, payload), "interlink frame differs"

    start = bench.starts["a_in"][0]
    dut._log.info("latency ring A to ring B: %d cycles, ring A to interlink: %d cycles",
                  bench.starts["b_out"][0] - start, bench.starts["il_out"][0] - start)
    assert await bench.counter("RX_0") == 1
    assert await bench.counter("TX_1") == 1
    assert await bench.counter("TX_2") == 1
    assert await bench.counter("UNIQUE_0") == 1


@cocotb.test()
async def test_interlink_to_rings(dut):
    """An interlink frame leaves both ring ports with an HSR tag and one sequence number."""
    bench = Bench(dut)
    await bench.reset()
    await bench.wait_init()
    await bench.configure()
    payload = bytes((7 * index) & 0xFF for index in range(50))
    frame = plain_frame(GROUP, SOURCE_FABRIC, ETYPE_GOOSE, payload)
    users = [1] * 4 + [0] * (len(frame) - 4)
    await bench.il_in.send(AxiStreamFrame(frame, tuser=users))

    copies = {}
    for name, sink in (("a", bench.ring_a_out), ("b", bench.ring_b_out)):
        got = await recv(sink)
        assert got.check_fcs(), "bad FCS on ring %s" % name
        copies[name] = got.get_payload()
    for path, name in ((0, "a"), (1, "b")):
        data = copies[name]
        etype, got_path, size, _ = hsr_fields(data)
        assert etype == ETYPE_HSR and got_path == path, "ring %s tag %04X path %d" % (name, etype, got_path)
        assert size == 6 + len(payload), "ring %s LSDU size %d" % (name, size)
        assert data[:12] == frame[:12] and data[18:] == frame[12:], "ring %s frame body differs" % name
    assert hsr_fields(copies["a"])[3] == hsr_fields(copies["b"])[3], "sequence numbers differ"
    assert await bench.counter("RX_2") == 1
    assert await bench.counter("TX_0") == 1
    assert await bench.counter("TX_1") == 1
