# =============================================================================
# test_top_tc.py : peer-to-peer transparent clock at the top level
# =============================================================================
import random

import cocotb
from cocotb.triggers import RisingEdge

import node_model as nm
import tc_model as tc
import tm_ptp as tp
import tm_topframes as tf
from tm_fabric import host_sideband
from tm_ptp_peer import PdelayPeer
from tm_tc_env import TcEnv
from tm_traffic import GROUP, source_mac

A = nm.PORT_A
B = nm.PORT_B
VLAN_PTP = 4 << 13 | 1588
NS = 1 << 16
BIG = 1522
PHY_RX_NS = {A: 11.5, B: 9.0}
PHY_TX_NS = {A: 4.0, B: 6.25}


def fixed(ns):
    return int(round(ns * NS)) & 0xFFFFFFFF


class Master:
    """A PTP master behind one ring neighbour, sending HSR-tagged messages into the node."""

    def __init__(self, env, port, index, domain=0):
        self.env = env
        self.port = port
        self.index = index
        self.domain = domain
        self.source = bytes([0x02, 0xC0, 0x00, 0x00, port, index])
        self.clock = 0x00C0FFFEE0000000 | port << 8 | index
        self.hsr_seq = 100 * index
        self.sequence_id = 0x100 * index

    def frame(self, message, vlan=None, trailer=0):
        data = tp.ptp_frame(message.to_bytes() + bytes(trailer), self.source, vlan=vlan,
                            hsr=(self.port, self.hsr_seq))
        self.hsr_seq += 1
        return data

    def message(self, kind, sequence_id, **fields):
        return tp.PtpMessage(kind, sequence_id, domain=self.domain, clock_identity=self.clock, port_number=1,
                             **fields)

    def send(self, data, ident, corrupt=None, lane=0):
        return self.env.rings[self.port].send(data, ident=ident, corrupt=corrupt, lane=lane)

    def sync(self, two_step, correction=0, vlan=None, trailer=0, corrupt=None, sequence_id=None, lane=0):
        if sequence_id is None:
            self.sequence_id += 1
            sequence_id = self.sequence_id
        message = self.message(tp.SYNC, sequence_id, two_step=two_step, correction=correction,
                               timestamp=(1000 + sequence_id, 250_000_000))
        ident = ("sync", self.port, self.index, sequence_id, self.hsr_seq)
        return self.send(self.frame(message, vlan, trailer), ident, corrupt, lane)

    def follow_up(self, sequence_id=None, correction=0, vlan=None):
        sequence_id = self.sequence_id if sequence_id is None else sequence_id
        message = self.message(tp.FOLLOW_UP, sequence_id, correction=correction,
                               timestamp=(1000 + sequence_id, 250_000_123))
        ident = ("follow_up", self.port, self.index, sequence_id, self.hsr_seq)
        return self.send(self.frame(message, vlan), ident)

    def announce(self):
        self.sequence_id += 1
        message = self.message(tp.ANNOUNCE, self.sequence_id)
        return self.send(self.frame(message), ("announce", self.port, self.index, self.sequence_id))


class Bulk:
    """Lower-class HSR traffic from one source on one ring input."""

    def __init__(self, env, port, index):
        self.env = env
        self.port = port
        self.source = source_mac(200 + 2 * index + port)
        self.seq = 5000 + 1000 * index
        self.ident = 900000 + 10000 * index + 100000 * port

    def send(self, size=BIG):
        data = tf.hsr_frame(GROUP, self.source, self.seq, self.port, size, self.ident)
        record = self.env.rings[self.port].send(data, ident=("bulk", self.port, self.seq))
        self.seq += 1
        self.ident += 1
        return record


async def settle(env, cycles=200):
    await env.wait_sources()
    await env.cycles(cycles)


async def start(dut, seed, age=None, enable=True, latencies=True, lane_starts=False):
    env = TcEnv(dut, seed=seed)
    env.lane_starts = lane_starts
    await env.start()
    if latencies:
        await set_latencies(env)
    if enable:
        await env.enable_tc(age)
    elif age is not None:
        await env.write(tc.TC_AGE, age)
    return env


