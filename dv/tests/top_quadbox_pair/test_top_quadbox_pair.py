# =============================================================================
# test_top_quadbox_pair.py : two QuadBox halves joining two testbench rings
# =============================================================================
import os
import random

import cocotb
from cocotb.triggers import Event

import node_model as nm
import sup_model as su
import tm_prp as tp
import tm_topframes as tf
from tm_env import build_dir
from tm_pair import Crossover, PairEnv, RingNode, TestRing, check_supervision, ring_latencies
from tm_traffic import GROUP

RING1_MACS = [bytes.fromhex("02C1000000%02X" % n) for n in (1, 2)]
RING2_MACS = [bytes.fromhex("02C2000000%02X" % n) for n in (1, 2)]
SIZES = (64, 65, 128, 256, 512, 1024, 1522)
LATENCY_SIZES = (64, 65, 128, 512, 1024, 1522)
LATENCY_LIMIT = 48


def report(log, name, lines):
    with open(os.path.join(build_dir(), "%s.txt" % name), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    for line in lines:
        log.info(line)


def finish(log, errors, limit=12):
    for line in errors[:limit]:
        log.error(line)
    assert not errors, "%d errors, first: %s" % (len(errors), errors[0])


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------
class Bench:
    """Left half on ring 1, right half on ring 2, interlink to interlink."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.pair = PairEnv(dut, seed)
        self.rng = random.Random(seed)
        self.ident = seed * 1000000
        self.ring1_nodes = [RingNode(mac, "R1N%d" % n) for n, mac in enumerate(RING1_MACS)]
        self.ring2_nodes = [RingNode(mac, "R2N%d" % n) for n, mac in enumerate(RING2_MACS)]
        self.rings = []
        self.to_right = None
        self.to_left = None

    async def start(self, delays=(400, 900)):
        pair = self.pair
        await pair.start()
        await pair.set_modes(nm.MODE_QUADBOX)
        ring1 = TestRing("one", [pair.left], [self.ring1_nodes], delays[:1])
        ring2 = TestRing("two", [pair.right], [self.ring2_nodes], delays[1:])
        self.rings = [ring1, ring2]
        pair.rings += self.rings
        for ring in self.rings:
            ring.start(self.dut.clk)
        self.to_right = Crossover(pair.left, pair.right)
        self.to_left = Crossover(pair.right, pair.left)
        pair.fabrics += [self.to_right, self.to_left]
        cocotb.start_soon(self.to_right.run(self.dut.clk))
        cocotb.start_soon(self.to_left.run(self.dut.clk))

    def node_frame(self, node, size=None, directions=(0, 1)):
        size = size or self.rng.choice(SIZES)
        self.ident += 1
        ident = self.ident
        return node.send(lambda seq, path: tp.hsr_ip_frame(GROUP, node.mac, seq, path, size, ident),
                         directions=directions)

    async def check_engines(self, name):
        errors = []
        tags = 0
        for env in self.pair.engines:
            try:
                board = await env.check("%s_%s" % (name, env.side))
                tags += sum(len(board.matched(e)) for e in (nm.PORT_A, nm.PORT_B, nm.PORT_IL))
            except AssertionError as error:
                errors.append("%s engine: %s" % (env.side, error))
        return errors, tags

    def check_crossing(self, crossing=True):
        """Ring 1 frames reach ring 2 once each way and the other way round; nothing loops."""
        errors = []
        for ring in self.rings:
            for link, key in ring.loops():
                errors.append("%s number %d circulates on link %s" % (key[0].hex(), key[1], link))
            worst = ring.most_passes()
            if worst[0] > 1:
                errors.append("%s number %d passed link %s %d times" % (worst[2][0].hex(), worst[2][1], worst[1],
                                                                        worst[0]))
        groups = ((self.ring1_nodes, self.ring2_nodes, self.to_right), (self.ring2_nodes, self.ring1_nodes,
                                                                        self.to_left))
        for sources, sinks, fabric in groups:
            keys = [(node.mac, seq) for node in sources for seq in node.sent]
            for node in sources:
                for seq in node.sent:
                    back = tuple(node.own_back[(seq, d)] for d in (0, 1))
                    if back != (1, 1):
                        errors.append("node %s got its number %d back %s times" % (node.name, seq, back))
                for other in sources:
                    if other is node:
                        continue
                    for seq in node.sent:
                        copies = other.copies_of(node.mac, seq)
                        if copies != (1, 1):
                            errors.append("node %s saw %s number %d %s times on its own ring"
                                          % (other.name, node.mac.hex(), seq, copies))
            for node in sinks:
                for source, seq in keys:
                    copies = node.copies_of(source, seq)
                    wanted = (1, 1) if crossing else (0, 0)
                    if copies != wanted:
                        errors.append("node %s on the other ring saw %s number %d %s times"
                                      % (node.name, source.hex(), seq, copies))
            carried = {}
            source_macs = {node.mac for node in sources}
            for data in fabric.forwarded:
                h = nm.parse(data)
                if h is None or not h.hsr or h.sa not in source_macs:
                    errors.append("the fabric carried a frame of %s the wrong way"
                                  % (h.sa.hex() if h else "an unknown source"))
                    continue
                carried[(h.sa, h.seq)] = carried.get((h.sa, h.seq), 0) + 1
            for key in keys:
                wanted = 1 if crossing else 0
                if carried.get(key, 0) != wanted and fabric.up:
                    errors.append("the fabric carried %s number %d %d times" % (key[0].hex(), key[1],
                                                                                 carried.get(key, 0)))
        return errors


# -----------------------------------------------------------------------------
# Line rate both ways
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_line_rate_both_ways(dut):
    """Both rings loaded at line rate: every frame crosses once, nothing loops, every engine as the model."""
    bench = Bench(dut, 301)
    await bench.start()
    for _ in range(50):
        for node in bench.ring1_nodes + bench.ring2_nodes:
            bench.node_frame(node)
    await bench.pair.drain()
    errors = bench.check_crossing()
    engine_errors, tags = await bench.check_engines("qb_line_rate")
    dut._log.info("tshark decoded %d tagged frames", tags)
    finish(dut._log, errors + engine_errors)


# -----------------------------------------------------------------------------
# Ring transit longer than 64 frames of the source (T1)
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_long_transit_injection(dut):
    """A ring-1 source at line rate with both rings 3,000 cycles long: every injected frame leaves ring 2."""
    bench = Bench(dut, 302)
    await bench.start(delays=(3000, 3000))
    node = bench.ring1_nodes[0]
    for _ in range(200):
        bench.node_frame(node, size=64)
    await bench.pair.drain()
    errors = bench.check_crossing()
    engine_errors, _ = await bench.check_engines("qb_transit")
    if not engine_errors:
        behind = sum(bench.pair.right.model.counter_range(p, nm.CNT_STALE).low for p in (nm.PORT_A, nm.PORT_B))
        dut._log.info("right half: %d returning copies judged stale by the model", behind)
        if behind < 100:
            errors.append("stimulus: only %d injected copies came back behind the window" % behind)
    finish(dut._log, errors + engine_errors)


# -----------------------------------------------------------------------------
# One half down
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_half_down(dut):
    """Right half disabled: ring 1 keeps its own traffic once each way, nothing reaches ring 2."""
    bench = Bench(dut, 303)
    await bench.start()
    await bench.pair.right.write("CTRL", nm.MODE_QUADBOX << 4)
    bench.to_right.up = False
    for _ in range(40):
        for node in bench.ring1_nodes + bench.ring2_nodes:
            bench.node_frame(node)
    await bench.pair.drain()
    errors = []
    for ring in bench.rings:
        worst = ring.most_passes()
        if worst[0] > 1:
            errors.append("%s number %d passed link %s %d times" % (worst[2][0].hex(), worst[2][1], worst[1],
                                                                    worst[0]))
    for node in bench.ring1_nodes:
        for seq in node.sent:
            if tuple(node.own_back[(seq, d)] for d in (0, 1)) != (1, 1):
                errors.append("ring 1 node %s lost its number %d" % (node.name, seq))
        for other in bench.ring2_nodes:
            if any(other.copies_of(node.mac, seq) != (0, 0) for seq in node.sent):
                errors.append("ring 2 node %s saw ring 1 frames through a disabled half" % other.name)
    for node in bench.ring2_nodes:
        if any(node.own_back[(seq, d)] for seq in node.sent for d in (0, 1)):
            errors.append("ring 2 node %s got frames back through a disabled half" % node.name)
    delivered = [f for f in bench.to_right.dropped if nm.parse(f.data) is not None]
    dut._log.info("left half delivered %d ring 1 frames into the fabric, dropped there", len(delivered))
    if len(delivered) != 80:
        errors.append("left half delivered %d ring 1 frames, 80 were sent" % len(delivered))
    engine_errors, _ = await bench.check_engines("qb_half_down")
    finish(dut._log, errors + engine_errors)


# -----------------------------------------------------------------------------
# Cut-through latency
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_cut_through_latency(dut):
    """Start on a ring input to Start on the other ring port and to the first m_il beat, idle egress."""
    bench = Bench(dut, 304)
    await bench.start(delays=(40, 40))
    env = bench.pair.left
    node = bench.ring1_nodes[0]
    rows = []
    for size in LATENCY_SIZES:
        for direction in (0, 1):
            ingress = nm.PORT_A if direction == 0 else nm.PORT_B
            other = nm.PORT_B if ingress == nm.PORT_A else nm.PORT_A
            sent = len(env.rings[ingress].sent)
            ring_seen = len(env.rings[other].received)
            env.collect()
            il_seen = len(env.il.received)
            bench.node_frame(node, size=size, directions=(direction,))
            await bench.pair.drain(quiet=300)
            record = env.rings[ingress].sent[sent]
            ring_out = env.rings[other].received[ring_seen:]
            env.collect()
            il_out = env.il.received[il_seen:]
            rows.append((size, ingress, ring_out[0].start - record.start if ring_out else None,
                         il_out[0].start - record.start if il_out else None))
    lines = ["Cut-through latency in QuadBox mode, cycles of 3.2 ns, Start in to first data out",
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
    report(dut._log, "quadbox_pair_latency", lines)
    errors, _ = await bench.check_engines("qb_latency")
    if missing:
        errors.append("no output for sizes %s" % sorted(set(missing)))
    if worst > LATENCY_LIMIT:
        errors.append("cut-through latency %d cycles exceeds %d" % (worst, LATENCY_LIMIT))
    finish(dut._log, errors)


# -----------------------------------------------------------------------------
# Reset of one half in mid-traffic
# -----------------------------------------------------------------------------
async def reset_alone(bench, env, errors):
    """Reset one engine for 8 cycles with traffic on both rings, a register access in its first cycle."""
    quiet = Event()
    guard_errors = []
    await env.assert_reset(8)
    guard = cocotb.start_soon(env.guard_quiet(quiet, guard_errors))
    access = await env.first_cycle_access(nm.REG["IRQ_ENABLE"], 1 << nm.IRQ_INIT_DONE, nm.REG["CTRL"])
    if access["aw"] != 1 or access["w"] != 1 or access["ar"] != 1:
        errors.append("%s: access not taken in the first cycle after reset: %s" % (env.side, access))
    if access["rdata"] != 0:
        errors.append("%s: CTRL read 0x%x in the first cycle after reset" % (env.side, access["rdata"] or 0))
    done = await env.watch_irq()
    quiet.set()
    await guard
    env.inits.append(done)
    errors += ["%s: %s" % (env.side, e) for e in guard_errors[:4]]
    env.mode = nm.MODE_DANH
    await env.configure(ctrl=0)
    await env.set_mode(nm.MODE_QUADBOX)


@cocotb.test()
async def test_reset_each_half(dut):
    """Each half reset alone with both rings busy; after each, traffic crosses once again."""
    bench = Bench(dut, 305)
    await bench.start()
    errors = []
    engine_errors = []
    for env in bench.pair.engines:
        for _ in range(15):
            for node in bench.ring1_nodes + bench.ring2_nodes:
                bench.node_frame(node)
        await bench.pair.cycles(1500)
        await reset_alone(bench, env, errors)
        await bench.pair.drain()
    # a clean round after both resets, checked end to end
    marks = {node.name: len(node.sent) for node in bench.ring1_nodes + bench.ring2_nodes}
    for ring in bench.rings:
        for link in ring.links:
            link.passes.clear()
    for fabric in (bench.to_right, bench.to_left):
        fabric.forwarded = []
    for _ in range(15):
        for node in bench.ring1_nodes + bench.ring2_nodes:
            bench.node_frame(node)
    await bench.pair.drain()
    for node in bench.ring1_nodes + bench.ring2_nodes:
        node.sent = node.sent[marks[node.name]:]
    errors += bench.check_crossing()
    engine_errors, _ = await bench.check_engines("qb_reset")
    finish(dut._log, errors + engine_errors)


# -----------------------------------------------------------------------------
# Supervision frames of both halves (T6)
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_supervision_both_halves(dut):
    """Each half sends its own supervision frames on its ring with traffic crossing; tshark decodes them.

    The node model does not send supervision frames, so the engines are checked end to end here."""
    bench = Bench(dut, 306)
    await bench.start()
    for env in bench.pair.engines:
        await env.write(su.SUP_INTERVAL, 4000)
        await env.write(su.SUP_CTRL, 1)
    for _ in range(15):
        for node in bench.ring1_nodes + bench.ring2_nodes:
            bench.node_frame(node)
    await bench.pair.cycles(14000)
    for env in bench.pair.engines:
        await env.write(su.SUP_CTRL, 0)
    await bench.pair.drain()
    errors = bench.check_crossing()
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
    """Maximum class-0 frames from ring A and from the other ring fill ring egress B; class 7 within 434."""
    bench = Bench(dut, 307)
    await bench.start(delays=(40, 40))
    env = bench.pair.left
    node = bench.ring1_nodes[0]
    top = set()
    for n in range(40):
        for other in bench.ring2_nodes:
            bench.node_frame(other, size=1522, directions=(0,))
        bench.ident += 1
        ident = bench.ident
        node.send(lambda seq, path: tf.hsr_frame(GROUP, node.mac, seq, path, 1522, ident), directions=(0,))
        if n % 4 == 3:
            bench.ident += 1
            ident = bench.ident
            top.add(ident)
            node.send(lambda seq, path: tf.hsr_frame(GROUP, node.mac, seq, path, 64, ident, vlan=7 << 13 | 5),
                      directions=(0,))
    await bench.pair.drain()
    starts, out = ring_latencies(env, nm.PORT_A, nm.PORT_B, top)
    errors = []
    if len(out) != len(top):
        errors.append("%d of %d class-7 frames left ring port B" % (len(out), len(top)))
    worst = max(out.values()) if out else 0
    waited = sum(1 for value in out.values() if value > LATENCY_LIMIT)
    lines = ["Class 7 behind saturating class 0 in QuadBox mode, ring A to ring B",
             "  frames %d, waited behind a lower frame %d, worst %d cycles, limit %d"
             % (len(out), waited, worst, TOP_LIMIT)]
    report(dut._log, "quadbox_pair_top_class", lines)
    if worst > TOP_LIMIT:
        errors.append("a class-7 frame took %d cycles, limit %d" % (worst, TOP_LIMIT))
    if not waited:
        errors.append("stimulus: no class-7 frame found ring egress B busy")
    engine_errors, _ = await bench.check_engines("qb_top_class")
    finish(dut._log, errors + engine_errors)
