# =============================================================================
# test_top_port_rules.py : port rules across disables and mode writes
# =============================================================================
import os
import sys

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import node_model as nm
import pdelay_model as pm
import tm_topframes as tf
from tm_fabric import SOF, host_sideband
from tm_prp import ModeEnv
from tm_scoreboard import Scoreboard
from tm_traffic import GROUP, source_mac

# The PPS bench of the PHC suite is shared, not copied.
HERE = os.path.dirname(os.path.abspath(__file__))
PHC_SUITE = os.path.join(HERE, "..", "top_phc")
if PHC_SUITE not in sys.path:
    sys.path.append(PHC_SUITE)

from test_top_phc import NS, PhcBench, cycles_to_second  # noqa: E402

A, B, IL, HOST = nm.PORT_A, nm.PORT_B, nm.PORT_IL, nm.PORT_HOST
PEER = bytes.fromhex("02BC000000A1")
FABRIC = bytes.fromhex("02EE000000B1")
ELSEWHERE = bytes.fromhex("02DD000000C1")
PDELAY = bytes.fromhex("0180C200000E")
PD_CTRL = 0x0500
ETYPE_DATA = 0x88B5


# -----------------------------------------------------------------------------
# Pin monitor
# -----------------------------------------------------------------------------
class PortWatch:
    """Stream handshakes of every cycle, and the stalled beats of m_il."""

    def __init__(self, env):
        self.env = env
        self.ready = {"s_il": [], "s_host": []}
        self.first_beats = {"s_il": [], "s_host": []}
        self.stall_faults = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        held = None
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle = self.env.now()
            for name in ("s_il", "s_host"):
                if int(getattr(dut, name + "_tready").value):
                    self.ready[name].append(cycle)
                    if int(getattr(dut, name + "_tvalid").value) and int(getattr(dut, name + "_tuser").value) & SOF:
                        self.first_beats[name].append(cycle)
            valid, ready = int(dut.m_il_tvalid.value), int(dut.m_il_tready.value)
            beat = (int(dut.m_il_tdata.value), int(dut.m_il_tkeep.value), int(dut.m_il_tlast.value),
                    int(dut.m_il_tuser.value)) if valid else None
            if held is not None and (not valid or beat != held) and len(self.stall_faults) < 8:
                self.stall_faults.append("m_il beat withdrawn or changed while stalled at cycle %d" % cycle)
            held = beat if valid and not ready else None

    def within(self, name, first, last):
        return [c for c in self.ready[name] if first <= c <= last]

    def first_beats_within(self, name, first, last):
        return [c for c in self.first_beats[name] if first <= c <= last]


async def start(dut, seed):
    env = ModeEnv(dut, seed=seed)
    await env.start()
    return env, PortWatch(env)


def own_pdelay(env, frame):
    h = nm.parse(frame.data)
    return h is not None and not h.hsr and h.da == PDELAY and h.sa == env.own_mac


# -----------------------------------------------------------------------------
# Checker inputs: PPS, a stalled interlink beat, a cut-through frame
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_pps_pulse_with_gate_open(dut):
    """PPS_CTRL 1, CLOCK_STATE 1 written with the servo disabled, PPS_WIDTH 40, PTP time set 500 ns
    before a second: pps_out pulses in the cycles the PPS model gives."""
    bench = PhcBench(dut, seed=401)
    await bench.start()
    await bench.write_gate(ctrl=1, state=1, width=40)
    effect = await bench.set_clock(0x0000_0000_4321, NS - 500)
    await bench.until(effect + cycles_to_second(NS - 500) + 40 + 200)
    model, _ = bench.check_pps()
    pulses = [c for c in model.rising_edges() if c >= effect]
    assert len(pulses) == 1, "stimulus: the model gives pulses at %s" % pulses


