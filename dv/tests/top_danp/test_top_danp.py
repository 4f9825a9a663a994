# =============================================================================
# test_top_danp.py : DANP node at the top level against the model
# =============================================================================
import os
import random
import struct

import cocotb
from scapy.all import Ether, Raw

import node_model as nm
import tm_prp as tp
import tm_topframes as tf
from tm_env import build_dir
from tm_fabric import host_sideband
from tm_prp import LanPairPlan, ModeEnv
from tm_traffic import GROUP, source_mac

FABRIC = bytes.fromhex("02EE000000D1")
OTHER_NODE = bytes.fromhex("02CC000000D3")
SPARSE = bytes.fromhex("02B5000000D5")
LATE = bytes.fromhex("02B6000000D6")
SKEW_UNIT = nm.AGING_UNIT

# size (or a mixed range), sources, frames a source, skew of each source, early copies corrupted
# as (source, frame), interlink frames offered, PRP_CFG. A mixed case draws one size for each source,
# so that both LAN inputs send the same size in every slot and stay in step.
CASES = {
    "minimum": (64, 4, 120, (0, 21, 45, 64), ((3, 5), (3, 60), (3, 70), (1, 7)), 500, 0),
    "maximum": (1522, 1, 70, (64,), ((0, 3), (0, 64)), 60, 0),
    "mixed": ((65, 1521), 3, 70, (64, 10, 33), ((0, 2), (0, 66), (2, 11)), 120, 0),
    "trailer_kept": ((64, 300), 2, 70, (64, 5), ((0, 9), (0, 64)), 150, 1),
}


async def danp(dut, seed, prp_cfg=0, skew_time=None):
    env = ModeEnv(dut, seed=seed)
    await env.start()
    await env.set_mode(nm.MODE_DANP, prp_cfg=prp_cfg, skew_time=skew_time)
    return env


async def check(env, name):
    """Scoreboard, counters and the HSR and PTP decode, then every trailer decoded by tshark."""
    board = await env.check(name)
    paths = board.write_pcaps(os.path.join(build_dir(), "pcap"), name)
    decoded = tp.decode_trailers(board, paths)
    env.log.info("tshark checked %d trailers and %d frames without one", decoded["trailer"], decoded["none"])
    if board.errors:
        raise AssertionError("%d trailer decode errors, first: %s" % (len(board.errors), board.errors[0]))
    return board, decoded


def delivered_numbers(board):
    """(source, number) of every good LAN frame delivered on the interlink, with repeats."""
    out = []
    for m in board.matched(nm.PORT_IL):
        x = m.expected
        if x.ingress in (nm.PORT_A, nm.PORT_B) and not m.observed.bad and x.key and x.key[0] == "deliver":
            out.append(x.key[1:])
    return out


def assert_once(board, numbers):
    seen = delivered_numbers(board)
    repeats = len(seen) - len(set(seen))
    missing = numbers - set(seen)
    assert not repeats, "%d numbers delivered more than once" % repeats
    assert not missing, "%d numbers never delivered, e.g. %s" % (len(missing), sorted(missing)[:3])


def ptp_lan_frame(src, sequence_id, message_type=0, dst=tf.PTP_GROUP):
    body = tf.ptp_message(message_type, sequence_id)
    data = bytes(Ether(dst=dst, src=tf.mac(src), type=nm.ETYPE_PTP) / Raw(body))
    return data + bytes(max(0, 60 - len(data)))


