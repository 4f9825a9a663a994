# =============================================================================
# test_release3_gaps.py : combined release-3 scenarios against the models
# =============================================================================
import random

import cocotb

import node_model as nm
import regs_model as rm
import servo_model as sv
import sup_model as su
import switch_model as sm
import tm_prp as tp
import tm_topframes as tf
from gap_bench import GapBench, LanGrandmaster, feed_plan, pacing_faults
from servo_bench import INTERVAL
from servo_model import UNIT
from sup_bench import SupBench
from tm_fabric import host_sideband
from tm_grandmaster import clock_at_second
from tm_prp import ModeEnv
from tm_traffic import GROUP, PairPlan, periodic_sizes, source_mac

A = nm.PORT_A
B = nm.PORT_B

SECONDS = 1000
FAR = 10**7
RATE = 30_000
LOCKED_BY = 16_000
QUICK = {sv.LOCK_THRESHOLD: 20, sv.LOCK_COUNT: 2}
SOURCES_RINGS = 0b011


def ns(value):
    return value * UNIT


async def after_pulse(bench):
    """Just after a pps_in pulse, so that the next one, already planned, falls after the checks."""
    count = len(bench.pps.pulses)
    while len(bench.pps.pulses) == count:
        await bench.cycles(16)
    await bench.cycles(20)


def rounds_between(model, since, until):
    return [r for r in model.rounds if since < r.cycle <= until]


def describe(rounds):
    return ["%d:%s:%s" % (r.number, "+".join(sv.SOURCE_NAMES[s] for s in sorted(r.samples)),
                          "none" if r.vote.offset is None else "used") for r in rounds]


async def supervise_every(sup, period, stop):
    """Every testbench node sends its supervision frame each period until stop() is true."""
    while not stop():
        sup.ring.supervise()
        await sup.env.cycles(period)


async def compare_entries(sup, indices):
    """Each entry read while frames keep arriving: it must match the model as it stood either
    when the read was asked for or when its fields were returned."""
    errors = []
    for index in indices:
        sup.advance(sup.now())
        fields = {index: await sup.read_entry(index)}
        before = sup.compare_table(fields)
        sup.advance(sup.now())
        if before and sup.compare_table(fields):
            errors += before
    return errors


async def sup_state(sup, label, indices):
    """Node table, own flag, counters and IRQ bit 10 against the supervision model."""
    await sup.env.cycles(64)
    errors = await compare_entries(sup, indices)
    sup.advance(sup.now())
    status = await sup.env.read(su.SUP_STATUS)
    if status != sup.model.status():
        errors.append("SUP_STATUS %d, model %d" % (status, sup.model.status()))
    _, wrong = await sup.check_counters(names=("SUP_RX", "RING_BREAK", "SUP_MALFORMED", "NODE_FULL"))
    errors += wrong
    irq = await sup.env.read(rm.IRQ_STATUS) & su.IRQ_RING_BREAK
    if bool(irq) != bool(sup.model.irq & su.IRQ_RING_BREAK):
        errors.append("IRQ_STATUS bit 10 is %d, model %d" % (bool(irq), bool(sup.model.irq & su.IRQ_RING_BREAK)))
    return ["%s: %s" % (label, text) for text in errors]


