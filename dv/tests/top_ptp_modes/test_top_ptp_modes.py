# =============================================================================
# test_top_ptp_modes.py : IEEE 1588 in the DANP, RedBox and QuadBox modes
# =============================================================================
import os

import cocotb

import node_model as nm
import pdelay_model as pm
import servo_model as sv
import tc_model as tc
import tm_ptp as tp
from ptp_modes_bench import (HOST_CLOCK, IL_SOURCE, INTERVAL, MODE_NAMES, MODES, NETID, PRP_CFG, VLAN_PTP, A, B,
                             Bulk, ModeServoBench, PdelayBench, PtpModeEnv, RingMaster, host_master, interlink_bulk,
                             interlink_pdelay, interlink_ptp, loop_back_ptp, tagged)
from servo_model import UNIT
from tm_env import build_dir
from tm_grandmaster import clock_at_second
from tm_ptp_peer import PeerClock

NS = 1 << 16

# peer delay: cables (partner to block, block to partner) and partner clocks (offset ns, rate ppb)
PD_INTERVAL = 1500
PD_DEPTH = 2
CABLE = {A: (182.5, 141.3), B: (468.2, 531.7)}
PEER_CLOCK = {A: (1_000_123_456_789, 38_000), B: (5_000_000_000_017, -41_000)}
PHY_RX_NS = {A: 11.5, B: 9.0}
PHY_TX_NS = {A: 4.0, B: 6.25}
DELAY_TOLERANCE_NS = 3.2
HOST_SYNCS = 2

# servo: a quick lock, then Follow_Ups lost on one path at a time
SECONDS = 1000
RATE = 30_000
QUICK = {sv.LOCK_THRESHOLD: 20, sv.LOCK_COUNT: 2}
LOCK_LIMIT = 26_000
CROSSING = 28_000
LOSS_ROUNDS = 7
# PTP time against the grandmaster's once locked: the lock threshold and a cycle of 3.2 ns
ACCURACY = 2 * UNIT + 3 * UNIT + UNIT // 5


def fixed(ns):
    return int(round(ns * NS)) & 0xFFFFFFFF


def record(name, text):
    path = os.path.join(build_dir(), "ptp_modes_results.txt")
    lines = []
    if os.path.exists(path):
        with open(path) as handle:
            lines = [line for line in handle if line.split(" ", 1)[0] != name]
    lines.append("%s %s\n" % (name, text))
    with open(path, "w") as handle:
        handle.writelines(sorted(lines))


async def settle(env, cycles=300):
    await env.wait_sources()
    await env.cycles(cycles)


# -----------------------------------------------------------------------------
# Transparent clock, host timestamps and peer delay
# -----------------------------------------------------------------------------
async def set_latencies(env):
    for port in (A, B):
        await env.write(tc.PHY_RX_LAT[port], fixed(PHY_RX_NS[port]))
        await env.write(tc.PHY_TX_LAT[port], fixed(PHY_TX_NS[port]))
        to_us, from_us = CABLE[port]
        await env.write(tc.ASYM[port], fixed((to_us - from_us) / 2))
    env.rx_latency = [fixed(PHY_RX_NS[A]), fixed(PHY_RX_NS[B])]


def link_delay_ns(peer, port):
    """The cable's mean delay less the block's PHY latencies, which move its stamps off the pins
    and into its turnarounds, so that both ends measure this."""
    return peer.mean_cable_ns() - (PHY_RX_NS[port] + PHY_TX_NS[port]) / 2


