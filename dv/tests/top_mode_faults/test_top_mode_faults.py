# =============================================================================
# test_top_mode_faults.py : trailer, interlink LOOKUP and mode faults at the top
# =============================================================================
import os
import struct

import cocotb

import node_model as nm
import prp_frames as pf
import sup_model as su
import tm_prp as tp
import tm_topframes as tf
from tm_env import build_dir
from tm_fabric import host_sideband
from tm_prp import ModeEnv
from tm_traffic import GROUP, source_mac

FABRIC = bytes.fromhex("02EE000000F1")
RING_NODE = bytes.fromhex("02B7000000F2")
SAN = bytes.fromhex("02DA000000F3")
NETID = 3
MAX_WIRE = 1528
MAX_STREAM = MAX_WIRE - 4


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
async def start_in(dut, seed, mode, prp_cfg=None, skew_time=None):
    env = ModeEnv(dut, seed=seed)
    await env.start()
    if mode != nm.MODE_DANH or prp_cfg is not None or skew_time is not None:
        await env.set_mode(mode, prp_cfg=prp_cfg, skew_time=skew_time)
    return env


def decode_trailers(board):
    """tshark on every egress frame: a valid trailer decodes with the model's fields and a size marked
    correct, and a frame without one shows none or a size marked wrong. tshark shows no trailer whose LAN
    identifier is other than A or B. Returns the number of trailers decoded."""
    count = 0
    for egress in range(4):
        matches = board.matched(egress)
        if not matches:
            continue
        for m, seen in zip(matches, pf.tshark_trailers([m.observed.data for m in matches], build_dir())):
            if m.observed.bad:
                continue
            where = "%s frame at cycle %s" % (nm.PORT_NAMES[egress], m.observed.start)
            trailer = nm.trailer_of(m.expected.data)
            if trailer is None:
                if seen is not None and seen["size_ok"]:
                    board.error("tshark takes %s as a valid trailer in %s, which the model sends without"
                                % (seen, where))
                continue
            if trailer.lan not in (nm.LAN_A, nm.LAN_B):
                continue
            count += 1
            if seen is None or not seen["size_ok"] or (seen["seq"], seen["lan"], seen["size"]) != (
                    trailer.seq, trailer.lan, trailer.size):
                board.error("tshark decodes the trailer of %s as %s; model sequence %d, LAN %X, size %d"
                            % (where, seen, trailer.seq, trailer.lan, trailer.size))
    return count


async def check(env, name, trailers=True, **kwargs):
    """Scoreboard, counters, HSR and PTP decode, then every trailer decoded by tshark."""
    board = await env.check(name, **kwargs)
    if trailers:
        decoded = decode_trailers(board)
        env.log.info("tshark checked %d trailers", decoded)
        if board.errors:
            raise AssertionError("%d trailer decode errors, first: %s" % (len(board.errors), board.errors[0]))
    return board


def counter(env, port, index):
    """The model's count, which must be exact for the stimulus of these tests."""
    value = env.model.counter_range(port, index)
    assert value.low == value.high, "model count of %s %s is open: %d..%d" % (
        nm.PORT_NAMES[port], nm.COUNTER_NAMES[index], value.low, value.high)
    return value.low


def delivered(board, egress, good=True):
    return [m for m in board.matched(egress) if not good or not m.observed.bad]


def idents(matches):
    return [m.expected.ident for m in matches]


def interlink_frame(mode, src, seq, size, ident, lan=nm.LAN_A, vlan=None):
    """A frame of the other side as the interlink carries it: a trailer frame or an HSR frame."""
    if mode == nm.MODE_REDBOX_PRP:
        return tp.prp_frame(GROUP, src, seq, lan, size, ident, vlan=vlan)
    return tf.hsr_frame(GROUP, src, seq, 1, size, ident, vlan=vlan)


def ring_frame(mode, src, seq, port, size, ident, dst=GROUP):
    if mode == nm.MODE_REDBOX_PRP:
        return tp.hsr_ip_frame(dst, src, seq, port, size, ident)
    return tf.hsr_frame(dst, src, seq, port, size, ident)


async def loop_back(env, keys, tag="back"):
    """Send every good HSR frame whose (source, number) is in keys that left a ring port back in at the
    other port, as a ring would bring it round."""
    await env.drain()
    count = 0
    for egress, ingress in ((nm.PORT_A, nm.PORT_B), (nm.PORT_B, nm.PORT_A)):
        for frame in env.rings[egress].received:
            h = nm.parse(frame.data)
            if h is not None and h.hsr and (h.sa, h.seq) in keys and not frame.bad:
                env.rings[ingress].send(frame.data, ident=(tag, ingress, count))
                count += 1
    await env.wait_sources()
    return count


def returned(board, tag="back"):
    """Copies of looped-back frames that the node delivered or forwarded again."""
    return [m for egress in (nm.PORT_A, nm.PORT_B, nm.PORT_IL) for m in board.matched(egress)
            if isinstance(m.expected.ident, tuple) and m.expected.ident[0] == tag]


# -----------------------------------------------------------------------------
# DANP trailer edges
# -----------------------------------------------------------------------------
def trailer_word(seq, lan, size):
    return struct.pack(">HHH", seq & 0xFFFF, (lan & 0xF) << 12 | (size & 0xFFF), nm.TRAILER_SUFFIX)