# -----------------------------------------------------------------------------
# Ring break while LOCKED, no PPS, a Follow_Up lost in the break's round
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_ring_break_locked_without_pps(dut):
    """HSR-SAN RedBox, LOCKED on rings A and B with no PPS source. The direction into port B breaks:
    the grandmaster's messages, four nodes' supervision frames and the node's own returning frames
    stop there, and in the same tick ring A loses its Follow_Up. That tick is one missed round, the
    lone ring A with its seconds right is then used round after round, LOCKED is kept without a
    rejection, the own and node flags rise with RING_BREAK and IRQ bit 10, and the repair clears
    the flags and brings B back into the rounds."""
    bench = GapBench(dut, "break_no_pps")
    await bench.start(clock_at_second(SECONDS, FAR, RATE), nm.MODE_REDBOX_SAN, pps=False, phc_offset=ns(20),
                      config=QUICK)
    unit = 512
    sup = await bench.attach_supervision(su.MODE_REDBOX_SAN, 301, unit=unit, sweep=8, forget=200, brk=6,
                                         interval=2 * unit)
    nodes = sup.ring.add_nodes([su.mac_in_set(8 + 2 * n, n) for n in range(4)])
    watched = sorted(su.set_of(node.mac) * su.WAYS for node in nodes)
    running = [True]
    cocotb.start_soon(supervise_every(sup, unit, lambda: not running[0]))
    gm = bench.gm
    errors = []

    await bench.quick_lock(LOCKED_BY, sources=SOURCES_RINGS)
    await bench.between_rounds()
    errors += await sup_state(sup, "whole ring", watched)
    locked = bench.now()

    # the break and the lost Follow_Up in one tick
    lost = (gm.sequence + 1) & 0xFFFF
    gm.drop_follow_up = lambda port, sequence: port == A and sequence == lost
    gm.enabled[B] = False
    sup.ring.cut(B, len(nodes))
    broken = bench.now()
    await bench.until(broken + 8 * INTERVAL)
    errors += await sup_state(sup, "direction into B broken", watched)
    if not sup.model.own_flag or not all(sup.model.table.entries[i].one_path for i in watched):
        errors.append("stimulus: the model flags own %s and entries %s" % (
            sup.model.own_flag, [sup.model.table.entries[i].one_path for i in watched]))

    # repair
    repaired = bench.now()
    gm.enabled[B] = True
    sup.ring.repair()
    await bench.until(repaired + 4 * INTERVAL)
    errors += await sup_state(sup, "repaired", watched)
    running[0] = False
    model = await bench.check()

    # the rounds as the servo model gives them
    bench.assert_stays(sv.LOCKED, locked)
    during = rounds_between(model, broken, repaired)
    missed = [c for c in model.all_missed if broken < c <= repaired]
    bench.log.info("rounds during the break %s, missed at %s", describe(during), missed)
    if len(missed) != 1:
        errors.append("the model counts %d missed rounds in the break, the scenario wants 1" % len(missed))
    if not during or any(set(r.samples) != {sv.SOURCE_A} or r.vote.offset is None or r.vote.flagged
                         for r in during[1:]):
        errors.append("rounds in the break are not lone ring A rounds that use an offset: %s" % describe(during))
    after = rounds_between(model, repaired + INTERVAL, bench.now())
    if not after or any(set(r.samples) != {sv.SOURCE_A, sv.SOURCE_B} for r in after):
        errors.append("rounds after the repair do not take A and B: %s" % describe(after))
    counters = model.counters()
    if counters[sv.REJECT[0]] or counters[sv.REJECT[1]] or counters[sv.NO_MAJORITY]:
        errors.append("the model rejects or splits a round: REJECT %d %d, NO_MAJORITY %d" % (
            counters[sv.REJECT[0]], counters[sv.REJECT[1]], counters[sv.NO_MAJORITY]))
    assert not errors, "%d errors, first: %s" % (len(errors), "; ".join(errors[:6]))