async def set_latencies(env, asym_a=37.5, asym_b=-21.25):
    for port in (A, B):
        await env.write(tc.PHY_RX_LAT[port], fixed(PHY_RX_NS[port]))
        await env.write(tc.PHY_TX_LAT[port], fixed(PHY_TX_NS[port]))
    await env.write(tc.ASYM[A], fixed(asym_a))
    await env.write(tc.ASYM[B], fixed(asym_b))
    env.rx_latency = [fixed(PHY_RX_NS[A]), fixed(PHY_RX_NS[B])]


def edits(env):
    return [r for r in env.tc_records if r["action"] == "edit"]


# -----------------------------------------------------------------------------
# Correction invariant
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_correction_both_directions(dut):
    """One-step Syncs and Follow_Ups from A and from B, with and without VLAN, egress idle."""
    env = await start(dut, 401)
    masters = {A: Master(env, A, 1), B: Master(env, B, 2)}
    for vlan in (None, VLAN_PTP):
        for port in (A, B):
            m = masters[port]
            m.sync(False, correction=0x1234_5678, vlan=vlan)
            await settle(env, 100)
            m.sync(True, correction=-(3 << 16), vlan=vlan)
            await settle(env, 60)
            m.follow_up(correction=(77 << 16) + 0x8000, vlan=vlan)
            await settle(env, 100)
            m.announce()
            await settle(env, 60)
    await env.check_tc("tc_both_directions")
    assert len(edits(env)) == 8, "expected 8 edits, checked %d" % len(edits(env))


@cocotb.test()
async def test_one_step_sync_start_lanes(dut):
    """One-step Syncs from A and from B with their Start in lanes 1 to 3, with and without VLAN,
    egress idle. The model takes each frame's SFD cycle and lane from the pins, so the ingress
    time carries the lane offsets of the MAC timestamps, and every residence must be within
    3.2 ns of it."""
    env = await start(dut, 403, lane_starts=True)
    masters = {A: Master(env, A, 5), B: Master(env, B, 6)}
    sent = []
    for vlan in (None, VLAN_PTP):
        for lane in (1, 2, 3):
            for port in (A, B):
                record = masters[port].sync(False, correction=0x0BAD_0000 + lane, vlan=vlan, lane=lane)
                sent.append((port, lane, record))
                await settle(env, 100)
    await env.check_tc("tc_start_lanes")
    for port, lane, record in sent:
        cycle, sfd_lane = record.sfd
        seen = [f for f in env.watch[(port, "rx")].frames if f.cycle == cycle]
        assert [f.lane for f in seen] == [sfd_lane] and sfd_lane == lane - 1, (
            "the Start in lane %d of %s reached the pins with its SFD in lanes %s"
            % (lane, nm.PORT_NAMES[port], [f.lane for f in seen]))
    records = edits(env)
    assert len(records) == len(sent), "expected %d edits, checked %d" % (len(sent), len(records))
    worst = max(abs(r["out"] - r["want"]) for r in records) / NS
    env.log.info("start lanes 1 to 3: worst correction error %.3f ns", worst)


@cocotb.test()
async def test_correction_under_load(dut):
    """The same messages among saturating class 0 traffic on both rings and the interlink."""
    env = await start(dut, 402)
    rng = random.Random(402)
    masters = {A: Master(env, A, 3), B: Master(env, B, 4)}
    bulk = {A: Bulk(env, A, 1), B: Bulk(env, B, 1)}
    for n in range(40):
        env.il.send(tf.plain_frame(GROUP, bytes.fromhex("02EE000000D1"), rng.choice((64, 300, 1514)), 700000 + n))
    for round_number in range(6):
        for port in (A, B):
            for _ in range(rng.randint(1, 3)):
                bulk[port].send(rng.choice((64, 200, 777, BIG)))
            vlan = VLAN_PTP if round_number % 2 else None
            masters[port].sync(round_number % 3 == 0, vlan=vlan, correction=rng.randint(-10**9, 10**9))
            if round_number % 3 == 0:
                bulk[port].send(rng.choice((64, 500)))
                masters[port].follow_up(vlan=vlan)
            bulk[port].send(BIG)
    await settle(env, 400)
    await env.check_tc("tc_under_load")
    assert len(edits(env)) == 12, "expected 12 edits, checked %d" % len(edits(env))