@cocotb.test()
async def test_danp_trailer_edges(dut):
    """LAN identifiers other than A and B, sizes off by the VLAN tag, the largest frame with a trailer,
    payload bytes that form a trailer, a zero pad with the suffix, a runt with a trailer, and a wrap of the
    numbers."""
    env = await start_in(dut, 201, nm.MODE_DANP)
    lans = {nm.PORT_A: nm.LAN_A, nm.PORT_B: nm.LAN_B}
    cases = []

    def both(name, make):
        cases.append((name, make(nm.PORT_A), make(nm.PORT_B)))

    # LAN identifiers that are neither A nor B: counted as wrong LAN, still judged by number
    both("lan 0 and F", lambda p: tp.prp_frame(GROUP, source_mac(1), 5, 0x0 if p == nm.PORT_A else 0xF, 200,
                                                 9100001))
    both("lan 5", lambda p: tp.prp_frame(GROUP, source_mac(2), 6, 0x5, 200, 9100002))

    # a VLAN frame whose size leaves out 14 bytes, and an untagged one whose size leaves out 18
    vlan = 5 << 13 | 100
    body = tp.ip_frame(GROUP, source_mac(3), 180, 9100003, vlan=vlan)
    both("vlan size 14", lambda p: body + trailer_word(7, lans[p], len(body) + 6 - 14))
    body_plain = tp.ip_frame(GROUP, source_mac(4), 180, 9100004)
    cases.append(("plain size 18", body_plain + trailer_word(8, nm.LAN_A, len(body_plain) + 6 - 18), None))
    both("vlan minimum", lambda p: tp.prp_frame(GROUP, source_mac(5), 9, lans[p], 64, 9100005, vlan=vlan))

    # the largest frame MAX_LEN allows, with its trailer, and one byte more
    both("maximum", lambda p: tp.prp_frame(GROUP, source_mac(6), 10, lans[p], MAX_WIRE, 9100006))
    both("oversize", lambda p: tp.prp_frame(GROUP, source_mac(7), 11, lans[p], MAX_WIRE + 1, 9100007))

    # two different frames of one source whose last payload bytes happen to form the same trailer
    for n in range(2):
        raw = tp.ip_frame(GROUP, source_mac(8), 120 - 6, 9100010 + n)
        cases.append(("payload trailer %d" % n, raw + trailer_word(77, nm.LAN_A, len(raw) + 6 - 14), None))

    # zeros of the minimum size ending in the suffix, with a size that does not match
    short = tp.ip_frame(GROUP, source_mac(9), 44, 9100012)
    cases.append(("zero pad suffix", short + bytes(54 - len(short)) + trailer_word(0, nm.LAN_A, 0), None))
    # a trailer whose size counts the zero pad placed after it
    late_pad = nm.pad60(short + trailer_word(12, nm.LAN_A, len(short) + 6 - 14))
    cases.append(("pad after trailer", late_pad, None))

    # a runt whose last bytes form a valid trailer, then the intact copy of its number on LAN B
    runt = tp.ip_frame(GROUP, source_mac(12), 38, 9100013)
    cases.append(("runt", runt + trailer_word(13, nm.LAN_A, len(runt) + 6 - 14),
                  tp.prp_frame(GROUP, source_mac(12), 13, nm.LAN_B, 64, 9100014)))

    for name, on_a, on_b in cases:
        env.rings[nm.PORT_A].send(on_a, ident=(name, "A"))
        if on_b is not None:
            env.rings[nm.PORT_B].send(on_b, ident=(name, "B"))
        await env.wait_sources()
        await env.cycles(100)

    # numbers across the wrap, B three frames behind A and then A behind B
    wrap = [(seq % nm.SEQ_MOD) for seq in range(65531, 65541)]
    for early, late in ((nm.PORT_A, nm.PORT_B), (nm.PORT_B, nm.PORT_A)):
        base = 9100100 if early == nm.PORT_A else 9100200
        source = source_mac(10 if early == nm.PORT_A else 11)
        for n, seq in enumerate(wrap):
            env.rings[early].send(tp.prp_frame(GROUP, source, seq, lans[early], 64, base + n),
                                  ident=("wrap", early, seq))
        await env.cycles(3 * 21)
        for n, seq in enumerate(wrap):
            env.rings[late].send(tp.prp_frame(GROUP, source, seq, lans[late], 64, base + n),
                                 ident=("wrap", late, seq))
        await env.wait_sources()

    # the longest interlink frame gets a trailer past MAX_LEN on the LANs, one byte more is oversize
    env.il.send(tp.ip_frame(GROUP, FABRIC, MAX_STREAM, 9100300))
    env.il.send(tp.ip_frame(GROUP, FABRIC, MAX_STREAM + 1, 9100301))
    env.il.send(tp.ip_frame(GROUP, FABRIC, MAX_STREAM - 4, 9100302, vlan=vlan))
    await env.wait_sources()
    board = await check(env, "danp_trailer_edges")

    # the model's outcome, cross-checked against the rules of the trailer
    out = idents(delivered(board, nm.PORT_IL))
    named = {}
    for ident in out:
        if isinstance(ident, tuple):
            named.setdefault(ident[0], []).append(ident[1])
    expect = {"lan 0 and F": 1, "lan 5": 1, "vlan size 14": 2, "plain size 18": 1, "vlan minimum": 1,
              "maximum": 1, "payload trailer 0": 1, "zero pad suffix": 1, "pad after trailer": 1, "runt": 1}
    wrong = {name: len(named.get(name, ())) for name in expect if len(named.get(name, ())) != expect[name]}
    assert not wrong, "frames delivered per case differ from the trailer rules: %s" % wrong
    assert "oversize" not in named and "payload trailer 1" not in named
    wraps = sorted((i[1], i[2]) for i in out if isinstance(i, tuple) and i[0] == "wrap")
    assert len(wraps) == 2 * len(wrap) and len({seq for _, seq in wraps}) == len(wrap)
    assert counter(env, nm.PORT_A, nm.CNT_WRONG_LAN) == 2 and counter(env, nm.PORT_B, nm.CNT_WRONG_LAN) == 2
    assert counter(env, nm.PORT_A, nm.CNT_NO_TRAILER) == 4 and counter(env, nm.PORT_B, nm.CNT_NO_TRAILER) == 1
    assert counter(env, nm.PORT_IL, nm.CNT_OVERSIZE) == 1 and counter(env, nm.PORT_A, nm.CNT_RUNT) == 1
    assert named["runt"] == ["B"]
    longest = [m for m in board.matched(nm.PORT_A) if m.expected.ingress == nm.PORT_IL
               and len(m.observed.data) == MAX_STREAM + nm.TRAILER_BYTES]
    assert len(longest) == 1, "the longest interlink frame did not leave LAN A with its trailer"


