# =============================================================================
# test_tc_edit.py : correctionField edits checked at the XGMII pins
# =============================================================================
import random
import zlib

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import hsr_frames as hf
import tm_defs
from tm_stream import StreamDriver, StreamFrame
from xgmii_util import IDLE, LANE_OFFSET, START, TERM
from tm_clock import start_clock

DELAY = 5                 # editor delay D in cycles
UNITS_PER_CYCLE = 209715  # 3.2 ns in 2^-16 ns
MASK64 = (1 << 64) - 1
CORR_MAX = (1 << 63) - 1
CORR_MIN = 1 << 63

OP = {name: tm_defs.DEFS["TM_TC_" + name] for name in ("NONE", "SYNC1", "SYNC2", "FOLLOW", "LOCAL")}

NODE = "02:00:5e:10:00:01"
PEER = "02:00:5e:10:00:02"
PTP_MC = "01:1b:19:00:00:00"
GOOSE = "01:0c:cd:01:00:01"

RAW_BASE = [(1 << 64) - 3000 * UNITS_PER_CYCLE]


def raw_of(cycle):
    """Free-running time driven in a cycle; it wraps through 2^64 early in every test."""
    return (RAW_BASE[0] + cycle * UNITS_PER_CYCLE) & MASK64


def time_of(cycle):
    units = 1_000_000 * 65536 + cycle * UNITS_PER_CYCLE
    return (7 << 48) | ((units >> 16) << 16) | (units & 0xFFFF)


def signed64(value):
    value &= MASK64
    return value - (1 << 64) if value >> 63 else value


def signed32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value >> 31 else value


def saturating_add(corr, delta):
    """Signed correction plus a signed delta, clamped at both ends. The largest value stays."""
    if corr == CORR_MAX:
        return CORR_MAX
    total = signed64(corr) + signed64(delta)
    if total > CORR_MAX:
        return CORR_MAX
    if total < -(1 << 63):
        return CORR_MIN
    return total & MASK64


class TcFrame:
    def __init__(self, data, op="NONE", idx=0, vlan=False, tagged=False, local=False, status=0, raw=0,
                 gap_before=0, ts_req=0, tag=0):
        self.data = bytes(data)
        self.op = op
        self.idx = idx
        self.vlan = vlan
        self.tagged = tagged
        self.local = local
        self.status = status
        self.raw = raw
        self.gap_before = gap_before
        self.ts_req = ts_req
        self.tag = tag
        self.taken = None
        self.out_first = None

    @property
    def offset(self):
        return 22 + 4 * self.vlan + 6 * self.tagged

    @property
    def corr(self):
        return int.from_bytes(self.data[self.offset:self.offset + 8], "big")

    def desc(self):
        return tm_defs.pack("TM_DESC", TC_OP=OP[self.op], TC_IDX=self.idx, LOCAL=int(self.local),
                            HSR_IN=int(self.tagged), VLAN_IN=int(self.vlan), PTP=1, TS_REQ=self.ts_req,
                            HOST_TAG=self.tag)

    def with_corr(self, value):
        o = self.offset
        return self.data[:o] + (value & MASK64).to_bytes(8, "big") + self.data[o + 8:]


def ptp_frame(msg, corr, vlan=False, tagged=True, local=False, seq=1, two_step=False):
    body = bytearray(hf.ptp_message(msg, domain=0, two_step=two_step, seq_id=seq))
    body[8:16] = (corr & MASK64).to_bytes(8, "big")
    if local:
        return hf.build_frame(hf.MAC_PDELAY, NODE, bytes(body), hf.ETYPE_PTP, (0, 5) if vlan else None, None)
    return hf.build_frame(PTP_MC, PEER, bytes(body), hf.ETYPE_PTP, (3, 7) if vlan else None,
                          (0, seq) if tagged else None)


