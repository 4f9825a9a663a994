# =============================================================================
# servo_bench.py : servo unit bench, PTP frames, PPS captures and registers
# =============================================================================
import random

import cocotb
from cocotb.triggers import FallingEdge, Timer
from cocotb.utils import get_sim_time

from servo_ref import (ADDRESS, COUNTERS, HALF, K, NS, STATE_NAMES, A, B, P, ServoRef, signed,
                       time_units)
from tm_clock import start_clock

NOMINAL = (3 << 32) | 0x33333333
GM_ID = 0x0011_22FF_FE33_4455
DOMAIN = 0
MASK64 = (1 << 64) - 1
DATA_W = 32
KEEP_W = 4
STAT_W = 5
TIME_W = 96
PERIOD_PS = 3200


# -----------------------------------------------------------------------------
# Frames
# -----------------------------------------------------------------------------
def ptp_message(kind, seq, corr, origin, two_step=False, domain=DOMAIN, gm=GM_ID, version=2,
                length=44):
    """A 44-byte Sync (kind 0) or Follow_Up (kind 8), byte by byte."""
    message = bytes([kind & 0xF, version & 0xF]) + length.to_bytes(2, "big")
    message += bytes([domain, 0, 0x02 if two_step else 0x00, 0x00])
    message += (corr & MASK64).to_bytes(8, "big") + bytes(4)
    message += gm.to_bytes(8, "big") + (1).to_bytes(2, "big") + seq.to_bytes(2, "big")
    message += bytes([0 if kind == 0 else 2, 0])
    message += origin[0].to_bytes(6, "big") + origin[1].to_bytes(4, "big")
    return message


def ethernet(message, vlan=False, hsr=False, hsr_seq=0):
    """Returns the frame and the offset of its PTP message."""
    frame = bytes.fromhex("011b19000000") + bytes.fromhex("020000000001")
    if vlan:
        frame += bytes.fromhex("8100") + ((4 << 13) | 1588).to_bytes(2, "big")
    if hsr:
        size = 6 + len(message)
        frame += bytes.fromhex("892f") + size.to_bytes(2, "big") + (hsr_seq & 0xFFFF).to_bytes(2, "big")
    frame += bytes.fromhex("88f7")
    start = len(frame)
    frame += message
    if len(frame) < 60:
        frame += bytes(60 - len(frame))
    return frame, start


def split_units(units):
    """2^-16 ns since 0 to (sec, ns, frac)."""
    frac = units & 0xFFFF
    ns_total = units >> 16
    return ns_total // NS, ns_total % NS, frac


def pack_time(t2):
    return (t2[0] << 48) | (t2[1] << 16) | t2[2]