# -----------------------------------------------------------------------------
# Interlink LOOKUP at the edges of the window and of the half range
# -----------------------------------------------------------------------------
@cocotb.parametrize(mode=[nm.MODE_REDBOX_PRP, nm.MODE_QUADBOX])
@cocotb.test()
async def test_interlink_lookup_edges(dut, mode):
    """Interlink numbers at top - 63 and top - 64, at 32,767 and 32,768 ahead, across the wrap, of a failed
    ring copy, after a bad-frame copy, repeated and VLAN tagged; injected frames looped back are removed."""
    env = await start_in(dut, 202 + mode, mode, prp_cfg=NETID << 4, skew_time=0)
    ident = [9200000]

    def next_ident():
        ident[0] += 1
        return ident[0]

    def ring_run(src, numbers, corrupt=()):
        for seq in numbers:
            frame = ring_frame(mode, src, seq, 0, 64, next_ident())
            env.rings[nm.PORT_A].send(frame, ident=("ring", src, seq),
                                      corrupt=tf.corrupt_payload if seq in corrupt else None)

    async def il(src, seq, bad=False, size=100, vlan=None):
        env.il.send(interlink_frame(mode, src, seq, size, next_ident(), vlan=vlan), bad=bad)
        await env.wait_sources()
        await env.cycles(120)

    window, edge, wrap, half, failed = (source_mac(20 + n) for n in range(5))
    ring_run(window, range(100, 180))
    ring_run(failed, range(100, 180), corrupt={150})
    ring_run(half, range(0, 11))
    ring_run(wrap, [seq % nm.SEQ_MOD for seq in range(65500, 65536 + 21)])
    await env.wait_sources()
    await env.cycles(200)

    await il(window, 179 - 63)
    await il(window, 179 - 64)
    await il(failed, 150)
    env.rings[nm.PORT_B].send(ring_frame(mode, failed, 150, 1, 64, next_ident()), ident=("ring b", failed, 150))
    await env.wait_sources()
    await il(half, 10 + 32767)
    await il(edge, 0)
    await il(edge, 32768)
    await il(wrap, 65530)
    await il(wrap, 21)
    await il(wrap, 65470)
    fresh = source_mac(25)
    wanted = sorted([(failed, 150), (half, 10 + 32767), (edge, 0), (wrap, 21), (fresh, 500), (source_mac(26), 9)])
    await il(fresh, 500, bad=True, size=MAX_STREAM)
    await il(fresh, 500, size=MAX_STREAM)
    await il(fresh, 500)
    tagged = source_mac(26)
    await il(tagged, 9, vlan=3 << 13 | 77)
    await il(tagged, 9, vlan=3 << 13 | 77)
    looped = await loop_back(env, set(wanted))
    board = await check(env, "interlink_lookup_edges_%d" % mode)

    injected = sorted((nm.parse(m.observed.data).sa, nm.frame_seq(m.observed.data))
                      for m in board.matched(nm.PORT_A) if m.expected.ingress == nm.PORT_IL)
    assert injected == wanted, "interlink frames sent to ring A: %s, by the verdict table %s" % (injected, wanted)
    assert counter(env, nm.PORT_IL, nm.CNT_DUPLICATE) == 4
    assert counter(env, nm.PORT_IL, nm.CNT_STALE) == 3
    assert counter(env, nm.PORT_IL, nm.CNT_FCS_ERROR) == 1
    assert looped == 2 * len(wanted), "stimulus: %d injected copies looped back" % looped
    assert not returned(board), "looped-back copies went on: %s" % idents(returned(board))
    late = [m for m in board.matched(nm.PORT_A) + board.matched(nm.PORT_IL)
            if m.expected.ident == ("ring b", failed, 150)]
    assert not late, "ring B's copy of a number injected from the interlink went on"


# -----------------------------------------------------------------------------
# A second interlink frame of a number that one already holds
# -----------------------------------------------------------------------------
@cocotb.parametrize(ring_ok=[False, True])
@cocotb.test()
async def test_second_interlink_frame_while_held(dut, ring_ok):
    """A 1,522-byte ring A copy in flight holds an interlink frame of its number; a second interlink frame
    and then ring B's copy of the number come while it holds. Only the first can be sent, and only if
    the ring copy fails; ring B's copy is a duplicate and is not forwarded."""
    mode = nm.MODE_QUADBOX
    env = await start_in(dut, 210 + ring_ok, mode)
    for trial in range(3):
        seq = 40 + trial
        first = ring_frame(mode, SAN, seq, 0, 1522, 9300000 + 10 * trial)
        env.rings[nm.PORT_A].send(first, ident=("ring a", seq),
                                           corrupt=None if ring_ok else tf.corrupt_payload)
        await env.cycles(40 + 10 * trial)
        env.il.send(interlink_frame(mode, SAN, seq, 100, 9300001 + 10 * trial))
        await env.cycles(100)
        env.il.send(interlink_frame(mode, SAN, seq, 100, 9300002 + 10 * trial))
        await env.cycles(130)
        env.rings[nm.PORT_B].send(ring_frame(mode, SAN, seq, 1, 200, 9300003 + 10 * trial), ident=("ring b", seq))
        await env.wait_sources()
        await env.cycles(300)
    env.il.collect()
    ends = [f.end for f in env.il.accepted]
    starts = [r.start for r in env.rings[nm.PORT_A].sent]
    finishes = [r.end for r in env.rings[nm.PORT_A].sent]
    for trial in range(3):
        for end in ends[2 * trial:2 * trial + 2]:
            assert starts[trial] + 20 < end < finishes[trial] - 20, \
                "stimulus: interlink frame ended at %d, ring copy from %d to %d" % (
                    end, starts[trial], finishes[trial])
    looped = await loop_back(env, {(SAN, 40 + trial) for trial in range(3)})
    board = await check(env, "second_interlink_while_held_%d" % ring_ok)

    assert env.model.interlink_holds == 3, "stimulus: %d interlink frames held" % env.model.interlink_holds
    sent = [m for m in board.matched(nm.PORT_A) + board.matched(nm.PORT_B) if m.expected.ingress == nm.PORT_IL]
    assert len(sent) == (0 if ring_ok else 6), "%d interlink copies sent to the rings" % len(sent)
    assert counter(env, nm.PORT_IL, nm.CNT_DUPLICATE) == (6 if ring_ok else 3)
    assert counter(env, nm.PORT_B, nm.CNT_DUPLICATE) >= 3
    late = [m for m in board.matched(nm.PORT_A) + board.matched(nm.PORT_IL)
            if isinstance(m.expected.ident, tuple) and m.expected.ident[0] == "ring b"]
    assert not late, "ring B's copy of a held number went on: %s" % idents(late)
    assert looped == (3 if ring_ok else 6), "stimulus: %d copies looped back" % looped
    assert not returned(board), "looped-back copies went on: %s" % idents(returned(board))


# -----------------------------------------------------------------------------
# One LAN or ring direction silent, then back with its old numbers
# -----------------------------------------------------------------------------
SILENT_FIRST = 1000
SILENT_COUNT = 150
SILENT_LOST = (20, 85, 86, 100, 140)