class TcBench:
    def __init__(self, dut, link=0, asym=0, latency=0, seed=1):
        self.dut = dut
        self.link = link
        self.asym = asym
        self.latency = latency
        self.rng = random.Random(seed)
        self.cycle = 0
        self.lanes = []
        self.queue = []
        self.inflight = []
        self.sent = []
        # data, descriptor and ingress stamp are noise wherever they carry no meaning
        self.driver = StreamDriver(dut, "s", seed=seed, noise=("data", "desc", "raw"))
        self.table = {}          # entry index -> delta as the DUT filled it
        self.preset = {}         # entry index -> delta put in by the test
        self.fills = []          # (cycle, idx, delta)
        self.reads = []          # (cycle, idx)
        self.read_due = None
        self.reports = []        # (cycle, raw, tag)
        self.out_sofs = []       # cycle of each first beat offered to the MAC
        self.sof_shown = False

    async def start(self):
        dut = self.dut
        start_clock(dut.clk, 3200, "ps")
        dut.cfg_enable.value = 1
        dut.cfg_tx_latency.value = self.latency
        dut.in_link_delay.value = self.link & 0xFFFFFFFF
        dut.in_asym.value = self.asym & 0xFFFFFFFF
        dut.s_keep.value = 0
        dut.s_status.value = 0
        self.driver.idle()
        dut.tbl_rd_delta.value = 0
        dut.rst.value = 1
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst.value = 0

    async def feed(self):
        """Queued frames in order, each after its idle cycles."""
        while self.queue:
            frame = self.queue.pop(0)
            for _ in range(frame.gap_before):
                self.driver.idle()
                await RisingEdge(self.dut.clk)
            self.inflight.append(frame)
            await self.driver.send(StreamFrame(frame.data, frame.status, {"desc": frame.desc(), "raw": frame.raw}))

    def drive_table(self):
        # the table answers in the cycle after the read, and shows noise otherwise
        dut = self.dut
        if self.read_due is not None:
            idx = self.read_due
            self.read_due = None
            value = self.table.pop(idx, None)
            if value is None:
                value = self.preset.pop(idx)
            dut.tbl_rd_delta.value = value
        else:
            dut.tbl_rd_delta.value = self.rng.getrandbits(64)

    def sample(self):
        dut = self.dut
        data = int(dut.xgmii_txd.value)
        ctl = int(dut.xgmii_txc.value)
        for lane in range(4):
            self.lanes.append((data >> (8 * lane) & 0xFF, ctl >> lane & 1, self.cycle))
        if int(dut.ts_valid.value):
            self.reports.append((self.cycle, int(dut.ts_raw.value), int(dut.ts_tag.value)))
        if int(dut.tbl_fill_valid.value):
            idx = int(dut.tbl_fill_idx.value)
            delta = int(dut.tbl_fill_delta.value)
            self.fills.append((self.cycle, idx, delta))
            self.table[idx] = delta
        if int(dut.tbl_rd_valid.value):
            idx = int(dut.tbl_rd_idx.value)
            self.reads.append((self.cycle, idx))
            self.read_due = idx
        if int(dut.s_valid.value) and int(dut.s_ready.value):
            if int(dut.s_sof.value):
                self.inflight[0].taken = self.cycle
            if int(dut.s_eof.value):
                self.sent.append(self.inflight.pop(0))
        if int(dut.m_valid.value) and int(dut.m_sof.value):
            if not self.sof_shown:
                self.out_sofs.append(self.cycle)
                self.sof_shown = True
            if int(dut.m_ready.value):
                self.sof_shown = False

    async def run(self, cycles=40000):
        dut = self.dut
        feeder = cocotb.start_soon(self.feed())
        for _ in range(cycles):
            self.drive_table()
            dut.raw_bus.value = raw_of(self.cycle)
            dut.time_bus.value = time_of(self.cycle)
            await Timer(1, "ps")
            self.sample()
            await FallingEdge(dut.clk)
            self.cycle += 1
            if feeder.done() and self.quiet(40):
                break
        assert feeder.done(), "frames still queued after %d cycles" % cycles

    def quiet(self, cycles):
        tail = self.lanes[-4 * cycles:]
        return len(tail) == 4 * cycles and all(c and b == IDLE for b, c, _ in tail)


def decode(lanes):
    """Frames on the pins: SFD cycle and the bytes between SFD and Terminate."""
    frames = []
    i = 0
    while i < len(lanes):
        b, c, cycle = lanes[i]
        if not (c and b == START):
            assert c and b in (IDLE, TERM), "stray byte %#x at cycle %d" % (b, cycle)
            i += 1
            continue
        pre = lanes[i + 1:i + 8]
        assert [x[0] for x in pre] == [0x55] * 6 + [0xD5] and not any(x[1] for x in pre), "bad preamble"
        j = i + 8
        body = []
        while j < len(lanes) and not (lanes[j][1] and lanes[j][0] == TERM):
            assert not lanes[j][1], "control byte inside a frame at cycle %d" % lanes[j][2]
            body.append(lanes[j][0])
            j += 1
        frames.append({"sfd": pre[-1][2], "start": cycle, "body": bytes(body)})
        i = j + 1
    return frames


