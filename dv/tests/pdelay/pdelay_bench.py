# =============================================================================
# pdelay_bench.py : peer-delay unit bench, frames and tshark decoding
# =============================================================================
"""Drives received frames into the snoop port, takes local frames as a ring
egress would and answers their timestamp requests as the MAC does."""

import random
import struct

import cocotb
from cocotb.queue import Queue
from cocotb.triggers import Event, FallingEdge, ReadOnly, RisingEdge, Timer

import hsr_frames as hf
from tm_clock import start_clock

CLOCK_ID = 0x0011223344556677
OWN_MAC = 0x0200000000AA
PORT_NUMBER = 1
PEER_CLOCK = 0x8899AABBCCDDEEFF
PEER_MAC = 0x02000000BB01
ETYPE_PTP = 0x88F7
MASK64 = (1 << 64) - 1

DEFAULTS = {
    "resp_enable": 0,
    "init_enable": 0,
    "resp_one_step": 0,
    "avg_depth": 0,
    "interval": 0x12A05F20,
    "max_delay": 0x00EA6000,
    "min_delay": 0xFFFFF000,
    "loss_limit": 3,
    "clock_id": CLOCK_ID,
    "domain": 0,
    "sdo_id": 0,
    "log_interval": 0,
    "own_mac": OWN_MAC,
}

EVENTS = ("lost", "double", "bound", "busy", "restart", "answered")

TSHARK_FIELDS = [
    "eth.dst",
    "eth.src",
    "eth.type",
    "ptp.v2.messagetype",
    "ptp.v2.majorsdoid",
    "ptp.v2.versionptp",
    "ptp.v2.minorversionptp",
    "ptp.v2.messagelength",
    "ptp.v2.domainnumber",
    "ptp.v2.minorsdoid",
    "ptp.v2.flags",
    "ptp.v2.correction.ns",
    "ptp.v2.correction.subns",
    "ptp.v2.messagetypespecific",
    "ptp.v2.clockidentity",
    "ptp.v2.sourceportid",
    "ptp.v2.sequenceid",
    "ptp.v2.controlfield",
    "ptp.v2.logmessageperiod",
    "ptp.v2.pdrs.requestreceipttimestamp.seconds",
    "ptp.v2.pdrs.requestreceipttimestamp.nanoseconds",
    "ptp.v2.pdrs.requestingportidentity",
    "ptp.v2.pdrs.requestingsourceportid",
    "ptp.v2.pdfu.responseorigintimestamp.seconds",
    "ptp.v2.pdfu.responseorigintimestamp.nanoseconds",
    "ptp.v2.pdfu.requestingportidentity",
    "ptp.v2.pdfu.requestingsourceportid",
]


# -----------------------------------------------------------------------------
# Frames
# -----------------------------------------------------------------------------
def ptp_frame(msg_type, seq, corr=0, two_step=False, domain=0, sdo=0, source=(PEER_CLOCK, 1),
              stamp=(0, 0), requester=(0, 0), log_interval=0x7F, sa=PEER_MAC,
              da=0x0180C200000E, vlan=None, hsr=False, version=2, ether_type=ETYPE_PTP):
    """A 54-byte peer-delay message in an Ethernet frame, byte by byte."""
    body = bytes([(sdo << 4) | msg_type, version]) + struct.pack(">H", 54)
    body += bytes([domain, 0, 0x02 if two_step else 0, 0]) + struct.pack(">Q", corr & MASK64)
    body += bytes(4) + struct.pack(">QH", source[0], source[1]) + struct.pack(">H", seq)
    body += bytes([5, log_interval & 0xFF])
    body += struct.pack(">HIL", stamp[0] >> 32, stamp[0] & 0xFFFFFFFF, stamp[1])
    body += struct.pack(">QH", requester[0], requester[1])
    head = da.to_bytes(6, "big") + sa.to_bytes(6, "big")
    if vlan is not None:
        head += struct.pack(">HH", 0x8100, vlan)
    if hsr:
        head += struct.pack(">HHH", 0x892F, 0x0000 | (len(body) + 6), seq)
    return head + struct.pack(">H", ether_type) + body


def decode(frames, build_dir=None):
    rows = hf.tshark_fields(frames, TSHARK_FIELDS, build_dir)
    out = []
    for row in rows:
        item = {}
        for name in TSHARK_FIELDS:
            text = row.get(name, "")
            key = name.replace("ptp.v2.", "")
            if name in ("eth.dst", "eth.src"):
                item[key] = hf.mac_int(text)
            elif name == "ptp.v2.correction.subns":
                item[key] = round(float(text) * 65536) if text else None
            else:
                item[key] = hf.tshark_int(text)
        if item["correction.ns"] is not None:
            item["correction"] = (item["correction.ns"] << 16) + item["correction.subns"]
        out.append(item)
    return out


