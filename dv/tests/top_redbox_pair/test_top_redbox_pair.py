# =============================================================================
# test_top_redbox_pair.py : two HSR-PRP RedBoxes between a ring and a DANP
# =============================================================================
import os
import random

import cocotb

import node_model as nm
import sup_model as su
import tm_prp as tp
from tm_env import build_dir, report
from tm_pair import DanpStation, PairEnv, RingNode, TestRing, check_supervision, finish, ring_latencies
from tm_traffic import GROUP

NETID = 3
DANP_MAC = bytes.fromhex("02DD00000001")
LANB_ONLY = bytes.fromhex("02DD000000B2")
NODE_MACS = [bytes.fromhex("02C1000000%02X" % n) for n in (1, 2, 3)]
SIZES = (64, 65, 128, 256, 512, 1024, 1522)
LATENCY_LIMIT = 48


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------
class Bench:
    """Left RedBox on LAN A, right RedBox on LAN B, one testbench ring, one DANP."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.pair = PairEnv(dut, seed)
        self.rng = random.Random(seed)
        self.ident = seed * 1000000
        self.nodes = [RingNode(mac, "N%d" % n) for n, mac in enumerate(NODE_MACS)]
        self.danp = None
        self.ring = None
        self.numbers = {DANP_MAC: 0, LANB_ONLY: 0}
        self.danp_keys = []

    async def start(self, delays=(300, 1200), skew_time=None, swap_lan=False):
        pair = self.pair
        await pair.start()
        # the right RedBox is on LAN B unless the test swaps the LAN identifiers at the DANP
        await pair.set_modes(nm.MODE_REDBOX_PRP, prp_left=NETID << 4, prp_right=NETID << 4 | 1 << 1,
                             skew_time=skew_time)
        self.ring = TestRing("ring", [pair.left, pair.right], [self.nodes[:2], self.nodes[2:]], delays)
        pair.rings.append(self.ring)
        self.ring.start(self.dut.clk)
        self.danp = DanpStation(pair.left, pair.right, DANP_MAC)
        self.swap_lan = swap_lan

    def next_ident(self):
        self.ident += 1
        return self.ident

    def size(self):
        return self.rng.choice(SIZES)

    def node_frame(self, node, size=None, dst=GROUP):
        size = size or self.size()
        ident = self.next_ident()
        return node.send(lambda seq, path: tp.hsr_ip_frame(dst, node.mac, seq, path, size, ident))

    def danp_frames(self, count, lans=(nm.LAN_A, nm.LAN_B), late=nm.LAN_B, offset=0, source=DANP_MAC,
                    sizes=None):
        """count frames of one number each on the LANs given; the late LAN starts offset frames behind."""
        plan = []
        for n in range(count):
            seq = self.numbers[source]
            self.numbers[source] = (seq + 1) % nm.SEQ_MOD
            size = sizes[n % len(sizes)] if sizes else self.size()
            plan.append((seq, size, self.next_ident()))
            self.danp_keys.append((source, seq))
        for lan in lans:
            if lan == late:
                for n in range(offset):
                    seq = self.numbers[LANB_ONLY]
                    self.numbers[LANB_ONLY] = (seq + 1) % nm.SEQ_MOD
                    self.danp_keys.append((LANB_ONLY, seq))
                    self.danp.send(lan, tp.prp_frame(GROUP, LANB_ONLY, seq, self.lan_id(lan),
                                                     plan[n % count][1], self.next_ident()), (LANB_ONLY, seq))
            for seq, size, ident in plan:
                self.danp.send(lan, tp.prp_frame(GROUP, source, seq, self.lan_id(lan), size, ident), (source, seq))

    def lan_id(self, lan):
        if not self.swap_lan:
            return lan
        return nm.LAN_B if lan == nm.LAN_A else nm.LAN_A

    # checks -------------------------------------------------------------------------
    async def check_engines(self, name):
        """Each engine against the model with the frames it was given, trailers decoded by tshark."""
        errors = []
        decoded = {"trailer": 0, "none": 0, "hsr": 0}
        for env in self.pair.engines:
            try:
                board = await env.check("%s_%s" % (name, env.side))
                paths = board.write_pcaps(os.path.join(build_dir(), "pcap"), "%s_%s" % (name, env.side))
                result = tp.decode_trailers(board, paths)
                decoded["trailer"] += result["trailer"]
                decoded["none"] += result["none"]
                decoded["hsr"] += sum(len(board.matched(e)) for e in (nm.PORT_A, nm.PORT_B))
                errors += ["%s: %s" % (env.side, e) for e in board.errors]
            except AssertionError as error:
                errors.append("%s engine: %s" % (env.side, error))
        return errors, decoded

    def check_ring(self, keys, directions=(0, 1), once=True):
        """Every key reaches every testbench node once from each direction given; nothing circulates."""
        errors = []
        for link, key in self.ring.loops():
            errors.append("%s number %d passed link %s %d times" % (key[0].hex(), key[1], link, 3))
        worst = self.ring.most_passes()
        if worst[0] > 1:
            errors.append("%s number %d passed link %s %d times" % (worst[2][0].hex(), worst[2][1], worst[1],
                                                                    worst[0]))
        for node in self.nodes:
            for source, seq in keys:
                if source == node.mac:
                    continue
                copies = node.copies_of(source, seq)
                for d in directions:
                    if copies[d] == 0 or (once and copies[d] > 1):
                        errors.append("node %s saw %s number %d %d times from direction %d"
                                      % (node.name, source.hex(), seq, copies[d], d))
            for seq in node.sent:
                back = tuple(node.own_back[(seq, d)] for d in (0, 1))
                if back != (1, 1):
                    errors.append("node %s got its number %d back %s times from the two directions"
                                  % (node.name, seq, back))
        return errors

    def check_lans(self, lans=(nm.LAN_A, nm.LAN_B)):
        """Every ring node frame reaches each LAN once, with its number in the LAN's trailer; none of the DANP's."""
        errors = []
        wanted = {(node.mac, seq) for node in self.nodes for seq in node.sent}
        for lan in lans:
            seen = {}
            for source, seq, trailer_lan, data in self.danp.received(lan):
                if source in (DANP_MAC, LANB_ONLY):
                    errors.append("LAN %X got back the DANP's own number %s" % (lan, seq))
                    continue
                if trailer_lan != lan:
                    errors.append("LAN %X frame of %s carries LAN %s" % (lan, source.hex() if source else None,
                                                                           trailer_lan))
                seen[(source, seq)] = seen.get((source, seq), 0) + 1
            for key in wanted:
                if seen.get(key, 0) != 1:
                    errors.append("LAN %X got %s number %d %d times" % (lan, key[0].hex(), key[1],
                                                                          seen.get(key, 0)))
            extra = set(seen) - wanted
            if extra:
                errors.append("LAN %X got %d numbers no node sent" % (lan, len(extra)))
        return errors


# -----------------------------------------------------------------------------
# Line rate both ways
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_line_rate_both_ways(dut):
    """DANP and ring nodes at line rate, LAN B 60 frames behind: every frame once everywhere."""
    bench = Bench(dut, 201)
    await bench.start()
    bench.danp_frames(80, offset=60)
    for _ in range(30):
        for node in bench.nodes:
            bench.node_frame(node)
    await bench.pair.drain()
    errors = bench.check_ring(bench.danp_keys) + bench.check_lans()
    engine_errors, decoded = await bench.check_engines("line_rate")
    dut._log.info("tshark: %d trailers, %d frames without", decoded["trailer"], decoded["none"])
    if decoded["trailer"] < 2 * 30 * len(bench.nodes):
        errors.append("only %d trailers decoded by tshark" % decoded["trailer"])
    finish(dut._log, errors + engine_errors)


# -----------------------------------------------------------------------------
# Ring transit longer than 64 frames of the source (T1)
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_long_transit_injection(dut):
    """DANP at line rate on both LANs, ring segments of 3,000 cycles: every injected frame leaves the ring."""
    bench = Bench(dut, 202)
    await bench.start(delays=(3000, 3000))
    bench.danp_frames(200, sizes=(64,))
    await bench.pair.drain()
    errors = bench.check_ring(bench.danp_keys)
    engine_errors, _ = await bench.check_engines("transit")
    if not engine_errors:
        behind = sum(env.model.counter_range(p, nm.CNT_STALE).low for env in bench.pair.engines
                     for p in (nm.PORT_A, nm.PORT_B))
        dut._log.info("returning copies judged stale by the model: %d", behind)
        if behind < 100:
            errors.append("stimulus: only %d injected copies came back behind the window" % behind)
    finish(dut._log, errors + engine_errors)


# -----------------------------------------------------------------------------
# LAN faults at the DANP (T4)
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_one_lan_down(dut):
    """LAN A down, then LAN B down: each DANP frame still reaches the ring once, ring frames reach the LAN up."""
    bench = Bench(dut, 203)
    await bench.start()
    errors = []
    for up in (nm.LAN_B, nm.LAN_A):
        first = len(bench.danp_keys)
        bench.danp_frames(40, lans=(up,))
        marks = {node.name: len(node.sent) for node in bench.nodes}
        for _ in range(12):
            for node in bench.nodes:
                bench.node_frame(node)
        await bench.pair.drain()
        errors += ["LAN %X only: %s" % (up, e) for e in bench.check_ring(bench.danp_keys[first:])]
        wanted_lan = bench.danp.received(up)
        sent = {(node.mac, seq) for node in bench.nodes for seq in node.sent[marks[node.name]:]}
        got = {}
        for source, seq, lan, _ in wanted_lan:
            if (source, seq) in sent:
                got[(source, seq)] = got.get((source, seq), 0) + 1
            if source in (DANP_MAC, LANB_ONLY):
                errors.append("LAN %X got back the DANP's number %s" % (up, seq))
        lost = [key for key in sent if got.get(key, 0) != 1]
        if lost:
            errors.append("LAN %X got %d ring numbers other than once, first %s" % (up, len(lost), lost[0]))
    engine_errors, _ = await bench.check_engines("lan_down")
    finish(dut._log, errors + engine_errors)


@cocotb.test()
async def test_swapped_lan_identifiers(dut):
    """The DANP's cables swapped: every trailer names the other LAN, and every frame still goes once."""
    bench = Bench(dut, 204)
    await bench.start(swap_lan=True)
    bench.danp_frames(80, offset=20)
    for _ in range(20):
        for node in bench.nodes:
            bench.node_frame(node)
    await bench.pair.drain()
    errors = bench.check_ring(bench.danp_keys) + bench.check_lans()
    engine_errors, _ = await bench.check_engines("swapped")
    if not engine_errors:
        wrong = sum(env.model.counter_range(nm.PORT_IL, nm.CNT_WRONG_LAN).low for env in bench.pair.engines)
        dut._log.info("trailers counted as wrong LAN by the model: %d", wrong)
        if wrong < 2 * 80:
            errors.append("stimulus: only %d trailers with the wrong LAN" % wrong)
    finish(dut._log, errors + engine_errors)