def expected_wire(data, status):
    if len(data) < 60:
        data = data + bytes(60 - len(data))
    crc = zlib.crc32(data) & 0xFFFFFFFF
    if status:
        crc ^= 0xFFFFFFFF
    return data + crc.to_bytes(4, "little")


def check_run(bench, frames, log):
    """Every frame on the pins as the model gives it, the delay D, the fills and the reads."""
    wire = decode(bench.lanes)
    assert len(wire) == len(frames), "%d frames on the pins, %d sent" % (len(wire), len(frames))
    assert len(bench.sent) == len(frames)

    # the editor adds exactly D cycles to every frame's first beat
    assert len(bench.out_sofs) == len(frames)
    for n, (f, cycle) in enumerate(zip(frames, bench.out_sofs)):
        assert cycle - f.taken == DELAY, "frame %d (%s) first beat out %d cycles after it was taken" % (
            n, f.op, cycle - f.taken)

    model = {}
    fills = list(bench.fills)
    reads = list(bench.reads)
    edited = 0
    for n, (w, f) in enumerate(zip(wire, frames)):
        sfd_raw = (raw_of(w["sfd"]) + LANE_OFFSET[3] + bench.latency) & MASK64
        delta = (sfd_raw - f.raw + signed32(bench.link) * 256 + signed32(bench.asym)) & MASK64
        whole = len(f.data) >= f.offset + 8
        # a runt, always stomped at a ring ingress, may leave with or without its edit
        runt = len(f.data) < 60 and f.op != "NONE"
        if f.op == "FOLLOW":
            cycle, idx = reads.pop(0)
            assert idx == f.idx and cycle == f.taken + 1, "frame %d read of entry %d at %d" % (n, idx, cycle)
        if not whole:
            want = f.data
            if f.op == "FOLLOW" and f.idx in model:
                model.pop(f.idx)
        elif f.op == "SYNC1":
            want = f.with_corr(saturating_add(f.corr, delta))
        elif f.op == "LOCAL":
            want = f.with_corr(f.corr + sfd_raw)
        elif f.op == "FOLLOW":
            entry = model.pop(f.idx) if f.idx in model else bench.preset_model.pop(f.idx)
            want = f.with_corr(saturating_add(f.corr, entry))
        else:
            want = f.data
        if f.op == "SYNC2" and whole and (not runt or (fills and fills[0][1] == f.idx)):
            cycle, idx, got = fills.pop(0)
            assert idx == f.idx, "frame %d filled entry %d, not %d" % (n, idx, f.idx)
            assert got == delta, "frame %d residence %#x, model %#x" % (n, got, delta)
            model[f.idx] = delta
        if runt and w["body"] == expected_wire(f.data, f.status):
            want = f.data
        if want != f.data:
            edited += 1
        body = w["body"]
        expect = expected_wire(want, f.status)
        if body != expect:
            o = f.offset
            raise AssertionError("frame %d (%s, %d bytes) differs: field %s, model %s" % (
                n, f.op, len(f.data), body[o:o + 8].hex(), expect[o:o + 8].hex()))
    assert not fills and not reads, "fills %s or reads %s without a frame" % (fills, reads)

    # one report per frame, local frames marked in its tag
    assert len(bench.reports) == len(frames)
    for (cycle, raw, tag), f in zip(bench.reports, frames):
        assert tag >> 9 == int(f.local)
    log.info("%d frames, %d with a changed correctionField", len(frames), edited)
    return edited


async def run_frames(dut, frames, link=0, asym=0, latency=0, preset=None, seed=1):
    bench = TcBench(dut, link=link, asym=asym, latency=latency, seed=seed)
    bench.preset = dict(preset or {})
    bench.preset_model = dict(preset or {})
    await bench.start()
    bench.queue = list(frames)
    await bench.run()
    return bench


def ingress_raw(rng, cycle_guess):
    """Ingress stamp some hundred ns to a few us before the egress."""
    return (raw_of(cycle_guess) - rng.randrange(100 << 16, 5000 << 16)) & MASK64


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_one_step_sync(dut):
    """One-step Sync with and without VLAN, signed link delay and asymmetry, raw time wrapping."""
    rng = random.Random(71)
    frames = []
    for n in range(24):
        vlan = bool(n % 2)
        corr = rng.choice([0, 1, rng.getrandbits(40), -rng.getrandbits(40), rng.getrandbits(63)]) & MASK64
        data = ptp_frame(hf.PTP_SYNC, corr, vlan=vlan, seq=n)
        frames.append(TcFrame(data, "SYNC1", vlan=vlan, tagged=True, raw=ingress_raw(rng, 40 * n),
                              gap_before=rng.choice([0, 0, 3, 20])))
    bench = await run_frames(dut, frames, link=0x0012_8000, asym=-0x0003_4000, latency=0x0002_0000)
    edited = check_run(bench, frames, dut._log)
    assert edited == len(frames)


