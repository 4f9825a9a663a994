# =============================================================================
# test_top_quadbox_pair.py : two QuadBox halves joining two testbench rings
# =============================================================================
import random
from collections import Counter

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import node_model as nm
import sup_model as su
import tm_pair as tm
import tm_prp as tp
import tm_topframes as tf
from tm_env import build_dir, report
from tm_pair import (Crossover, HeldCrossover, PairEnv, RingNode, TestRing, TwinHalf, check_supervision, finish,
                     ring_latencies)
from tm_traffic import GROUP

RING1_MACS = [bytes.fromhex("02C1000000%02X" % n) for n in (1, 2)]
RING2_MACS = [bytes.fromhex("02C2000000%02X" % n) for n in (1, 2)]
TWIN_MAC = bytes.fromhex("02C2000000F0")
SIZES = (64, 65, 128, 256, 512, 1024, 1522)
LATENCY_SIZES = (64, 65, 128, 512, 1024, 1522)
LATENCY_LIMIT = 48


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
        self.twin = None
        self.to_right = None
        self.to_left = None

    async def start(self, delays=(400, 900), twin=False):
        """With twin, the other QuadBox's half sits on ring 2 next to ring input A of the right half,
        and the frames crossing to the right wait in the fabric until the test releases them."""
        pair = self.pair
        await pair.start()
        await pair.set_modes(nm.MODE_QUADBOX)
        ring2_nodes = list(self.ring2_nodes)
        if twin:
            self.twin = TwinHalf(TWIN_MAC, "R2T")
            ring2_nodes.append(self.twin)
        ring1 = TestRing("one", [pair.left], [self.ring1_nodes], delays[:1])
        ring2 = TestRing("two", [pair.right], [ring2_nodes], delays[1:])
        self.rings = [ring1, ring2]
        pair.rings += self.rings
        for ring in self.rings:
            ring.start(self.dut.clk)
        self.to_right = HeldCrossover(pair.left, pair.right) if twin else Crossover(pair.left, pair.right)
        self.to_left = Crossover(pair.right, pair.left)
        pair.fabrics += [self.to_right, self.to_left]
        if not twin:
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


    def check_twin_crossing(self, keys, either=()):
        """Ring 1 frames reach ring 2 once each way through the other QuadBox's half, which removes
        both copies when they come back; the right half sends each back across once, the left half
        drops it, and nothing loops. A number in either may have its interlink frame judged before
        its ring copies, and is then sent into ring 2 by the right half and never back."""
        errors = []
        for ring in self.rings:
            for link, key in ring.loops():
                errors.append("%s number %d circulates on link %s" % (key[0].hex(), key[1], link))
            worst = ring.most_passes()
            if worst[0] > 1:
                errors.append("%s number %d passed link %s %d times" % (worst[2][0].hex(), worst[2][1], worst[1],
                                                                        worst[0]))
        source = self.ring1_nodes[0]
        for _, seq in keys:
            back = tuple(source.own_back[(seq, d)] for d in (0, 1))
            if back != (1, 1):
                errors.append("node %s got its number %d back %s times" % (source.name, seq, back))
            for node in self.ring1_nodes[1:] + self.ring2_nodes:
                copies = node.copies_of(source.mac, seq)
                if copies != (1, 1):
                    errors.append("node %s saw number %d %s times" % (node.name, seq, copies))
            removed = tuple(self.twin.removed[(source.mac, seq, d)] for d in (0, 1))
            if removed != (1, 1):
                errors.append("the other half removed number %d %s times" % (seq, removed))
        for fabric, way in ((self.to_right, "to the right"), (self.to_left, "back to the left")):
            carried = Counter(tm.frame_key(data) for data in fabric.forwarded)
            for key in keys:
                allowed = (0, 1) if fabric is self.to_left and key in either else (1,)
                if carried[key] not in allowed:
                    errors.append("the fabric carried number %d %s %d times" % (key[1], way, carried[key]))
            extra = set(carried) - set(keys)
            if extra:
                errors.append("the fabric carried %d numbers %s that were not sent" % (len(extra), way))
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
        errors += await env.reset_alone(nm.MODE_QUADBOX)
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