@cocotb.test()
async def test_stalled_interlink_beat_across_mode_write(dut):
    """DANH with m_il_tready low and three 100-byte ring frames queued for the interlink, the first
    beat of the first on m_il. CTRL 0 and then 0x40 are written. The beat stays valid and unchanged,
    the frame completes once m_il_tready rises, and the two frames behind it are discarded and
    counted as the model gives."""
    env, watch = await start(dut, 402)
    env.il.sink.pause = True
    for n in range(3):
        env.rings[A].send(tf.hsr_frame(GROUP, PEER, 20 + n, 0, 100, 4020 + n), ident=("queued", n))
    await env.wait_sources()
    await env.cycles(100)
    assert int(dut.m_il_tvalid.value), "stimulus: no first beat waits on m_il"

    async def release():
        await env.cycles(100)
        env.il.sink.pause = False

    written, sweeping, done = await env.change_mode(nm.MODE_QUADBOX, after_write=lambda: cocotb.start_soon(release()))
    board = await env.check("stalled_interlink_beat")
    assert not watch.stall_faults, "; ".join(watch.stall_faults)
    assert not env.sweep_faults(), "; ".join(env.sweep_faults())
    sent = [m.expected.ident for m in board.matched(IL) if not m.observed.bad]
    assert sent == [("queued", 0)], "frames delivered whole to the interlink: %s" % sent
    assert env.model.drops[IL][0].low == 2, "stimulus: the model discards %s" % env.model.drops[IL][0].low


@cocotb.test()
async def test_cut_through_frame_across_mode_write(dut):
    """A 1,500-byte unicast ring frame from A, not for the node, leaves B by cut-through while CTRL 0
    and then 0x40 are written. It leaves B whole with a good FCS."""
    env, watch = await start(dut, 403)
    record = env.rings[A].send(tf.hsr_frame(ELSEWHERE, PEER, 30, 0, 1500, 4030), ident="long")
    await env.cycles(120)
    written, sweeping, done = await env.change_mode(nm.MODE_QUADBOX)
    board = await env.check("cut_through_across_mode_write")
    out = [m for m in board.matched(B) if m.expected.ident == "long"]
    assert len(out) == 1 and not out[0].observed.bad and out[0].observed.fcs_good, "the frame did not leave B whole"
    assert out[0].observed.start < written < out[0].observed.end, (
        "stimulus: frame on B from %d to %d, mode write at %d" % (out[0].observed.start, out[0].observed.end, written))
    assert not env.sweep_faults(), "; ".join(env.sweep_faults())


# -----------------------------------------------------------------------------
# HSR-tagged frames to the peer-delay address
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_tagged_frames_to_the_peer_delay_address(dut):
    """DANH, PD_CTRL 1 on both ports. Ring A and then ring B, each with numbers of its own, receive an HSR-tagged multicast data frame
    and an HSR-tagged Pdelay_Req to 01-80-C2-00-00-0E. Each is forwarded to the other ring and
    delivered once to the interlink without its tag, and only the Pdelay_Req also goes to the host
    (kind 1). An untagged Pdelay_Req on each port goes to the host as kind 2 and is never forwarded."""
    env, watch = await start(dut, 404)
    for port in (A, B):
        await env.write(PD_CTRL + 0x40 * port, 1)
    frames = []
    for port in (A, B):
        frames.append((port, tf.hsr_frame(PDELAY, PEER, 5 + 10 * port, port, 70, 4040, etype=ETYPE_DATA), "data"))
        frames.append((port, tf.hsr_ptp_frame(PEER, 6 + 10 * port, port, 0x100, message_type=2, dst=PDELAY), "request"))
        request = pm.PdelayMessage(message_type=pm.PDELAY_REQ, sequence_id=0x200 + port,
                                   source=pm.PortIdentity(int.from_bytes(PEER + b"\x00\x00", "big"), 1))
        frames.append((port, pm.pdelay_frame(PEER, request), "untagged"))
    for port, data, name in frames:
        env.rings[port].send(data, ident=(name, port))
        await env.wait_sources()
        await env.cycles(300)
    await env.drain()

    expected, observed = env.run_model()
    responses = {p: [f for f in observed[p] if own_pdelay(env, f)] for p in (A, B)}
    others = dict(observed)
    for port in (A, B):
        others[port] = [f for f in observed[port] if not own_pdelay(env, f)]
    board = Scoreboard(env.log)
    board.match(expected, others, resets=env.resets[1:])
    board.check_host(env.host_stamp)
    await env.check_counters(board, observed)
    assert not board.errors, "%d scoreboard errors, first: %s" % (len(board.errors), board.errors[0])

    def outcome(name, port):
        where = {}
        for egress in (A, B, IL, HOST):
            for m in board.matched(egress):
                if m.expected.ident == (name, port) and not m.observed.bad:
                    where.setdefault(egress, []).append(m)
        return where

    for port in (A, B):
        other = B if port == A else A
        for name in ("data", "request"):
            where = outcome(name, port)
            wanted = {other, IL, HOST} if name == "request" else {other, IL}
            assert set(where) == wanted and all(len(v) == 1 for v in where.values()), (
                "tagged %s from %s went to %s" % (name, nm.PORT_NAMES[port], sorted(nm.PORT_NAMES[e] for e in where)))
            assert not nm.parse(where[IL][0].observed.data).hsr, "the interlink copy kept its HSR tag"
            if name == "request":
                assert where[HOST][0].observed.kind == nm.KIND_PTP
        where = outcome("untagged", port)
        assert set(where) == {HOST} and where[HOST][0].observed.kind == nm.KIND_PDELAY, (
            "untagged request from %s went to %s" % (nm.PORT_NAMES[port], sorted(nm.PORT_NAMES[e] for e in where)))
        # the responder takes the untagged request only (two-step: response and follow-up)
        assert len(responses[port]) == 2, "%d frames of the responder on %s" % (len(responses[port]),
                                                                              nm.PORT_NAMES[port])