@cocotb.test()
async def test_cut_through_across_second(dut):
    """Syncs behind a 1,522-byte frame while PTP time crosses a second, one-step and two-step."""
    env = await start(dut, 403)
    master = Master(env, A, 5)
    bulk = Bulk(env, A, 2)
    await env.write("PHC_SEC_HI", 0)
    await env.write("PHC_SEC_LO", 41)
    await env.write("PHC_NS", 1_000_000_000 - 3_000)
    await env.write("PHC_CMD", 1)
    for n in range(4):
        bulk.send(BIG)
        master.sync(n % 2 == 1)
        if n % 2:
            master.follow_up()
    await settle(env, 300)
    env.collect()
    seconds = sorted({f.timestamp >> 48 for f in env.host.received if f.kind == nm.KIND_PTP})
    assert seconds == [41, 42], "Sync ingress stamps fall in seconds %s, not on both sides of 42" % seconds
    await env.check_tc("tc_across_second", timestamps=False)
    assert len(edits(env)) == 4


@cocotb.test()
async def test_step_during_residence(dut):
    """A PTP step written while Syncs wait behind large frames leaves the corrections alone."""
    env = await start(dut, 404)
    master = Master(env, B, 6)
    bulk = Bulk(env, B, 3)
    for n in range(3):
        bulk.send(BIG)
        bulk.send(BIG)
        master.sync(n != 1)
        if n != 1:
            master.follow_up()
    await env.cycles(420)
    await env.write("PHC_SEC_LO", 0xFFFFFFFF)
    await env.write("PHC_NS", 123_456_789)
    await env.write("PHC_CMD", 2)
    await settle(env, 300)
    await env.check_tc("tc_step_residence", timestamps=False)
    assert len(edits(env)) == 3


# -----------------------------------------------------------------------------
# Follow_Up timing and orphans
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_follow_up_minimum_gap(dut):
    """Follow_Up at minimum gap behind its Sync, egress idle and behind a 1,522-byte frame."""
    env = await start(dut, 405)
    master = Master(env, A, 7)
    bulk = Bulk(env, A, 4)
    master.sync(True)
    master.follow_up()
    await settle(env)
    bulk.send(BIG)
    master.sync(True)
    master.follow_up()
    await settle(env)
    bulk.send(BIG)
    master.sync(True, vlan=VLAN_PTP)
    master.follow_up(vlan=VLAN_PTP)
    await settle(env)
    await env.check_tc("tc_minimum_gap")
    assert len(edits(env)) == 3
    assert env.tc_result.orphans == [0, 0]


@cocotb.test()
async def test_bad_sync_then_follow_up(dut):
    """A long two-step Sync whose FCS fails after cut-through began, then its Follow_Up, dropped and counted."""
    env = await start(dut, 406)
    master = Master(env, A, 8)
    master.sync(True, trailer=400, corrupt=lambda wire: tf.corrupt_payload(wire, len(wire) - 2))
    await settle(env, 100)
    master.follow_up()
    await settle(env)
    master.sync(True)
    await settle(env, 60)
    master.follow_up()
    await settle(env)
    await env.check_tc("tc_bad_sync")
    stomped = [r for r in env.tc_records if not r["good"]]
    assert len(stomped) == 1, "the corrupted Sync did not leave B cut through and stomped"
    assert env.tc_result.orphans == [0, 1]
    status = await env.read("IRQ_STATUS")
    assert status >> tc.IRQ_ORPHAN & 1, "IRQ_STATUS bit 9 not set by the orphan"