# -----------------------------------------------------------------------------
# Interlink at line rate with every frame deferred
# -----------------------------------------------------------------------------
DEFER_RUNS = (("64", (64,), 96), ("1522", (1522,), 16), ("mixed", SIZES, 49))

# the other half's copy on ring input B of the right half trails its copy on A by this much
SECOND_COPY_DELAY = 420

# The left half's m_il carries frames a few cycles apart more than a ring does (24 cycles for a 64-byte
# frame, 392 for a 1,522-byte one), so the fabric starts each run this much later per frame and still
# offers every frame to the right half on time.
FABRIC_LEAD = 12

# first-beat wait of an idle interlink, used only where a ring copy must start before that beat
FIRST_BEAT_WAIT = 6


def ring_slot(size):
    """Cycles of one frame with its preamble and the 12-byte gap, Start on lane 0."""
    return (size + 20 + 3) // 4


def stream_beats(size):
    return (size - 4 + 3) // 4


def span(values):
    return "%d..%d" % (min(values), max(values)) if values else "none"


class DeferralRun:
    """One run of crossing frames: ring 1 sends them at line rate, the fabric offers them to the right
    half at line rate, and the other QuadBox's half sends each into ring 2 so that its copy on ring
    input A is in flight when the interlink frame of that number ends."""

    def __init__(self, bench, name, sizes):
        self.bench = bench
        self.name = name
        self.sizes = list(sizes)
        self.beats = [stream_beats(size) for size in self.sizes]
        self.slots = [ring_slot(size) for size in self.sizes]
        # Every copy starts the same number of cycles before its frame's first beat, so that the copies
        # follow one another on ring A as the frames do on the interlink. The smallest frame then ends
        # one cycle more than the fewest after its copy's Start, so that a first beat one cycle early
        # still leaves the copy judged first.
        self.gap = tm.ring_judged_first()
        self.after_first_beat = min(self.beats) - 2 - self.gap
        self.keys = []
        self.offers = []
        self.first_beats = []
        self.beat_cycles = []
        self.late = 0
        self.either = []

    async def drive(self):
        bench = self.bench
        node = bench.ring1_nodes[0]
        dut = bench.pair.right.dut
        count = len(self.sizes)
        for size in self.sizes:
            seq = bench.node_frame(node, size=size)
            self.keys.append((node.mac, seq))
        start = tm.now() + max(self.beats) + 64 + FABRIC_LEAD * count
        self.offers = [start + sum(self.slots[:k]) for k in range(count)]
        first_copies = {}
        second_copies = {}
        placed = set()
        idle_wait = FIRST_BEAT_WAIT
        behind = None
        last_beats = []
        offered = 0
        data = [None] * count
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle = tm.now()

            # offer at line rate
            if offered < count and cycle >= self.offers[offered] and bench.to_right.collect():
                if cycle > self.offers[offered]:
                    self.late += 1
                data[offered] = bench.to_right.release()
                offered += 1

            # beats taken; a beat seen with tvalid and tready here is taken at the next edge
            if int(dut.s_il_tvalid.value) and int(dut.s_il_tready.value):
                self.beat_cycles.append(cycle)
                if int(dut.s_il_tuser.value) & 1:
                    index = len(self.first_beats)
                    self.first_beats.append(cycle)
                    # the wait of a frame offered on a free stream, or its distance behind the frame before
                    if index and self.offers[index] <= last_beats[index - 1]:
                        behind = cycle - last_beats[index - 1]
                    else:
                        idle_wait = cycle - self.offers[index]
                    if index not in placed:
                        first_copies[index] = cycle + self.after_first_beat - 1
                        placed.add(index)
                if int(dut.s_il_tlast.value):
                    last_beats.append(cycle)

            # a copy that must start before its frame's first beat is placed by the first beat predicted
            index = len(self.first_beats)
            if self.after_first_beat < 1 and index < offered and index not in placed:
                predicted = self.offers[index] + idle_wait
                if index and behind is not None:
                    predicted = max(predicted, self.first_beats[index - 1] + self.beats[index - 1] - 1 + behind)
                first_copies[index] = predicted + self.after_first_beat - 1
                placed.add(index)

            # the other half's copies, A first
            for index, at in list(first_copies.items()):
                if at <= cycle:
                    bench.twin.inject(data[index], 0)
                    second_copies[index] = cycle + SECOND_COPY_DELAY
                    del first_copies[index]
            for index, at in list(second_copies.items()):
                if at <= cycle:
                    bench.twin.inject(data[index], 1)
                    del second_copies[index]

            if (offered == count and len(self.beat_cycles) >= sum(self.beats) and not first_copies
                    and not second_copies):
                break
            if cycle - start > 20 * sum(self.slots) + 4000:
                raise AssertionError("run %s: the interlink took %d of %d beats"
                                     % (self.name, len(self.beat_cycles), sum(self.beats)))

    def measure(self):
        """Rate in the offered time, and where each interlink frame ended against its ring copy."""
        right = self.bench.pair.right
        right.collect()
        offered_time = sum(self.slots)
        begin = self.first_beats[0]
        taken = sum(1 for cycle in self.beat_cycles if begin <= cycle < begin + offered_time)
        lag = self.beat_cycles[-1] - (begin + sum(self.slots[:-1]) + self.beats[-1] - 1)
        ends = {}
        for frame in right.il.accepted:
            key = tm.frame_key(frame.data)
            if key in self.keys and frame.end is not None:
                ends.setdefault(key, frame.end)
        copies = {}
        for record in right.rings[nm.PORT_A].sent:
            if record.sent:
                key = tm.frame_key(record.wire[:-4])
                if key in self.keys:
                    copies.setdefault(key, record)
        plan = tm.OrderPlan.from_arrivals(right.ring_arrivals(), right.stream_arrivals())
        after_start = []
        before_fate = []
        missed = []
        self.either = []
        for key in self.keys:
            end = ends.get(key)
            record = copies.get(key)
            copy = lookup = None
            for request in plan.groups.get(key, []):
                if request.requester == nm.PORT_A and copy is None:
                    copy = request
                elif request.requester == nm.PORT_IL and lookup is None:
                    lookup = request
            if end is None or record is None or copy is None or lookup is None:
                missed.append(key)
                continue
            after_start.append(end - record.start)
            before_fate.append(copy.fate[0] - lookup.low)
            # the copy must be able to be judged first and to be still in flight at the interlink LOOKUP
            first = plan.first_judged(key)
            if nm.PORT_A not in first or copy.fate[1] <= lookup.low:
                missed.append(key)
            if first != {nm.PORT_A}:
                self.either.append(key)
        waits = [beat - offer for beat, offer in zip(self.first_beats, self.offers)]
        offered_rate = sum(self.beats) / offered_time
        return {"name": self.name, "frames": len(self.keys), "beats": sum(self.beats), "time": offered_time,
                "taken": taken, "offered": offered_rate, "rate": taken / offered_time, "lag": max(lag, 0),
                "after_start": after_start, "before_fate": before_fate, "missed": missed, "late": self.late,
                "settled": len(self.keys) - len(self.either), "waits": waits}


