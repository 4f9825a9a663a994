# =============================================================================
# test_top_dup_meet.py : both copies of a frame meeting at the duplicate table
# =============================================================================
import random
from collections import Counter
from dataclasses import dataclass

import cocotb

import node_model as nm
import tm_prp as tp
import tm_topframes as tf
from tm_env import report
from tm_fabric import host_sideband
from tm_prp import ModeEnv
from tm_traffic import GROUP

FRAME_BYTES = 64
LONG_BYTES = 1520
PREAMBLE_BYTES = 8
# ring A's gap after each FCS; 64-byte frames then repeat every 29 cycles, an odd count, so the
# LOOKUPs of successive slots fall in both phases of the table's issue cycle
BASE_GAP = 44
# a wider gap, 39 cycles a slot, leaves the ring egresses room for dense interlink and host frames
WIDE_GAP = 84
SKEWS = tuple(range(-3, 4))
NETID = 3
LEAD_SOURCE = bytes.fromhex("02D0000000FE")
FILL_SOURCE = bytes.fromhex("02D0000000FD")
IL_SOURCES = [bytes.fromhex("02E10000000%d" % n) for n in range(1, 3)]
HOST_SOURCE = bytes.fromhex("02E3000000F1")
# the interlink frame that waits for ring A's long copy is sent this many cycles after its Start
HOLD_OFFSET = 150
# windows of the order of judgement at the duplicate table (interface specification, section 6.1)
RING_WINDOW = 9
IL_WINDOW = 85


def ring_source(index):
    return bytes([0x02, 0xD1, 0, 0, index >> 8 & 0xFF, index & 0xFF])


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
@dataclass
class Copy:
    """One ring copy; forward, when set, overrides the rule that an intact copy is forwarded once."""
    source: bytes
    seq: int
    ident: int
    path: int
    size: int = FRAME_BYTES
    corrupt: bool = False
    forward: object = None
    prp: bool = False
    # the tag states this many bytes less than the frame holds, so the copy fails as a length error
    short_lsdu: int = 0

    @property
    def key(self):
        return self.source, self.seq

    @property
    def fails(self):
        return self.corrupt or self.short_lsdu > 0

    def data(self):
        if self.prp:
            lan = nm.LAN_A if self.path == nm.PORT_A else nm.LAN_B
            return tp.prp_frame(GROUP, self.source, self.seq, lan, self.size, self.ident)
        frame = tf.hsr_frame(GROUP, self.source, self.seq, self.path, self.size, self.ident)
        if self.short_lsdu:
            frame = tf.with_lsdu(frame, tf.true_lsdu(frame) - self.short_lsdu)
        return frame