# -----------------------------------------------------------------------------
# Sources sharing one counter (T2)
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_shared_counter_sparse_source(dut):
    """Two PRP sources on one counter: a burst of one, then the other 40,000 numbers later, and again."""
    skew_time = 1
    bench = Bench(dut, 205)
    await bench.start(skew_time=skew_time)
    busy = bytes.fromhex("02DE00000001")
    sparse = bytes.fromhex("02DE00000002")
    bench.numbers[busy] = 100
    bench.numbers[sparse] = 0
    counter = 100
    for round_ in range(2):
        # the busy source's burst, then the sparse source on the next number
        bench.numbers[busy] = counter
        bench.danp_frames(30, source=busy, sizes=(64, 128))
        counter += 30
        bench.numbers[sparse] = counter
        bench.danp_frames(1, source=sparse, sizes=(100,))
        counter = (counter + 40000) % nm.SEQ_MOD
        await bench.pair.drain(quiet=400)
        if round_ < 1:
            await bench.pair.cycles((skew_time + 2) * nm.AGING_UNIT + 4000)
    errors = bench.check_ring(bench.danp_keys)
    engine_errors, _ = await bench.check_engines("shared_counter")
    if not engine_errors:
        restarts = sum(env.model.counter_range(p, nm.CNT_WINDOW_RESTART).low for env in bench.pair.engines
                       for p in range(3))
        dut._log.info("window restarts in the model: %d", restarts)
        if restarts < 4:
            errors.append("stimulus: only %d window restarts" % restarts)
    finish(dut._log, errors + engine_errors)