# -----------------------------------------------------------------------------
# Line rate with skew
# -----------------------------------------------------------------------------
@cocotb.parametrize(case=list(CASES))
@cocotb.test()
async def test_line_rate_with_skew(dut, case):
    """Both LANs at line rate with skew up to 64 per source, interlink at full rate: each number once."""
    size, sources, count, skews, corrupt, il_count, prp_cfg = CASES[case]
    env = await danp(dut, seed=80 + len(case), prp_cfg=prp_cfg)
    if isinstance(size, tuple):
        rng = random.Random(sum(size))
        sizes = [rng.randint(*size) for _ in range(sources)]
        env.log.info("frame size of each source: %s", sizes)

        def frame_size(position):
            return sizes[position % sources]
    else:
        frame_size = size
    plan = LanPairPlan([source_mac(140 + s) for s in range(sources)], count, frame_size, list(skews),
                       early=nm.PORT_B if case == "mixed" else nm.PORT_A, first_seq=65500,
                       corrupt=corrupt, ident_base=1000000 + 100000 * len(case))
    plan.send(env)
    rng = random.Random(len(case))
    for n in range(il_count):
        length = rng.randint(42, 1514) if isinstance(size, tuple) else max(42, min(1514, size - 10))
        env.il.send(tp.ip_frame(GROUP, FABRIC, length, 2000000 + n))
    await env.wait_sources(limit=3_000_000)
    assert plan.measured_skew() == max(skews), "stimulus skew %d" % plan.measured_skew()
    board, decoded = await check(env, "danp_%s" % case)

    # an early copy with a bad FCS still has its late copy, so every number counts
    assert_once(board, plan.numbers())
    kept = [m for m in board.matched(nm.PORT_IL)
            if m.expected.ingress in (nm.PORT_A, nm.PORT_B) and nm.trailer_of(m.observed.data) is not None]
    if prp_cfg & 1:
        assert len(kept) == len(delivered_numbers(board)), "a trailer was stripped with PRP_CFG bit 0 set"
    else:
        assert not kept, "%d frames reached the interlink with their trailer" % len(kept)
    il_frames = len([m for m in board.matched(nm.PORT_A) if m.expected.ingress == nm.PORT_IL])
    assert il_frames == il_count, "%d of %d interlink frames left LAN A" % (il_frames, il_count)
    assert decoded["trailer"] >= 2 * il_count


# -----------------------------------------------------------------------------
# Line rate through an aging walk with the host reading
# -----------------------------------------------------------------------------
AGING_SHORT = 1
MINIMUM_LAN = 64
MINIMUM_IL = MINIMUM_LAN - 4 - nm.TRAILER_BYTES
MINIMUM_CYCLES = 21


class HostReader:
    """Register reads over AXI4-Lite back to back: configuration as written, counters never falling."""

    FIXED = ("STATUS", "CTRL", "AGING", "PRP_CFG", "SKEW_TIME", "MAX_LEN")
    COUNTERS = [(port, index) for port in (nm.PORT_A, nm.PORT_B, nm.PORT_IL)
                for index in (nm.CNT_RX, nm.CNT_UNIQUE, nm.CNT_DUPLICATE)]

    def __init__(self, env):
        self.env = env
        model = nm.NodeModel()
        model.run(writes=env.writes, inits=env.inits[1:])
        self.fixed = {name: model.read(nm.REG[name]) for name in self.FIXED}
        self.reads = 0
        self.errors = []
        self.running = True
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        env = self.env
        last = {}
        while self.running:
            for name, want in self.fixed.items():
                got = await env.read(name)
                if got != want:
                    self.errors.append("%s reads %08X at cycle %d, model %08X" % (name, got, env.now(), want))
            for port, index in self.COUNTERS:
                value = await env.read_counter(port, index)
                if value < last.get((port, index), 0):
                    self.errors.append("counter %s %s fell from %d to %d at cycle %d" % (
                        nm.PORT_NAMES[port], nm.COUNTER_NAMES[index], last[(port, index)], value, env.now()))
                last[(port, index)] = value
            await env.read_buf_free()
            self.reads += len(self.fixed) + 2 * len(self.COUNTERS) + 1

    async def stop(self):
        self.running = False
        await self.task