def message_fields(data):
    """Fields of a received message for the reference, read from its bytes."""
    body = data[14:]
    sec = int.from_bytes(body[34:40], "big")
    return {
        "type": body[0] & 0xF,
        "two_step": bool(body[6] & 0x02),
        "corr": int.from_bytes(body[8:16], "big"),
        "seq": int.from_bytes(body[30:32], "big"),
        "sec": sec,
        "ns": int.from_bytes(body[40:44], "big"),
        "requester": (int.from_bytes(body[44:52], "big"), int.from_bytes(body[52:54], "big")),
    }


class LocFrame:
    def __init__(self, data, tag, ts_req, edit, cycle):
        self.data = bytes(data)
        self.tag = tag
        self.ts_req = ts_req
        self.edit = edit
        self.cycle = cycle

    @property
    def msg_type(self):
        return self.data[14] & 0xF

    @property
    def seq(self):
        return int.from_bytes(self.data[44:46], "big")


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------
class PdelayBench:
    def __init__(self, dut, seed=1, ready_prob=0.5):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ready_prob = ready_prob
        self.cycle = 0
        self.cfg = dict(DEFAULTS)
        self.frames = Queue()
        self.all_frames = []
        self.counts = {name: 0 for name in EVENTS}
        self.errors = []
        self._partial = None
        self._in_frame = False
        self._quiet = False
        self._wake = Event()

    async def start(self):
        dut = self.dut
        start_clock(dut.clk, 3200, "ps")
        self.apply_cfg()
        dut.cfg_restart.value = 0
        dut.s_valid.value = 0
        dut.s_sof.value = 0
        dut.s_eof.value = 0
        dut.s_data.value = 0
        dut.s_keep.value = 0
        dut.s_status.value = 0
        dut.s_ts.value = 0
        dut.s_raw.value = 0
        dut.m_loc_ready.value = 0
        dut.ts_valid.value = 0
        dut.ts_tag.value = 0
        dut.ts_time.value = 0
        dut.ts_raw.value = 0
        await self.reset()
        cocotb.start_soon(self._ready_driver())
        cocotb.start_soon(self._monitor())
        await FallingEdge(self.dut.clk)

    async def reset(self, cycles=4):
        self.dut.rst.value = 1
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
        self.dut.rst.value = 0
        self._partial = None
        self._in_frame = False

    def apply_cfg(self, **changes):
        self.cfg.update(changes)
        dut = self.dut
        dut.cfg_resp_enable.value = self.cfg["resp_enable"]
        dut.cfg_init_enable.value = self.cfg["init_enable"]
        dut.cfg_resp_one_step.value = self.cfg["resp_one_step"]
        dut.cfg_avg_depth.value = self.cfg["avg_depth"]
        dut.cfg_interval.value = self.cfg["interval"]
        dut.cfg_max_delay.value = self.cfg["max_delay"] & 0xFFFFFFFF
        dut.cfg_min_delay.value = self.cfg["min_delay"] & 0xFFFFFFFF
        dut.cfg_loss_limit.value = self.cfg["loss_limit"]
        dut.cfg_clock_id.value = self.cfg["clock_id"]
        dut.cfg_domain.value = self.cfg["domain"]
        dut.cfg_sdo_id.value = self.cfg["sdo_id"]
        dut.cfg_log_interval.value = self.cfg["log_interval"] & 0xFF
        dut.cfg_own_mac.value = self.cfg["own_mac"]

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def pulse_restart(self):
        await FallingEdge(self.dut.clk)
        self.dut.cfg_restart.value = 1
        await FallingEdge(self.dut.clk)
        self.dut.cfg_restart.value = 0

    # local stream: ready held high from a frame's first beat to its last
    async def _ready_driver(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if self._quiet:
                await self._wake.wait()
            if self._in_frame:
                dut.m_loc_ready.value = 1
            else:
                dut.m_loc_ready.value = int(self.rng.random() < self.ready_prob)

    async def _monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if self._quiet:
                await self._wake.wait()
                continue
            await ReadOnly()
            self.cycle += 1
            if int(dut.rst.value):
                self._partial = None
                self._in_frame = False
                continue
            for name in EVENTS:
                if int(getattr(dut, "ev_" + name).value):
                    self.counts[name] += 1
            if not (int(dut.m_loc_valid.value) and int(dut.m_loc_ready.value)):
                if self._in_frame and not int(dut.m_loc_valid.value):
                    self.errors.append("local stream gap at cycle %d" % self.cycle)
                continue
            data = int(dut.m_loc_data.value)
            keep = int(dut.m_loc_keep.value)
            if int(dut.m_loc_sof.value):
                if self._partial is not None:
                    self.errors.append("sof inside a local frame")
                self._partial = bytearray()
                self._side = (int(dut.m_loc_tag.value), int(dut.m_loc_ts_req.value),
                              int(dut.m_loc_edit.value))
                self._in_frame = True
            elif self._partial is None:
                self.errors.append("local beat outside a frame")
                continue
            count = bin(keep).count("1") if int(dut.m_loc_eof.value) else 4
            self._partial += data.to_bytes(4, "little")[:count]
            if int(dut.m_loc_eof.value):
                frame = LocFrame(self._partial, *self._side, self.cycle)
                self.all_frames.append(frame)
                self.frames.put_nowait(frame)
                self._partial = None
                self._in_frame = False

    # Long waits without traffic: the per-cycle monitor and ready driver sleep,
    # ready is held, and the event pulses are counted by their rising edges.
    async def quiet(self, cycles):
        dut = self.dut
        assert not self._in_frame, "quiet wait inside a frame"
        await FallingEdge(dut.clk)
        dut.m_loc_ready.value = int(self.ready_prob >= 1.0)
        self._wake.clear()
        self._quiet = True
        watchers = [cocotb.start_soon(self._count_edges(name)) for name in EVENTS]
        await Timer(cycles * 3200, unit="ps")
        self._quiet = False
        self._wake.set()
        for watcher in watchers:
            watcher.cancel()
        self.cycle += cycles
        await FallingEdge(dut.clk)

    async def _count_edges(self, name):
        signal = getattr(self.dut, "ev_" + name)
        while True:
            await RisingEdge(signal)
            self.counts[name] += 1

    async def next_frame(self, limit=20000):
        for _ in range(limit):
            if not self.frames.empty():
                return self.frames.get_nowait()
            await FallingEdge(self.dut.clk)
        raise AssertionError("no local frame within %d cycles" % limit)

    async def no_frame(self, cycles):
        await self.cycles(cycles)
        assert self.frames.empty(), "unexpected local frame"

    # egress report, as the MAC gives it a few cycles after the frame
    async def report(self, tag, raw, delay=6):
        await self.cycles(delay)
        dut = self.dut
        dut.ts_valid.value = 1
        dut.ts_tag.value = tag
        dut.ts_raw.value = raw & MASK64
        dut.ts_time.value = self.rng.getrandbits(96)
        await FallingEdge(dut.clk)
        dut.ts_valid.value = 0

    # receive snoop
    async def rx(self, data, stamp=(0, 0, 0), raw=0, status=0, gap_prob=0.2):
        dut = self.dut
        beats = [data[i:i + 4] for i in range(0, len(data), 4)]
        for index, chunk in enumerate(beats):
            while index and self.rng.random() < gap_prob:
                dut.s_valid.value = 0
                dut.s_data.value = self.rng.getrandbits(32)
                await FallingEdge(dut.clk)
            last = index == len(beats) - 1
            dut.s_valid.value = 1
            dut.s_data.value = int.from_bytes(chunk.ljust(4, b"\0"), "little")
            dut.s_keep.value = (1 << len(chunk)) - 1
            dut.s_sof.value = int(index == 0)
            dut.s_eof.value = int(last)
            dut.s_status.value = status if last else 0
            if index == 0:
                dut.s_ts.value = (stamp[0] << 48) | (stamp[1] << 16) | stamp[2]
                dut.s_raw.value = raw & MASK64
            else:
                dut.s_ts.value = self.rng.getrandbits(96)
                dut.s_raw.value = self.rng.getrandbits(64)
            await FallingEdge(dut.clk)
        dut.s_valid.value = 0
        dut.s_sof.value = 0
        dut.s_eof.value = 0

    def outputs(self):
        dut = self.dut
        return {
            "link_delay": int(dut.link_delay.value),
            "nrr": int(dut.nrr.value),
            "delay_valid": int(dut.delay_valid.value),
            "nrr_valid": int(dut.nrr_valid.value),
        }