@cocotb.test()
async def test_follow_up_without_sync(dut):
    """Follow_Ups with no Sync, or a Sync of another key or another egress, are orphans."""
    env = await start(dut, 407)
    a = Master(env, A, 9)
    b = Master(env, B, 9)
    a.follow_up(sequence_id=0x55)
    await settle(env)
    a.sync(True, sequence_id=0x60)
    await settle(env, 60)
    a.follow_up(sequence_id=0x61)
    await settle(env)
    b.sync(True, sequence_id=0x70)
    await settle(env, 60)
    a.follow_up(sequence_id=0x70)
    await settle(env)
    a.sync(True, sequence_id=0x80)
    await settle(env, 60)
    a.follow_up(sequence_id=0x80)
    a.follow_up(sequence_id=0x80)
    await settle(env)
    await env.check_tc("tc_orphans")
    assert env.tc_result.orphans == [0, 4]


@cocotb.test()
async def test_unfollowed_sync_ages_out(dut):
    """A Sync whose Follow_Up never comes ages out; eight later Syncs then replace nothing."""
    env = await start(dut, 408, age=1)
    master = Master(env, A, 10)
    master.sync(True, sequence_id=0x10)
    await settle(env, (1 + 1) * tc.TC_AGE_UNIT + 600)
    for n in range(8):
        master.sync(True, sequence_id=0x20 + n)
        await settle(env, 40)
    for n in range(8):
        master.follow_up(sequence_id=0x20 + n)
        await settle(env, 40)
    master.follow_up(sequence_id=0x10)
    await settle(env)
    await env.check_tc("tc_aging")
    assert env.tc_result.replaced == [0, 0] and env.tc_result.orphans == [0, 1]
    assert len(edits(env)) == 8


@cocotb.test()
async def test_full_table_replacement(dut):
    """Nine two-step Syncs at one egress: the oldest entry is replaced and counted."""
    env = await start(dut, 409)
    masters = [Master(env, B, 11 + n) for n in range(3)]
    for n in range(9):
        masters[n % 3].sync(True, sequence_id=0x300 + n)
        await settle(env, 30)
    masters[1].sync(True, sequence_id=0x301)
    await settle(env, 30)
    for n in range(9):
        masters[n % 3].follow_up(sequence_id=0x300 + n)
        await settle(env, 30)
    await env.check_tc("tc_full_table")
    assert env.tc_result.replaced == [1, 0] and env.tc_result.orphans == [1, 0]


# -----------------------------------------------------------------------------
# Frames the clock leaves alone
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_host_and_interlink_ptp_unchanged(dut):
    """A host two-step master and interlink PTP frames reach the rings unchanged; m_il copies are never edited."""
    env = await start(dut, 410)
    host_source = bytes.fromhex("02AA00000001")
    clock = 0x02AA00FFFE000001
    for n in range(4):
        sync = tp.sync(0x40 + n, two_step=True, clock_identity=clock, correction=n << 16)
        follow = tp.follow_up(0x40 + n, clock_identity=clock, timestamp=(5, n))
        side = host_sideband(klass=7, redundant=True)
        env.host.send(tp.ptp_frame(sync, host_source, vlan=VLAN_PTP if n % 2 else None), sideband=side,
                      ident=("host_sync", n))
        env.host.send(tp.ptp_frame(follow, host_source, vlan=VLAN_PTP if n % 2 else None), sideband=side,
                      ident=("host_follow_up", n))
        il_source = bytes.fromhex("02EE000000E%d" % n)
        env.il.send(tp.ptp_frame(tp.sync(0x50 + n, two_step=False, clock_identity=clock + 1, correction=99),
                                 il_source), ident=("il_sync", n))
        env.il.send(tp.ptp_frame(tp.follow_up(0x60 + n, clock_identity=clock + 1), il_source),
                    ident=("il_follow_up", n))
    master = Master(env, A, 15)
    master.sync(False)
    master.sync(True)
    master.follow_up()
    await settle(env, 400)
    await env.check_tc("tc_unchanged")
    assert env.tc_result.orphans == [0, 0]
    assert len(edits(env)) == 2