@cocotb.parametrize(mode=[nm.MODE_DANP, nm.MODE_REDBOX_PRP])
@cocotb.test()
async def test_silent_side_returns_with_old_numbers(dut, mode):
    """A sends 150 numbers, five of them corrupted; B is silent and then sends its whole backlog. B's
    copies behind the window are stale and never go on, those inside it are duplicates, and the
    corrupted numbers inside it are delivered from B, the one at top - 64 is lost."""
    env = await start_in(dut, 220 + mode, mode, prp_cfg=NETID << 4 | 1 << 1)
    source = source_mac(30)
    numbers = [SILENT_FIRST + n for n in range(SILENT_COUNT)]

    def frame(port, seq, size=64):
        ident = 9400000 + seq
        if mode == nm.MODE_DANP:
            return tp.prp_frame(GROUP, source, seq, nm.LAN_A if port == nm.PORT_A else nm.LAN_B, size, ident)
        return tp.hsr_ip_frame(GROUP, source, seq, port, size, ident)

    for seq in numbers:
        lost = seq - SILENT_FIRST in SILENT_LOST
        env.rings[nm.PORT_A].send(frame(nm.PORT_A, seq), ident=("a", seq),
                                  corrupt=tf.corrupt_payload if lost else None)
    await env.wait_sources()
    await env.cycles(500)
    for seq in numbers:
        env.rings[nm.PORT_B].send(frame(nm.PORT_B, seq), ident=("b", seq))
    await env.wait_sources()

    # both sides again, B a few cycles behind A
    tail = [SILENT_FIRST + SILENT_COUNT + n for n in range(10)]
    for seq in tail:
        env.rings[nm.PORT_A].send(frame(nm.PORT_A, seq, 128), ident=("a", seq))
    await env.cycles(7)
    for seq in tail:
        env.rings[nm.PORT_B].send(frame(nm.PORT_B, seq, 128), ident=("b", seq))
    await env.wait_sources()
    board = await check(env, "silent_side_%d" % mode)

    top = numbers[-1]
    from_b = sorted(m.expected.ident[1] for m in delivered(board, nm.PORT_IL) if m.expected.ident[0] == "b")
    rescued = sorted(SILENT_FIRST + n for n in SILENT_LOST if top - (SILENT_FIRST + n) < nm.WINDOW)
    assert from_b == rescued, "numbers delivered from B %s, the window rule gives %s" % (from_b, rescued)
    got = sorted(m.expected.ident[1] for m in delivered(board, nm.PORT_IL))
    assert got == sorted(set(numbers + tail) - set(SILENT_FIRST + n for n in SILENT_LOST) | set(rescued)), \
        "numbers delivered more than once or missing"
    stale = top - SILENT_FIRST - nm.WINDOW + 1
    assert counter(env, nm.PORT_B, nm.CNT_STALE) == stale
    if mode != nm.MODE_DANP:
        forwarded = [m.expected.ident for m in board.matched(nm.PORT_A) if m.expected.ident[0] == "b"]
        behind = [i for i in forwarded if top - i[1] >= nm.WINDOW]
        assert not behind, "stale copies of B forwarded to A: %s" % behind[:4]


# -----------------------------------------------------------------------------
# HSR-PRP RedBox with NetId 0, odd LAN identifiers and PRP_CFG changed between frames
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_prp_redbox_netid_zero_and_lan_identifiers(dut):
    """NetId 0 takes DANH tags for its own and delivers none of them; trailers of LAN A, of 0x5 and with a
    size that leaves out the VLAN tag come from the interlink; PRP_CFG moves to NetId 2 and LAN A between
    frames; the longest interlink frames leave the ring with their tag; PTP frames of another network go
    up without trailer and those of the own network do not."""
    env = await start_in(dut, 230, nm.MODE_REDBOX_PRP, prp_cfg=0 << 4 | 1 << 1)
    danh, other, third = source_mac(40), source_mac(41), source_mac(42)
    ident = [9500000]

    def next_ident():
        ident[0] += 1
        return ident[0]

    async def ring_burst(tag, first):
        for n in range(4):
            for src, netid in ((danh, 0), (other, 2), (third, 5)):
                for port in (nm.PORT_A, nm.PORT_B):
                    frame = tp.hsr_ip_frame(GROUP, src, first + n, netid << 1 | port, 100 + 40 * n, next_ident())
                    env.rings[port].send(frame, ident=(tag, src, first + n, port))
            await env.wait_sources()
        env.rings[nm.PORT_A].send(tp.hsr_ip_frame(env.own_mac, danh, first + 9, 0, 90, next_ident()),
                                  ident=(tag, "own", first + 9, 0))
        await env.wait_sources()
        await env.cycles(300)

    await ring_burst("netid0", 10)

    vlan = 2 << 13 | 55
    body = tp.ip_frame(GROUP, SAN, 150, next_ident(), vlan=vlan)
    il_frames = [
        tp.prp_frame(GROUP, SAN, 300, nm.LAN_B, 120, next_ident()),
        tp.prp_frame(GROUP, SAN, 301, nm.LAN_A, 120, next_ident()),
        tp.prp_frame(GROUP, SAN, 302, 0x5, 120, next_ident()),
        body + trailer_word(303, nm.LAN_B, len(body) + 6 - 14),
        tp.prp_frame(GROUP, SAN, 304, nm.LAN_B, MAX_WIRE, next_ident()),
        tp.ip_frame(GROUP, SAN, MAX_STREAM, next_ident()),
    ]
    for frame in il_frames:
        env.il.send(frame)
    await env.wait_sources()
    await env.cycles(500)

    await env.write("PRP_CFG", 2 << 4)
    await env.cycles(50)
    await ring_burst("netid2", 20)
    env.il.send(tp.prp_frame(GROUP, SAN, 305, nm.LAN_A, 200, next_ident()))
    env.il.send(tp.prp_frame(GROUP, SAN, 306, nm.LAN_B, 200, next_ident()))
    await env.wait_sources()

    # PTP: delivered without trailer from another network, not from the own one, never counted as
    # missing a trailer from the interlink
    for n, netid in enumerate((1, 2)):
        for port in (nm.PORT_A, nm.PORT_B):
            env.rings[port].send(tf.hsr_ptp_frame(RING_NODE, 40 + n, netid << 1 | port, 700 + n, ident=n),
                                 ident=("ptp", netid, port))
        await env.wait_sources()
    ptp = tf.ptp_message(0, 800)
    env.il.send(bytes.fromhex(tf.PTP_GROUP.replace(":", "")) + SAN + struct.pack(">H", nm.ETYPE_PTP) + ptp)
    await env.wait_sources()
    board = await check(env, "prp_redbox_netid_zero")

    def delivered_from(tag):
        return sorted({m.expected.ident[1] for m in delivered(board, nm.PORT_IL)
                       if isinstance(m.expected.ident, tuple) and m.expected.ident[0] == tag})
    assert delivered_from("netid0") == sorted({other, third}), "NetId 0: delivered from %s" % delivered_from("netid0")
    assert delivered_from("netid2") == sorted({danh, third}), "NetId 2: delivered from %s" % delivered_from("netid2")
    lans = {nm.trailer_of(m.observed.data).lan for m in delivered(board, nm.PORT_IL)
            if isinstance(m.expected.ident, tuple) and m.expected.ident[0] == "netid2"}
    assert lans == {nm.LAN_A}, "trailers after the PRP_CFG write carry LAN %s" % lans
    host = [m for m in board.matched(nm.PORT_HOST) if m.expected.kind == nm.KIND_OTHER]
    assert len(host) == 2, "%d unicasts to the node reached the host" % len(host)
    assert counter(env, nm.PORT_IL, nm.CNT_WRONG_LAN) == 3
    assert counter(env, nm.PORT_IL, nm.CNT_NO_TRAILER) == 2
    ptp_up = [m for m in delivered(board, nm.PORT_IL) if nm.parse(m.observed.data).ptp]
    assert [m.expected.ident[1] for m in ptp_up] == [1] and nm.trailer_of(ptp_up[0].observed.data) is None
    assert len([m for m in board.matched(nm.PORT_HOST) if m.expected.kind == nm.KIND_PTP]) == 4
    paths = sorted({nm.parse(m.observed.data).path for m in board.matched(nm.PORT_A)
                    if m.expected.ingress == nm.PORT_IL})
    assert paths == [0, 1, 4], "path fields of the injected frames on ring A: %s" % paths
    longest = [len(m.observed.data) for m in board.matched(nm.PORT_B) if m.expected.ingress == nm.PORT_IL]
    assert MAX_STREAM + 6 in longest, "the longest interlink frame did not leave with its tag: %s" % longest