async def aging_walk_run(dut, name, seed, plan, il_count, il_base):
    """DANP with AGING at one unit, the plan's LAN traffic and minimum interlink frames placed across the
    first coarse advance, where the duplicate table starts a SCRUB walk, while the host reads registers."""
    env = await danp(dut, seed)
    await env.write("AGING", AGING_SHORT)

    # coarse time counts from the end of reset; the late LAN's skew filler ends shortly before the walk
    walk = env.resets[-1] + nm.AGING_UNIT
    begin = walk - max(plan.skews) * len(plan.sources) * MINIMUM_CYCLES - 2000
    while env.now() < begin:
        await env.cycles(min(4096, begin - env.now()))
    reader = HostReader(env)
    started = env.now()
    plan.send(env)
    for n in range(il_count):
        env.il.send(tp.ip_frame(GROUP, FABRIC, MINIMUM_IL, il_base + n))
    await env.wait_sources(limit=200000)
    await reader.stop()
    ended = env.now()

    assert plan.measured_skew() == max(plan.skews), "stimulus skew %d" % plan.measured_skew()
    assert started < walk and ended > walk + 4096, \
        "stimulus: traffic from cycle %d to %d misses the walk at %d" % (started, ended, walk)
    board, decoded = await check(env, name)
    assert_once(board, plan.numbers())
    kept = [m for m in board.matched(nm.PORT_IL)
            if m.expected.ingress in (nm.PORT_A, nm.PORT_B) and nm.trailer_of(m.observed.data) is not None]
    assert not kept, "%d frames reached the interlink with their trailer" % len(kept)
    for egress in (nm.PORT_A, nm.PORT_B):
        sent = len([m for m in board.matched(egress) if m.expected.ingress == nm.PORT_IL])
        assert sent == il_count, "%d of %d interlink frames left LAN %s" % (sent, il_count, nm.PORT_NAMES[egress])
    assert decoded["trailer"] >= 2 * il_count
    assert not reader.errors, "%d host read errors, first: %s" % (len(reader.errors), reader.errors[0])
    ends = {record.ident: record.end for ring in env.rings.values() for record in ring.sent if record.sent}
    delays = [m.observed.start - ends[m.expected.ident] for m in board.matched(nm.PORT_IL)
              if m.expected.ingress in (nm.PORT_A, nm.PORT_B) and m.expected.ident in ends]
    env.log.info("traffic from cycle %d to %d, walk at %d, %d host reads, %d LAN frames, %d interlink frames, "
                 "LAN end to interlink at most %d cycles", started, ended, walk, reader.reads,
                 sum(len(r.sent) for r in env.rings.values()), il_count, max(delays, default=0))
    return env, board


@cocotb.test()
async def test_line_rate_through_aging_walk(dut):
    """Minimum frames on both LANs with skew up to 64 and the interlink at full rate across a SCRUB walk."""
    plan = LanPairPlan([source_mac(180 + s) for s in range(4)], 120, MINIMUM_LAN, [0, 21, 45, 64],
                       first_seq=65450, ident_base=6000000)
    await aging_walk_run(dut, "danp_aging_walk", 97, plan, 700, 7000000)


@cocotb.test()
async def test_line_rate_through_aging_walk_long(dut):
    """The same with skew 64 on every source, early copies corrupted and a longer run."""
    count = 320
    corrupt = {(s, j) for s in range(3) for j in range(3 + s, count, 29)}
    plan = LanPairPlan([source_mac(190 + s) for s in range(3)], count, MINIMUM_LAN, [64, 64, 64],
                       early=nm.PORT_B, first_seq=65000, corrupt=corrupt, ident_base=6500000)
    _, board = await aging_walk_run(dut, "danp_aging_walk_long", 98, plan, 1100, 7100000)
    late = [m for m in board.matched(nm.PORT_IL) if m.expected.ingress == nm.PORT_A
            and m.expected.key and m.expected.key[0] == "deliver"]
    assert len(late) >= len(corrupt), "stimulus: %d late copies delivered for %d corrupted early copies" % (
        len(late), len(corrupt))