async def measure_links(env, bench):
    """Both initiators run against partners with their own clocks, then stop at a quiet point."""
    peers = {}
    for port, one_step in ((A, False), (B, True)):
        offset, rate = PEER_CLOCK[port]
        peers[port] = bench.peer(port, one_step=one_step, clock=PeerClock(offset, rate), cable_ns=CABLE[port],
                                 interval=2300 + 400 * port).start()
    enabled = {A: await bench.enable(A, one_step=False, depth=PD_DEPTH, interval=PD_INTERVAL),
               B: await bench.enable(B, one_step=True, depth=PD_DEPTH, interval=PD_INTERVAL)}
    await bench.clear_irq()
    await env.cycles(5 * PD_INTERVAL)
    for peer in peers.values():
        peer.next_request = None
    # stop each initiator between its requests, so that no request is cut at the write
    for port in (A, B):
        count = -(-(env.now() - enabled[port] - 700) // PD_INTERVAL)
        due = enabled[port] + count * PD_INTERVAL + 700
        if due > env.now():
            await env.cycles(due - env.now())
        ctrl = pm.CTRL_RESPONDER | (pm.CTRL_ONE_STEP if port == B else 0) | PD_DEPTH << 8
        await env.write(pm.register(pm.PD_CTRL, port), ctrl)
    await env.cycles(1500)
    seen = await bench.snapshot("measured")
    models = bench.replay()
    env.pd_delay = [pm.signed(models[p].snapshots["measured"]["PD_DELAY"], 32) for p in (A, B)]
    return peers, seen


async def transmit_stamps(env):
    """Every entry of the transmit timestamp FIFO as (tag, egress port, stamp in 2^-16 ns)."""
    entries = []
    for _ in range(await env.read("TS_COUNT")):
        info = await env.read("TS_INFO")
        seconds = (await env.read("TS_SEC_HI") & 0xFFFF) << 32 | await env.read("TS_SEC_LO")
        nanoseconds = await env.read("TS_NS")
        fraction = await env.read("TS_FRAC") & 0xFFFF
        entries.append((info & 0xFF, info >> 8 & 3, sv.timestamp_units(seconds, nanoseconds, fraction)))
    return entries


def transmit_stamp_errors(env, entries, count):
    """Each host Sync leaves both ports with an entry at the PHC time of its egress SFD on the pins."""
    wanted = {}
    for port in (A, B):
        for frame in env.watch[(port, "tx")].frames:
            view = tp.PtpView(frame.data)
            if (view.is_ptp and view.message_type == tp.SYNC
                    and view.source_port_identity[:8] == HOST_CLOCK.to_bytes(8, "big")):
                cycle, lane = frame.sfd
                wanted[(view.sequence_id & 0xFF, port)] = (cycle, env.phc.stamp(cycle, lane, port, transmit=True))
    errors = []
    if len(wanted) != 2 * count:
        errors.append("host Syncs left the ring ports as %s" % sorted(wanted))
    if sorted((tag, port) for tag, port, _ in entries) != sorted(wanted):
        errors.append("transmit timestamp entries %s, frames %s" % ([e[:2] for e in entries], sorted(wanted)))
    for tag, port, stamp in entries:
        if (tag, port) not in wanted:
            continue
        cycle, window = wanted[(tag, port)]
        if window is None:
            errors.append("transmit timestamp of tag 0x%02X on %s: no PHC time is modelled for cycle %d"
                          % (tag, nm.PORT_NAMES[port], cycle))
        elif not window[0] <= stamp <= window[1]:
            errors.append("transmit timestamp of tag 0x%02X on %s is %d units from the PHC time of its egress "
                          "SFD (%d..%d)" % (tag, nm.PORT_NAMES[port], stamp - window[0], window[0], window[1]))
    return errors


async def master_traffic(env, mode):
    """One-step and two-step messages of a ring master on both ports, idle, then behind ring frames
    at the ingress and interlink frames at the egress."""
    master = RingMaster(env, tagged(mode), 1)
    for vlan in (None, VLAN_PTP):
        await master.one_step(correction=0x1234_5678, vlan=vlan)
        await settle(env, 200)
        await master.two_step(correction=0x0000_8000, follow_correction=-0x0002_4000, vlan=vlan)
        await settle(env, 200)
    bulk = {A: Bulk(env, A, mode, 1), B: Bulk(env, B, mode, 2)}
    for first in (A, B):
        interlink_bulk(env, mode, first)
        bulk[first].send()
        await master.one_step(correction=-0x10_0000, first=first)
        bulk[first].send()
        await master.two_step(first=first)
        await settle(env, 200)
    return master


@cocotb.parametrize(mode=MODES)
@cocotb.test()
async def test_transparent_clock_and_peer_delay(dut, mode):
    """Peer delay measured on both ports, then a ring master's Syncs and Follow_Ups, one-step and
    two-step, idle and behind bulk frames, with host and interlink PTP: corrections, host copies and
    their timestamps, interlink copies and peer-delay registers against the models."""
    name = "ptp_%s_tc" % MODE_NAMES[mode]
    env = PtpModeEnv(dut, seed=600 + mode)
    await env.start_in(mode)
    bench = PdelayBench(env)
    await bench.setup()
    env.addend = 3 << 32 | 0x33330000
    await set_latencies(env)
    await env.enable_tc()
    env.own_pdelay = True
    peers, seen = await measure_links(env, bench)

    master = await master_traffic(env, mode)
    # a tagged master on the LANs, one injected by a RedBox of this NetId, one unicast to the node
    if mode == nm.MODE_DANP:
        extra = RingMaster(env, True, 2)
        await extra.one_step(correction=0x4000)
    elif mode == nm.MODE_REDBOX_PRP:
        extra = RingMaster(env, True, 2, netid=NETID)
        await extra.two_step(correction=0x4000)
    else:
        extra = RingMaster(env, True, 2, dst=env.own_mac)
        await extra.one_step(correction=0x4000)
    host_master(env, HOST_SYNCS)
    interlink_ptp(env, mode)
    returned = await loop_back_ptp(env, IL_SOURCE) if tagged(mode) else 0
    await settle(env, 600)
    await bench.snapshot("end")

    problems = []
    try:
        board = await env.check_ptp(name)
    except AssertionError as error:
        problems.append(str(error))
        board = env.scoreboard
    problems += bench.check()
    stamps = await transmit_stamps(env)
    if board is not None:
        problems += transmit_stamp_errors(env, stamps, HOST_SYNCS)

    # peer delay of each port against its cable
    for port in (A, B):
        if not seen[port]["PD_STATUS"] & pm.STATUS_DELAY_VALID:
            problems.append("ring %s: PD_STATUS delay valid never rose" % "AB"[port])
        delay = pm.signed(seen[port]["PD_DELAY"], 32) / pm.BOUND_SCALE
        wanted = link_delay_ns(peers[port], port)
        if abs(delay - wanted) > DELAY_TOLERANCE_NS:
            problems.append("ring %s: PD_DELAY %.3f ns, link %.3f ns" % ("AB"[port], delay, wanted))
        for item in peers[port].measurements:
            if abs(item["delay_ns"] - wanted) > DELAY_TOLERANCE_NS:
                problems.append("ring %s: partner measures %.3f ns from the block's answers"
                                % ("AB"[port], item["delay_ns"]))
        if len(peers[port].measurements) < 2:
            problems.append("ring %s: partner completed %d exchanges" % ("AB"[port], len(peers[port].measurements)))

    # both copies of every master message reach the host, each with its own port
    host = [m for m in (board.matched(nm.PORT_HOST) if board else [])
            if m.expected.kind == nm.KIND_PTP and nm.parse(m.observed.data).sa == master.source]
    by_port = {p: sum(1 for m in host if m.observed.ingress_port == p) for p in (A, B)}
    sent = len(master.records) // 2
    if by_port != {A: sent, B: sent}:
        problems.append("host copies of the master's %d messages by port %s" % (sent, by_port))

    if board is not None:
        host = [m for m in board.matched(nm.PORT_HOST) if nm.parse(m.observed.data).sa == extra.source]
        interlink = [m for m in board.matched(nm.PORT_IL) if nm.parse(m.observed.data).sa == extra.source]
        if sorted(m.observed.ingress_port for m in host) != sorted([A, B] * (len(extra.records) // 2)):
            problems.append("host copies of the second master from ports %s" % [m.observed.ingress_port for m in host])
        if interlink:
            problems.append("%d copies of the second master on the interlink" % len(interlink))

    # interlink PTP frames injected into the ring and back on the other port: duplicates, each
    # copy at the host, none forwarded again or delivered
    if tagged(mode) and board is not None:
        wanted_returns = 4
        host_il = [m for m in board.matched(nm.PORT_HOST) if nm.parse(m.observed.data).sa == IL_SOURCE]
        if returned != wanted_returns or len(host_il) != returned:
            problems.append("%d interlink PTP frames came back round the ring, %d meant, %d at the host"
                            % (returned, wanted_returns, len(host_il)))

    edited = [r for r in env.tc_records if r["action"] == "edit"]
    errors = [abs(r["out"] - r["want"]) / NS for r in edited if r["good"]]
    wanted_edits = {nm.MODE_DANP: 0, nm.MODE_REDBOX_PRP: 18}.get(mode, 16)
    if len(edited) != wanted_edits:
        problems.append("%d frames edited, %d meant" % (len(edited), wanted_edits))
    residence = [r["egress"] - r["ingress"] for r in edited]
    record(name, "%d corrections, worst %.4f ns from the model, SFD to SFD %s cycles; %d host PTP copies and %d "
           "transmit stamps at the pins' SFD times; PD_DELAY A %.3f ns B %.3f ns (links %.3f, %.3f)"
           % (len(errors), max(errors) if errors else 0.0,
              "%d to %d" % (min(residence), max(residence)) if residence else "no",
              len(getattr(env, "host_offsets", [])), len(stamps),
              pm.signed(seen[A]["PD_DELAY"], 32) / pm.BOUND_SCALE, pm.signed(seen[B]["PD_DELAY"], 32) / pm.BOUND_SCALE,
              link_delay_ns(peers[A], A), link_delay_ns(peers[B], B)))
    for text in problems[:10]:
        env.log.error(text)
    assert not problems, "%d problems, first: %s" % (len(problems), problems[0])


# -----------------------------------------------------------------------------
# Residence tables across a mode change
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_mode_change_sweeps_residence_tables(dut):
    """A two-step Sync forwarded in one HSR mode and its Follow_Up after a change to another: the
    sweep freed the entry, so the Follow_Up is dropped as an orphan at both egresses, while a pair
    sent after the change is corrected. HSR-SAN RedBox to QuadBox to HSR-PRP RedBox."""
    env = PtpModeEnv(dut, seed=640)
    await env.start_in(nm.MODE_REDBOX_SAN)
    await env.enable_tc()
    master = RingMaster(env, True, 3)
    for mode in (nm.MODE_QUADBOX, nm.MODE_REDBOX_PRP):
        sync = master.message(tp.SYNC, master.sequence_id + 1, two_step=True, correction=0x2000)
        follow = master.message(tp.FOLLOW_UP, master.sequence_id + 1, timestamp=(3000, 42))
        master.sequence_id += 1
        await master.send(sync)
        await settle(env, 200)
        await env.set_mode(mode, prp_cfg=PRP_CFG.get(mode))
        await master.send(follow)
        await settle(env, 200)
        await master.two_step(correction=-0x3000, follow_correction=0x1_0000)
        await settle(env, 200)
    problems = []
    try:
        await env.check_ptp("ptp_mode_change_tc")
    except AssertionError as error:
        problems.append(str(error))
    for egress in (A, B):
        actions = [o.action for o in env.tc_result.outcomes if o.frame.egress == egress]
        if actions != ["keep", "drop", "keep", "edit"] * 2:
            problems.append("stimulus: the model gives egress %s %s" % ("AB"[egress], actions))

    # each Follow_Up that left, against the residence of the Sync sent before the change
    deltas = {o.frame.key: o.frame.delta for o in env.tc_result.outcomes
              if o.frame.message_type == tp.SYNC and o.frame.delta is not None}
    for egress in (A, B):
        for frame in env.watch[(egress, "tx")].frames:
            view = tp.PtpView(frame.data)
            if view.is_ptp and view.message_type == tp.FOLLOW_UP and view.key in deltas:
                env.log.info("egress %s: Follow_Up %d left with correctionField %.3f ns, its Sync's delta %.3f ns",
                             "AB"[egress], view.sequence_id, view.correction / NS, deltas[view.key] / NS)
    assert not problems, "; ".join(problems)


# -----------------------------------------------------------------------------
# Peer delay through mode changes
# -----------------------------------------------------------------------------
async def change_mode(env, mode, back):
    """Every port off, the mode written and its sweep awaited, and the ports on again at cycle
    back or when the sweep ends, whichever is later. Returns the cycles of both CTRL writes."""
    old = env.mode
    await env.write("CTRL", old << 4)
    off = env.now()
    if mode in PRP_CFG:
        await env.write("PRP_CFG", PRP_CFG[mode])
    await env.write("CTRL", mode << 4)
    written = env.now()
    if mode != old:
        await env.wait_sweep(written)
    env.mode = mode
    await env.cycles(max(0, back - env.now()))
    await env.write("CTRL", mode << 4 | nm.CTRL_ALL)
    return off, env.now()


async def change_mode_held(env, mode, enabled, interval, dues):
    """The ports off from 300 cycles after a request of A's initiator fell due until 300 cycles
    after the `dues`-th request since. Returns at 700 cycles after a request, clear of the next."""
    count = -(-(env.now() - enabled - 300) // interval)
    start = enabled + count * interval + 300
    await env.cycles(max(0, start - env.now()))
    back = start + dues * interval
    await change_mode(env, mode, back)
    await env.cycles(max(0, back + 400 - env.now()))


@cocotb.test()
async def test_peer_delay_through_mode_changes(dut):
    """Both initiators run from DANH through DANP, HSR-SAN RedBox, HSR-PRP RedBox and QuadBox. Each
    change holds every port off across 1, 2, 0 and 3 requests: those are not sent and their
    exchanges are lost (interface section 3.10), the third loss in a row restarts the filters, and
    the registers, counters and frames follow the peer-delay model throughout."""
    env = PtpModeEnv(dut, seed=660)
    await env.start()
    bench = PdelayBench(env)
    await bench.setup()
    env.addend = 3 << 32 | 0x33330000
    env.own_pdelay = True
    peers = {}
    for port in (A, B):
        offset, rate = PEER_CLOCK[port]
        peers[port] = bench.peer(port, one_step=port == B, clock=PeerClock(offset, rate),
                                 cable_ns=CABLE[port]).start()
    enabled = await bench.enable(A, depth=PD_DEPTH, interval=PD_INTERVAL)
    await bench.enable(B, depth=PD_DEPTH, interval=PD_INTERVAL, one_step=True)
    await env.cycles(3 * PD_INTERVAL + 700)
    await bench.snapshot(MODE_NAMES[nm.MODE_DANH])
    for mode, dues in ((nm.MODE_DANP, 1), (nm.MODE_REDBOX_SAN, 2), (nm.MODE_REDBOX_PRP, 0), (nm.MODE_QUADBOX, 3)):
        await change_mode_held(env, mode, enabled, PD_INTERVAL, dues)
        await env.cycles(2 * PD_INTERVAL)
        await bench.snapshot(MODE_NAMES[mode])
    # the initiators stop between requests, so that no frame comes while the counters are read
    for port in (A, B):
        await env.write(pm.register(pm.PD_CTRL, port), pm.CTRL_RESPONDER | PD_DEPTH << 8)
    await env.cycles(1500)

    problems = bench.check()
    try:
        await env.check_ptp("ptp_pdelay_modes")
    except AssertionError as error:
        problems.append(str(error))
    models = bench.models
    for port in (A, B):
        unsent = len(models[port].unsent)
        if unsent != 6:
            problems.append("stimulus: the model has %d requests of ring %s due with the port off, 6 meant"
                            % (unsent, "AB"[port]))
        restarts = models[port].counters[pm.RESTART]
        if restarts != 2:
            problems.append("stimulus: the model restarts ring %s %d times, 2 meant" % ("AB"[port], restarts))
        final = models[port].snapshots[MODE_NAMES[nm.MODE_QUADBOX]]
        if not final["PD_STATUS"] & pm.STATUS_DELAY_VALID:
            problems.append("ring %s: the delay is not valid again in QuadBox mode" % "AB"[port])
    record("ptp_pdelay_modes", "PD_LOST A %d B %d, PD_RESTART A %d B %d, PD_DELAY at the end A %.3f ns B %.3f ns"
           % (models[A].counters[pm.LOST], models[B].counters[pm.LOST], models[A].counters[pm.RESTART],
              models[B].counters[pm.RESTART],
              pm.signed(models[A].delay_register(), 32) / pm.BOUND_SCALE,
              pm.signed(models[B].delay_register(), 32) / pm.BOUND_SCALE))
    for text in problems[:10]:
        env.log.error(text)
    assert not problems, "%d problems, first: %s" % (len(problems), problems[0])


# -----------------------------------------------------------------------------
# Peer-delay frames from the interlink
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_interlink_peer_delay_frames(dut):
    """A Pdelay_Req from the interlink in each of the five modes, in DANH, DANP and the RedBox modes
    untagged and in QuadBox mode tagged: each is handled as any interlink frame of its mode
    (interface specification, sections 3.3 and 3.12), since no rule sets peer-delay frames apart
    on that path."""
    env = PtpModeEnv(dut, seed=650)
    await env.start()
    for number, mode in enumerate((nm.MODE_DANH,) + MODES):
        if mode != nm.MODE_DANH:
            await env.set_mode(mode, prp_cfg=PRP_CFG.get(mode))
        interlink_pdelay(env, mode, number)
        await settle(env, 400)
    problems = []
    try:
        board = await env.check_ptp("ptp_interlink_pdelay")
    except AssertionError as error:
        problems.append(str(error))
        board = env.scoreboard
    sent = {p: [m.observed.start for m in board.matched(p) if tp.PtpView(m.observed.data).is_ptp] for p in (A, B)}
    env.log.info("interlink Pdelay_Req frames matched at the ring egresses: A %s, B %s", sent[A], sent[B])
    assert not problems, "; ".join(problems)


# -----------------------------------------------------------------------------
# Servo: both paths as samples, Follow_Up loss on one path
# -----------------------------------------------------------------------------
async def lock_problems(bench, name, locked, model):
    """Faults of a run that must keep LOCKED: the forwarded PTP frames against the model, a state
    other than LOCKED after the lock, and a missed round or a step in the model."""
    problems = []
    try:
        await bench.env.check_ptp(name, timestamps=False)
    except AssertionError as error:
        problems.append(str(error))
    left = [(c, sv.STATE_NAMES[s]) for c, e, s in bench.states if c >= locked and s != sv.LOCKED]
    if left:
        problems.append("SERVO_STATE left LOCKED: %s" % left[:4])
    counters = model.counters()
    if counters[sv.MISSED_ROUNDS] or counters[sv.STEPS]:
        problems.append("model: %d missed rounds, %d steps" % (counters[sv.MISSED_ROUNDS], counters[sv.STEPS]))
    return problems


@cocotb.parametrize(mode=MODES)
@cocotb.test()
async def test_servo_both_paths_and_follow_up_loss(dut, mode):
    """The grandmaster's two-step messages on both paths, VLAN-tagged on B: each round takes A and B
    while LOCKED. Then one Follow_Up lost on A and every other one on B twice: LOCKED kept, no round
    missed, pps_out pulses, and the forwarded copies corrected."""
    name = "ptp_%s_servo" % MODE_NAMES[mode]
    bench = ModeServoBench(dut, name, mode, seed=620 + mode)
    await bench.start(clock_at_second(SECONDS, bench.at(CROSSING), RATE), phc_offset=20 * UNIT, config=QUICK)
    bench.gm.vlan[B] = VLAN_PTP
    bench.expect_crossing(bench.at(CROSSING))
    await bench.enable()
    await bench.wait_state(sv.LOCKED, bench.at(LOCK_LIMIT) - bench.now())
    locked = bench.now()
    await bench.wait_rounds(2)
    await bench.probe()

    losses_from = bench.now()
    base = bench.gm.sequence + 2
    lost = {A: {base}, B: {base + 2, base + 4}}
    bench.gm.drop_follow_up = lambda port, sequence: sequence in lost[port]
    await bench.until(losses_from + LOSS_ROUNDS * INTERVAL)
    await bench.probe()
    model = await bench.check()

    problems = await lock_problems(bench, name, locked, model)
    both = [s for s in bench.snapshots if locked <= s.cycle < losses_from]
    if not both or any(s.taking[:2] != (sv.SOURCE_A, sv.SOURCE_B) for s in both):
        problems.append("rounds before the losses took part as %s" % [s.taking for s in both])
    counters = model.counters()
    if counters[sv.FU_MISSING[A]] != 1 or counters[sv.FU_MISSING[B]] != 2:
        problems.append("stimulus: the model counts %d and %d missing Follow_Ups"
                        % (counters[sv.FU_MISSING[A]], counters[sv.FU_MISSING[B]]))
    if not (locked < bench.at(CROSSING) and bench.state_at(model, bench.at(CROSSING)) == sv.LOCKED):
        problems.append("stimulus: the second at cycle %d is not reached in LOCKED" % bench.at(CROSSING))
    offsets = [o for _, o in bench.probes if o is not None]
    if len(offsets) != 2 or abs(offsets[-1]) > ACCURACY:
        problems.append("PTP time minus the grandmaster's: %s ns" % [o / UNIT for o in offsets])
    edited = [r for r in bench.env.tc_records if r["action"] == "edit"]
    follow_ups = sum(1 for e in bench.gm.sent if e.message_type == tp.FOLLOW_UP and e.record.sent)
    if tagged(mode) and len(edited) != follow_ups:
        problems.append("%d forwarded Follow_Ups edited, the grandmaster sent %d" % (len(edited), follow_ups))
    if not tagged(mode) and bench.env.tc_records:
        problems.append("%d PTP frames forwarded between the LANs" % len(bench.env.tc_records))
    record(name, "LOCKED at cycle %d; %d rounds, samples A %d B %d PPS %d; Follow_Ups missing A %d B %d; "
           "PTP time minus grandmaster %s ns"
           % (locked - bench.base, len(bench.snapshots), counters[sv.SAMPLES[0]], counters[sv.SAMPLES[1]],
              counters[sv.SAMPLES[2]], counters[sv.FU_MISSING[A]], counters[sv.FU_MISSING[B]],
              ", ".join("%.3f" % (o / UNIT) for o in offsets)))
    for text in problems[:10]:
        bench.log.error(text)
    assert not problems, "%d problems, first: %s" % (len(problems), problems[0])


# -----------------------------------------------------------------------------
# Servo through mode changes
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_servo_through_mode_changes(dut):
    """LOCKED in DANH, then changes to QuadBox, DANP and HSR-PRP RedBox, each with every port off for
    about 1,500 cycles between two grandmaster messages. A mode change sweeps tables, not the servo
    (interface specification, section 3.12), so SERVO_STATE stays LOCKED, no round is missed and
    every round follows the servo model; the grandmaster's HSR frames reach the servo on the LANs too."""
    name = "ptp_servo_mode_changes"
    bench = ModeServoBench(dut, name, nm.MODE_DANH, seed=670)
    await bench.start(clock_at_second(SECONDS, bench.at(CROSSING), RATE), phc_offset=20 * UNIT, config=QUICK)
    bench.expect_crossing(bench.at(CROSSING))
    await bench.enable()
    await bench.wait_state(sv.LOCKED, bench.at(LOCK_LIMIT) - bench.now())
    locked = bench.now()
    changes = []
    for mode in (nm.MODE_QUADBOX, nm.MODE_DANP, nm.MODE_REDBOX_PRP):
        # the ports go off after the tick's Follow_Ups have ended and come back before the next Syncs
        tick = bench.gm.next_tick()
        await bench.until(tick + 1000)
        off, on = await change_mode(bench.env, mode, tick + 2500)
        changes.append((mode, off, on))
        if on > tick + INTERVAL + 100:
            raise AssertionError("stimulus: the ports of the change to %s came back at cycle %d, after the next "
                                 "Syncs" % (MODE_NAMES[mode], bench.now()))
        await bench.wait_rounds(1)
    await bench.wait_rounds(1)
    await bench.probe()
    model = await bench.check()

    problems = await lock_problems(bench, name, locked, model)
    counters = model.counters()
    after = [s for s in bench.snapshots if s.cycle > changes[0][2]]
    if not after or any(s.taking[:2] != (sv.SOURCE_A, sv.SOURCE_B) for s in after):
        problems.append("rounds after the first change took part as %s" % [s.taking for s in after])
    offsets = [o for _, o in bench.probes if o is not None]
    if len(offsets) != 1 or abs(offsets[-1]) > ACCURACY:
        problems.append("PTP time minus the grandmaster's: %s ns" % [o / UNIT for o in offsets])
    record(name, "LOCKED at cycle %d; ports off for %s cycles; %d rounds, samples A %d B %d; PTP time minus "
           "grandmaster %s ns" % (locked - bench.base, ", ".join(str(on - off) for _, off, on in changes),
                                  len(bench.snapshots), counters[sv.SAMPLES[0]], counters[sv.SAMPLES[1]],
                                  ", ".join("%.3f" % (o / UNIT) for o in offsets)))
    for text in problems[:10]:
        bench.log.error(text)
    assert not problems, "%d problems, first: %s" % (len(problems), problems[0])