@cocotb.test()
async def test_tc_ctrl_between_sync_and_follow_up(dut):
    """Each frame follows TC_CTRL as it stood at its commit."""
    env = await start(dut, 411, enable=False)
    master = Master(env, A, 16)
    master.sync(False)
    master.sync(True, sequence_id=0x900)
    await settle(env, 300)
    await env.write(tc.TC_CTRL, 1)
    await env.cycles(300)
    master.follow_up(sequence_id=0x900)
    await settle(env, 300)
    master.sync(True, sequence_id=0x901)
    await settle(env, 300)
    await env.write(tc.TC_CTRL, 0)
    await env.cycles(300)
    master.follow_up(sequence_id=0x901)
    await settle(env, 300)
    await env.write(tc.TC_CTRL, 1)
    await env.cycles(300)
    master.follow_up(sequence_id=0x901)
    master.sync(False)
    await settle(env, 300)
    await env.check_tc("tc_ctrl_change")
    actions = [o.action for o in env.tc_result.outcomes]
    assert actions == ["keep", "keep", "drop", "keep", "keep", "drop", "edit"], actions


@cocotb.test()
async def test_correction_saturation(dut):
    """Sums past either end of the signed field saturate; the reserved maximum passes unchanged."""
    env = await start(dut, 412, latencies=False)
    await env.write(tc.ASYM[A], fixed(-30000.0))
    await env.write(tc.ASYM[B], fixed(30000.0))
    a = Master(env, A, 17)
    b = Master(env, B, 17)
    a.sync(False, correction=tc.CORRECTION_MIN + (1000 << 16))
    b.sync(False, correction=tc.CORRECTION_MAX - (1000 << 16))
    await settle(env, 100)
    a.sync(False, correction=tc.CORRECTION_MAX)
    b.sync(False, correction=tc.CORRECTION_MAX)
    await settle(env, 100)
    a.sync(True, sequence_id=0xA00)
    b.sync(True, sequence_id=0xA00)
    await settle(env, 60)
    a.follow_up(sequence_id=0xA00, correction=tc.CORRECTION_MIN + 5)
    b.follow_up(sequence_id=0xA00, correction=tc.CORRECTION_MAX - 5)
    await settle(env, 100)
    a.sync(False, correction=-(1 << 40))
    await settle(env)
    await env.check_tc("tc_saturation")
    outs = [r["out"] for r in env.tc_records]
    assert outs.count(tc.CORRECTION_MIN) == 2 and outs.count(tc.CORRECTION_MAX) == 4, outs


@cocotb.test()
async def test_reset_in_mid_traffic(dut):
    """Reset while PTP and bulk frames flow, TC_CTRL written and read in the first cycle after it."""
    env = await start(dut, 413)
    master = Master(env, A, 18)
    bulk = Bulk(env, A, 5)
    master.sync(True, sequence_id=0xB00)
    await settle(env, 60)
    for _ in range(3):
        bulk.send(BIG)
        master.sync(False)
    await env.cycles(500)
    await env.assert_reset(8)
    access = await env.first_cycle_access(tc.TC_CTRL, 1, tc.TC_CTRL)
    env.log.info("first-cycle access: %s", access)
    problems = []
    if access["aw"] != 1 or access["ar"] != 1:
        problems.append("TC_CTRL access not accepted in the first cycle after reset: %s" % access)
    if access["rdata"] != 1:
        problems.append("TC_CTRL read in the cycle of its write returned %s" % access["rdata"])
    await env.wait_init(env.released)
    await env.configure()
    await set_latencies(env)
    await settle(env, 100)
    master.follow_up(sequence_id=0xB00)
    await settle(env, 100)
    master.sync(True, sequence_id=0xB01)
    await settle(env, 60)
    master.follow_up(sequence_id=0xB01)
    await settle(env)
    try:
        await env.check_tc("tc_reset", timestamps=False)
    except AssertionError as error:
        problems.append(str(error))
    assert not problems, "; ".join(problems)
    assert env.tc_result.orphans == [0, 1]


# -----------------------------------------------------------------------------
# Measured link delay
# -----------------------------------------------------------------------------
CLOCK_ID_HI = 0x0250
CLOCK_ID_LO = 0x0254
PD_CTRL = (0x0500, 0x0540)
PD_INTERVAL = (0x0504, 0x0544)
PD_STATUS = (0x0514, 0x0554)
CABLE_NS = {A: (500.0, 500.0), B: (10.0, 10.0)}
DELAY_TOLERANCE_NS = 3.2