# -----------------------------------------------------------------------------
# Sparse source and a true late copy (design review T2)
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_sparse_source_and_late_copy(dut):
    """Numbers 40,000 apart after the skew time are new; a copy behind the window inside it is stale."""
    skew_time = 1
    env = await danp(dut, seed=91, skew_time=skew_time)
    gap = (skew_time + 2) * SKEW_UNIT + 2000
    numbers = [(1000 + 40000 * i) % nm.SEQ_MOD for i in range(3)]
    for i, seq in enumerate(numbers):
        for port, lan in ((nm.PORT_A, nm.LAN_A), (nm.PORT_B, nm.LAN_B)):
            env.rings[port].send(tp.prp_frame(GROUP, SPARSE, seq, lan, 200, 3000000 + i), ident=("sparse", i, port))
        await env.wait_sources()
        if i + 1 < len(numbers):
            await env.cycles(gap)

    # a source runs 100 numbers ahead on A; its copies of old numbers on B come within the skew time
    for n in range(100):
        env.rings[nm.PORT_A].send(tp.prp_frame(GROUP, LATE, n, nm.LAN_A, 64, 3100000 + n))
    await env.wait_sources()
    for n in (3, 30, 99):
        env.rings[nm.PORT_B].send(tp.prp_frame(GROUP, LATE, n, nm.LAN_B, 64, 3100000 + n), ident=("late", n))
    await env.wait_sources()
    board, _ = await check(env, "danp_sparse")
    assert_once(board, {(SPARSE, seq) for seq in numbers} | {(LATE, n) for n in range(100)})
    assert env.model.counter_range(nm.PORT_A, nm.CNT_WINDOW_RESTART).low == 2, "stimulus: no restarts"
    assert env.model.counter_range(nm.PORT_B, nm.CNT_STALE).low == 2, "stimulus: no stale copies"


# -----------------------------------------------------------------------------
# Skew counted at frame ends
# -----------------------------------------------------------------------------
SKEW_FIRST = 4000
SKEW_LONG = 1522
SKEW_FRAMES = 64
SKEW_TAIL = 4
SKEW_IDLE = 400

# B's copy of s ends this many cycles after A's copy of s + 64, the first trial far inside the bound
END_OFFSETS = (-64, -1, 0, 1, 2, 3, 4, 5, 8, 12, 13, 14, 18, 22)


async def lan_sequence(env, port, source, parts, ident_base):
    """One LAN's copies of the parts, lists of (number, size), with SKEW_IDLE idle cycles between them.

    The copy of the first number on LAN A has a bad FCS."""
    lan = nm.LAN_A if port == nm.PORT_A else nm.LAN_B
    ring = env.rings[port]
    records = []
    for index, part in enumerate(parts):
        if index:
            await env.cycles(SKEW_IDLE)
        for seq, size in part:
            frame = tp.prp_frame(GROUP, source, seq, lan, size, ident_base + seq - SKEW_FIRST)
            corrupt = tf.corrupt_payload if port == nm.PORT_A and seq == SKEW_FIRST else None
            records.append(ring.send(frame, ident=("skew", source, seq, port), corrupt=corrupt))
        # polled every cycle, so that both LANs wait alike and B stays a pure delay of A
        while not ring.idle():
            await env.cycles(1)
    return records


def delivered_good(env, ident):
    """Whether a good frame with the identifier left on the interlink."""
    return any(not frame.bad and tf.ident_of(frame.data) == ident for frame in env.observed()[nm.PORT_IL])


def judged_as_seen(env):
    """A node model judging LAN frames in the order of their LOOKUPs, each pair of numbers a window
    apart whose order is free judged older first exactly when the interlink shows the older copy.
    Both LANs carry one identifier for a number, so this holds only where the other copy is bad."""
    shown = {tf.ident_of(frame.data) for frame in env.observed()[nm.PORT_IL] if not frame.bad}
    choice = {}
    for newer, older, free in nm.danp_pairs(env.ring_arrivals()):
        gap = nm.seq_ahead(nm.frame_seq(newer.data[:-4]), nm.frame_seq(older.data[:-4]))
        if free and gap >= nm.WINDOW:
            choice[nm.danp_key(older)] = tf.ident_of(older.data) in shown
    return type("JudgedAsSeen", (nm.NodeModel,), {"danp_choice": choice})


def judgement_rule(late, early):
    """The outcome for the late copy of s against the early copy of s + 64, from their LOOKUP
    arrivals (sections 3.5, 6 and 6.1), and the cycles between them."""
    apart = nm.danp_lookup_arrival(late) - nm.danp_lookup_arrival(early)
    if apart <= 0:
        return "delivered", apart
    return ("either" if apart < nm.DANP_WINDOW else "stale"), apart