# -----------------------------------------------------------------------------
# Servo LOCKED through line-rate duplicate traffic with skew and wrap
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_servo_locked_under_skewed_line_rate(dut):
    """QuadBox, LOCKED on A, B and the PPS. Both ring inputs then run back to back with minimum
    frames of four sources at A/B skew 0 to 64, their numbers wrapping through 0, and the
    grandmaster's messages queued between them. Every Sync and Follow_Up of both ports reaches
    the servo, so every round takes A and B, LOCKED is kept with no round missed, and each data
    number reaches the interlink once, as the servo and node models give."""
    bench = GapBench(dut, "servo_load")
    await bench.start(clock_at_second(SECONDS, FAR, RATE), nm.MODE_QUADBOX, phc_offset=ns(20), config=QUICK)
    env = bench.env
    await bench.quick_lock(LOCKED_BY)
    await bench.between_rounds()
    locked = bench.now()

    plan = PairPlan([source_mac(200 + s) for s in range(4)], 140, 64, [21, 64, 0, 45], early=A,
                    first_seq=65536 - 70, dst=GROUP, ident_base=30000000, fill_dst=GROUP)
    began = bench.now()
    await feed_plan(env, plan)
    await env.wait_sources(limit=40000)
    ended = bench.now()
    await bench.until(ended + 2 * INTERVAL)
    await after_pulse(bench)
    model = await bench.check()
    await env.check("servo_load", timestamps=False, tshark=False)

    errors = []
    bench.assert_stays(sv.LOCKED, locked)
    skew = plan.measured_skew()
    # both inputs are busy until the early one has sent its last copy
    busy_until = min(max(r.start for r, _ in plan.records[port]) for port in (A, B))
    faults = pacing_faults(env, began + 200, busy_until)
    bench.log.info("%d and %d frames on A and B from %d to %d, measured skew %d, %d pacing gaps",
                   len(plan.records[A]), len(plan.records[B]), began, ended, skew, len(faults))
    if skew != 64:
        errors.append("stimulus: measured skew %d, planned 64" % skew)
    if faults:
        errors.append("stimulus: ring inputs not back to back, first gap %s" % (faults[0],))
    during = rounds_between(model, began + 500, ended + INTERVAL)
    if len(during) < 4 or any(not {sv.SOURCE_A, sv.SOURCE_B} <= set(r.samples) or r.vote.offset is None
                              for r in during):
        errors.append("rounds under load do not all take A and B and use an offset: %s" % describe(during))
    missed = [c for c in model.all_missed if c > locked]
    if missed:
        errors.append("the model counts missed rounds at %s" % missed)
    numbers = {}
    for frame in env.il.received:
        parsed = nm.parse(frame.data)
        if parsed is not None and parsed.hsr and parsed.sa in plan.sources:
            numbers[(parsed.sa, parsed.seq)] = numbers.get((parsed.sa, parsed.seq), 0) + 1
    wanted = {(s, (plan.first_seq + j) % nm.SEQ_MOD) for s in plan.sources for j in range(plan.count)}
    if set(numbers) != wanted or any(v != 1 for v in numbers.values()):
        errors.append("interlink numbers: %d of %d, %d more than once" % (
            len(wanted & set(numbers)), len(wanted), sum(1 for v in numbers.values() if v > 1)))
    assert not errors, "%d errors, first: %s" % (len(errors), "; ".join(errors[:6]))


# -----------------------------------------------------------------------------
# Full node table and a ring break
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_full_table_ring_break(dut):
    """HSR-PRP RedBox with 256 ring nodes, four in every set, filling the node table. The direction
    into port B breaks: all four ways of each set cross the break time at the same sweep visit, so
    every entry and the own record are flagged, RING_BREAK counts each rise and IRQ bit 10 is set.
    The repair clears every flag with nothing more counted, and NODE_COUNT stays 256."""
    unit = 1024
    period = 6 * unit
    sup = SupBench(dut, 302, mode=su.MODE_REDBOX_PRP, unit=unit, sweep=16, forget=400, brk=12, interval=2 * unit,
                   loop=True)
    await sup.start()
    env = sup.env
    await sup.set_ctrl(su.CTRL_TRANSMIT | su.CTRL_TABLE)
    sup.ring.add_nodes([su.mac_in_set(target, 0x1000 * way + target) for target in range(su.SETS)
                        for way in range(su.WAYS)])
    everything = range(su.ENTRIES)
    running = [True]
    cocotb.start_soon(supervise_every(sup, period, lambda: not running[0]))
    errors = []

    await env.cycles(2 * period)
    errors += await sup_state(sup, "whole ring", everything)
    count = await env.read(su.NODE_COUNT)
    if count != su.ENTRIES or sup.model.table.count() != su.ENTRIES:
        errors.append("NODE_COUNT %d, model %d, with 256 nodes" % (count, sup.model.table.count()))

    sup.ring.cut(B, len(sup.ring.nodes))
    await env.cycles(4 * period)
    errors += await sup_state(sup, "direction into B broken", everything)
    flagged = sum(1 for e in sup.model.table.entries if e is not None and e.one_path)
    if flagged != su.ENTRIES or not sup.model.own_flag:
        errors.append("stimulus: the model flags %d entries and own %s" % (flagged, sup.model.own_flag))

    sup.ring.repair()
    await env.cycles(2 * period)
    running[0] = False
    await env.cycles(period)
    errors += await sup_state(sup, "repaired", everything)
    count = await env.read(su.NODE_COUNT)
    if count != su.ENTRIES:
        errors.append("NODE_COUNT %d after the repair, model %d" % (count, sup.model.table.count()))
    env.log.info("RING_BREAK in the model %d", sup.model.counters[su.RING_BREAK])
    errors += sup.errors
    assert not errors, "%d errors, first: %s" % (len(errors), "; ".join(errors[:6]))