def pps_time_for(phase):
    """A capture time whose PPS phase (with PPS_DELAY 0) is phase."""
    units = phase if phase >= 0 else phase + K
    return ((1234 << 48) | ((units >> 16) << 16) | (units & 0xFFFF))


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------
class ServoBench:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = ServoRef(NOMINAL)
        self.cycle = 0
        self.counts = [0] * 14
        self.steps = []
        self.transitions = []
        self.state_changes = 0
        self.reject_events = 0
        self.last_state = 0
        self.rx = [dict(valid=0, data=0, keep=0, sof=0, eof=0, status=0, ts=0) for _ in range(2)]
        self.in_reset = True
        self.bubble_rate = 0.0
        self.bubble_rng = random.Random(seed + 1000)
        self.link_delay = [0, 0]
        self.link_asym = [0, 0]
        self.origin_sec = 1_700_000_000
        self.seen_outcomes = set()
        self.spans = [None, None]

    async def start(self):
        start_clock(self.dut.clk, PERIOD_PS, "ps")
        self.idle()
        self.dut.rst.value = 1
        for _ in range(4):
            await FallingEdge(self.dut.clk)
        cocotb.start_soon(self.monitor())
        await self.reset(4)

    def idle(self):
        dut = self.dut
        dut.reg_wr_valid.value = 0
        dut.reg_wr_addr.value = 0
        dut.reg_wr_data.value = 0
        dut.reg_wr_strb.value = 0
        dut.reg_rd_valid.value = 0
        dut.reg_rd_addr.value = 0
        dut.pd_delay.value = 0
        dut.asym.value = 0
        dut.cfg_nominal_addend.value = NOMINAL
        dut.pps_cap_valid.value = 0
        dut.pps_cap_time.value = 0
        for port in range(2):
            self.rx[port].update(valid=0, sof=0, eof=0)
        self.apply_rx()

    async def reset(self, cycles):
        """Reset for some cycles; the first cycle after it is the next falling edge."""
        self.in_reset = True
        self.dut.rst.value = 1
        for port in range(2):
            self.rx[port].update(valid=0, sof=0, eof=0)
        self.apply_rx()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
        self.dut.rst.value = 0
        self.model.reset(self.cycle)
        self.model.pd_delay = [signed(v, 32) for v in self.link_delay]
        self.model.asym = [signed(v, 32) for v in self.link_asym]
        self.counts = [0] * 14
        self.steps = []
        self.transitions = []
        self.last_state = 0
        self.in_reset = False

    def set_link(self, port, delay, asym):
        """PD_DELAY and ASYM of one port, kept here because a value written to
        the simulator reads back only after the next edge."""
        self.link_delay[port] = delay & 0xFFFFFFFF
        self.link_asym[port] = asym & 0xFFFFFFFF
        self.dut.pd_delay.value = self.link_delay[0] | self.link_delay[1] << 32
        self.dut.asym.value = self.link_asym[0] | self.link_asym[1] << 32
        self.model.pd_delay[port] = signed(delay, 32)
        self.model.asym[port] = signed(asym, 32)

    @staticmethod
    def clock_cycle():
        """The clock cycle now, from simulation time: an input driven at a
        falling edge is sampled at the end of this cycle."""
        return int(get_sim_time(unit="ps")) // PERIOD_PS

    async def monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self.in_reset or int(dut.rst.value):
                continue
            events = int(dut.ev_count.value)
            for bit in range(14):
                if events >> bit & 1:
                    self.counts[bit] += 1
            if int(dut.srv_step_valid.value):
                self.steps.append((int(dut.srv_step_sec.value), int(dut.srv_step_ns.value)))
                self.model.step_request(self.clock_cycle())
            if int(dut.ev_reject.value):
                self.reject_events += 1
            if int(dut.ev_state_change.value):
                self.state_changes += 1
            state = int(dut.state.value)
            if state != self.last_state:
                self.transitions.append((STATE_NAMES[self.last_state], STATE_NAMES[state]))
                self.last_state = state

    # -- inputs ---------------------------------------------------------------
    def apply_rx(self):
        dut = self.dut
        valid = data = keep = sof = eof = status = ts = 0
        for port in range(2):
            beat = self.rx[port]
            valid |= beat["valid"] << port
            sof |= beat["sof"] << port
            eof |= beat["eof"] << port
            data |= beat["data"] << (DATA_W * port)
            keep |= beat["keep"] << (KEEP_W * port)
            status |= beat["status"] << (STAT_W * port)
            ts |= beat["ts"] << (TIME_W * port)
        dut.rx_valid.value = valid
        dut.rx_data.value = data
        dut.rx_keep.value = keep
        dut.rx_sof.value = sof
        dut.rx_eof.value = eof
        dut.rx_status.value = status
        dut.rx_ts.value = ts

    async def send(self, port, frame, t2, status=0, gap=3, pause=None):
        """Drive a frame on one receive stream, its SFD time t2 = (sec, ns, frac).
        pause, if given, is awaited after the first beat. The first and last
        beats' clock cycles are kept in self.spans[port]."""
        beats = [frame[i:i + 4] for i in range(0, len(frame), 4)]
        first = None
        for index, chunk in enumerate(beats):
            await FallingEdge(self.dut.clk)
            if index == 1 and pause is not None:
                self.rx[port].update(valid=0, sof=0, eof=0)
                self.apply_rx()
                await pause()
            while index and self.bubble_rng.random() < self.bubble_rate:
                self.rx[port].update(valid=0, sof=0, eof=0)
                self.apply_rx()
                await FallingEdge(self.dut.clk)
            beat = self.rx[port]
            beat["valid"] = 1
            beat["sof"] = int(index == 0)
            beat["eof"] = int(index == len(beats) - 1)
            beat["data"] = int.from_bytes(chunk.ljust(4, b"\0"), "little")
            beat["keep"] = (1 << len(chunk)) - 1
            beat["status"] = status if beat["eof"] else 0
            beat["ts"] = pack_time(t2) if index == 0 else 0
            self.apply_rx()
            if index == 0:
                first = self.clock_cycle()
        end = self.cycle
        self.spans[port] = (first, self.clock_cycle())
        for _ in range(gap):
            await FallingEdge(self.dut.clk)
            self.rx[port].update(valid=0, sof=0, eof=0)
            self.apply_rx()
        return end

    async def frame(self, port, kind, seq, corr, origin, t2, two_step=False, vlan=False, hsr=False,
                    status=0, domain=DOMAIN, gm=GM_ID, version=2, length=44, cut=0, to_model=True,
                    pause=None):
        """Send one Sync or Follow_Up and give it to the model."""
        message = ptp_message(kind, seq, corr, origin, two_step, domain, gm, version, length)
        if cut:
            message = message[:-cut]
        frame, start = ethernet(message, vlan, hsr, seq)
        end = await self.send(port, frame, t2, status, pause=pause)
        span = self.spans[port]
        fields = dict(good=status == 0, ptp=True, version=version, length=length,
                      bytes=len(frame) - start, domain=domain, gm=gm, type=kind, two_step=two_step,
                      seq=seq, corr=signed(corr, 64), origin=origin, t2=t2)
        if to_model:
            self.model.frame(port, fields, end, span)
        return end

    async def sample(self, port, seq, offset, two_step=True, vlan=False, hsr=False, corr=None,
                     drop_follow=False, to_model=True):
        """A ring sample of the given offset O (2^-16 ns): Sync, then Follow_Up when two-step."""
        origin = (self.origin_sec + seq, self.rng.randrange(NS))
        if corr is None:
            corr = (self.rng.randrange(-(1 << 30), 1 << 30), self.rng.randrange(-(1 << 30), 1 << 30))
        corr_sync, corr_follow = corr if two_step else (corr[0], 0)
        link = (self.model.pd_delay[port] << 8) + self.model.asym[port]
        t2 = split_units(time_units(*origin) + corr_sync + corr_follow + link + offset)
        if two_step:
            end = await self.frame(port, 0, seq, corr_sync, (0, 0), t2, two_step=True, vlan=vlan, hsr=hsr,
                                   to_model=to_model)
            if not drop_follow:
                end = await self.frame(port, 8, seq, corr_follow, origin, (0, 0, 0), vlan=vlan, hsr=hsr,
                                       to_model=to_model)
        else:
            end = await self.frame(port, 0, seq, corr_sync, origin, t2, vlan=vlan, hsr=hsr,
                                   to_model=to_model)
        return end

    async def pps(self, phase):
        value = pps_time_for(phase)
        await FallingEdge(self.dut.clk)
        self.dut.pps_cap_valid.value = 1
        self.dut.pps_cap_time.value = value
        cycle = self.cycle
        capture = self.clock_cycle()
        await FallingEdge(self.dut.clk)
        self.dut.pps_cap_valid.value = 0
        self.model.pps(value, cycle, capture)

    async def write(self, name, value):
        await FallingEdge(self.dut.clk)
        dut = self.dut
        dut.reg_wr_valid.value = 1
        dut.reg_wr_addr.value = ADDRESS[name]
        dut.reg_wr_data.value = value & 0xFFFFFFFF
        dut.reg_wr_strb.value = 0xF
        cycle = self.cycle
        await FallingEdge(dut.clk)
        dut.reg_wr_valid.value = 0
        self.model.write(name, value, cycle)

    async def read(self, address, wait=True):
        if wait:
            await FallingEdge(self.dut.clk)
        dut = self.dut
        dut.reg_rd_valid.value = 1
        dut.reg_rd_addr.value = address
        await Timer(100, unit="ps")
        hit = int(dut.reg_rd_hit.value)
        value = int(dut.reg_rd_data.value)
        await FallingEdge(dut.clk)
        dut.reg_rd_valid.value = 0
        assert hit, "register 0x%04X not answered" % address
        return value

    async def wait(self, cycles):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)

    async def configure(self, ctrl=0xF, **values):
        settings = dict(GM_ID_HI=GM_ID >> 32, GM_ID_LO=GM_ID & 0xFFFFFFFF, SERVO_DOMAIN=DOMAIN,
                        ROUND_WAIT=400, ROUND_PERIOD=8000, PPS_AGE=4000, HOLDOVER_LIMIT=40)
        settings.update(values)
        for name, value in settings.items():
            await self.write(name, value)
        await self.write("SERVO_CTRL", ctrl)

    # -- checks ---------------------------------------------------------------
    async def check(self, note=""):
        """Every register and event the model predicts, at a quiet point."""
        model = self.model
        model.advance(self.cycle)
        where = " (%s, cycle %d)" % (note, self.cycle)
        state = await self.read(ADDRESS["SERVO_STATE"])
        assert state == model.state, "SERVO_STATE %s, model %s%s" % (
            STATE_NAMES[state], STATE_NAMES[model.state], where)
        assert int(self.dut.clock_state.value) == model.gate_code(), "clock_state %d, model %d%s" % (
            int(self.dut.clock_state.value), model.gate_code(), where)
        status = await self.read(ADDRESS["SERVO_STATUS"])
        assert status == model.status, "SERVO_STATUS 0x%03X, model 0x%03X%s" % (status, model.status, where)
        for source in range(4):
            high = await self.read(0x860 + 8 * source)
            low = await self.read(0x864 + 8 * source)
            got = signed(high << 32 | low, 64)
            assert got == model.offsets[source], "OFFSET %d %d, model %d%s" % (
                source, got, model.offsets[source], where)
        high = await self.read(ADDRESS["INTEGRAL_HI"])
        low = await self.read(ADDRESS["INTEGRAL_LO"])
        got = signed(high << 32 | low, 64)
        assert got == model.integral_report, "INTEGRAL %d, model %d%s" % (got, model.integral_report, where)
        rounds = await self.read(ADDRESS["ROUND_COUNT"])
        assert rounds == model.round_count, "ROUND_COUNT %d, model %d%s" % (rounds, model.round_count, where)
        active = int(self.dut.srv_active.value)
        assert active == int(model.enabled), "srv_active %d%s" % (active, where)
        if model.enabled:
            addend = int(self.dut.srv_addend.value)
            assert addend == model.addend(), "srv_addend 0x%010X, model 0x%010X%s" % (
                addend, model.addend(), where)
        high = await self.read(ADDRESS["SERVO_ADDEND_HI"])
        low = await self.read(ADDRESS["SERVO_ADDEND_LO"])
        want = model.addend() if model.enabled else NOMINAL
        assert (high << 32 | low) == want, "SERVO_ADDEND 0x%010X, model 0x%010X%s" % (
            high << 32 | low, want, where)
        counts = {name: self.counts[index] for index, name in enumerate(COUNTERS)}
        assert counts == model.counters, "counters %s, model %s%s" % (
            {k: v for k, v in counts.items() if v != model.counters[k]},
            {k: v for k, v in model.counters.items() if v != counts[k]}, where)
        assert self.steps == model.steps, "steps %s, model %s%s" % (self.steps, model.steps, where)
        assert self.transitions == model.transitions, "transitions %s, model %s%s" % (
            self.transitions, model.transitions, where)
        for record in model.rounds:
            self.seen_outcomes.add(record["outcome"])


def offsets_near(rng, spread):
    return rng.randrange(-spread, spread + 1)


__all__ = ["ServoBench", "A", "B", "P", "K", "HALF", "NOMINAL", "GM_ID", "pps_time_for",
           "offsets_near"]