@cocotb.test()
async def test_skew_counted_at_frame_ends(dut):
    """s as a 1,522-byte frame corrupted on LAN A, then s + 1 to s + 64 as minimum frames, LAN B a pure delay
    swept across the end of A's copy of s + 64: B's copy of s is delivered while its LOOKUP arrives no later
    than that of A's s + 64, stale from the DANP window after it, and either between."""
    env = await danp(dut, seed=99)
    head = [(SKEW_FIRST, SKEW_LONG)] + [(SKEW_FIRST + n, MINIMUM_LAN) for n in range(1, SKEW_FRAMES + 1)]
    tail = [(SKEW_FIRST + SKEW_FRAMES + n, MINIMUM_LAN) for n in range(1, SKEW_TAIL + 1)]
    trials = []
    boundary = SKEW_FRAMES * MINIMUM_CYCLES
    starts_apart = None
    for trial, offset in enumerate(END_OFFSETS + (None,)):
        source = source_mac(120 + trial)
        ident_base = 8000000 + 1000 * trial
        # the last trial starts B's copy of s with A's copy of s + 64, inside the bound counted at Starts
        delay = starts_apart if offset is None else boundary + offset
        lan_a = cocotb.start_soon(lan_sequence(env, nm.PORT_A, source, (head, tail), ident_base))
        await env.cycles(delay)
        lan_b = cocotb.start_soon(lan_sequence(env, nm.PORT_B, source, (head, tail), ident_base))
        records_a = await lan_a
        records_b = await lan_b
        await env.cycles(100)
        first_a, last_a, first_b = records_a[0], records_a[SKEW_FRAMES], records_b[0]
        if trial == 0:
            # frames are timed from the first trial, whose LAN A has no delay in it
            boundary = last_a.end - first_a.end
            starts_apart = last_a.start - first_a.start
        rule, apart = judgement_rule(first_b.arrival(), last_a.arrival())
        trials.append({"source": source, "ident": ident_base, "delay": first_b.start - first_a.start,
                       "ends": first_b.end - last_a.end, "starts": first_b.start - last_a.start,
                       "lookups": apart, "rule": rule,
                       "pure": [b.start - a.start for a, b in zip(records_a, records_b)]})

    # the table of outcomes is written before any scoreboard error is raised
    await env.drain()
    env.model_class = judged_as_seen(env)
    failure = None
    try:
        await check(env, "danp_skew_at_ends")
    except AssertionError as error:
        failure = error
    predicted = {x.key[1:] for x in env.model.expected if x.key and x.key[0] == "deliver"}
    lines = ["B's copy of s against A's copy of s + 64, cycles of B after A",
             "  delay   ends  starts  lookups  rule       model      observed"]
    errors = []
    for item in trials:
        model = "delivered" if (item["source"], SKEW_FIRST) in predicted else "stale"
        seen = "delivered" if delivered_good(env, item["ident"]) else "not"
        lines.append("  %5d  %5d  %6d  %7d  %-9s  %-9s  %s" % (item["delay"], item["ends"], item["starts"],
                                                              item["lookups"], item["rule"], model, seen))
        if item["rule"] != "either" and model != item["rule"]:
            errors.append("the model judges s %s with the LOOKUPs %d cycles apart, where the order is fixed"
                          % (model, item["lookups"]))
        if len(set(item["pure"])) != 1:
            errors.append("stimulus: LAN B is no pure delay, Starts %s cycles apart" % sorted(set(item["pure"])))
    for line in lines + errors:
        env.log.info(line)
    if failure is not None:
        raise failure
    assert not errors, "; ".join(errors)
    assert_once(env.scoreboard, {(item["source"], seq) for item in trials for seq, _ in head[1:] + tail})