@cocotb.test()
async def test_two_step_fill_and_follow(dut):
    """Two-step Sync fills its entry, its Follow_Up at the minimum gap adds it and frees the entry."""
    rng = random.Random(72)
    frames = []
    for n in range(16):
        vlan = rng.random() < 0.5
        idx = n % 8
        sync = ptp_frame(hf.PTP_SYNC, 0, vlan=vlan, seq=n, two_step=True)
        follow = ptp_frame(hf.PTP_FOLLOW_UP, rng.getrandbits(32), vlan=vlan, seq=n)
        frames.append(TcFrame(sync, "SYNC2", idx=idx, vlan=vlan, tagged=True, raw=ingress_raw(rng, 50 * n),
                              gap_before=rng.choice([0, 5])))
        frames.append(TcFrame(follow, "FOLLOW", idx=idx, vlan=vlan, tagged=True, raw=rng.getrandbits(64)))
    bench = await run_frames(dut, frames, link=-0x0000_8000, asym=0x0001_0000)
    check_run(bench, frames, dut._log)
    assert len(bench.fills) == 16 and len(bench.reads) == 16
    assert not bench.table, "entries left unread: %s" % bench.table


@cocotb.test()
async def test_local_pdelay_resp(dut):
    """One-step Pdelay_Resp of the node, field at bytes 22 to 29, plus the tagged layout at 26."""
    rng = random.Random(73)
    frames = []
    for n in range(16):
        vlan = n >= 12
        # the peer-delay engine sends request correction minus the request's stamp
        corr = (rng.getrandbits(20) - raw_of(30 * n)) & MASK64
        data = ptp_frame(hf.PTP_PDELAY_RESP, corr, vlan=vlan, local=True, seq=n)
        assert len(data) == 68 + 4 * vlan
        frames.append(TcFrame(data, "LOCAL", vlan=vlan, local=True, raw=rng.getrandbits(64),
                              gap_before=rng.choice([0, 2, 30]), tag=n, ts_req=1))
    bench = await run_frames(dut, frames, latency=0x0000_C000)
    edited = check_run(bench, frames, dut._log)
    assert edited == len(frames)


@cocotb.test()
async def test_saturation(dut):
    """Sums past either end clamp, a field at the largest value stays, the modulo add of local frames."""
    rng = random.Random(74)
    frames = []
    cases = [
        ("SYNC1", CORR_MAX - 5, None),
        ("SYNC1", CORR_MAX, None),
        ("SYNC1", 0x7FFF_FFFF_FFF0_0000, None),
        ("SYNC1", CORR_MIN + 3, "back"),
        ("SYNC1", CORR_MIN, "back"),
        ("SYNC1", CORR_MAX, "back"),
        ("FOLLOW", CORR_MAX - 1, 1 << 40),
        ("FOLLOW", CORR_MIN + 1, -(1 << 40)),
        ("FOLLOW", CORR_MAX, -(1 << 62)),
        ("FOLLOW", 1 << 62, 1 << 62),
        ("FOLLOW", (-(1 << 62)) & MASK64, -(1 << 62) - 1),
        ("FOLLOW", 5, -7),
        ("LOCAL", MASK64 - 10, None),
    ]
    preset = {}
    for n, (op, corr, extra) in enumerate(cases):
        vlan = n % 2 == 1
        local = op == "LOCAL"
        data = ptp_frame(hf.PTP_PDELAY_RESP if local else hf.PTP_SYNC if op == "SYNC1" else hf.PTP_FOLLOW_UP,
                         corr, vlan=vlan, local=local, seq=n)
        raw = ingress_raw(rng, 40 * n)
        if extra == "back":
            # an ingress stamp in the future makes the delta negative
            raw = (raw_of(40 * n) + (50_000 << 16)) & MASK64
        idx = n % 8
        if op == "FOLLOW":
            preset[idx] = extra & MASK64
        frames.append(TcFrame(data, op, idx=idx, vlan=vlan, tagged=not local, local=local, raw=raw,
                              gap_before=rng.choice([0, 4])))
    bench = await run_frames(dut, frames, link=0x0010_0000, asym=0x0000_1000, preset=preset)
    check_run(bench, frames, dut._log)
    fields = [int.from_bytes(w["body"][f.offset:f.offset + 8], "big") for w, f in zip(decode(bench.lanes), frames)]
    assert fields[0] == CORR_MAX and fields[1] == CORR_MAX and fields[3] == CORR_MIN and fields[4] == CORR_MIN
    assert fields[5] == CORR_MAX and fields[8] == CORR_MAX and fields[9] == CORR_MAX and fields[10] == CORR_MIN