# -----------------------------------------------------------------------------
# Ring port disabled across the end of a cut-through frame
# -----------------------------------------------------------------------------
SWEEP_BEFORE = 12
SWEEP_AFTER = 26


@cocotb.test()
async def test_disable_across_cut_through_end(dut):
    """A 1,200-byte unicast ring frame from A leaves B by cut-through with three 100-byte raw host
    frames for B queued behind it (port_mask 0x2, class 1). CTRL bit 1 is cleared at every cycle from
    12 before to 26 after the end of the long frame on B. Each host frame is sent whole or counted in
    TAIL_DROP of B class 1, as the model gives."""
    env, watch = await start(dut, 405)
    side = host_sideband(port_mask=1 << B, klass=1)

    async def trial(index, delay):
        start_count = len(env.rings[B].received)
        drops_before = await env.read_drop(B, 1)
        env.rings[A].send(tf.hsr_frame(ELSEWHERE, PEER, 100 + index, 0, 1200, 4050 + 10 * index),
                          ident=("long", index))
        await env.cycles(60)
        for n in range(3):
            env.host.send(tf.plain_frame(ELSEWHERE, env.own_mac, 96, 4051 + 10 * index + n), sideband=side,
                          ident=("host", index, n))
        if delay is None:
            await env.wait_sources()
            await env.drain(quiet=300)
            return None
        await env.cycles(delay - 60)
        response = await env.write("CTRL", nm.CTRL_ALL & ~(1 << B))
        await env.cycles(700)
        await env.write("CTRL", nm.CTRL_ALL)
        await env.cycles(100)
        env.rings[B].collect()
        new = env.rings[B].received[start_count:]
        hosts = [f for f in new if len(f.data) == 96]
        dropped = await env.read_drop(B, 1) - drops_before
        return response, new, len(hosts), dropped

    # where the long frame ends on B with the port left on
    await trial(0, None)
    env.rings[B].collect()
    long_frame = next(f for f in env.rings[B].received if len(f.data) == 1196)
    sent_a = env.rings[A].sent[-1]
    end_offset = long_frame.end - sent_a.start

    rows = []
    problems = []
    for index, shift in enumerate(range(-SWEEP_BEFORE, SWEEP_AFTER + 1), start=1):
        # the write's response lands about 6 cycles after its issue
        response, new, hosts, dropped = await trial(index, end_offset + shift - 6)
        rows.append((response - env.rings[A].sent[-1].start - end_offset, hosts, dropped))
        if hosts + dropped != 3:
            problems.append("write response %+d cycles from the end: %d host frames sent, %d counted"
                            % (rows[-1][0], hosts, dropped))
    for row in rows:
        env.log.info("response %+d from the end of the long frame: %d sent, %d dropped", *row)
    board = await env.check("disable_across_cut_through_end")
    assert not problems, "; ".join(problems[:6])
    assert len({r[1] for r in rows}) >= 2, "stimulus: the sweep did not cross the end: %s" % rows
    assert not board.errors


# -----------------------------------------------------------------------------
# Host port disabled, or a mode write, with a host frame waiting at its first beat
# -----------------------------------------------------------------------------
HOST_LIMIT = 30


async def host_frames_waiting(dut, seed):
    env, watch = await start(dut, seed)
    await env.write("QUEUE%d_2" % IL, HOST_LIMIT << 16)
    env.il.sink.pause = True
    side = host_sideband(port_mask=1 << IL, klass=2)
    for n in range(4):
        env.host.send(tf.plain_frame(GROUP, env.own_mac, 1000, 4060 + n), sideband=side, ident=("host", n))
    await env.cycles(1200)
    env.host.collect()
    taken = len([f for f in env.host.accepted if f.sof])
    assert int(dut.s_host_tvalid.value) and not int(dut.s_host_tready.value), "stimulus: no host frame waits"
    return env, watch, taken