# -----------------------------------------------------------------------------
# Swapped LAN identifiers at a sender (design review T4)
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_swapped_lan_identifiers(dut):
    """Every copy carries the other LAN's identifier: each number once, WRONG_LAN on both ports."""
    env = await danp(dut, seed=92)
    plan = LanPairPlan([source_mac(150), source_mac(151)], 40, 128, [3, 64], first_seq=7, swap=True,
                       ident_base=3200000)
    plan.send(env)
    await env.wait_sources()
    board, _ = await check(env, "danp_swapped")
    assert_once(board, plan.numbers())
    for port in (nm.PORT_A, nm.PORT_B):
        assert env.model.counter_range(port, nm.CNT_WRONG_LAN).low >= 80, "stimulus: WRONG_LAN not expected"


# -----------------------------------------------------------------------------
# Trailer forms
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_trailer_forms(dut):
    """Bad suffix, wrong size, VLAN tag, padding before and after the trailer, and address rules."""
    env = await danp(dut, seed=93)
    cases = []
    good = tp.prp_frame(GROUP, source_mac(160), 10, nm.LAN_A, 300, 3300000)
    cases.append(("bad suffix", tp.with_trailer_word(good, suffix=0x88FA), None))
    cases.append(("size one high", tp.with_trailer_word(good, size=nm.trailer_of(good).size + 1), None))
    cases.append(("size one low", tp.with_trailer_word(good, size=nm.trailer_of(good).size - 1), None))
    vlan = 3 << 13 | 92
    cases.append(("VLAN", tp.prp_frame(GROUP, source_mac(161), 20, nm.LAN_A, 200, 3300001, vlan=vlan),
                  tp.prp_frame(GROUP, source_mac(161), 20, nm.LAN_B, 200, 3300001, vlan=vlan)))
    short = tp.ip_frame(GROUP, source_mac(162), 43, 3300002)
    cases.append(("padded before", nm.append_trailer(short, 30, nm.LAN_A), nm.append_trailer(short, 30, nm.LAN_B)))
    # a sender that appends without padding first, so the zeros of the minimum size follow the trailer
    after = nm.pad60(short + struct.pack(">HHH", 31, nm.LAN_A << 12 | (len(short) + 6 - 14), nm.TRAILER_SUFFIX))
    cases.append(("padded after", after, None))
    cases.append(("to the node", tp.prp_frame(env.own_mac, source_mac(163), 40, nm.LAN_A, 100, 3300003),
                  tp.prp_frame(env.own_mac, source_mac(163), 40, nm.LAN_B, 100, 3300003)))
    cases.append(("to another node", tp.prp_frame(OTHER_NODE, source_mac(164), 41, nm.LAN_A, 100, 3300004),
                  None))
    cases.append(("no trailer", tp.ip_frame(GROUP, source_mac(165), 90, 3300005),
                  tp.ip_frame(GROUP, source_mac(165), 90, 3300005)))
    for name, on_a, on_b in cases:
        env.rings[nm.PORT_A].send(on_a, ident=(name, "A"))
        if on_b is not None:
            env.rings[nm.PORT_B].send(on_b, ident=(name, "B"))
        await env.wait_sources()
        await env.cycles(200)

    # short interlink frames are padded before their trailer
    for n, length in enumerate((42, 47, 53, 54, 55, 60)):
        env.il.send(tp.ip_frame(GROUP, FABRIC, length, 3300100 + n))
    # with a VLAN tag the trailer's size leaves out 18 bytes
    for n, length in enumerate((46, 57, 400)):
        env.il.send(tp.ip_frame(GROUP, FABRIC, length, 3300200 + n, vlan=6 << 13 | 1588))
    await env.wait_sources()
    board, decoded = await check(env, "danp_trailer_forms")
    assert env.model.counter_range(nm.PORT_A, nm.CNT_NO_TRAILER).low == 5
    assert decoded["trailer"] >= 18 and decoded["none"] >= 5