@cocotb.test()
async def test_interlink_deferrals_at_line_rate(dut):
    """Crossing frames at line rate, each meeting the other QuadBox's copy of its number in flight on
    ring 2: the right half's interlink takes every beat in the offered time, every frame crosses once
    and none loops."""
    bench = Bench(dut, 308)
    await bench.start(delays=(40, 40), twin=True)
    rng = random.Random(308)
    results = []
    runs = []
    keys = []
    for name, sizes, count in DEFER_RUNS:
        chosen = [sizes[n % len(sizes)] for n in range(count)]
        rng.shuffle(chosen)
        run = DeferralRun(bench, name, chosen)
        await run.drive()
        await bench.pair.drain()
        results.append(run.measure())
        runs.append(run)
        keys += run.keys

    errors = []
    heading = "  %-6s  %6s  %5s  %7s  %8s  %7s  %6s  %5s  %9s  %10s  %9s  %12s  %s"
    row_format = "  %-6s  %6d  %5d  %7d  %8d  %7.3f  %6.3f  %5.1f  %9d  %10s  %9s  %12s  %d"
    lines = ["Interlink of the right QuadBox half at line rate, every frame deferred on a ring copy in flight",
             heading % ("run", "frames", "beats", "offered", "beats in", "offered", "taken", "%", "last beat",
                        "first beat", "end after", "copy fate", "copy judged"),
             heading % ("", "", "", "cycles", "time", "rate", "rate", "", "late", "wait", "Start", "after LOOKUP",
                        "first")]
    either = []
    for row, run in zip(results, runs):
        lines.append(row_format % (row["name"], row["frames"], row["beats"], row["time"], row["taken"],
                                   row["offered"], row["rate"], 100.0 * row["rate"] / row["offered"], row["lag"],
                                   span(row["waits"]), span(row["after_start"]), span(row["before_fate"]),
                                   row["settled"]))
        either += run.either
        if row["taken"] != row["beats"]:
            errors.append("run %s: the interlink took %d of %d beats in the offered %d cycles (%.1f %%), the "
                          "last %d cycles late" % (row["name"], row["taken"], row["beats"], row["time"],
                                                   100.0 * row["rate"] / row["offered"], row["lag"]))
        if row["missed"]:
            errors.append("stimulus: in run %s, %d interlink frames cannot be held on their ring copy (first %s %d)"
                          % (row["name"], len(row["missed"]), row["missed"][0][0].hex(), row["missed"][0][1]))
        if row["late"]:
            errors.append("stimulus: in run %s the fabric offered %d frames late" % (row["name"], row["late"]))
    lines += ["  Rates are in 4-byte beats per cycle.",
              "  A copy is judged first when the frame ends %d or more cycles after the copy's Start and the "
              "copy's LOOKUP is not delayed." % tm.ring_judged_first(),
              "  The copy's fate is its earliest after the interlink LOOKUP's earliest arrival, both from the "
              "specification's ranges.",
              "  The last column counts the frames whose copy is judged first for every fate time the "
              "specification allows."]
    report(dut._log, "quadbox_pair_interlink_rate", lines)
    errors += bench.check_twin_crossing(keys, either)
    engine_errors, _ = await bench.check_engines("qb_deferrals")
    finish(dut._log, errors + engine_errors)