# -----------------------------------------------------------------------------
# DANP: the grandmaster's messages without HSR tag on both LANs
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_danp_untagged_grandmaster(dut):
    """DANP with a PRP grandmaster whose Syncs and Follow_Ups carry no HSR tag and no trailer, VLAN
    tagged on LAN B. Both LANs and the PPS lock the clock, every round takes A and B, and a Follow_Up
    lost on A, then on B, then on both in one round never costs the lock. PTP frames reach the host
    from both LANs and never the interlink, as the servo and node models give."""
    bench = GapBench(dut, "danp_untagged")
    await bench.start(clock_at_second(SECONDS, FAR, RATE), nm.MODE_DANP, phc_offset=ns(20), config=QUICK,
                      grandmaster=LanGrandmaster)
    env = bench.env
    gm = bench.gm
    gm.vlan[B] = 5 << 13 | 100
    await bench.quick_lock(LOCKED_BY)
    await bench.between_rounds()
    locked = bench.now()

    first = gm.sequence + 2
    lost = {(A, first), (B, first + 2), (A, first + 4), (B, first + 4)}
    gm.drop_follow_up = lambda port, sequence: (port, sequence) in lost
    await bench.until(locked + 9 * INTERVAL)
    await after_pulse(bench)
    model = await bench.check()
    await env.check("danp_untagged", timestamps=False, tshark=False)

    errors = []
    bench.assert_stays(sv.LOCKED, locked)
    rounds = rounds_between(model, locked, bench.now())
    whole = [r for r in rounds if {sv.SOURCE_A, sv.SOURCE_B} <= set(r.samples)]
    bench.log.info("rounds after the lock %s", describe(rounds))
    if len(whole) < 4:
        errors.append("only %d rounds take A and B: %s" % (len(whole), describe(rounds)))
    counters = model.counters()
    if counters[sv.FU_MISSING[0]] != 2 or counters[sv.FU_MISSING[1]] != 2:
        errors.append("stimulus: the model counts FU_MISSING %d and %d, the scenario loses two on each" % (
            counters[sv.FU_MISSING[0]], counters[sv.FU_MISSING[1]]))
    to_interlink = [f for f in env.il.received if nm.parse(f.data) is not None and nm.parse(f.data).ptp]
    if to_interlink:
        errors.append("%d PTP frames reached the interlink" % len(to_interlink))
    assert not errors, "%d errors, first: %s" % (len(errors), "; ".join(errors[:6]))


# -----------------------------------------------------------------------------
# Mixed sizes at line rate with skew 64 and wrap in HSR-PRP RedBox and QuadBox
# -----------------------------------------------------------------------------
SAN_MACS = [bytes.fromhex("02DA0000%04X" % (0xB1 + n)) for n in range(4)]
RING_NODE = bytes.fromhex("02B7000000C2")
NETID = 3

# mode, PRP_CFG, early ring port, skews of the two sources
MIXED_CASES = {
    "prp": (nm.MODE_REDBOX_PRP, NETID << 4 | 1 << 1, B, (64, 37)),
    "quadbox": (nm.MODE_QUADBOX, None, A, (37, 64)),
}