# -----------------------------------------------------------------------------
# PTP and peer delay
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_ptp_to_host_only(dut):
    """PTP frames from both LANs reach the host with port and time, never the interlink."""
    env = await danp(dut, seed=94)
    for n in range(6):
        for port in (nm.PORT_A, nm.PORT_B):
            env.rings[port].send(ptp_lan_frame(source_mac(170), 500 + n, message_type=(0, 8, 11)[n % 3]),
                                 ident=("ptp", n, port))
        env.rings[nm.PORT_A].send(tp.prp_frame(GROUP, source_mac(171), n, nm.LAN_A, 100, 3400000 + n))
    env.rings[nm.PORT_B].send(tf.pdelay_frame(source_mac(172), 9), ident=("pdelay", 9))
    # a redundant PTP frame from the host leaves both LANs without a trailer
    env.host.send(ptp_lan_frame(env.own_mac, 77), sideband=host_sideband(redundant=True, klass=7))
    await env.wait_sources()
    board, _ = await check(env, "danp_ptp")
    host = [m for m in board.matched(nm.PORT_HOST) if m.expected.kind == nm.KIND_PTP]
    assert sorted(m.observed.ingress_port for m in host) == [0] * 6 + [1] * 6
    assert not [m for m in board.matched(nm.PORT_IL) if nm.parse(m.observed.data).ptp]
    for port in (nm.PORT_A, nm.PORT_B):
        assert env.model.counter_range(port, nm.CNT_NO_TRAILER).high == 0


# -----------------------------------------------------------------------------
# Random mix
# -----------------------------------------------------------------------------
def random_lan_round(env, rng, number):
    """One round of LAN pairs with random size, skew, corruption, VLAN, address and LAN swap,
    single frames with and without trailer, and interlink and host frames."""
    sources = rng.randint(1, 3)
    count = rng.randint(5, 25)
    size = rng.choice((64, 65, 66, 67, 100, 333, 1000, 1522))
    skews = [rng.randint(0, 64) for _ in range(sources)]
    corrupt = {(rng.randrange(sources), rng.randrange(count)) for _ in range(rng.randint(0, 2))}
    vlan = None if rng.random() < 0.6 else rng.randrange(8) << 13 | rng.randint(1, 4094)
    dst = rng.choice((GROUP, GROUP, OTHER_NODE, env.own_mac))
    plan = LanPairPlan([source_mac(200 + 4 * number + s) for s in range(sources)], count, size, skews,
                       early=rng.choice((nm.PORT_A, nm.PORT_B)), first_seq=rng.randrange(nm.SEQ_MOD),
                       corrupt=corrupt, ident_base=5000000 + 10000 * number, vlan=vlan, dst=dst,
                       swap=rng.random() < 0.2)
    plan.send(env)
    for n in range(rng.randint(0, 4)):
        port = rng.choice((nm.PORT_A, nm.PORT_B))
        frame = tp.ip_frame(GROUP, source_mac(240 + number), rng.randint(60, 600), 5500000 + 100 * number + n)
        env.rings[port].send(frame, ident=("single", number, n))
    for n in range(rng.randint(0, 12)):
        length = rng.randint(42, 1514)
        env.il.send(tp.ip_frame(rng.choice((GROUP, OTHER_NODE)), FABRIC, length, 5600000 + 100 * number + n,
                                vlan=None if rng.random() < 0.7 else 2 << 13 | 7),
                    bad=rng.random() < 0.1)
    for n in range(rng.randint(0, 4)):
        frame = tp.ip_frame(GROUP, env.own_mac, rng.randint(42, 800), 5700000 + 100 * number + n)
        if rng.random() < 0.5:
            env.host.send(frame, sideband=host_sideband(redundant=True, klass=rng.randrange(8)))
        else:
            env.host.send(frame, sideband=host_sideband(port_mask=rng.randint(1, 7), klass=rng.randrange(8)))
    return plan


@cocotb.parametrize(seed=[1, 2])
@cocotb.test()
async def test_random_mix(dut, seed):
    """Random rounds of DANP traffic on every port against the model."""
    env = await danp(dut, seed=95 + seed, prp_cfg=seed - 1)
    rng = random.Random(7000 + seed)
    plans = []
    for number in range(4):
        plans.append(random_lan_round(env, rng, 10 * seed + number))
        await env.wait_sources(limit=500000)
    board, decoded = await check(env, "danp_mix_%d" % seed)
    env.log.info("rounds: %s", [(len(p.sources), p.count, p.size, p.skews) for p in plans])
    assert decoded["trailer"] > 0