# -----------------------------------------------------------------------------
# Interlink egress held off under ring traffic
# -----------------------------------------------------------------------------
HELD_COUNT = 24
HELD_LIMIT = 12


@cocotb.parametrize(mode=[nm.MODE_REDBOX_SAN, nm.MODE_QUADBOX])
@cocotb.test()
async def test_interlink_held_off_under_ring_traffic(dut, mode):
    """m_il_tready low while ring A fills an interlink queue of 12 cells with six frames, then sends 18
    more numbers of its source in step with 18 numbers of another source on ring B, so that their
    delivered copies are tail-dropped two in a cycle. The other copies follow on the other ports once
    the queue has drained and its limit is raised. A copy whose delivery was dropped failed, so the
    later copy of its number is delivered: every number reaches the interlink once, and every drop is
    counted."""
    env = await start_in(dut, 240 + mode, mode)
    await env.write("QUEUE%d_0" % nm.PORT_IL, HELD_LIMIT << 16)
    sources = (source_mac(50), source_mac(51))
    fill = HELD_LIMIT // 2
    env.il.sink.pause = True

    def send(port, source, numbers, phase):
        for seq in numbers:
            frame = ring_frame(mode, source, seq, port, 64, 9600000 + 100 * sources.index(source) + seq - 700)
            env.rings[port].send(frame, ident=(phase, source, seq))

    # the queue is full before the two rings send in step, so no admission is left to timing
    send(nm.PORT_A, sources[0], range(700, 700 + fill), 0)
    await env.wait_sources()
    await env.cycles(100)
    send(nm.PORT_A, sources[0], range(700 + fill, 700 + HELD_COUNT), 0)
    send(nm.PORT_B, sources[1], range(700, 700 + HELD_COUNT - fill), 0)
    await env.wait_sources()
    await env.cycles(300)
    env.il.sink.pause = False
    await env.drain()
    await env.write("QUEUE%d_0" % nm.PORT_IL, 2047 << 16)
    send(nm.PORT_B, sources[0], range(700, 700 + HELD_COUNT), 1)
    send(nm.PORT_A, sources[1], range(700, 700 + HELD_COUNT - fill), 1)
    await env.wait_sources()
    board = await check(env, "interlink_held_off_%d" % mode, trailers=False)

    got = sorted(m.expected.ident[1:] for m in delivered(board, nm.PORT_IL))
    wanted = sorted([(sources[0], 700 + n) for n in range(HELD_COUNT)]
                    + [(sources[1], 700 + n) for n in range(HELD_COUNT - fill)])
    assert got == wanted, "numbers on the interlink differ from every number once"
    later = [m for m in delivered(board, nm.PORT_IL) if m.expected.ident[0] == 1]
    drops = env.model.drops[nm.PORT_IL][0].low
    assert drops == 2 * (HELD_COUNT - fill) and len(later) == drops, \
        "stimulus: %d tail drops, %d later copies" % (drops, len(later))


# -----------------------------------------------------------------------------
# Mode writes under traffic
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_mode_writes_ignored_under_traffic(dut):
    """DANP at line rate on both LANs with interlink and host frames. CTRL writes of every other mode, of a
    reserved mode, and of another mode with every enable clear in the same write come in the traffic:
    each is ignored as a whole and flagged, and the traffic goes on as in DANP."""
    env = await start_in(dut, 250, nm.MODE_DANP)
    await env.write("IRQ_STATUS", 0xFFFFFFFF)
    plan = tp.LanPairPlan([source_mac(60), source_mac(61)], 60, 128, [7, 40], first_seq=65510, ident_base=9700000)
    plan.send(env)
    for n in range(30):
        env.il.send(tp.ip_frame(GROUP, FABRIC, 60 + 37 * n, 9710000 + n))
    for n in range(6):
        env.host.send(tp.ip_frame(GROUP, env.own_mac, 100, 9720000 + n), sideband=host_sideband(redundant=True))
    problems = []
    writes = [nm.MODE_DANH << 4 | nm.CTRL_ALL, nm.MODE_REDBOX_SAN << 4 | nm.CTRL_ALL, nm.MODE_REDBOX_PRP << 4,
              nm.MODE_QUADBOX << 4 | nm.CTRL_RING_A, 5 << 4 | nm.CTRL_ALL, 7 << 4]
    for value in writes:
        await env.cycles(400)
        await env.write("CTRL", value)
        ctrl = await env.read("CTRL")
        status = await env.read("STATUS")
        if ctrl & 0x7F != nm.MODE_DANP << 4 | nm.CTRL_ALL or status & 7 != nm.STATUS_INIT_DONE | nm.STATUS_IGNORED:
            problems.append("after CTRL write 0x%02x: CTRL 0x%x, STATUS 0x%x" % (value, ctrl, status))
    irq = await env.read("IRQ_STATUS")
    if not irq >> nm.IRQ_IGNORED_WRITE & 1:
        problems.append("IRQ_STATUS bit 13 not set by the ignored writes")
    await env.write("CTRL", nm.MODE_DANP << 4 | nm.CTRL_ALL)
    if await env.read("STATUS") & 7 != nm.STATUS_INIT_DONE:
        problems.append("STATUS bit 2 not cleared by an accepted CTRL write")
    await env.wait_sources(limit=200000)
    board = await check(env, "mode_writes_under_traffic")
    assert not problems, "; ".join(problems)
    wanted = plan.numbers()
    numbers = [x.expected.key[1:] for x in delivered(board, nm.PORT_IL)
               if x.expected.key and x.expected.key[0] == "deliver" and x.expected.key[1:] in wanted]
    assert len(numbers) == len(set(numbers)) == len(wanted), "LAN numbers not delivered once each"
    assert len([m for m in board.matched(nm.PORT_B) if m.expected.ingress == nm.PORT_IL]) == 30