class MeetPlan:
    """Ring A and ring B frames slot by slot, each ring B Start placed skew cycles from ring A's.

    Both rings send the same length in a slot, so ring B's gap alone sets the next skew."""

    def __init__(self, prp=False, gap=BASE_GAP):
        self.prp = prp
        self.gap = gap
        self.slots = []
        self.records = []
        self.idents = {}
        self.deliver = {}
        self.next_ident = 7000000
        self.fill_seq = 0
        self.pair(LEAD_SOURCE, 0, 0)

    def ident(self, key):
        if key not in self.idents:
            self.idents[key] = self.next_ident
            self.next_ident += 1
        return self.idents[key]

    def copy(self, source, seq, port, size=FRAME_BYTES, corrupt=False, again=False):
        """A copy of (source, seq); again gives a second pair of the number an identifier of its
        own, so that its frames can be told from the first pair's."""
        seq %= nm.SEQ_MOD
        ident = self.ident((source, seq, "again")) if again else self.ident((source, seq))
        return Copy(source, seq, ident, port, size, corrupt, prp=self.prp)

    def pair(self, source, seq, skew, corrupt=(), size=FRAME_BYTES):
        a = self.copy(source, seq, nm.PORT_A, size, nm.PORT_A in corrupt)
        b = self.copy(source, seq, nm.PORT_B, size, nm.PORT_B in corrupt)
        self.slot(a, b, skew)
        return a, b

    def fill(self, port, size=FRAME_BYTES):
        """A single copy of a number of its own, which is delivered once."""
        self.fill_seq += 1
        return self.copy(FILL_SOURCE, self.fill_seq, port, size)

    def slot(self, a, b, skew):
        assert a.size == b.size, "a slot carries one length on both rings"
        self.slots.append((a, b, skew))

    def free_pairs(self):
        """Copies of one number with ring B's Start earlier, so either may be judged first, with
        their slots. Both LOOKUPs arrive 15 cycles after their Starts, and ring B's comes first by
        less than the ring window of 9 cycles."""
        return [(a, b, index) for index, (a, b, skew) in enumerate(self.slots)
                if a.key == b.key and -RING_WINDOW < skew < 0]

    def a_offsets(self):
        """Cycle of each ring A Start counted from the first."""
        out = [0]
        for a, _, _ in self.slots[:-1]:
            out.append(out[-1] + (a.size + PREAMBLE_BYTES + self.gap) // 4)
        return out

    def send(self, env):
        last = 0
        for index, (a, b, skew) in enumerate(self.slots):
            gap_a = None if index == 0 else self.gap
            gap_b = None if index == 0 else self.gap + 4 * (skew - last)
            assert index or skew == 0, "the first slot starts both rings together"
            last = skew
            corrupt = [tf.corrupt_payload if c.corrupt else None for c in (a, b)]
            record_a = env.rings[nm.PORT_A].send(a.data(), ident=("meet", nm.PORT_A, index), corrupt=corrupt[0],
                                                 gap=gap_a)
            record_b = env.rings[nm.PORT_B].send(b.data(), ident=("meet", nm.PORT_B, index), corrupt=corrupt[1],
                                                 gap=gap_b)
            self.records.append((record_a, record_b))

    def stimulus_errors(self):
        errors = []
        for index, ((a, b, skew), (record_a, record_b)) in enumerate(zip(self.slots, self.records)):
            moved = record_b.start - record_a.start
            if moved != skew or record_a.lane or record_b.lane:
                errors.append("slot %d: ring B started %d cycles from ring A (lanes %d, %d), meant %d"
                              % (index, moved, record_a.lane, record_b.lane, skew))
        return errors

    def copies(self):
        for a, b, _ in self.slots:
            yield nm.PORT_A, a
            yield nm.PORT_B, b

    def expected_deliveries(self):
        """Interlink deliveries by number: once if a copy is intact, unless the test says otherwise."""
        wanted = {}
        for _, c in self.copies():
            wanted[c.key] = wanted.get(c.key, 0) or int(not c.fails)
        wanted.update(self.deliver)
        return wanted


# -----------------------------------------------------------------------------
# Testbench
# -----------------------------------------------------------------------------
class MeetEnv(ModeEnv):
    """Top testbench for copies that meet at the table. Where ring B's copy started first, within
    the window of the interface specification, section 6.1, either copy may be judged first. The
    model takes ring B's, so the other order is allowed for: the copy of the other ring as the
    delivered form, ring A's corrupted copy delivered with the bad-frame bit ahead of ring B's, and
    one count moved between UNIQUE and DUPLICATE of the two rings."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.gap_starts = True
        self.free = []
        self.exact = {}
        self.sum_slack = {}

    def run_model(self):
        expected, observed = super().run_model()
        seen = {bytes(frame.data) for frame in observed[nm.PORT_IL]}
        delivered = {}
        for x in expected:
            if x.egress == nm.PORT_IL:
                delivered[x.ident] = x
                if x.key is not None and x.key[0] == "deliver":
                    delivered[x.key[1:]] = x
        for a, b, index in self.free:
            twin = delivered.get(a.key, delivered.get(("meet", nm.PORT_B, index)))
            if twin is None:
                continue
            if self.mode == nm.MODE_QUADBOX and not twin.bad and a.data() in seen:
                # the tag of the copy taken is decoded later, so it becomes the expected form
                twin.alternatives.append((twin.data, False))
                twin.data = a.data()
            if a.corrupt:
                payload = tf.corrupt_payload(tf.with_fcs(a.data()))[:-4]
                record = {"mode": self.mode, "deliver_port": nm.PORT_IL, "payload": payload}
                expected.append(nm.Expected(egress=nm.PORT_IL, data=self.model._delivered_form(record, payload),
                                            required=False, bad=True, ingress=nm.PORT_A, klass=twin.klass,
                                            order=twin.order - 0.5, ident=("meet", nm.PORT_A, index)))

        # ring A's corrupted copy judged first counts as unique, ring B's as a duplicate
        counters = self.model.counters
        for port in (nm.PORT_A, nm.PORT_B):
            for index in (nm.CNT_UNIQUE, nm.CNT_DUPLICATE):
                found = counters[port][index]
                self.exact[(port, index)] = nm.CounterRange(found.low, found.high)
        self.sum_slack = {nm.CNT_UNIQUE: sum(1 for a, b, _ in self.free if a.corrupt and not b.corrupt),
                          nm.CNT_DUPLICATE: sum(1 for a, b, _ in self.free if b.corrupt and not a.corrupt)}
        moved = len(self.free)
        counters[nm.PORT_A][nm.CNT_UNIQUE].high += moved
        counters[nm.PORT_B][nm.CNT_DUPLICATE].high += moved
        for port, index in ((nm.PORT_A, nm.CNT_DUPLICATE), (nm.PORT_B, nm.CNT_UNIQUE)):
            counters[port][index].low = max(0, counters[port][index].low - moved)
        return expected, observed


async def start_env(dut, seed, mode=nm.MODE_DANH):
    env = MeetEnv(dut, seed)
    await env.start()
    if mode != nm.MODE_DANH:
        await env.set_mode(mode, prp_cfg=NETID << 4 | 1 << 1)
    return env


async def sum_errors(env):
    """UNIQUE and DUPLICATE of rings A and B together, against the model without the free order."""
    errors = []
    for index in (nm.CNT_UNIQUE, nm.CNT_DUPLICATE):
        total = 0
        for port in (nm.PORT_A, nm.PORT_B):
            total += await env.read_counter(port, index)
        low = sum(env.exact[(port, index)].low for port in (nm.PORT_A, nm.PORT_B))
        high = sum(env.exact[(port, index)].high for port in (nm.PORT_A, nm.PORT_B)) + env.sum_slack[index]
        if not low <= total <= high:
            errors.append("%s of rings A and B reads %d together, model %d..%d"
                          % (nm.COUNTER_NAMES[index], total, low, high))
    return errors


def once_errors(env, plan, injected=()):
    """Independent of the model: each number delivered once, each fresh intact copy forwarded once
    to the other ring, and each injected frame sent once on each ring."""
    errors = []
    observed = env.observed()
    keys = {c.ident: c.key for _, c in plan.copies()}
    delivered = Counter()
    for frame in observed[nm.PORT_IL]:
        key = keys.get(tf.ident_of(frame.data))
        if key is not None and not frame.bad:
            delivered[key] += 1
    for key, wanted in plan.expected_deliveries().items():
        if delivered[key] != wanted:
            errors.append("source %s number 0x%04X reached the interlink %d times, expected %d"
                          % (key[0].hex(), key[1], delivered[key], wanted))

    sent = {egress: Counter(bytes(f.data) for f in observed[egress] if not f.bad)
            for egress in (nm.PORT_A, nm.PORT_B)}
    for port, c in plan.copies():
        wanted = c.forward if c.forward is not None else int(not c.fails)
        other = nm.PORT_B if port == nm.PORT_A else nm.PORT_A
        if c.fails and c.forward is None:
            continue
        count = sent[other][c.data()]
        if count != wanted:
            errors.append("ring %s copy of %s number 0x%04X left ring %s %d times, expected %d"
                          % (nm.PORT_NAMES[port], c.source.hex(), c.seq, nm.PORT_NAMES[other], count, wanted))

    for ident in injected:
        for egress in (nm.PORT_A, nm.PORT_B):
            count = sum(1 for f in observed[egress] if not f.bad and tf.ident_of(f.data) == ident)
            if count != 1:
                errors.append("injected frame %d left ring %s %d times" % (ident, nm.PORT_NAMES[egress], count))
        count = sum(1 for f in observed[nm.PORT_IL] if tf.ident_of(f.data) == ident)
        if count:
            errors.append("injected frame %d reached the interlink %d times" % (ident, count))
    return errors


async def loop_back(env, injected):
    """Send every injected frame that left a ring port back in at the other port, as the ring
    returns it. The table holds its number on both paths, so it must be dropped there."""
    await env.cycles(3000)
    env.collect()
    wanted = set(injected)
    count = 0
    for egress, ingress in ((nm.PORT_A, nm.PORT_B), (nm.PORT_B, nm.PORT_A)):
        for frame in list(env.rings[egress].received):
            if not frame.bad and tf.ident_of(frame.data) in wanted:
                env.rings[ingress].send(frame.data, ident=("back", ingress, count))
                count += 1
    await env.wait_sources()
    return count


async def run_plan(env, plan, name, injected=(), extra=None):
    """Send the plan, check the stimulus, return the injected frames, then check the model, the
    counter sums and the independent rules."""
    env.free = plan.free_pairs()
    plan.send(env)
    if extra is not None:
        await extra
    await env.wait_sources()
    errors = plan.stimulus_errors()
    assert not errors, "stimulus: %s" % "; ".join(errors[:4])
    if injected:
        returned = await loop_back(env, injected)
        assert returned == 2 * len(injected), "%d of %d injected copies came back" % (returned, 2 * len(injected))
    board = await env.check(name)
    errors = await sum_errors(env)
    errors += once_errors(env, plan, injected)
    split = [await env.read_counter(port, nm.CNT_UNIQUE) for port in (nm.PORT_A, nm.PORT_B)]
    report(env.log, name, ["%d slots, %d with ring B's copy first, UNIQUE A %d B %d, %d delivered, %d and %d "
                           "forwarded, %d errors" % (len(plan.slots), len(env.free), split[0], split[1],
                                                     len(board.matched(nm.PORT_IL)), len(board.matched(nm.PORT_A)),
                                                     len(board.matched(nm.PORT_B)), len(errors))] + errors[:20])
    assert not errors, "%d errors, first: %s" % (len(errors), "; ".join(errors[:4]))
    return board


# -----------------------------------------------------------------------------
# One skew for every slot
# -----------------------------------------------------------------------------
@cocotb.parametrize(skew=SKEWS)
@cocotb.test()
async def test_copies_meet_at_each_skew(dut, skew):
    """Ring B's copy starts skew cycles after ring A's (before it when negative), for six sources
    through the number wrap, across 0x8000 and at random places, with early and late copies
    corrupted, and for two sources that send equal numbers with one source on each ring in a slot.
    Each number reaches the interlink once and each intact copy is forwarded once."""
    env = await start_env(dut, 300 + skew)
    rng = random.Random(300 + skew)
    plan = MeetPlan()
    firsts = [0xFFF0, 0x7FF0] + [rng.randrange(nm.SEQ_MOD) for _ in range(4)]
    for j in range(20):
        for s, first in enumerate(firsts):
            corrupt = {3: (nm.PORT_A,), 5: (nm.PORT_B,)}.get((j + s) % 7, ())
            if j == 11:
                corrupt = (nm.PORT_A, nm.PORT_B)
            plan.pair(ring_source(s), first + j, skew, corrupt)

    # X and Y send the same numbers; X's copy on A meets Y's copy on B, then the other way round
    x, y = ring_source(6), ring_source(7)
    for j in range(8):
        seq = 0xFFFC + j
        plan.slot(plan.copy(x, seq, nm.PORT_A), plan.copy(y, seq, nm.PORT_B), skew)
        plan.slot(plan.copy(y, seq, nm.PORT_A), plan.copy(x, seq, nm.PORT_B), skew)
    await run_plan(env, plan, "meet_skew_%d" % (skew + 3))


# -----------------------------------------------------------------------------
# One source with different numbers on the two rings
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_same_source_numbers_meet(dut):
    """One source with ring B a frame behind, so that A's LOOKUP of n + 1 meets B's of n at skews of
    -3 to 3 cycles, through 0xFFFF to 0x0000. A second source meets itself with numbers exactly
    0x8000 apart and 0x7FFF apart. Each number reaches the interlink once, or never when it is stale."""
    env = await start_env(dut, 320)
    plan = MeetPlan()

    # wrap: ring B one frame behind
    source = ring_source(20)
    numbers = [(0xFFF0 + j) % nm.SEQ_MOD for j in range(32)]
    previous = plan.fill(nm.PORT_B)
    for j, seq in enumerate(numbers):
        a = plan.copy(source, seq, nm.PORT_A, corrupt=j % 9 == 4)
        plan.slot(a, previous, SKEWS[j % len(SKEWS)])
        previous = plan.copy(source, seq, nm.PORT_B, corrupt=j % 11 == 6)
    plan.slot(plan.fill(nm.PORT_A), previous, 0)

    # half the number space: top t, then t + 0x8000 on A beside t + 0x7FFF on B in each skew
    half = ring_source(21)
    top = 0x1230
    for skew in SKEWS:
        for seq in range(top - 2, top + 1):
            plan.pair(half, seq, 0)
        stale_a = plan.copy(half, top + 0x8000, nm.PORT_A)
        ahead_b = plan.copy(half, top + 0x7FFF, nm.PORT_B)
        plan.slot(stale_a, ahead_b, skew)
        # the window now stands at t + 0x7FFF, so t + 0x8000 is one ahead on B and new
        late_a = plan.copy(half, top + 0x7FFF, nm.PORT_A)
        new_b = plan.copy(half, top + 0x8000, nm.PORT_B)
        plan.slot(late_a, new_b, skew)
        stale_a.forward = 0
        # t itself again, now exactly 0x8000 behind: stale on both rings
        old_a = plan.copy(half, top, nm.PORT_A, again=True)
        old_b = plan.copy(half, top, nm.PORT_B, again=True)
        plan.slot(old_a, old_b, skew)
        old_a.forward = old_b.forward = 0
        top = (top + 0x9000) % nm.SEQ_MOD
    await run_plan(env, plan, "same_source_numbers")


# -----------------------------------------------------------------------------
# Many sources at random skews, with interlink and host frames
# -----------------------------------------------------------------------------
def random_pairs(plan, rng, sources, count, first, corrupt_rate=0.04, swap_rate=0.3):
    """count numbers of each source from first in random source order, each pair at a random skew.
    Some neighbouring slots swap their ring B copies, so that sources with equal numbers meet."""
    following = {source: first for source in sources}
    order = [source for source in sources for _ in range(count)]
    rng.shuffle(order)
    start = len(plan.slots)
    for source in order:
        corrupt = tuple(port for port in (nm.PORT_A, nm.PORT_B) if rng.random() < corrupt_rate)
        plan.pair(source, following[source], rng.choice(SKEWS), corrupt)
        following[source] += 1
    index = start
    while index + 1 < len(plan.slots):
        if rng.random() < swap_rate:
            (a0, b0, skew0), (a1, b1, skew1) = plan.slots[index], plan.slots[index + 1]
            plan.slots[index] = (a0, b1, skew0)
            plan.slots[index + 1] = (a1, b0, skew1)
            index += 2
        else:
            index += 1


async def side_traffic(env, items):
    """Interlink and host frames, each sent at its cycle counted from the call."""
    begin = env.now()
    for offset, port, data, sideband in sorted(items, key=lambda item: item[0]):
        wait = begin + offset - env.now()
        if wait > 0:
            await env.cycles(wait)
        if port == nm.PORT_IL:
            env.il.send(data)
        else:
            env.host.send(data, sideband=sideband)


@cocotb.test()
async def test_many_sources_burst(dut):
    """32 sources send 6 numbers each from 0xFFFD in random order, every pair at a random skew of
    -3 to 3 cycles and a third of the ring B copies swapped with the next slot's, so that sources
    with equal numbers meet, 4 % of copies corrupted. The interlink and the host send frames that
    the node numbers and records with MARK meanwhile. Each number reaches the interlink once, each
    injected frame leaves each ring once, and its copies sent back in at the other port are dropped."""
    env = await start_env(dut, 330)
    rng = random.Random(330)
    plan = MeetPlan()
    random_pairs(plan, rng, [ring_source(40 + s) for s in range(32)], 6, 0xFFFD)
    fabric = bytes.fromhex("02E2000000F0")
    items = []
    injected = []
    for n in range(24):
        ident = 7500000 + n
        items.append((40 + 230 * n, nm.PORT_IL, tf.plain_frame(GROUP, fabric, rng.randint(60, 300), ident), 0))
        injected.append(ident)
    for n in range(8):
        ident = 7510000 + n
        items.append((100 + 650 * n, nm.PORT_HOST, tf.plain_frame(GROUP, HOST_SOURCE, rng.randint(60, 200), ident),
                      host_sideband(redundant=True, klass=rng.randrange(8))))
        injected.append(ident)
    await run_plan(env, plan, "many_sources_burst", injected, side_traffic(env, items))


# -----------------------------------------------------------------------------
# Interlink LOOKUPs beside copies that meet
# -----------------------------------------------------------------------------
def interlink_frame(mode, source, seq, size, ident):
    if mode == nm.MODE_QUADBOX:
        return tf.hsr_frame(GROUP, source, seq, 1, size, ident)
    return tp.prp_frame(GROUP, source, seq, nm.LAN_B, size, ident)


@cocotb.parametrize(mode=(nm.MODE_REDBOX_PRP, nm.MODE_QUADBOX))
@cocotb.test()
async def test_interlink_beside_pairs(dut, mode):
    """HSR-PRP RedBox with trailer frames, or QuadBox with tagged frames, on the interlink while 16
    ring sources send pairs at random skews of -3 to 3 cycles. Interlink frames of two sources of
    their own are looked up meanwhile, two of them sent twice and one behind its window. In the
    middle, ring A's 1,520-byte copy of a number fails while an interlink frame of that number
    waits for it, so that frame is sent and recorded, and ring B's copy that follows is neither
    delivered nor forwarded. A redundant host frame beside each interlink frame, at offsets of -18
    to 18 cycles, adds a MARK. Every injected frame sent back in at the other port is dropped."""
    env = await start_env(dut, 340 + mode, mode)
    rng = random.Random(340 + mode)
    plan = MeetPlan(gap=WIDE_GAP)
    sources = [ring_source(60 + s) for s in range(16)]
    first = rng.randrange(nm.SEQ_MOD)
    random_pairs(plan, rng, sources, 4, first)

    # ring A's long copy fails while the interlink frame of its number waits for it
    held_source, other_source = ring_source(90), ring_source(91)
    long_a = plan.copy(held_source, 0x4000, nm.PORT_A, LONG_BYTES, corrupt=True)
    plan.slot(long_a, plan.copy(other_source, 0x5000, nm.PORT_B, LONG_BYTES), 0)
    held_index = len(plan.slots) - 1
    late_b = plan.copy(held_source, 0x4000, nm.PORT_B, LONG_BYTES)
    plan.slot(plan.copy(other_source, 0x5000, nm.PORT_A, LONG_BYTES), late_b, 0)
    late_b.forward = 0
    plan.deliver[long_a.key] = 0
    random_pairs(plan, rng, sources, 4, first + 100)

    offsets = plan.a_offsets()
    hold_at = offsets[held_index] + HOLD_OFFSET
    quiet = (offsets[held_index] - 300, offsets[held_index + 1] + 150)
    items = [(hold_at, nm.PORT_IL, interlink_frame(mode, held_source, 0x4000, 100, 7600000), 0)]
    injected = [7600000]
    following = [0x2000, 0xFFE0]
    cycle = 20
    n = 0
    while cycle < offsets[-1]:
        if quiet[0] <= cycle <= quiet[1]:
            cycle = quiet[1] + 1
            continue
        index = n % len(IL_SOURCES)
        ident = 7610000 + n
        data = interlink_frame(mode, IL_SOURCES[index], following[index], rng.randint(64, 200), ident)
        items.append((cycle, nm.PORT_IL, data, 0))
        injected.append(ident)
        if n in (5, 17):
            items.append((cycle + 1, nm.PORT_IL, data, 0))
        if n == 12:
            items.append((cycle + 1, nm.PORT_IL, interlink_frame(mode, IL_SOURCES[index], following[index] - 200,
                                                                 80, 7620000), 0))
        # a redundant host frame beside each, so that MARKs meet interlink LOOKUPs
        ident = 7630000 + n
        items.append((cycle + 3 * (n % 13) - 18, nm.PORT_HOST, tf.plain_frame(GROUP, HOST_SOURCE, 60, ident),
                      host_sideband(redundant=True)))
        injected.append(ident)
        following[index] += 1
        n += 1
        cycle += 170

    await run_plan(env, plan, "interlink_beside_meet_%d" % mode, injected, side_traffic(env, items))
    model = env.model
    assert model.interlink_holds >= 1, "stimulus: the interlink frame was not held behind ring A's long copy"
    assert model.counter_range(nm.PORT_IL, nm.CNT_DUPLICATE).low >= 2
    assert model.counter_range(nm.PORT_IL, nm.CNT_STALE).low >= 1


# -----------------------------------------------------------------------------
# DANP: final LOOKUPs of one source, 64 numbers apart
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_danp_lans_meet_64_apart(dut):
    """DANP with trailer frames. LAN B runs 64 frames of one source behind LAN A through
    0xFFFF to 0x0000, so that B's LOOKUP of s meets A's of s + 64 in the same cycle or up to 3 cycles
    earlier. The older number is judged first, so B's copy is a duplicate and never stale. A second
    source sends both copies of a number in the same cycle, where A's copy is taken. Each number
    reaches the interlink once, and no LAN frame is forwarded."""
    env = await start_env(dut, 350, nm.MODE_DANP)
    plan = MeetPlan(prp=True)
    source, twin = ring_source(100), ring_source(101)
    first = 0xFF90
    lagging = []
    skews = (0, -1, -2, -3)
    for j in range(140):
        a = plan.copy(source, first + j, nm.PORT_A) if j < 128 else plan.fill(nm.PORT_A)
        if j >= 64:
            b = plan.copy(source, first + j - 64, nm.PORT_B)
            lagging.append(b)
            plan.slot(a, b, skews[j % len(skews)])
        else:
            plan.slot(a, plan.fill(nm.PORT_B), 0)
        if j % 10 == 5:
            plan.pair(twin, 0xFFFA + j // 10, 0)
    for _, c in plan.copies():
        c.forward = 0
    board = await run_plan(env, plan, "danp_lans_meet")
    model = env.model
    assert model.counter_range(nm.PORT_B, nm.CNT_STALE).high == 0, "stimulus: the model judges B's copies stale"
    assert model.counter_range(nm.PORT_B, nm.CNT_DUPLICATE).low >= len(lagging)


# -----------------------------------------------------------------------------
# Both copies of a number failing
# -----------------------------------------------------------------------------
# a ring gap that lets ring B's Start move by up to 400 cycles from one slot to the next
FAIL_GAP = 1700
FAIL_SKEWS = (-40, -3, -1, 0, 1, 3, 20, 100, 250, 360)
FAIL_KINDS = (("fcs", "fcs"), ("fcs", "long"), ("long", "fcs"), ("long", "long"))
# a failing tag states this many bytes less than its frame holds
SHORT_LSDU = 200
# a ring LOOKUP reaches the table this many cycles after its Start, an interlink LOOKUP after its tlast
RING_ARRIVAL = 15
IL_ARRIVAL = 5
# the fate of a ring frame comes at most this many cycles after its Terminate
FATE_LATEST = 15
IL_BYTES = 100


def long_copy(plan, source, seq, port, how):
    """A 1,520-byte copy that fails by its FCS ("fcs"), as a length error ("long"), or is intact ("ok")."""
    c = plan.copy(source, seq, port, LONG_BYTES, corrupt=how == "fcs")
    c.short_lsdu = SHORT_LSDU if how == "long" else 0
    return c


@cocotb.test()
async def test_failed_pair_number_new(dut):
    """DANH. Both 1,520-byte copies of a number fail, by their FCS or as length errors, with ring
    B's Start -40 to 360 cycles from ring A's, so that the later copy is held for the earlier
    one's fate. Neither is delivered or forwarded intact. The next number follows, and then the
    failed number again on both rings. It is new, in the window with no copy recorded, and reaches
    the interlink once, and neither copy is forwarded, because the failed copy of each ring port,
    the held one included, is in the suppression list."""
    env = await start_env(dut, 360)
    plan = MeetPlan(gap=FAIL_GAP)
    source = ring_source(110)
    seq = 0xFFF0
    for n, skew in enumerate(FAIL_SKEWS):
        how = ("fcs", "fcs") if -RING_WINDOW < skew < 0 else FAIL_KINDS[n % len(FAIL_KINDS)]
        plan.slot(long_copy(plan, source, seq, nm.PORT_A, how[0]), long_copy(plan, source, seq, nm.PORT_B, how[1]),
                  skew)
        plan.pair(source, seq + 1, 0)
        again = [plan.copy(source, seq, port, again=True) for port in (nm.PORT_A, nm.PORT_B)]
        for c in again:
            c.forward = 0
        plan.slot(again[0], again[1], 0)
        seq += 2
    await run_plan(env, plan, "failed_pairs")

    for port in (nm.PORT_A, nm.PORT_B):
        suppressed = await env.read_counter(port, nm.CNT_SUPPRESSED)
        assert suppressed == len(FAIL_SKEWS), "ring %s SUPPRESSED reads %d, expected %d" % (
            nm.PORT_NAMES[port], suppressed, len(FAIL_SKEWS))


# (skew, ring A, ring B, lookup) where lookup "both" looks the interlink frame up while both ring
# copies are in flight, and "held" once the earlier copy has failed and the held one is in flight
FAIL_CASES = (
    (0, "fcs", "fcs", "both"), (2, "fcs", "long", "both"), (20, "long", "fcs", "both"),
    (100, "fcs", "fcs", "both"), (200, "long", "long", "both"), (-40, "fcs", "fcs", "both"),
    (20, "fcs", "ok", "both"), (100, "ok", "fcs", "both"), (-40, "fcs", "ok", "both"), (0, "ok", "ok", "both"),
    (200, "fcs", "fcs", "held"), (-200, "long", "fcs", "held"), (200, "fcs", "ok", "held"),
    (-200, "ok", "long", "held"),
)


def lookup_timing_errors(env, plan, cases):
    """Each interlink LOOKUP must fall where its case says, with the windows of section 6.1 and
    the latest fate as margins."""
    ends = {tf.ident_of(x.data): x.end for x in env.il.arrivals()}
    errors = []
    for (skew, _, _, lookup), index, ident in cases:
        arrivals = [record.arrival() for record in plan.records[index]]
        il = ends[ident] + IL_ARRIVAL
        later = max(a.start for a in arrivals) + RING_ARRIVAL + RING_WINDOW
        if lookup == "both":
            low, high = later, min(a.end for a in arrivals) - IL_WINDOW
        else:
            low = min(arrivals, key=lambda a: a.start).end + FATE_LATEST
            high = max(arrivals, key=lambda a: a.start).end - IL_WINDOW
        if not max(low, later) <= il <= high:
            errors.append("skew %d (%s): interlink LOOKUP at %d, meant %d..%d"
                          % (skew, lookup, il, max(low, later), high))
    return errors


@cocotb.parametrize(mode=(nm.MODE_REDBOX_PRP, nm.MODE_QUADBOX))
@cocotb.test()
async def test_interlink_on_failed_pairs(dut, mode):
    """HSR-PRP RedBox with trailer frames, or QuadBox with tagged frames. Ring copies of 1,520 bytes
    at skews of -200 to 200 cycles, the later one held for the earlier one's fate, and an
    interlink frame of the same number looked up while both are in flight, or once the earlier
    one has failed and the held one is still arriving. The interlink frame waits for every copy
    in flight. It is sent to both rings and recorded when all of them fail, by FCS or length
    error, and dropped as a duplicate at the first good fate, whose copy is delivered."""
    env = await start_env(dut, 370 + mode, mode)
    plan = MeetPlan(gap=FAIL_GAP)
    source = ring_source(120)
    cases = []
    for n, (skew, how_a, how_b, lookup) in enumerate(FAIL_CASES):
        seq = 0xFFF8 + n
        plan.slot(long_copy(plan, source, seq, nm.PORT_A, how_a), long_copy(plan, source, seq, nm.PORT_B, how_b),
                  skew)
        cases.append(((skew, how_a, how_b, lookup), len(plan.slots) - 1, 7700000 + n))

    offsets = plan.a_offsets()
    items, sent, dropped = [], [], []
    beats = (IL_BYTES + 3) // 4
    for (skew, how_a, how_b, lookup), index, ident in cases:
        earlier = offsets[index] + min(skew, 0)
        if lookup == "both":
            tlast = offsets[index] + max(skew, 0) + RING_ARRIVAL + RING_WINDOW + 20
        else:
            tlast = earlier + 440
        seq = plan.slots[index][0].seq
        items.append((tlast - beats, nm.PORT_IL, interlink_frame(mode, source, seq, IL_BYTES, ident), 0))
        (sent if how_a != "ok" and how_b != "ok" else dropped).append(ident)

    await run_plan(env, plan, "held_on_failing_%d" % mode, sent, side_traffic(env, items))
    errors = lookup_timing_errors(env, plan, cases)
    observed = env.observed()
    for ident in dropped:
        for egress in (nm.PORT_A, nm.PORT_B):
            count = sum(1 for f in observed[egress] if tf.ident_of(f.data) == ident)
            if count:
                errors.append("interlink frame %d was dropped but left ring %s %d times"
                              % (ident, nm.PORT_NAMES[egress], count))
    duplicates = await env.read_counter(nm.PORT_IL, nm.CNT_DUPLICATE)
    if duplicates != len(dropped):
        errors.append("DUPLICATE of the interlink reads %d, %d frames were dropped" % (duplicates, len(dropped)))
    assert not errors, "; ".join(errors[:6])
    assert env.model.interlink_holds == len(cases), "stimulus: the model held %d of %d interlink frames" % (
        env.model.interlink_holds, len(cases))