@cocotb.test()
async def test_other_kinds_untouched(dut):
    """Frames without an edit leave as they came, whatever their kind or length."""
    rng = random.Random(75)
    frames = []
    for n in range(40):
        vlan = rng.random() < 0.5
        tagged = rng.random() < 0.7
        kind = rng.randrange(5)
        if kind == 0:
            msg = rng.choice([hf.PTP_SYNC, hf.PTP_FOLLOW_UP, hf.PTP_ANNOUNCE, hf.PTP_DELAY_REQ,
                              hf.PTP_PDELAY_REQ, hf.PTP_PDELAY_RESP, hf.PTP_PDELAY_RESP_FU])
            data = ptp_frame(msg, rng.getrandbits(64), vlan=vlan, tagged=tagged, seq=n)
        elif kind == 1:
            data = hf.build_frame(GOOSE, PEER, bytes(rng.getrandbits(8) for _ in range(rng.randrange(46, 1480))),
                                  0x88B8, (1, 1) if vlan else None, (1, n) if tagged else None)
        elif kind == 2:
            data = bytes(rng.getrandbits(8) for _ in range(rng.randrange(20, 60)))
        elif kind == 3:
            data = bytes(rng.getrandbits(8) for _ in range(1518))
        else:
            data = hf.build_frame(NODE, PEER, bytes(range(50)), hf.ETYPE_IPV4, pad=False)
        frames.append(TcFrame(data, "NONE", vlan=vlan, tagged=tagged, raw=rng.getrandbits(64),
                              gap_before=rng.choice([0, 0, 1, 7]), status=rng.choice([0, 0, 0, 1, 16])))
    bench = await run_frames(dut, frames, link=0x0100_0000, asym=0x0100_0000)
    edited = check_run(bench, frames, dut._log)
    assert edited == 0 and not bench.fills and not bench.reads


@cocotb.test()
async def test_back_to_back_mix(dut):
    """Every kind at the minimum gap in random order, stomped frames among them, the same D throughout."""
    rng = random.Random(76)
    frames = []
    free = list(range(8))
    pending = []
    for n in range(120):
        choice = rng.randrange(6)
        vlan = rng.random() < 0.4
        status = rng.choice([0] * 5 + [1, 2, 16])
        raw = ingress_raw(rng, 25 * n)
        if choice == 0:
            data = ptp_frame(hf.PTP_SYNC, rng.getrandbits(48), vlan=vlan, seq=n)
            frames.append(TcFrame(data, "SYNC1", vlan=vlan, tagged=True, raw=raw, status=status))
        elif choice == 1 and free:
            idx = free.pop(rng.randrange(len(free)))
            data = ptp_frame(hf.PTP_SYNC, 0, vlan=vlan, seq=n, two_step=True)
            frames.append(TcFrame(data, "SYNC2", idx=idx, vlan=vlan, tagged=True, raw=raw, status=status))
            pending.append((idx, vlan, n))
        elif choice == 2 and pending:
            idx, fvlan, seq = pending.pop(0)
            data = ptp_frame(hf.PTP_FOLLOW_UP, rng.getrandbits(40), vlan=fvlan, seq=seq)
            frames.append(TcFrame(data, "FOLLOW", idx=idx, vlan=fvlan, tagged=True, raw=raw, status=status))
            free.append(idx)
        elif choice == 3:
            data = ptp_frame(hf.PTP_PDELAY_RESP, rng.getrandbits(64), local=True, seq=n)
            frames.append(TcFrame(data, "LOCAL", local=True, raw=raw, status=status))
        else:
            length = rng.choice([20, 60, 64, 65, 200, 1514])
            data = bytes(rng.getrandbits(8) for _ in range(length))
            frames.append(TcFrame(data, "NONE", vlan=vlan, tagged=True, raw=raw, status=status))
    bench = await run_frames(dut, frames, link=0x0007_3333, asym=-0x0000_2222, latency=0x0001_0000)
    edited = check_run(bench, frames, dut._log)
    stomped_edits = sum(1 for f in frames if f.status and f.op in ("SYNC1", "FOLLOW", "LOCAL"))
    assert edited > 30 and stomped_edits > 0
    # minimum pacing: each 64-byte frame on the pins starts 21 cycles after the one before it
    wire = decode(bench.lanes)
    for before, after, f in zip(wire, wire[1:], frames):
        if len(f.data) <= 60:
            assert after["start"] - before["start"] == 21, "gap behind a short frame"


