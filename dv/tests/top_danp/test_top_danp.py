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