# -----------------------------------------------------------------------------
# Several interlink frames held at once, settled out of order
# -----------------------------------------------------------------------------
LONG_SIZE = 1524            # 1,520 bytes on the interlink
SHORT_SIZE = 64             # 60 bytes on the interlink
LONG_COPY_LEAD = 100        # Start of the long frame's copy on ring B before its interlink frame ends
SHORT_COPY_SPACING = 64     # between the short copies' Starts on ring A, room for one filler
FILLER_SIZES = (128, 160, 192)
FILLER_TAIL = 120           # ring A keeps its traffic this long after the long copy ends
HELD_HEAD = "  %-5s  %5s  %4s  %-7s  %5s  %5s  %10s  %9s  %9s  %s"
HELD_ROW = "  %-5s  %5d  %4s  %-7s  %5d  %5d  %10d  %9s  %9s  %s"


class HeldOutOfOrder:
    """Interlink frame I1 ends while ring B has carried the other half's copy of its number for about
    100 cycles, so it waits about 280 cycles for that copy's fate. I2 to I4 follow, each ending while
    its ring A copy is in flight, with filler traffic on ring A between the copies; their copies end
    long before I1's. good holds whether each ring copy arrives intact."""

    def __init__(self, bench, good):
        self.bench = bench
        self.good = list(good)
        self.sizes = [LONG_SIZE] + [SHORT_SIZE] * (len(good) - 1)
        self.beats = [stream_beats(size) for size in self.sizes]
        self.copy_ports = [nm.PORT_B] + [nm.PORT_A] * (len(good) - 1)
        self.keys = []
        self.frames = []
        self.offers = []
        self.first_beats = []
        self.copy_starts = {}
        self.fillers = 0

    async def prepare(self):
        """Send the frames from ring 1 and hold all of them in the fabric."""
        bench = self.bench
        node = bench.ring1_nodes[0]
        for size in self.sizes:
            self.keys.append((node.mac, bench.node_frame(node, size=size)))
        while bench.to_right.collect() < len(self.keys):
            await bench.pair.cycles(16)
        self.frames = list(bench.to_right.waiting)
        found = [tm.frame_key(data) for data in self.frames]
        if found != self.keys:
            raise AssertionError("the left half delivered %s, %s were sent" % (found, self.keys))

    def release(self, cycle):
        self.bench.to_right.release()
        self.offers.append(cycle)

    async def drive(self):
        bench = self.bench
        right = bench.pair.right
        dut = right.dut
        filler = bench.ring2_nodes[0]
        ring_a = right.rings[nm.PORT_A]
        count = len(self.keys)
        target = tm.ring_judged_first() + 1
        long_copy_at = None
        long_queued = False
        long_end = None
        next_copy = None
        queued = None
        released_at = {}
        beats_taken = 0

        await RisingEdge(dut.clk)
        await ReadOnly()
        self.release(tm.now())
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle = tm.now()

            # beats taken, a beat seen here is taken at the next edge
            if int(dut.s_il_tvalid.value) and int(dut.s_il_tready.value):
                beats_taken += 1
                if int(dut.s_il_tuser.value) & 1:
                    self.first_beats.append(cycle)
                    if len(self.first_beats) == 1:
                        long_copy_at = cycle + self.beats[0] - 1 - LONG_COPY_LEAD
                        next_copy = cycle + self.beats[0] + 8

            # Starts on the ring inputs
            for port, name in ((nm.PORT_A, "a"), (nm.PORT_B, "b")):
                rxc = int(getattr(dut, "xgmii_%s_rxc" % name).value)
                rxd = int(getattr(dut, "xgmii_%s_rxd" % name).value)
                if rxc & 1 and rxd & 0xFF == 0xFB:
                    if port == nm.PORT_B and long_queued and 0 not in self.copy_starts:
                        self.copy_starts[0] = cycle
                        long_end = cycle + ring_slot(self.sizes[0])
                    elif port == nm.PORT_A and queued is not None and queued not in self.copy_starts:
                        self.copy_starts[queued] = cycle
                        # the frame is offered so that it ends target cycles after the copy's Start
                        wait = self.first_beats[0] - self.offers[0]
                        released_at[queued] = max(cycle, cycle + target - (self.beats[queued] - 1) - wait)
                        next_copy = cycle + SHORT_COPY_SPACING

            # the long copy on ring B
            if long_copy_at is not None and cycle >= long_copy_at and not long_queued:
                bench.twin.inject(self.frames[0], 1, corrupt=not self.good[0])
                long_queued = True

            # the short copies on ring A, each queued on an idle port
            index = len(self.offers)
            copy_due = index < count and next_copy is not None and len(self.first_beats) == index
            if copy_due and queued != index and cycle >= next_copy and ring_a.idle():
                bench.twin.inject(self.frames[index], 0, corrupt=not self.good[index])
                queued = index
            if index in released_at and cycle >= released_at[index]:
                self.release(cycle)

            # filler traffic on ring A between the copies and up to the end of the long copy
            room = next_copy - cycle if copy_due and queued != index else 1 << 20
            size = bench.rng.choice(FILLER_SIZES)
            busy = queued is not None and queued not in self.copy_starts
            running = next_copy is not None and (long_end is None or cycle < long_end + FILLER_TAIL)
            if running and not busy and ring_a.idle() and room > ring_slot(size) + 4:
                bench.node_frame(filler, size=size, directions=(0,))
                self.fillers += 1

            if (len(self.offers) == count and beats_taken >= sum(self.beats) and long_end is not None
                    and cycle >= long_end + FILLER_TAIL):
                break
            if cycle - self.offers[0] > 4000:
                raise AssertionError("the interlink took %d of %d beats, %d of %d frames offered"
                                     % (beats_taken, sum(self.beats), len(self.offers), count))

    def stimulus(self, plan, errors):
        """Each copy is judged before its interlink frame whatever the fates, each interlink LOOKUP may
        reach the table before its copy's fate, and I2 to I4 reach it before I1's copy can have its
        fate. Returns the rows of the timing table."""
        right = self.bench.pair.right
        ends = {}
        for frame in right.il.accepted:
            key = tm.frame_key(frame.data)
            if key in self.keys and frame.end is not None:
                ends.setdefault(key, frame.end)
        rows = []
        requests = []
        for index, key in enumerate(self.keys):
            port = self.copy_ports[index]
            copy = lookup = None
            for request in plan.groups.get(key, []):
                if request.requester == port and copy is None:
                    copy = request
                elif request.requester == nm.PORT_IL and lookup is None:
                    lookup = request
            if copy is None or lookup is None or key not in ends:
                errors.append("stimulus: I%d has no ring copy or interlink LOOKUP" % (index + 1))
                return rows
            requests.append((copy, lookup))
            if plan.first_judged(key) != {port}:
                errors.append("stimulus: I%d may be judged before its copy (%s)" % (index + 1, plan.describe(key)))
            if copy.fate[0] <= lookup.low:
                errors.append("stimulus: I%d reaches the table at %d, after its copy's earliest fate at %d"
                              % (index + 1, lookup.low, copy.fate[0]))
            origin = self.offers[0]
            sent = [frame.start - origin for frame in right.rings[port].received
                    if tm.frame_key(frame.data) == key and not frame.bad]
            rows.append(HELD_ROW % ("I%d" % (index + 1), self.sizes[index] - 4, nm.PORT_NAMES[port],
                                    "good" if self.good[index] else "bad FCS", self.offers[index] - origin,
                                    ends[key] - origin, ends[key] - copy.item.start,
                                    "%d..%d" % (lookup.low - origin, lookup.high - origin),
                                    "%d..%d" % (copy.fate[0] - origin, copy.fate[1] - origin),
                                    ", ".join(str(cycle) for cycle in sent) or "no"))
        long_copy = requests[0][0]
        for index, (_, lookup) in enumerate(requests[1:], 2):
            if lookup.high >= long_copy.fate[0]:
                errors.append("stimulus: I%d may reach the table at %d, after I1's copy may have its fate at %d"
                              % (index, lookup.high, long_copy.fate[0]))
        return rows

    def check_frames(self, errors):
        """From the pins of the right half: each interlink frame is sent into the ring exactly when no
        intact copy of its number arrived, and each number crosses once."""
        right = self.bench.pair.right
        right.collect()
        for index, key in enumerate(self.keys):
            port = self.copy_ports[index]
            other = nm.PORT_B if port == nm.PORT_A else nm.PORT_A
            # only the interlink frame can leave by the port its copy came in on
            injected = sum(1 for frame in right.rings[port].received
                           if tm.frame_key(frame.data) == key and not frame.bad)
            passed = sum(1 for frame in right.rings[other].received
                         if tm.frame_key(frame.data) == key and not frame.bad)
            delivered = sum(1 for frame in right.il.received
                            if frame.closed and not frame.bad and tm.frame_key(frame.data) == key)
            wanted = 0 if self.good[index] else 1
            if injected != wanted:
                errors.append("I%d was sent into the ring %d times with its copy %s" %
                              (index + 1, injected, "intact" if self.good[index] else "corrupted"))
            if passed != 1:
                errors.append("number of I%d left ring port %s good %d times" % (index + 1,
                                                                               nm.PORT_NAMES[other], passed))
            if delivered != 1 - wanted:
                errors.append("the copy of I%d was delivered to the interlink %d times" % (index + 1, delivered))
            if delivered + injected != 1:
                errors.append("number of I%d crossed %d times" % (index + 1, delivered + injected))
        for ring in self.bench.rings:
            for link, key in ring.loops():
                errors.append("%s number %d circulates on link %s" % (key[0].hex(), key[1], link))
            worst = ring.most_passes()
            if worst[0] > 1:
                errors.append("%s number %d passed link %s %d times" % (worst[2][0].hex(), worst[2][1], worst[1],
                                                                        worst[0]))

    def check_stalls(self, errors):
        """No stall of s_il: every later frame waits no longer for its first beat than I1 did on an idle
        interlink, and no frame is stalled after its first beat."""
        right = self.bench.pair.right
        idle = self.first_beats[0] - self.offers[0]
        waits = [beat - offer for beat, offer in zip(self.first_beats, self.offers)]
        for index, wait in enumerate(waits[1:], 2):
            if wait > idle:
                errors.append("I%d waited %d cycles for its first beat, I1 on an idle interlink %d"
                              % (index, wait, idle))
        for frame in right.il.accepted:
            key = tm.frame_key(frame.data)
            if key in self.keys and frame.start is not None and frame.end is not None:
                stalls = frame.end - frame.start + 1 - stream_beats(len(frame.data) + 4)
                if stalls:
                    errors.append("I%d was stalled %d cycles after its first beat"
                                  % (self.keys.index(key) + 1, stalls))
        return waits