@cocotb.test()
async def test_cables_of_different_length(dut):
    """Cables of 100 m on A and 2 m on B measured by the peer-delay engine enter the corrections. The
    transparent-clock model takes PD_DELAY as read, so each PD_DELAY must first match its cable less the
    block's PHY latencies."""
    env = await start(dut, 414)
    env.own_pdelay = True
    peers = {}
    for port in (A, B):
        peers[port] = PdelayPeer(env, port, 0x0011_22FF_FE00_0100 + port, bytes.fromhex("02DD000001%02X" % port),
                                 cable_ns=CABLE_NS[port]).start()
    await env.write(CLOCK_ID_HI, 0x02AA00FF)
    await env.write(CLOCK_ID_LO, 0xFE000001)
    for port in (A, B):
        await env.write(PD_INTERVAL[port], 3000)
        await env.write(PD_CTRL[port], 1 << 1)

    # filters settle
    valid = {A: False, B: False}
    for _ in range(40):
        await env.cycles(1000)
        for port in (A, B):
            valid[port] = bool(await env.read(PD_STATUS[port]) & 1)
        if all(valid.values()):
            break
    await env.cycles(7000)
    for port in (A, B):
        await env.write(PD_CTRL[port], 0)
    await env.cycles(4000)
    for port in (A, B):
        peers[port].stop()
    delay = {p: tc.signed32(await env.read(tc.PD_DELAY[p])) for p in (A, B)}
    env.pd_delay = [delay[A], delay[B]]
    scale = tc.PD_DELAY_SCALE
    env.log.info("PD_DELAY A %.3f ns, B %.3f ns; partner cables %.1f and %.1f ns", delay[A] / scale,
                 delay[B] / scale, peers[A].mean_cable_ns(), peers[B].mean_cable_ns())

    masters = {A: Master(env, A, 19), B: Master(env, B, 19)}
    for vlan in (None, VLAN_PTP):
        for port in (A, B):
            masters[port].sync(False, vlan=vlan)
            await settle(env, 100)
            masters[port].sync(True, vlan=vlan)
            await settle(env, 60)
            masters[port].follow_up(vlan=vlan)
            await settle(env, 100)
    after = {p: tc.signed32(await env.read(tc.PD_DELAY[p])) for p in (A, B)}

    problems = []
    requests = {p: sum(1 for f in env.watch[(p, "tx")].frames if f.data[:6] == tp.PDELAY_GROUP) for p in (A, B)}
    if not all(valid.values()):
        problems.append("PD_STATUS delay valid never rose: %s, peer-delay frames sent %s" % (valid, requests))
    if after != delay:
        problems.append("PD_DELAY moved while the initiators were off: %s then %s" % (delay, after))
    for port in (A, B):
        wanted = peers[port].mean_cable_ns() - (PHY_RX_NS[port] + PHY_TX_NS[port]) / 2
        if abs(delay[port] / scale - wanted) > DELAY_TOLERANCE_NS:
            problems.append("PD_DELAY of %s %.3f ns, the link %.3f ns" % (nm.PORT_NAMES[port], delay[port] / scale,
                                                                          wanted))
    try:
        await env.check_tc("tc_cables")
    except AssertionError as error:
        problems.append(str(error))
    assert not problems, "; ".join(problems)
    assert len(edits(env)) == 8


# -----------------------------------------------------------------------------
# Register writes at their boundary cycles
# -----------------------------------------------------------------------------
async def until(env, cycle):
    while env.now() < cycle:
        await RisingEdge(env.dut.clk)


def places(env, record, sequence_id):
    """Ingress Start, egress Start and egress correctionField cycles of a forwarded Sync from A."""
    for out in env.watch[(B, "tx")].frames:
        view = tp.PtpView(out.data)
        if len(out.wire) > 4 and view.is_ptp and view.message_type == tp.SYNC and view.sequence_id == sequence_id:
            field = tc.byte_cycle(out.sfd, view.offset + tc.CORRECTION_OFFSET)
            return {"ingress": record.start, "egress": out.start, "field": field}
    raise AssertionError("Sync %d from A never left B" % sequence_id)