# -----------------------------------------------------------------------------
# Cut-through latency
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_cut_through_latency(dut):
    """Start on a ring input of the left RedBox to Start on its other ring port and to its first m_il beat."""
    bench = Bench(dut, 206)
    await bench.start(delays=(40, 40))
    env = bench.pair.left
    rows = []
    # node 2 sits ahead of ring port A, node 0 behind ring port B
    for size in (64, 65, 128, 512, 1024, 1522):
        for node, direction, ingress in ((bench.nodes[2], 0, nm.PORT_A), (bench.nodes[0], 1, nm.PORT_B)):
            other = nm.PORT_B if ingress == nm.PORT_A else nm.PORT_A
            sent = len(env.rings[ingress].sent)
            ring_seen = len(env.rings[other].received)
            env.collect()
            il_seen = len(env.il.received)
            bench.ident += 1
            ident = bench.ident
            node.send(lambda seq, path: tp.hsr_ip_frame(GROUP, node.mac, seq, path, size, ident),
                      directions=(direction,))
            await bench.pair.drain(quiet=300)
            record = env.rings[ingress].sent[sent]
            ring_out = env.rings[other].received[ring_seen:]
            env.collect()
            il_out = env.il.received[il_seen:]
            rows.append((size, ingress, ring_out[0].start - record.start if ring_out else None,
                         il_out[0].start - record.start if il_out else None))
    lines = ["Cut-through latency in HSR-PRP RedBox mode, cycles of 3.2 ns, Start in to first data out",
             "  bytes  from  ring  interlink"]
    worst = 0
    missing = []
    for size, ingress, ring, il in rows:
        lines.append("  %5d  %4s  %4s  %9s" % (size, nm.PORT_NAMES[ingress], ring, il))
        for value in (ring, il):
            if value is None:
                missing.append(size)
            else:
                worst = max(worst, value)
    lines.append("  worst %d cycles, limit %d" % (worst, LATENCY_LIMIT))
    report(dut._log, "redbox_pair_latency", lines)
    errors, _ = await bench.check_engines("latency")
    if missing:
        errors.append("no output for sizes %s" % sorted(set(missing)))
    if worst > LATENCY_LIMIT:
        errors.append("cut-through latency %d cycles exceeds %d" % (worst, LATENCY_LIMIT))
    finish(dut._log, errors)