@cocotb.test()
async def test_stomped_frames(dut):
    """An edited frame whose ingress failed leaves edited with a stomped FCS; its two-step entry still fills."""
    rng = random.Random(77)
    frames = []
    for n, op in enumerate(["SYNC1", "SYNC2", "FOLLOW", "LOCAL", "SYNC1", "NONE"]):
        local = op == "LOCAL"
        msg = hf.PTP_PDELAY_RESP if local else hf.PTP_FOLLOW_UP if op == "FOLLOW" else hf.PTP_SYNC
        data = ptp_frame(msg, rng.getrandbits(32), local=local, seq=n, two_step=op == "SYNC2")
        frames.append(TcFrame(data, op, idx=3, tagged=not local, local=local, raw=ingress_raw(rng, 30 * n),
                              status=[1, 2, 4, 8, 16, 31][n]))
    # runts cut inside or just after the field of a forwarded and a local frame
    for n, (op, length, vlan) in enumerate([("SYNC1", 32, False), ("SYNC2", 30, False), ("SYNC1", 36, False),
                                            ("SYNC1", 39, True), ("FOLLOW", 24, False), ("LOCAL", 29, False),
                                            ("SYNC2", 40, True), ("LOCAL", 30, False)]):
        local = op == "LOCAL"
        msg = hf.PTP_PDELAY_RESP if local else hf.PTP_FOLLOW_UP if op == "FOLLOW" else hf.PTP_SYNC
        data = ptp_frame(msg, rng.getrandbits(64), vlan=vlan, local=local, seq=n)[:length]
        frames.append(TcFrame(data, op, idx=5, vlan=vlan, tagged=not local, local=local,
                              raw=ingress_raw(rng, 30 * n), status=1))
        frames.append(TcFrame(ptp_frame(hf.PTP_SYNC, n, seq=n), "SYNC1", tagged=True, raw=ingress_raw(rng, 30 * n)))
    bench = await run_frames(dut, frames, link=0x0000_1000, preset={5: 0x1234_5678})
    check_run(bench, frames, dut._log)
    assert bench.fills and bench.fills[0][1] == 3


@cocotb.test()
async def test_disabled_mac(dut):
    """Frames the MAC drops while disabled get no report, so nothing is filled; traffic after it is edited."""
    rng = random.Random(78)
    bench = TcBench(dut, link=0x0002_0000, seed=78)
    bench.preset = {}
    bench.preset_model = {}
    await bench.start()
    dut.cfg_enable.value = 0
    dropped = [
        TcFrame(ptp_frame(hf.PTP_SYNC, 0, seq=1, two_step=True), "SYNC2", idx=1, tagged=True, raw=ingress_raw(rng, 0)),
        TcFrame(ptp_frame(hf.PTP_SYNC, 77, seq=2), "SYNC1", tagged=True, raw=ingress_raw(rng, 0)),
        TcFrame(ptp_frame(hf.PTP_PDELAY_RESP, 5, local=True, seq=3), "LOCAL", local=True),
    ]
    bench.queue = list(dropped)
    await bench.run()
    assert len(bench.sent) == len(dropped) and not decode(bench.lanes) and not bench.reports
    assert not bench.fills, "fill from a frame without a report: %s" % bench.fills

    dut.cfg_enable.value = 1
    bench.lanes, bench.sent, bench.out_sofs = [], [], []
    frames = [
        TcFrame(ptp_frame(hf.PTP_SYNC, 0, seq=4, two_step=True), "SYNC2", idx=1, tagged=True,
                raw=ingress_raw(rng, bench.cycle)),
        TcFrame(ptp_frame(hf.PTP_FOLLOW_UP, 1000, seq=4), "FOLLOW", idx=1, tagged=True),
        TcFrame(ptp_frame(hf.PTP_SYNC, 77, seq=5), "SYNC1", tagged=True, raw=ingress_raw(rng, bench.cycle)),
    ]
    bench.queue = list(frames)
    await bench.run()
    edited = check_run(bench, frames, dut._log)
    assert edited == 2