# -----------------------------------------------------------------------------
# Mode change with frames in flight
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_mode_change_with_frames_in_flight(dut):
    """HSR-SAN RedBox: a 1,522-byte ring A frame is leaving on ring B and on the interlink by cut-through
    when every port is disabled and the mode is set to QuadBox. A frame already leaving at the write is
    sent to its end, so both copies leave whole, nothing else starts on any egress during the sweep, no
    tail drop is counted, BUF_FREE reads its value after reset once STATUS bit 0 is up, and the number
    of that frame, judged in the old mode, is new in QuadBox."""
    env = await start_in(dut, 260, nm.MODE_REDBOX_SAN)
    seq = 500
    record = env.rings[nm.PORT_A].send(tf.hsr_frame(GROUP, RING_NODE, seq, 0, 1522, 9800000), ident=("old", seq))
    await env.cycles(150)
    before = env.now()
    written, _, _ = await env.change_mode(nm.MODE_QUADBOX)

    # the same number again from ring B, then fresh traffic of QuadBox
    env.rings[nm.PORT_B].send(tf.hsr_frame(GROUP, RING_NODE, seq, 1, 300, 9800001), ident=("new", seq))
    await env.wait_sources()
    for n in range(4):
        env.rings[nm.PORT_A].send(tf.hsr_frame(GROUP, RING_NODE, seq + 1 + n, 0, 200, 9800010 + n))
        env.il.send(tf.hsr_frame(GROUP, SAN, 20 + n, 1, 150, 9800020 + n))
    await env.wait_sources()
    board = await check(env, "mode_change_in_flight", trailers=False)

    assert record.start < before < written < record.end, "stimulus: the frame was not in flight"
    old = [m for egress in (nm.PORT_B, nm.PORT_IL) for m in board.matched(egress) if m.expected.ident == ("old", seq)]
    assert all(m.observed.start < before and m.observed.end > written for m in old), \
        "stimulus: a copy had not started before the writes or had ended before them"
    faults = env.sweep_faults()
    assert not faults, "; ".join(faults)
    assert len(old) == 2 and not any(m.observed.bad for m in old)
    drops = [(e, c) for e in range(4) for c in range(8) if env.model.drops[e][c].high]
    assert not drops, "the model discards a copy of a frame already leaving: %s" % drops
    again = [m for m in delivered(board, nm.PORT_IL) if m.expected.ident == ("new", seq)]
    assert len(again) == 1, "the number judged before the mode change was seen in QuadBox"


# -----------------------------------------------------------------------------
# HSR-tagged frames on the LANs of a DANP
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_danp_tagged_lan_frames(dut):
    """HSR-tagged frames on both LANs are judged by the tag's number, some early copies corrupted, and a
    number sent with a trailer on LAN A and with a tag on LAN B: every number reaches the interlink once."""
    env = await start_in(dut, 270, nm.MODE_DANP)
    source = source_mac(70)
    corrupt = {15, 22}
    for port, delay in ((nm.PORT_A, 0), (nm.PORT_B, 3 * 37)):
        await env.cycles(delay)
        for seq in range(10, 30):
            env.rings[port].send(tp.hsr_ip_frame(GROUP, source, seq, port, 128, 9900000 + seq),
                                 ident=("tagged", port, seq),
                                 corrupt=tf.corrupt_payload if port == nm.PORT_A and seq in corrupt else None)
    await env.wait_sources()
    for seq in range(40, 45):
        env.rings[nm.PORT_A].send(tp.prp_frame(GROUP, source, seq, nm.LAN_A, 200, 9900000 + seq),
                                  ident=("mixed", nm.PORT_A, seq))
        await env.cycles(60)
        env.rings[nm.PORT_B].send(tp.hsr_ip_frame(GROUP, source, seq, 1, 200, 9900000 + seq),
                                  ident=("mixed", nm.PORT_B, seq))
        await env.wait_sources()
    # the delivered form is one of two, which the HSR decode of the scoreboard cannot take
    board = await check(env, "danp_tagged_lan_frames", tshark=False)

    numbers = sorted(m.expected.ident[2] for m in delivered(board, nm.PORT_IL))
    assert numbers == list(range(10, 30)) + list(range(40, 45)), "numbers delivered: %s" % numbers
    from_b = sorted(m.expected.ident[2] for m in delivered(board, nm.PORT_IL) if m.expected.ident[1] == nm.PORT_B)
    assert from_b == sorted(corrupt)


# -----------------------------------------------------------------------------
# A held interlink frame whose ring copy fails without a bad FCS
# -----------------------------------------------------------------------------
HELD_QUEUE_LIMIT = 12


@cocotb.parametrize(mode=[nm.MODE_REDBOX_PRP, nm.MODE_QUADBOX])
@cocotb.test()
async def test_held_interlink_frame_ring_copy_fails(dut, mode):
    """An interlink frame held on a ring A copy of its number, which fails with a good FCS: its delivered
    copy does not fit the interlink queue, it outgrows the length of its LSDU size, or it is oversize.
    Each failed fate sends the held frame to both rings once."""
    env = await start_in(dut, 280 + mode, mode, prp_cfg=NETID << 4)
    await env.write("QUEUE%d_0" % nm.PORT_IL, HELD_QUEUE_LIMIT << 16)
    kinds = ("queue", "length", "oversize")
    for trial, kind in enumerate(kinds):
        seq = 60 + trial
        size = MAX_WIRE + 40 if kind == "oversize" else 1522
        frame = ring_frame(mode, SAN, seq, 0, size, 9950000 + trial)
        if kind == "length":
            frame = tf.with_lsdu(frame, 200)
        env.rings[nm.PORT_A].send(frame, ident=(kind, seq))
        await env.cycles(60)
        env.il.send(interlink_frame(mode, SAN, seq, 100, 9950010 + trial))
        await env.wait_sources()
        await env.cycles(400)
    board = await check(env, "held_ring_copy_fails_%d" % mode, tail_drop=((nm.PORT_IL, 0),))

    assert env.model.interlink_holds == len(kinds), "stimulus: %d interlink frames held" % env.model.interlink_holds
    sent = sorted(nm.frame_seq(m.observed.data) for egress in (nm.PORT_A, nm.PORT_B)
                  for m in board.matched(egress) if m.expected.ingress == nm.PORT_IL)
    assert sent == sorted(2 * [60 + n for n in range(len(kinds))]), "held frames sent: %s" % sent
    good = [m for m in delivered(board, nm.PORT_IL) if m.expected.ingress == nm.PORT_A]
    assert not good, "a failed ring copy reached the interlink whole"
    assert counter(env, nm.PORT_A, nm.CNT_LENGTH_ERROR) == 1 and counter(env, nm.PORT_A, nm.CNT_OVERSIZE) == 1


