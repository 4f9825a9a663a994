# =============================================================================
# sup_bench.py : supervision unit bench, drivers, monitors and decoding
# =============================================================================
"""Drives the two receive streams, the learn offers, the register bus and the
host stream, takes the multiplexer's output and counts every event pulse."""

import os
import random
import struct
import subprocess
import tempfile

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from scapy.all import Raw, wrpcap

import hsr_frames as hf
import sup_ref as ref
from tm_clock import start_clock

OWN_MAC = 0x02AABB0000F1
SUP_CLASS = 5

# registers
SUP_CTRL = 0x0900
SUP_INTERVAL = 0x0904
SUP_UNIT = 0x0908
SUP_FORGET = 0x090C
SUP_BREAK = 0x0910
SUP_SWEEP = 0x0914
NODE_INDEX = 0x0918
NODE_INFO = 0x091C
NODE_MAC_LO = 0x0920
NODE_SEEN = 0x0924
NODE_COUNT = 0x0928
SUP_STATUS = 0x092C
SUP_TIME = 0x0930
SUP_SEQ = 0x0934

RESET_VALUES = {
    SUP_CTRL: 0,
    SUP_INTERVAL: 0x2540BE40,
    SUP_UNIT: 0x00098968,
    SUP_FORGET: 0x00007530,
    SUP_BREAK: 0x00000BB8,
    SUP_SWEEP: 0x00010000,
    NODE_INDEX: 0,
    NODE_INFO: 0,
    NODE_MAC_LO: 0,
    NODE_SEEN: 0,
    NODE_COUNT: 0,
    SUP_STATUS: 0,
    SUP_TIME: 0,
    SUP_SEQ: 0,
}

# supervision counters, section 4.16
EVENTS = ("sup_tx", "sup_rx", "malformed", "node_full", "ring_break", "learn_drop")

# frame gap on the stream: a 64-byte frame takes 21 cycles on XGMII
LINE_GAP = 6

TSHARK_FIELDS = [
    "eth.dst",
    "eth.src",
    "eth.type",
    "hsr.sequence_nr",
    "hsr_prp_supervision.path",
    "hsr_prp_supervision.version",
    "hsr_prp_supervision.supervision_seqno",
    "hsr_prp_supervision.tlv.type",
    "hsr_prp_supervision.tlv.length",
    "hsr_prp_supervision.source_mac_address",
    "hsr_prp_supervision.red_box_mac_address",
]


def decode(frames, build_dir=None):
    """tshark's supervision fields of each frame, every occurrence of a TLV field."""
    handle, path = tempfile.mkstemp(suffix=".pcap", dir=build_dir)
    os.close(handle)
    names = TSHARK_FIELDS + ["frame.protocols", "_ws.expert.message"]
    try:
        wrpcap(path, [Raw(f) for f in frames], linktype=1)
        args = ["tshark", "-r", path, "-T", "fields", "-E", "separator=|", "-E", "occurrence=a",
                "-E", "aggregator=,"]
        for name in names:
            args += ["-e", name]
        text = subprocess.run(args, capture_output=True, text=True, check=True).stdout
    finally:
        os.unlink(path)
    rows = [dict(zip(names, line.split("|"))) for line in text.splitlines()]
    if len(rows) != len(frames):
        raise RuntimeError("tshark decoded %d of %d frames" % (len(rows), len(frames)))
    return rows


def padded(frame):
    return frame + bytes(max(0, hf.MIN_FRAME - len(frame)))


# -----------------------------------------------------------------------------
# Received frames
# -----------------------------------------------------------------------------
def rx_sup_frame(announced, seq=1, tlv_type=ref.TLV_HSR, tlv_length=6, version=1, vlan=False,
                 hsr=True, path=0, src=0x02000000C001, dest_byte=0, truncate=None):
    """A supervision frame as a ring port receives it, FCS stripped."""
    body = struct.pack(">HH", (path << 12) | version, seq)
    body += bytes([tlv_type, tlv_length]) + announced.to_bytes(6, "big") + bytes([0, 0])
    da = "01:15:4e:00:01:%02x" % dest_byte
    sa = ":".join("%02x" % b for b in src.to_bytes(6, "big"))
    frame = hf.build_frame(da, sa, body, ether_type=ref.ETYPE_SUP,
                           vlan=(0, 7) if vlan else None, hsr=(path, seq) if hsr else None)
    if truncate is not None:
        frame = frame[:truncate]
    return frame