async def held_out_of_order(dut, seed, good, name):
    bench = Bench(dut, seed)
    await bench.start(delays=(40, 40), twin=True)
    run = HeldOutOfOrder(bench, good)
    await run.prepare()
    await run.drive()
    await bench.pair.drain()

    errors = []
    right = bench.pair.right
    right.collect()
    plan = tm.OrderPlan.from_arrivals(right.ring_arrivals(), right.stream_arrivals())
    rows = run.stimulus(plan, errors)
    run.check_frames(errors)
    waits = run.check_stalls(errors)
    lines = ["Interlink frames of the right QuadBox half held on ring copies and settled out of order",
             HELD_HEAD % ("frame", "bytes", "copy", "copy", "offer", "end", "end after", "LOOKUP", "copy fate",
                          "sent on"),
             HELD_HEAD % ("", "", "on", "", "", "", "copy Start", "range", "range", "copy port")]
    lines += rows
    lines += ["  Cycles are counted from the offer of I1. First-beat waits %s cycles, %d filler frames on ring A."
              % (", ".join(str(wait) for wait in waits), run.fillers)]
    report(dut._log, name, lines)
    engine_errors, _ = await bench.check_engines(name)
    finish(dut._log, errors + engine_errors)


@cocotb.test()
async def test_interlink_held_out_of_order(dut):
    """I1 held about 280 cycles on an intact copy on ring B while I2 to I4 are held on ring A copies,
    intact, corrupted and intact, and settled first: each interlink frame is sent exactly when its copy
    was corrupted, each number crosses once, s_il is never stalled, nothing loops, and each half agrees
    with the model."""
    await held_out_of_order(dut, 309, (True, True, False, True), "qb_held_out_of_order")


@cocotb.test()
async def test_interlink_held_out_of_order_long_copy_bad(dut):
    """The same with I1's copy on ring B corrupted and the copies of I2 to I4 corrupted, intact and
    corrupted, so that I1 is sent after the frames behind it."""
    await held_out_of_order(dut, 310, (False, False, True, False), "qb_held_out_of_order_long_bad")