# -----------------------------------------------------------------------------
# DANP frames that come back on the LANs
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_danp_own_frames_looped_back(dut):
    """Interlink and redundant host frames leave both LANs with the node's numbers; a looped LAN brings each
    copy back in on both LAN ports. Every returning copy is a duplicate of the node's own number, and the
    copies of the longest interlink frame come back oversize."""
    env = await start_in(dut, 290, nm.MODE_DANP)
    for n, length in enumerate((42, 53, 54, 60, 300, MAX_STREAM)):
        env.il.send(tp.ip_frame(GROUP, FABRIC, length, 9960000 + n))
    # a frame from the upper layers that already ends in a valid trailer gets a second one
    env.il.send(tp.prp_frame(GROUP, FABRIC, 99, nm.LAN_A, 100, 9960011))
    env.il.send(tp.ip_frame(GROUP, FABRIC, 50, 9960010, vlan=1 << 13 | 9))
    env.host.send(tp.ip_frame(GROUP, env.own_mac, 80, 9960020), sideband=host_sideband(redundant=True))
    await env.wait_sources()
    await env.drain()
    count = 0
    for egress in (nm.PORT_A, nm.PORT_B):
        for frame in env.rings[egress].received:
            if nm.trailer_of(frame.data) is not None and not frame.bad:
                for ingress in (nm.PORT_A, nm.PORT_B):
                    env.rings[ingress].send(frame.data, ident=("back", ingress, count))
                    count += 1
        await env.wait_sources()
    board = await check(env, "danp_own_looped_back")
    assert count == 4 * 9, "stimulus: %d copies looped back" % count
    assert not returned(board), "looped-back copies delivered: %s" % idents(returned(board))[:4]
    # the longest interlink frame left with 10 bytes more than MAX_LEN allows a LAN input
    for port in (nm.PORT_A, nm.PORT_B):
        assert counter(env, port, nm.CNT_OVERSIZE) == 2
        assert env.model.counter_range(port, nm.CNT_DUPLICATE).low == 16


# -----------------------------------------------------------------------------
# Interlink frame and ring copy of one number racing to the table
# -----------------------------------------------------------------------------
RING_ARRIVAL = 15
IL_ARRIVAL = 5
RING_FIRST_WINDOW = 9
IL_FIRST_WINDOW = 85
# shifts of the ring copy's send; the offset of the LOOKUPs is about 68 cycles less
RACE_SHIFTS = (0, 40, 56, 58, 59, 60, 61, 62, 63, 64, 66, 68, 70, 72, 76, 80, 100, 120, 140, 150, 152,
               153, 154, 155, 156, 160, 170, 190)


def race_order_model(first_by_trial):
    """A node model that judges each racing pair in the order the block showed: the interlink frame's
    end is moved just before or after the ring copy's Start."""

    class RaceModel(nm.NodeModel):

        def run(self, ring=(), streams=(), **kwargs):
            starts = {}
            for arrival in ring:
                if isinstance(arrival.ident, tuple) and arrival.ident[0] == "race":
                    starts[arrival.ident[1]] = arrival.start
            moved = []
            for arrival in streams:
                h = nm.parse(arrival.data)
                trial = first_by_trial.get(h.sa) if h is not None else None
                if trial is not None and h.sa in starts:
                    ring_start = starts[h.sa]
                    if trial == "interlink":
                        end = min(arrival.end, ring_start - 1)
                    else:
                        end = max(arrival.end, ring_start + 1)
                    arrival = nm.StreamArrival(**{**arrival.__dict__, "end": end})
                moved.append(arrival)
            return super().run(ring=ring, streams=moved, **kwargs)

    return RaceModel


@cocotb.test()
async def test_interlink_and_ring_copy_race(dut):
    """QuadBox: an interlink frame and the ring A copy of its number, both intact, with the ring copy's
    LOOKUP swept from about 70 cycles before to 120 after the interlink's. The order is fixed outside
    the windows of the order of judgement and free inside, and either way the number goes exactly one way:
    the ring copy to the interlink and ring B, or the interlink frame to both rings."""
    mode = nm.MODE_QUADBOX
    env = await start_in(dut, 300, mode)
    trials = []
    for k, shift in enumerate(RACE_SHIFTS):
        source = source_mac(120 + k)
        env.il.send(interlink_frame(mode, source, 7, 300, 9970000 + k))
        await env.cycles(shift)
        record = env.rings[nm.PORT_A].send(ring_frame(mode, source, 7, 0, 64, 9970100 + k), ident=("race", source))
        await env.wait_sources()
        await env.cycles(400)
        trials.append((source, record))
    await env.drain()
    ends = {nm.parse(f.data).sa: f.end for f in env.il.accepted}

    rows = ["ring copy LOOKUP against the interlink LOOKUP, cycles, and the way the number went",
            "  offset  rule       observed"]
    problems = []
    first_by_trial = {}
    observed = env.observed()
    for source, record in trials:
        offset = (record.start + RING_ARRIVAL) - (ends[source] + IL_ARRIVAL)
        rule = "ring" if offset <= -RING_FIRST_WINDOW else "interlink" if offset >= IL_FIRST_WINDOW else "either"
        ring_way = [f for f in observed[nm.PORT_IL] if not f.bad and nm.parse(f.data).sa == source]
        il_way = [f for f in observed[nm.PORT_A] if not f.bad and nm.parse(f.data).sa == source]
        seen = "ring" if ring_way and not il_way else "interlink" if il_way and not ring_way else "both or neither"
        rows.append("  %6d  %-9s  %s" % (offset, rule, seen))
        if seen not in ("ring", "interlink"):
            problems.append("offset %d: the number went %s way" % (offset, seen))
        elif rule != "either" and seen != rule:
            problems.append("offset %d: judged %s first where the order is fixed, %s first" % (offset, seen, rule))
        else:
            first_by_trial[source] = seen
    for line in rows:
        env.log.info(line)
    with open(os.path.join(build_dir(), "race_interlink_ring.txt"), "w") as handle:
        handle.write("\n".join(rows) + "\n")
    env.model_class = race_order_model(first_by_trial)
    await check(env, "interlink_and_ring_copy_race", trailers=False)
    assert not problems, "; ".join(problems)
    rules = {row.split()[1] for row in rows[2:]}
    assert rules == {"ring", "either", "interlink"}, "stimulus: offsets cover only %s" % rules


# -----------------------------------------------------------------------------
# Unicasts to nodes the node table knows and to unknown ones
# -----------------------------------------------------------------------------
SUP_CTRL = 0x0900
NODE_COUNT = 0x0928
UNKNOWN = bytes.fromhex("02DA000000F9")
GROUP_MAC = bytes.fromhex(GROUP.replace(":", ""))