class Bench:
    def __init__(self, dut, seed=1, ready_prob=1.0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ready_prob = ready_prob
        self.cycle = 0
        self.counts = {name: 0 for name in EVENTS}
        self.irq_ring_break = 0
        self.irq_node_full = 0
        self.frames = []
        self.host_sent = []
        self.rx_state = [(0, 0, 0, 0, 0, 0), (0, 0, 0, 0, 0, 0)]
        self.errors = []
        self.mode = ref.MODE_DANH
        self.unit = RESET_VALUES[SUP_UNIT]

    # -------------------------------------------------------------------------
    # Start, reset and time
    # -------------------------------------------------------------------------
    async def start(self, mode=ref.MODE_DANH, reset=True, unit=None):
        dut = self.dut
        start_clock(dut.clk, 3200, "ps")
        dut.rst.value = 1
        dut.reg_wr_valid.value = 0
        dut.reg_wr_addr.value = 0
        dut.reg_wr_data.value = 0
        dut.reg_wr_strb.value = 0
        dut.reg_rd_valid.value = 0
        dut.reg_rd_addr.value = 0
        dut.cfg_mode.value = mode
        dut.cfg_own_mac.value = OWN_MAC
        dut.cfg_sup_class.value = SUP_CLASS
        dut.cfg_il_enable.value = 1
        dut.cfg_host_enable.value = 1
        dut.sweep_start.value = 0
        dut.rx_valid.value = 0
        dut.rx_data.value = 0
        dut.rx_keep.value = 0
        dut.rx_sof.value = 0
        dut.rx_eof.value = 0
        dut.rx_status.value = 0
        dut.learn_valid.value = 0
        dut.learn_mac.value = 0
        dut.s_host_tdata.value = 0
        dut.s_host_tkeep.value = 0
        dut.s_host_tlast.value = 0
        dut.s_host_tuser.value = 0
        dut.s_host_tvalid.value = 0
        dut.m_tready.value = 0
        self.mode = mode
        cocotb.start_soon(self._counter())
        cocotb.start_soon(self._monitor())
        cocotb.start_soon(self._ready())
        if reset:
            await self.restart(mode, unit)

    async def restart(self, mode=ref.MODE_DANH, unit=None):
        """Reset with a new mode, the time unit set in the first cycles after it."""
        self.dut.cfg_mode.value = mode
        self.mode = mode
        await self.reset()
        self.frames = []
        self.counts = {name: 0 for name in EVENTS}
        self.irq_ring_break = 0
        self.irq_node_full = 0
        if unit is not None:
            await self.write(SUP_UNIT, unit)

    async def reset(self, cycles=4):
        self.dut.rst.value = 1
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
        self.dut.rst.value = 0
        self.cycle = 0
        self.unit = RESET_VALUES[SUP_UNIT]

    async def _counter(self):
        """Cycle count from the first edge after reset and event pulses."""
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if int(dut.rst.value):
                continue
            events = int(dut.ev_count.value)
            for bit, name in enumerate(EVENTS):
                if events >> bit & 1:
                    self.counts[name] += 1
            self.irq_ring_break += int(dut.ev_ring_break.value)
            self.irq_node_full += int(dut.ev_node_full.value)
            self.cycle += 1

    def now(self, cycle=None):
        """SUP_TIME as the reference computes it, for a unit set before the first tick."""
        cycle = self.cycle if cycle is None else cycle
        return (cycle // self.unit) & ref.MASK16

    async def mid_unit(self, low=16, high=200):
        """Wait for a cycle well inside a time unit."""
        while not (low <= self.cycle % self.unit <= self.unit - high):
            await FallingEdge(self.dut.clk)

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def init_done(self, limit=4096):
        for _ in range(limit):
            await FallingEdge(self.dut.clk)
            if int(self.dut.init_done.value):
                return
        raise AssertionError("init_done not high within %d cycles" % limit)

    # -------------------------------------------------------------------------
    # Register bus
    # -------------------------------------------------------------------------
    async def write(self, addr, data, strb=0xF):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.reg_wr_valid.value = 1
        dut.reg_wr_addr.value = addr
        dut.reg_wr_data.value = data
        dut.reg_wr_strb.value = strb
        await FallingEdge(dut.clk)
        dut.reg_wr_valid.value = 0
        if addr == SUP_UNIT and strb == 0xF:
            self.unit = max(1, data & 0xFFFFFF)

    async def read(self, addr):
        """One read, answered in the cycle it is offered."""
        dut = self.dut
        dut.reg_rd_valid.value = 1
        dut.reg_rd_addr.value = addr
        await ReadOnly()
        hit = int(dut.reg_rd_hit.value)
        data = int(dut.reg_rd_data.value)
        await FallingEdge(dut.clk)
        dut.reg_rd_valid.value = 0
        return hit, data

    async def read_value(self, addr):
        hit, data = await self.read(addr)
        assert hit, "register %04x not answered" % addr
        return data

    async def node(self, index, limit=64):
        """Entry fields through the read window: mac, valid, proxy, one path, seen A, seen B."""
        await self.write(NODE_INDEX, index)
        for waited in range(limit + 1):
            info = await self.read_value(NODE_INFO)
            if info >> 31:
                break
        else:
            raise AssertionError("NODE_INFO not latched within %d cycles of the write" % limit)
        mac_lo = await self.read_value(NODE_MAC_LO)
        seen = await self.read_value(NODE_SEEN)
        return {
            "mac": ((info & 0xFFFF) << 32) | mac_lo,
            "valid": bool(info >> 16 & 1),
            "proxy": bool(info >> 17 & 1),
            "one_path": bool(info >> 18 & 1),
            "seen": (seen & 0xFFFF, seen >> 16),
            "waited": waited,
        }

    async def table(self):
        entries = {}
        for index in range(256):
            entry = await self.node(index)
            if entry["valid"]:
                entries[index] = entry
        return entries

    async def compare_table(self, model, seen=True, sets=None):
        """Every way of the given sets (all by default) read back against the reference."""
        if sets is None:
            entries = await self.table()
            sets = range(ref.SETS)
        else:
            entries = {}
            for index in sets:
                for way in range(ref.WAYS):
                    entry = await self.node(index * 4 + way)
                    if entry["valid"]:
                        entries[index * 4 + way] = entry
        for index in sets:
            for way in range(ref.WAYS):
                expect = model.sets[index][way]
                got = entries.get(index * 4 + way)
                where = "set %d way %d" % (index, way)
                if expect is None:
                    assert got is None, "%s holds %012x, reference has it free" % (where, got["mac"])
                    continue
                assert got is not None, "%s free, reference holds %012x" % (where, expect.mac)
                assert got["mac"] == expect.mac, "%s mac %012x, reference %012x" % (where, got["mac"], expect.mac)
                assert got["proxy"] == expect.proxy, "%s proxy %d" % (where, got["proxy"])
                assert got["one_path"] == expect.one_path, "%s one-path %d" % (where, got["one_path"])
                if seen:
                    assert got["seen"] == tuple(expect.seen), "%s seen %s, reference %s" % (
                        where, got["seen"], expect.seen)
        count = await self.read_value(NODE_COUNT)
        assert count == model.count(), "NODE_COUNT %d, reference %d" % (count, model.count())

    # -------------------------------------------------------------------------
    # Receive streams
    # -------------------------------------------------------------------------
    def _beats(self, frame):
        beats = []
        for offset in range(0, len(frame), 4):
            chunk = frame[offset:offset + 4]
            keep = (1 << len(chunk)) - 1
            beats.append((int.from_bytes(chunk.ljust(4, b"\0"), "little"), keep))
        return beats

    def _set_port(self, port, fields):
        """Both ports share each vector, so the bench keeps them and writes them whole."""
        self.rx_state[port] = fields
        widths = (1, 32, 4, 1, 1, 5)
        vectors = [0] * 6
        for lane, state in enumerate(self.rx_state):
            for n, width in enumerate(widths):
                vectors[n] |= (state[n] & ((1 << width) - 1)) << (lane * width)
        dut = self.dut
        dut.rx_valid.value, dut.rx_data.value, dut.rx_keep.value = vectors[0], vectors[1], vectors[2]
        dut.rx_sof.value, dut.rx_eof.value, dut.rx_status.value = vectors[3], vectors[4], vectors[5]

    async def send_frames(self, port_frames, gap=LINE_GAP, status=None):
        if not port_frames:
            return
        """Frames on one or both ports, beat by beat, lined up to end together
        when the lists are of equal lengths. port_frames is {port: [frame, ..]}."""
        status = status or {}
        schedules = {}
        for port, frames in port_frames.items():
            beats = []
            for n, frame in enumerate(frames):
                words = self._beats(frame)
                stat = status.get((port, n), 0)
                for k, (data, keep) in enumerate(words):
                    last = k == len(words) - 1
                    beats.append((1, data, keep, int(k == 0), int(last), stat if last else 0))
                beats += [(0, 0, 0, 0, 0, 0)] * gap
            schedules[port] = beats
        longest = max(len(b) for b in schedules.values())
        for port in schedules:
            pad = longest - len(schedules[port])
            schedules[port] = [(0, 0, 0, 0, 0, 0)] * pad + schedules[port]
        for step in range(longest):
            await FallingEdge(self.dut.clk)
            for port, beats in schedules.items():
                self._set_port(port, beats[step])
        await FallingEdge(self.dut.clk)
        for port in schedules:
            self._set_port(port, (0, 0, 0, 0, 0, 0))

    async def learn(self, mac):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.learn_valid.value = 1
        dut.learn_mac.value = mac
        await FallingEdge(dut.clk)
        dut.learn_valid.value = 0

    # -------------------------------------------------------------------------
    # Output and host stream
    # -------------------------------------------------------------------------
    async def _ready(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            dut.m_tready.value = int(self.rng.random() < self.ready_prob)

    async def _monitor(self):
        dut = self.dut
        data = bytearray()
        user = None
        while True:
            await RisingEdge(dut.clk)
            if int(dut.rst.value):
                data = bytearray()
                continue
            if not (int(dut.m_tvalid.value) and int(dut.m_tready.value)):
                continue
            beat_user = int(dut.m_tuser.value)
            keep = int(dut.m_tkeep.value)
            word = int(dut.m_tdata.value).to_bytes(4, "little")
            if beat_user & 1:
                if data:
                    self.errors.append("start of frame inside an open frame")
                data = bytearray()
                user = beat_user
            elif user is None:
                self.errors.append("beat without start of frame")
                continue
            data += word[:bin(keep).count("1")]
            if int(dut.m_tlast.value):
                self.frames.append({"data": bytes(data), "user": user, "cycle": self.cycle})
                data = bytearray()
                user = None

    async def send_host(self, frame, user=0x200, valid_prob=1.0):
        """One host frame on s_host, AXI4-Stream rules kept."""
        dut = self.dut
        beats = self._beats(frame)
        for k, (data, keep) in enumerate(beats):
            await FallingEdge(dut.clk)
            while self.rng.random() > valid_prob:
                dut.s_host_tvalid.value = 0
                await FallingEdge(dut.clk)
            dut.s_host_tvalid.value = 1
            dut.s_host_tdata.value = data
            dut.s_host_tkeep.value = keep
            dut.s_host_tlast.value = int(k == len(beats) - 1)
            dut.s_host_tuser.value = (user | 1) if k == 0 else 0
            while True:
                await RisingEdge(dut.clk)
                if int(dut.s_host_tready.value):
                    break
        self.host_sent.append(frame)
        await FallingEdge(dut.clk)
        dut.s_host_tvalid.value = 0

    def sup_frames(self):
        """Output frames that are supervision frames, in order."""
        return [f for f in self.frames if f["data"][12:14] == b"\x88\xfb"]