# -----------------------------------------------------------------------------
# Reset of one RedBox in mid-traffic
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_reset_each_redbox(dut):
    """Each RedBox reset alone with traffic on every port, a register access in its first cycle after."""
    bench = Bench(dut, 207)
    await bench.start()
    errors = []
    for env, prp_cfg in ((bench.pair.left, NETID << 4), (bench.pair.right, NETID << 4 | 1 << 1)):
        bench.danp_frames(30, offset=5)
        for _ in range(10):
            for node in bench.nodes:
                bench.node_frame(node)
        await bench.pair.cycles(1500)
        errors += await env.reset_alone(nm.MODE_REDBOX_PRP, prp_cfg)
        await bench.pair.drain()

    # a clean round after both resets, checked end to end
    for link in bench.ring.links:
        link.passes.clear()
    marks = {node.name: len(node.sent) for node in bench.nodes}
    first = len(bench.danp_keys)
    lan_marks = {lan: len(bench.danp.received(lan)) for lan in (nm.LAN_A, nm.LAN_B)}
    bench.danp_frames(40, offset=10)
    for _ in range(15):
        for node in bench.nodes:
            bench.node_frame(node)
    await bench.pair.drain()
    earlier = {node.name: node.sent[:marks[node.name]] for node in bench.nodes}
    for node in bench.nodes:
        node.sent = node.sent[marks[node.name]:]
    errors += bench.check_ring(bench.danp_keys[first:])
    for node in bench.nodes:
        node.sent = earlier[node.name] + node.sent
    for lan in (nm.LAN_A, nm.LAN_B):
        seen = {}
        for source, seq, _, _ in bench.danp.received(lan)[lan_marks[lan]:]:
            seen[(source, seq)] = seen.get((source, seq), 0) + 1
        for node in bench.nodes:
            for seq in node.sent[marks[node.name]:]:
                if seen.get((node.mac, seq), 0) != 1:
                    errors.append("after the resets LAN %X got %s number %d %d times"
                                  % (lan, node.mac.hex(), seq, seen.get((node.mac, seq), 0)))
    engine_errors, _ = await bench.check_engines("reset")
    finish(dut._log, errors + engine_errors)