@cocotb.test()
async def test_redbox_unicasts_known_and_unknown(dut):
    """HSR-SAN RedBox with the node table on: a ring node announced by supervision on both ports and a SAN
    learned from the interlink. Interlink unicasts to the ring node, to the SAN itself and to an unknown
    address all go to both rings, and ring unicasts to the SAN and to the unknown address all reach the
    interlink, because forwarding never reads the node table."""
    env = await start_in(dut, 310, nm.MODE_REDBOX_SAN)
    await env.write(SUP_CTRL, 1 << 1)
    for port in (nm.PORT_A, nm.PORT_B):
        frame = su.ring_copy(su.supervision_frame(su.mac_int(RING_NODE), 0, 3, su.MODE_REDBOX_SAN),
                             su.MODE_REDBOX_SAN, port, 900)
        env.rings[port].send(frame, ident=("sup", port))
    env.il.send(tp.ip_frame(GROUP, SAN, 100, 9980000))
    await env.wait_sources()
    await env.cycles(300)

    for n, dst in enumerate((RING_NODE, SAN, UNKNOWN)):
        env.il.send(tp.ip_frame(dst, SAN, 120 + 20 * n, 9980010 + n))
    for n, dst in enumerate((SAN, UNKNOWN, RING_NODE)):
        for port in (nm.PORT_A, nm.PORT_B):
            env.rings[port].send(tp.hsr_ip_frame(dst, RING_NODE, 910 + n, port, 150, 9980020 + n),
                                 ident=("unicast", dst, port))
    await env.wait_sources()
    board = await check(env, "redbox_unicasts", trailers=False)

    count = await env.read(NODE_COUNT) & 0x1FF
    assert count == 2, "NODE_COUNT reads %d, a ring node and a proxy were announced" % count
    injected = [nm.parse(m.observed.data).da for m in board.matched(nm.PORT_A) if m.expected.ingress == nm.PORT_IL]
    assert sorted(injected) == sorted([GROUP_MAC, RING_NODE, SAN, UNKNOWN])
    up = sorted(m.expected.ident[1] for m in delivered(board, nm.PORT_IL) if m.expected.ident[0] == "unicast")
    assert up == sorted([SAN, UNKNOWN, RING_NODE]), "ring unicasts delivered to %s" % up


# -----------------------------------------------------------------------------
# Interlink frames behind a held one
# -----------------------------------------------------------------------------
@cocotb.parametrize(mode=[nm.MODE_REDBOX_PRP, nm.MODE_QUADBOX])
@cocotb.test()
async def test_frames_behind_held_interlink_frame(dut, mode):
    """An interlink frame held on a 1,522-byte ring A copy, followed by three interlink frames of new
    numbers. When the ring copy fails the held frame is sent, and the ones behind it leave each ring
    port after it, in arrival order; when the ring copy succeeds the held frame is dropped and the
    others still go."""
    env = await start_in(dut, 320 + mode, mode, prp_cfg=NETID << 4)
    for trial, ring_ok in enumerate((False, True)):
        first = 50 + 10 * trial
        env.rings[nm.PORT_A].send(ring_frame(mode, SAN, first, 0, 1522, 9990000 + 10 * trial),
                                  ident=("ring", first), corrupt=None if ring_ok else tf.corrupt_payload)
        await env.cycles(60)
        for n in range(4):
            env.il.send(interlink_frame(mode, SAN, first + n, 80 + 40 * n, 9990001 + 10 * trial + n))
        await env.wait_sources()
        await env.cycles(500)
    board = await check(env, "frames_behind_held_%d" % mode)

    assert env.model.interlink_holds == 2, "stimulus: %d interlink frames held" % env.model.interlink_holds
    for egress in (nm.PORT_A, nm.PORT_B):
        numbers = [nm.frame_seq(m.observed.data) for m in board.matched(egress) if m.expected.ingress == nm.PORT_IL]
        assert numbers == [50, 51, 52, 53, 61, 62, 63], "numbers of interlink frames on %s: %s" % (
            nm.PORT_NAMES[egress], numbers)


# -----------------------------------------------------------------------------
# Trailer edits at every length with the interlink egress stalling
# -----------------------------------------------------------------------------
EDIT_SIZES = tuple(range(64, 72)) + (100, 101, 102, 103, 1521, 1522)


@cocotb.parametrize(mode=[nm.MODE_DANP, nm.MODE_REDBOX_PRP])
@cocotb.test()
async def test_trailer_edits_under_backpressure(dut, mode):
    """Every length modulo 4, plain and VLAN tagged, from both ring ports, while m_il_tready is low half of
    the cycles: DANP strips each trailer and an HSR-PRP RedBox appends one, byte for byte as the model
    gives. Interlink frames of every length come in with tvalid gaps, and redundant host frames take the
    node's numbers with the path field 0 and 1."""
    env = await start_in(dut, 330 + mode, mode, prp_cfg=NETID << 4 | 1 << 1)
    env.il.backpressure(0.5)
    env.il.gaps(0.3)
    source = source_mac(80)
    seq = 0
    for vlan in (None, 6 << 13 | 300):
        for size in EDIT_SIZES:
            for port in (nm.PORT_A, nm.PORT_B):
                if mode == nm.MODE_DANP:
                    lan = nm.LAN_A if port == nm.PORT_A else nm.LAN_B
                    frame = tp.prp_frame(GROUP, source, seq, lan, size, 9995000 + seq, vlan=vlan)
                else:
                    body = tp.ip_frame(GROUP, source, size - 4 - 6, 9995000 + seq, vlan=vlan)
                    frame = nm.insert_hsr(body, port, seq)
                env.rings[port].send(frame, ident=("edit", seq, port))
            seq += 1
    for n, length in enumerate(range(42, 60)):
        env.il.send(tp.ip_frame(GROUP, FABRIC, length, 9996000 + n))
    for n in range(3):
        env.host.send(tp.ip_frame(GROUP, env.own_mac, 70 + n, 9997000 + n), sideband=host_sideband(redundant=True))
    await env.wait_sources(limit=200000)
    board = await check(env, "trailer_edits_%d" % mode)

    numbers = sorted(m.expected.ident[1] for m in delivered(board, nm.PORT_IL) if m.expected.ident[0] == "edit")
    assert numbers == list(range(seq)), "ring numbers on the interlink: %s" % numbers
    stalled = sum(1 for m in board.matched(nm.PORT_IL)
                  if m.observed.end - m.observed.start > len(m.observed.data) // 4 + 2)
    assert stalled >= 10, "stimulus: only %d interlink frames were stalled" % stalled
    if mode != nm.MODE_DANP:
        host_paths = sorted(nm.parse(m.observed.data).path for egress in (nm.PORT_A, nm.PORT_B)
                            for m in board.matched(egress) if m.expected.ingress == nm.PORT_HOST)
        assert host_paths == [0, 0, 0, 1, 1, 1], "path fields of the redundant host frames: %s" % host_paths