def interlink_frame(mode, n, length, ident):
    """Interlink frame n of length bytes without FCS, its sources numbering through the wrap."""
    dst = GROUP if n % 4 else RING_NODE
    source = SAN_MACS[n % len(SAN_MACS)]
    seq = (nm.SEQ_MOD - 20 + n // len(SAN_MACS)) % nm.SEQ_MOD
    if mode == nm.MODE_REDBOX_PRP:
        return tp.prp_frame(dst, source, seq, nm.LAN_B, length + 4, ident)
    return tf.hsr_frame(dst, source, seq, 1, length + 4, ident)


@cocotb.parametrize(case=list(MIXED_CASES))
@cocotb.test()
async def test_mixed_sizes_skew_and_wrap(dut, case):
    """Both ring inputs back to back with 64- to 1,522-byte frames of two sources at A/B skew 64
    and 37, numbers wrapping through 0 and every ninth early copy corrupted, and the interlink
    offered frames of 60 to 1,514 bytes at its full rate, numbered through the wrap too. Each ring
    number, intact on the late path at least, reaches m_il exactly once as a good frame,
    every interlink frame leaves both ring ports once, nothing is lost, and the injected frames
    coming back around the ring are removed, as the node model gives."""
    mode, prp_cfg, early, skews = MIXED_CASES[case]
    env = ModeEnv(dut, seed=310 + list(MIXED_CASES).index(case))
    await env.start()
    await env.set_mode(mode, prp_cfg=prp_cfg)
    plan = PairPlan([source_mac(220 + 4 * list(MIXED_CASES).index(case) + s) for s in range(2)], 70,
                    periodic_sizes(2, skews, 53), list(skews), early=early, first_seq=nm.SEQ_MOD - 30, dst=GROUP,
                    corrupt={(s, j) for s in range(2) for j in range(3, 70, 9)},
                    ident_base=40000000 + 1000000 * list(MIXED_CASES).index(case), fill_dst=env.own_mac)

    rng = random.Random(len(case))
    await env.read_buf_free()
    plan.send(env)
    offered = []
    for n in range(120):
        ident = 41000000 + n
        env.il.send(interlink_frame(mode, n, rng.randint(60, 1514), ident))
        offered.append(ident)
    await env.wait_sources(limit=2_000_000)
    await env.drain()
    _, fewest = await env.read_buf_free()

    # the injected frames come back in at the other ring port
    env.collect()
    back = 0
    for egress, ingress in ((A, B), (B, A)):
        for frame in env.rings[egress].received:
            h = nm.parse(frame.data)
            if h is not None and h.hsr and h.sa in SAN_MACS and not frame.bad:
                env.rings[ingress].send(frame.data, ident=("back", ingress, back))
                back += 1
    await env.wait_sources(limit=400000)
    board = await env.check("mixed_%s" % case)

    errors = []
    measured = plan.measured_skew()
    if measured != max(skews):
        errors.append("stimulus: measured skew %d, planned %d" % (measured, max(skews)))
    busy_until = min(max(r.start for r, _ in plan.records[port]) for port in (A, B))
    first = min(r.start for records in plan.records.values() for r, _ in records)
    faults = pacing_faults(env, first, busy_until)
    if faults:
        errors.append("stimulus: ring inputs not back to back, first gap %s" % (faults[0],))
    sent = {(bytes(source), (plan.first_seq + j) % nm.SEQ_MOD) for source in plan.sources for j in range(plan.count)}
    delivered = {}
    for m in board.matched(nm.PORT_IL):
        x = m.expected
        if x.ingress in (A, B) and not m.observed.bad and x.key and x.key[0] == "deliver":
            delivered[x.key[1:]] = delivered.get(x.key[1:], 0) + 1
    missing = sent - set(delivered)
    twice = [k for k, n in delivered.items() if n > 1]
    if missing or twice:
        errors.append("m_il: %d numbers missing, %d twice" % (len(missing), len(twice)))
    for egress in (A, B):
        out = [tf.ident_of(m.observed.data) for m in board.matched(egress) if m.expected.ingress == nm.PORT_IL]
        if sorted(out) != sorted(offered):
            errors.append("interlink frames on %s: %d of %d, %d twice" % (
                nm.PORT_NAMES[egress], len(set(out) & set(offered)), len(offered), len(out) - len(set(out))))
    returned = [m for e in range(4) for m in board.matched(e)
                if isinstance(m.expected.ident, tuple) and m.expected.ident[0] == "back"]
    if back != 2 * len(offered) or returned:
        errors.append("%d injected copies came back, %d left the node again" % (back, len(returned)))
    drops = sum(env.model.drops[e][c].high for e in range(4) for c in range(8))
    if drops:
        errors.append("the model tail-drops %d copies at default queue limits" % drops)
    env.log.info("%s: %d and %d frames on A and B, skew %d, %d interlink frames, peak occupancy %d of %d cells",
                 case, len(plan.records[A]), len(plan.records[B]), measured, len(offered), sm.NCELL - fewest, sm.NCELL)
    assert not errors, "%d errors, first: %s" % (len(errors), "; ".join(errors[:6]))


# -----------------------------------------------------------------------------
# Mode change under traffic, then the same numbers again
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_mode_change_under_traffic_restart(dut):
    """QuadBox with both ring inputs back to back (two sources at skew 40, numbers wrapping through
    0) and tagged interlink frames, so that copies wait in the interlink and ring egress queues.
    While the ring inputs keep sending, every port is disabled and the mode set to HSR-PRP RedBox.
    Every copy queued at the mode write, and every copy of a frame still arriving at the disable,
    is discarded unsent and counted in TAIL_DROP of its egress and class, as the node model gives.
    Only a frame already leaving at the write may be sent, to its end. No frame starts on any egress
    until STATUS bit 0 rises, BUF_FREE then reads its value after reset, and the rest of the traffic
    is handled in the new mode. Back in QuadBox, the same ring numbers and interlink frames are sent
    again: no entry of an earlier mode is seen, so each ring number reaches m_il exactly once and
    every interlink frame leaves both ring ports once.

    The write takes effect between its issue and its response, so a ring frame starting within
    ENABLE_MARGIN cycles of the response that disables or enables its port may be taken or ignored.
    The model accepts both outcomes for it (its counts, tail drops included, as ranges), and every
    copy that leaves is still checked against the model."""
    env = ModeEnv(dut, seed=320)
    await env.start()
    await env.set_mode(nm.MODE_QUADBOX)
    sources = [source_mac(230 + s) for s in range(2)]
    sizes = periodic_sizes(2, (40, 40), 71)

    def ring_plan(phase):
        return PairPlan(sources, 120, lambda position: min(sizes(position), 333), [40, 40], early=A,
                        first_seq=nm.SEQ_MOD - 60, dst=GROUP, ident_base=50000000 + 1000000 * phase,
                        fill_dst=GROUP)

    def offer_interlink(phase):
        idents = []
        for n in range(40):
            ident = 52000000 + 100000 * phase + n
            env.il.send(interlink_frame(nm.MODE_QUADBOX, n, 60 + 30 * (n % 12), ident))
            idents.append(ident)
        return idents

    # phase 0: the change comes while both ring inputs are busy
    plan = ring_plan(0)
    plan.send(env)
    offer_interlink(0)
    total = len(plan.early_list) + len(plan.late_list)
    while sum(1 for r in env.rings[A].sent + env.rings[B].sent if r.sent) < total // 2:
        await env.cycles(32)
    written, sweeping, done = await env.change_mode(nm.MODE_REDBOX_PRP, prp_cfg=NETID << 4 | 1 << 1)
    busy = [nm.PORT_NAMES[p] for p in (A, B) if not env.rings[p].idle()]
    await env.wait_sources(limit=400000)
    await env.drain()

    # phase 1: the same numbers in QuadBox again
    await env.change_mode(nm.MODE_QUADBOX)
    restarted = env.now()
    again = ring_plan(1)
    again.send(env)
    idents = offer_interlink(1)
    await env.wait_sources(limit=400000)
    try:
        board = await env.check("mode_restart")
        model_error = None
    except AssertionError as error:
        board = env.scoreboard
        model_error = str(error)
        if board is None:
            raise

    errors = []
    if busy != ["A", "B"]:
        errors.append("stimulus: ring inputs busy at the change %s" % busy)
    discarded = sum(env.model.drops[e][c].low for e in range(4) for c in range(8))
    if not discarded:
        errors.append("stimulus: the model discards no queued copy at the mode change")
    errors += env.sweep_faults()

    # the restart: each number once, each interlink frame once on each ring
    delivered = {}
    for m in board.matched(nm.PORT_IL):
        x = m.expected
        if (x.ingress in (A, B) and not m.observed.bad and x.key and x.key[0] == "deliver"
                and m.observed.start is not None and m.observed.start > restarted):
            delivered[x.key[1:]] = delivered.get(x.key[1:], 0) + 1
    wanted = {(bytes(source), (again.first_seq + j) % nm.SEQ_MOD) for source in sources for j in range(again.count)}
    missing = wanted - set(delivered)
    twice = [k for k, n in delivered.items() if n > 1 and k in wanted]
    if missing or twice:
        errors.append("after the restart: %d numbers missing on m_il, %d twice" % (len(missing), len(twice)))
    for egress in (A, B):
        out = [tf.ident_of(m.observed.data) for m in board.matched(egress) if m.expected.ingress == nm.PORT_IL]
        out = [i for i in out if i in idents]
        if sorted(out) != sorted(idents):
            errors.append("restart interlink frames on %s: %d of %d" % (nm.PORT_NAMES[egress], len(set(out)),
                                                                      len(idents)))
    env.log.info("mode write at %d, sweep seen until %d, STATUS bit 0 seen at %d, the model discards %d copies",
                 written, sweeping, done, discarded)
    if model_error is not None:
        errors.append("node model: %s" % model_error)
    assert not errors, "%d errors, first: %s" % (len(errors), "; ".join(errors[:6]))


# old mode, new mode, PRP_CFG of the new mode
QUEUED_CHANGES = {
    "quad_prp": (nm.MODE_QUADBOX, nm.MODE_REDBOX_PRP, NETID << 4 | 1 << 1),
    "san_quad": (nm.MODE_REDBOX_SAN, nm.MODE_QUADBOX, None),
    "danh_san": (nm.MODE_DANH, nm.MODE_REDBOX_SAN, None),
}


@cocotb.parametrize(change=list(QUEUED_CHANGES))
@cocotb.test()
async def test_queued_interlink_frames_held_through_sweep(dut, change):
    """m_il_tready held low while ring A brings eight tagged multicast frames, which wait for m_il.
    The mode is changed with every port off and m_il_tready raised just after the mode write. A
    first beat already offered on m_il at the write belongs to a frame already leaving, which is sent
    to its end. Every other queued frame is discarded unsent and counted in TAIL_DROP of the
    interlink and its class, so nothing starts on any egress before STATUS bit 0 rises, nothing of
    the eight leaves afterwards, and BUF_FREE reads its value after reset once bit 0 is up. The
    counters and what leaves are as the node model gives."""
    old, new, prp_cfg = QUEUED_CHANGES[change]
    env = ModeEnv(dut, seed=321 + list(QUEUED_CHANGES).index(change))
    await env.start()
    await env.set_mode(old)
    node = bytes.fromhex("02B7000000C3")
    env.il.sink.pause = True
    base = 53000000 + 1000 * list(QUEUED_CHANGES).index(change)
    for n in range(8):
        env.rings[A].send(tf.hsr_frame(GROUP, node, 100 + n, 0, 128, base + n), ident=base + n)
    await env.wait_sources()
    await env.cycles(200)
    env.collect()
    early = len(env.il.received)

    def release():
        env.il.sink.pause = False

    written, sweeping, done = await env.change_mode(new, prp_cfg=prp_cfg, after_write=release)
    await env.drain()

    errors = []
    if early:
        errors.append("stimulus: %d frames left m_il while m_il_tready was low" % early)
    starts = [f.start for f in env.il.received if f.start is not None]
    offered = nm.PORT_IL in env.changes[-1]["offered"]
    env.log.info("%s: mode write at %d (first beat offered on m_il %d), sweep seen until %d, STATUS bit 0 seen at "
                 "%d, m_il starts %s", change, written, offered, sweeping, done, starts)
    errors += env.sweep_faults()
    if len(starts) > int(offered):
        errors.append("%d of the 8 queued frames leave m_il after the mode write at cycle %d (first beat offered "
                      "%d), at %s" % (len(starts), written, offered, starts))
    try:
        await env.check("held_through_sweep_%s" % change, tshark=False)
    except AssertionError as error:
        errors.append("node model: %s" % error)
    discarded = env.model.drops[nm.PORT_IL]
    if sum(d.low for d in discarded) != 8 - int(offered):
        errors.append("the model counts %d discards at m_il, %d frames queued" % (sum(d.low for d in discarded),
                                                                                8 - int(offered)))
    assert not errors, "%d errors, first: %s" % (len(errors), "; ".join(errors[:6]))


# -----------------------------------------------------------------------------
# Start beat in the dropped rest of a stream frame cut at a mode write
# -----------------------------------------------------------------------------
CUT_BYTES = 1200
FABRIC = bytes.fromhex("02EE000000B3")


@cocotb.test()
async def test_start_beat_in_the_rest_of_a_cut_frame(dut):
    """DANH, and on s_il and s_host a frame whose first 1,200 bytes are followed by the start beat
    of a new 200-byte frame (a redundant one on the host). Every port is disabled and HSR-SAN RedBox
    written about 40 cycles after both first beats, so each frame is open at the write. Both inputs
    are held until the ports are enabled again in the new mode, then the rest is offered. The rest
    before the start beat is dropped, the start beat begins a new frame that leaves both ring ports,
    and the cut frame counts once in RX and BAD_PREAMBLE of its port, as the node model gives."""
    env = ModeEnv(dut, seed=330)
    env.watch_stream_starts()
    await env.start()
    side = host_sideband(redundant=True, klass=1)
    cut_ids, new_ids = (33000, 33001), (33010, 33011)
    for stream, source, cut_id, new_id, extra in ((env.il, FABRIC, cut_ids[0], new_ids[0], {}),
                                                   (env.host, env.own_mac, cut_ids[1], new_ids[1],
                                                    {"sideband": side, "extra_sideband": side})):
        cut = tf.plain_frame(GROUP, source, 1500, cut_id)[:CUT_BYTES]
        new = tf.plain_frame(GROUP, source, 200, new_id)
        stream.send(cut + new, extra_sof=(CUT_BYTES,), **extra)
    while not all(env.stream_starts[port] for port in (nm.PORT_IL, nm.PORT_HOST)):
        await env.cycles(1)
    await env.cycles(40)

    def hold():
        env.il.source.pause = True
        env.host.source.pause = True

    written, sweeping, done = await env.change_mode(nm.MODE_REDBOX_SAN, after_write=hold)
    await env.cycles(100)
    released = env.now()
    env.il.source.pause = False
    env.host.source.pause = False
    await env.wait_sources()
    try:
        board = await env.check("start_beat_in_cut_rest", tshark=False)
        model_error = None
    except AssertionError as error:
        board = env.scoreboard
        model_error = str(error)
        if board is None:
            raise

    errors = []
    arrivals = env.stream_arrivals()
    for port, cut_id, new_id in ((nm.PORT_IL, cut_ids[0], new_ids[0]), (nm.PORT_HOST, cut_ids[1], new_ids[1])):
        name = nm.PORT_NAMES[port]
        starts = env.stream_starts[port]
        mine = [a for a in arrivals if a.port == port]
        at_write = [a for a in mine if a.written == written and tf.ident_of(a.data) == cut_id]
        new = [a for a in mine if a.written is None and not a.cut and tf.ident_of(a.data) == new_id]
        if len(starts) != 2 or not starts[0] < written < released <= starts[1]:
            errors.append("stimulus: %s start beats at %s, mode write %d, inputs released at %d"
                          % (name, starts, written, released))
        if len(mine) != 2 or len(at_write) != 1 or len(new) != 1:
            errors.append("stimulus: %s frames as the model takes them: %s" % (
                name, [(tf.ident_of(a.data), a.cut, a.written) for a in mine]))
        elif at_write[0].head >= CUT_BYTES:
            errors.append("stimulus: %s start beat may have been taken before the mode write" % name)
        for index, count in ((nm.CNT_RX, 2), (nm.CNT_BAD_PREAMBLE, 1)):
            wanted = env.model.counter_range(port, index)
            if not wanted.low == wanted.high == count:
                errors.append("the model counts %s %s as %d..%d, the scenario wants %d" % (
                    name, nm.COUNTER_NAMES[index], wanted.low, wanted.high, count))
        for egress in (A, B):
            out = [tf.ident_of(f.data) for f in env.rings[egress].received if not f.bad]
            matched = [tf.ident_of(m.observed.data) for m in board.matched(egress)]
            if out.count(new_id) != 1 or matched.count(new_id) != 1 or cut_id in out:
                errors.append("%s frames on %s: %s, the new frame %d once and the cut frame %d never" % (
                    name, nm.PORT_NAMES[egress], out, new_id, cut_id))
    errors += env.sweep_faults()
    env.log.info("mode write at %d, STATUS bit 0 seen at %d, inputs released at %d, start beats %s",
                 written, done, released, env.stream_starts)
    if model_error is not None:
        errors.append("node model: %s" % model_error)
    assert not errors, "%d errors, first: %s" % (len(errors), "; ".join(errors[:6]))