# -----------------------------------------------------------------------------
# Supervision frames of both RedBoxes (T6)
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_supervision_both_redboxes(dut):
    """Each RedBox sends its own supervision frames on the ring with traffic; none reaches the LANs.

    The node model does not send supervision frames, so the engines are checked end to end here."""
    bench = Bench(dut, 208)
    await bench.start()
    for env in bench.pair.engines:
        await env.write(su.SUP_INTERVAL, 4000)
        await env.write(su.SUP_CTRL, 1)
    bench.danp_frames(40, offset=10)
    for _ in range(15):
        for node in bench.nodes:
            bench.node_frame(node)
    await bench.pair.cycles(20000)
    for env in bench.pair.engines:
        await env.write(su.SUP_CTRL, 0)
    await bench.pair.drain()
    errors = bench.check_ring(bench.danp_keys) + bench.check_lans()
    total = 0
    for env in bench.pair.engines:
        found, count = check_supervision(env, 0, build_dir())
        errors += found
        total += count
    dut._log.info("%d own supervision frames checked against the rule and tshark", total)
    if total < 8:
        errors.append("only %d own supervision frames seen" % total)
    finish(dut._log, errors)


# -----------------------------------------------------------------------------
# Top class behind saturating lower-class traffic
# -----------------------------------------------------------------------------
TOP_LIMIT = 48 + 386


@cocotb.test()
async def test_top_class_behind_saturation(dut):
    """Maximum class-0 frames from ring A and from LAN A fill ring egress B; class-7 frames pass within 434."""
    bench = Bench(dut, 209)
    await bench.start(delays=(40, 40))
    env = bench.pair.left
    node = bench.nodes[2]
    top = set()
    bench.danp_frames(60, lans=(nm.LAN_A,), sizes=(1522,))
    for n in range(60):
        bench.ident += 1
        ident = bench.ident
        node.send(lambda seq, path: tp.hsr_ip_frame(GROUP, node.mac, seq, path, 1522, ident), directions=(0,))
        if n % 4 == 3:
            bench.ident += 1
            ident = bench.ident
            top.add(ident)
            # IPv4 behind the VLAN tag, so that tshark finds the trailer of the delivered copy
            node.send(lambda seq, path: nm.insert_hsr(tp.ip_frame(GROUP, node.mac, 64 - 4 - 6, ident,
                                                                  vlan=7 << 13 | 5), path, seq),
                      directions=(0,))
    await bench.pair.drain()
    starts, out = ring_latencies(env, nm.PORT_A, nm.PORT_B, top)
    errors = []
    if len(out) != len(top):
        errors.append("%d of %d class-7 frames left ring port B" % (len(out), len(top)))
    worst = max(out.values()) if out else 0
    waited = sum(1 for value in out.values() if value > LATENCY_LIMIT)
    lines = ["Class 7 behind saturating class 0 in HSR-PRP RedBox mode, ring A to ring B",
             "  frames %d, waited behind a lower frame %d, worst %d cycles, limit %d"
             % (len(out), waited, worst, TOP_LIMIT)]
    report(dut._log, "redbox_pair_top_class", lines)
    if worst > TOP_LIMIT:
        errors.append("a class-7 frame took %d cycles, limit %d" % (worst, TOP_LIMIT))
    if not waited:
        errors.append("stimulus: no class-7 frame found ring egress B busy")
    engine_errors, _ = await bench.check_engines("top_class")
    finish(dut._log, errors + engine_errors)