async def boundary_writes(env, register, values, point, offsets, tries=4):
    """Writes of the values in turn, each with a one-step Sync from A timed so that the given point
    of the frame falls offset cycles after the write's response. The forwarding time moves by a
    cycle from frame to frame, so a miss is tried again with the timing corrected by it. Returns the
    offsets seen and the number of Syncs sent."""
    master = Master(env, A, 9)
    record = master.sync(False)
    await settle(env, 200)
    lead = places(env, record, master.sequence_id)[point] - record.start

    # the first value measures the write's latency
    issued = env.now()
    response = await env.write(register, values[0])
    latency = response - issued

    placed = []
    count = 1
    for offset in offsets:
        shift = 0
        for _ in range(tries):
            value = values[count % len(values)]
            count += 1
            target = env.now() + 400
            start = target + offset - lead - shift

            async def send(start=start):
                await until(env, start - 1)
                return master.sync(False)

            task = cocotb.start_soon(send())
            await until(env, target - latency)
            response = await env.write(register, value)
            record = await task
            await settle(env, 200)
            seen = places(env, record, master.sequence_id)[point] - response
            placed.append(seen)
            if seen == offset:
                break
            shift += seen - offset
    return placed, count


@cocotb.test()
async def test_asymmetry_write_at_the_correction_field(dut):
    """ASYM of A written while one-step Syncs from A leave B with their correctionField starting
    6, 7 and 8 cycles after the write's response: the first takes the old value, the others the new."""
    env = await start(dut, 431)
    values = [fixed(37.5), fixed(437.5), fixed(-262.5), fixed(137.5), fixed(-62.5), fixed(337.5)]
    meant = (6, 7, 8, 6, 7, 8)
    placed, count = await boundary_writes(env, tc.ASYM[A], values, "field", meant)
    assert set(meant) <= set(placed), "stimulus: correctionField %s cycles after the responses" % placed
    await env.check_tc("tc_asym_boundary")
    assert len(edits(env)) == count, "expected %d edits, checked %d" % (count, len(edits(env)))


@cocotb.test()
async def test_receive_latency_write_at_the_start(dut):
    """PHY_RX_LAT of A written while one-step Syncs from A have their Start 2 and 1 cycles before
    the write's response, at it and after it: the first takes the old value in its correction and
    host stamp, the others the new."""
    env = await start(dut, 432)
    values = [fixed(11.5), fixed(111.5), fixed(41.5), fixed(211.5), fixed(161.5), fixed(61.5), fixed(91.5)]
    meant = (-2, -1, 0, 1, -2, -1, 0, 1)
    placed, count = await boundary_writes(env, tc.PHY_RX_LAT[A], values, "ingress", meant)
    assert set(meant) <= set(placed), "stimulus: Start %s cycles after the responses" % placed
    await env.check_tc("tc_rx_latency_boundary")
    assert len(edits(env)) == count, "expected %d edits, checked %d" % (count, len(edits(env)))


@cocotb.test()
async def test_transmit_latency_write_at_the_start(dut):
    """PHY_TX_LAT of B written while one-step Syncs from A start on B 2 and 1 cycles before the
    write's response, at it and after it: the first takes the old value in its correction, the
    others the new."""
    env = await start(dut, 433)
    values = [fixed(6.25), fixed(106.25), fixed(36.25), fixed(206.25), fixed(156.25), fixed(56.25), fixed(86.25)]
    meant = (-2, -1, 0, 1, -2, -1, 0, 1)
    placed, count = await boundary_writes(env, tc.PHY_TX_LAT[B], values, "egress", meant)
    assert set(meant) <= set(placed), "stimulus: Start on B %s cycles after the responses" % placed
    await env.check_tc("tc_tx_latency_boundary")
    assert len(edits(env)) == count, "expected %d edits, checked %d" % (count, len(edits(env)))