@cocotb.test()
async def test_host_disable_with_frame_waiting(dut):
    """Interlink class-2 limit 30 cells, m_il_tready low, four 1,000-byte raw host frames to the
    interlink. With a frame waiting at its first beat CTRL 0x7 disables the host port: s_host_tready
    stays low and no frame is taken, also once m_il is released."""
    env, watch, taken = await host_frames_waiting(dut, 406)
    response = await env.write("CTRL", nm.CTRL_ALL & ~(1 << HOST))
    await env.cycles(200)
    env.il.sink.pause = False
    await env.cycles(2500)
    hold_end = env.now()
    high = watch.within("s_host", response, hold_end)
    await env.write("CTRL", nm.CTRL_ALL)
    await env.wait_sources()
    await env.check("host_disable_waiting")
    assert taken >= 1, "stimulus: no host frame taken before the disable"
    assert not high, "s_host_tready high %d times while the host port was disabled, first at cycle %d (write " \
                     "response %d)" % (len(high), high[0], response)


@cocotb.test()
async def test_mode_write_with_host_frame_waiting(dut):
    """The same frames, with CTRL 0 and then 0x40 written instead and m_il released during the sweep:
    no frame is taken during the sweep, every frame is sent or counted, and RX of the host counts
    only the frames taken, as the model gives."""
    env, watch, taken = await host_frames_waiting(dut, 407)

    async def release():
        await env.cycles(150)
        env.il.sink.pause = False

    written, sweeping, done = await env.change_mode(nm.MODE_QUADBOX,
                                                    after_write=lambda: cocotb.start_soon(release()))
    ready = watch.within("s_host", written, sweeping) + watch.within("s_il", written, sweeping)
    await env.wait_sources()
    board = await env.check("mode_write_host_waiting")
    assert not ready, "stream tready high during the sweep (write %d, STATUS bit 0 low until %d) at %s" % (
        written, sweeping, ready[:6])
    assert not env.sweep_faults(), "; ".join(env.sweep_faults())
    assert not board.errors


# -----------------------------------------------------------------------------
# Mode write while an interlink frame streams in
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_mode_write_during_interlink_frame(dut):
    """A 1,400-byte interlink frame streams in at full rate, and CTRL 0 and then 0x20 (or back to DANH)
    are written 60 to 75 cycles after its first beat. s_il_tready stays low until STATUS bit 0
    rises, and the partly taken frame, queued for the old mode, never leaves a ring port."""
    env, watch = await start(dut, 408)
    faults = []
    partial = []
    for phase in range(16):
        mode = nm.MODE_REDBOX_SAN if env.mode == nm.MODE_DANH else nm.MODE_DANH
        marker = 4080 + phase
        beats = len(watch.first_beats["s_il"])
        env.il.send(tf.plain_frame(GROUP, FABRIC, 1400, marker), ident=("partial", phase))
        while len(watch.first_beats["s_il"]) == beats:
            await RisingEdge(dut.clk)
        first = watch.first_beats["s_il"][-1]
        while env.now() < first + 60 + phase:
            await RisingEdge(dut.clk)
        written, sweeping, done = await env.change_mode(mode)
        ready = watch.within("s_il", written, sweeping)
        if ready:
            faults.append("phase %d: s_il_tready high at %s, write %d, STATUS bit 0 low until %d"
                          % (phase, ready[:4], written, sweeping))
        partial.append(tf.filler(marker, 32))
        await env.wait_sources()
        env.il.send(tf.plain_frame(GROUP, FABRIC, 200, 4100 + phase), ident=("after", phase))
        await env.wait_sources()
        await env.cycles(300)
    board = await env.check("mode_write_during_interlink_frame")
    env.collect()
    left = [f.start for p in (A, B) for f in env.rings[p].received
            if not f.bad and any(mark in bytes(f.data) for mark in partial)]
    assert not faults, "; ".join(faults[:4])
    assert not left, "partly taken interlink frames left a ring port at cycles %s" % left[:6]
    assert not env.sweep_faults(), "; ".join(env.sweep_faults())
    after = [m for m in board.matched(A) if isinstance(m.expected.ident, tuple) and m.expected.ident[0] == "after"]
    assert after or board.matched(A), "no interlink frame reached ring A after the sweeps"
