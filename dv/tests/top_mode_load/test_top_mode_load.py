# =============================================================================
# test_top_mode_load.py : line-rate loss and delivery delay in other modes
# =============================================================================
import os
import random
import time

import cocotb

import node_model as nm
import switch_model as sm
import tm_prp as tp
import tm_topframes as tf
from tm_env import build_dir, report
from tm_prp import ModeEnv
from tm_traffic import GROUP, PairPlan, periodic_sizes, source_mac

SAN_MACS = [bytes.fromhex("02DA0000%04X" % (0xA1 + n)) for n in range(4)]
RING_NODE = bytes.fromhex("02B7000000C1")
GAP_BYTES = 12


def slot(wire_bytes):
    """Cycles from one Start to the next at line rate: preamble, frame, minimum gap, lane-0 Start."""
    return (wire_bytes + 8 + GAP_BYTES + 3) // 4


# =============================================================================
# HSR modes at line rate with skew
# =============================================================================
NETID = 3
MODES = {
    "san": (nm.MODE_REDBOX_SAN, "HSR-SAN RedBox", None),
    "prp": (nm.MODE_REDBOX_PRP, "HSR-PRP RedBox", NETID << 4 | 1 << 1),
    "quadbox": (nm.MODE_QUADBOX, "QuadBox", None),
}

# Mode, size (or "mixed"), sources, frames a source, skews, early port, destination of the ring
# frames, interlink frames offered and their size (None: random), destination of the late input's
# fill. The fill is single-copy traffic that keeps the late input at line rate until its first
# copies arrive. Delivered to m_il beside the early copies it would need twice the interlink's
# rate, which fits the buffer only for minimum frames, so larger fill is addressed to the node and
# goes to the host instead.
CASES = {
    "san_min": ("san", 64, 4, 70, (0, 21, 45, 64), nm.PORT_A, GROUP, 300, 60, "group"),
    "san_max": ("san", 1522, 1, 68, (64,), nm.PORT_B, SAN_MACS[0], 30, 1512, "node"),
    "san_mixed": ("san", "mixed", 2, 70, (64, 37), nm.PORT_A, GROUP, 120, None, "node"),
    "prp_min": ("prp", 64, 4, 70, (64, 0, 45, 21), nm.PORT_B, GROUP, 300, 60, "group"),
    "quad_min": ("quadbox", 64, 4, 70, (21, 64, 0, 45), nm.PORT_A, GROUP, 300, 60, "group"),
}


def interlink_frame(mode, n, length, ident):
    """Frame n offered on s_il, length bytes without FCS: an untagged SAN frame, a LAN B trailer frame
    of a PRP node or a tagged frame of the other QuadBox half, each source numbering its own."""
    dst = GROUP if n % 4 else RING_NODE
    source = SAN_MACS[n % len(SAN_MACS)]
    seq = (500 + n // len(SAN_MACS)) % nm.SEQ_MOD
    if mode == "prp":
        return tp.prp_frame(dst, source, seq, nm.LAN_B, length + 4, ident)
    if mode == "quadbox":
        return tf.hsr_frame(dst, source, seq, 1, length + 4, ident)
    return tf.plain_frame(dst, source, length, ident)


async def send_back(env, sources):
    """Each injected frame that left a ring port comes back in at the other port, as around a ring."""
    env.collect()
    back = []
    for egress, ingress in ((nm.PORT_A, nm.PORT_B), (nm.PORT_B, nm.PORT_A)):
        for frame in env.rings[egress].received:
            h = nm.parse(frame.data)
            if h is not None and h.hsr and h.sa in sources and not frame.bad:
                back.append(env.rings[ingress].send(frame.data, ident=("back", ingress, len(back))))
    await env.wait_sources(limit=400000)
    return back


@cocotb.parametrize(case=list(CASES))
@cocotb.test()
async def test_line_rate_with_skew(dut, case):
    """Both ring inputs at line rate with skew up to 64 frames per source and frames offered at the
    interlink's full rate, then every injected frame back around the ring."""
    mode, size, sources, count, skews, early, dst, il_count, il_size, fill = CASES[case]
    code, title, prp_cfg = MODES[mode]
    began = time.time()
    env = ModeEnv(dut, seed=400 + list(CASES).index(case))
    await env.start()
    await env.set_mode(code, prp_cfg=prp_cfg)
    frame_size = periodic_sizes(sources, skews, 41) if size == "mixed" else size
    fill_dst = GROUP if fill == "group" else env.own_mac
    plan = PairPlan([source_mac(60 + 8 * list(CASES).index(case) + s) for s in range(sources)], count,
                    frame_size, list(skews), early=early, first_seq=65536 - 30, dst=dst,
                    ident_base=10000000 + 1000000 * list(CASES).index(case), fill_dst=fill_dst)

    # load: both ring inputs and the interlink at once
    await env.read_buf_free()
    plan.send(env)
    rng = random.Random(len(case))
    il_frames = []
    for n in range(il_count):
        length = il_size or rng.randint(60, 1514)
        ident = 20000000 + n
        env.il.send(interlink_frame(mode, n, length, ident))
        il_frames.append(ident)
    await env.wait_sources(limit=2_000_000)
    ring_end = max(r.end for records in plan.records.values() for r, _ in records)
    await env.drain()
    _, fewest = await env.read_buf_free()

    # stimulus: skew as planned and both inputs back to back at line rate
    measured = plan.measured_skew()
    gaps = []
    for port in (nm.PORT_A, nm.PORT_B):
        records = [r for r, _ in plan.records[port]]
        gaps += [(b.start - a.start, slot(len(a.wire))) for a, b in zip(records, records[1:])]
    paced = all(got == want for got, want in gaps)

    # no loop: injected frames come back and must be removed
    back = await send_back(env, set(SAN_MACS))

    # model check, kept to report the figures before any failure
    try:
        board = await env.check("load_%s" % case)
        model_error = None
    except AssertionError as error:
        board = env.scoreboard
        model_error = str(error)
        if board is None:
            raise
    now, _ = await env.read_buf_free()

    # each number of every source once on m_il, each ring frame once on the other ring port
    sent = {(bytes(plan.sources[s]), (plan.first_seq + j) % nm.SEQ_MOD) for s in range(sources) for j in range(count)}
    delivered = {}
    for m in board.matched(nm.PORT_IL):
        x = m.expected
        if x.ingress in (nm.PORT_A, nm.PORT_B) and not m.observed.bad and x.key and x.key[0] == "deliver":
            delivered[x.key[1:]] = delivered.get(x.key[1:], 0) + 1
    lost = sorted(sent - set(delivered))
    doubled = sorted(k for k, n in delivered.items() if n > 1)
    fill_ids = {ident for _, ident, _, key in plan.late_list if key is None}
    fill_port = nm.PORT_IL if fill == "group" else nm.PORT_HOST
    fill_out = [tf.ident_of(m.observed.data) for m in board.matched(fill_port) if m.expected.ingress == plan.late]
    fill_missing = len(fill_ids - set(fill_out))
    fill_twice = len(fill_out) - len(set(fill_out))
    forwarded = {}
    for egress in (nm.PORT_A, nm.PORT_B):
        for m in board.matched(egress):
            if m.expected.ingress in (nm.PORT_A, nm.PORT_B) and not m.observed.bad:
                forwarded[(m.expected.ingress, egress)] = forwarded.get((m.expected.ingress, egress), 0) + 1
    wanted_forward = {(port, nm.PORT_B if port == nm.PORT_A else nm.PORT_A):
                      sum(1 for _, key in plan.records[port] if key is not None or fill == "group")
                      for port in (nm.PORT_A, nm.PORT_B)}
    turned = sum(n for (ingress, egress), n in forwarded.items() if ingress == egress)
    injected = {egress: [tf.ident_of(m.observed.data) for m in board.matched(egress)
                         if m.expected.ingress == nm.PORT_IL] for egress in (nm.PORT_A, nm.PORT_B)}
    il_lost = {egress: len(set(il_frames) - set(injected[egress])) for egress in injected}
    il_twice = {egress: len(injected[egress]) - len(set(injected[egress])) for egress in injected}
    il_during = sum(1 for f in env.il.accepted if f.end is not None and f.end <= ring_end)
    returned_out = [m for e in range(4) for m in board.matched(e)
                    if isinstance(m.expected.ident, tuple) and m.expected.ident[0] == "back"]
    removed = sum(env.model.counter_range(p, i).low for p in (nm.PORT_A, nm.PORT_B)
                  for i in (nm.CNT_DUPLICATE, nm.CNT_STALE))
    drops = sum(env.model.drops[e][c].high for e in range(4) for c in range(8))
    span = ring_end - min(r.start for records in plan.records.values() for r, _ in records)

    sizes = [len(r.wire) for records in plan.records.values() for r, _ in records]
    lines = ["%s line rate, %s case: %d to %d bytes (mean %.0f), %d and %d frames back to back on ring inputs A "
             "and B over %d cycles, skew up to %d frames, %d interlink frames offered"
             % (title, case, min(sizes), max(sizes), sum(sizes) / len(sizes), len(plan.records[nm.PORT_A]),
                len(plan.records[nm.PORT_B]), span, measured, il_count),
             "  model check: %s" % (model_error or "passed"),
             "  m_il: %d of %d numbers delivered once, %d lost, %d twice; fill to %s: %d missing, %d twice"
             % (len(sent) - len(lost), len(sent), len(lost), len(doubled), nm.PORT_NAMES[fill_port],
                fill_missing, fill_twice),
             "  forwarded A to B %d, B to A %d (of %d and %d sent that must go on), back out of their own port %d"
             % (forwarded.get((nm.PORT_A, nm.PORT_B), 0), forwarded.get((nm.PORT_B, nm.PORT_A), 0),
                wanted_forward[(nm.PORT_A, nm.PORT_B)], wanted_forward[(nm.PORT_B, nm.PORT_A)], turned),
             "  interlink frames on A %d, on B %d of %d (%d taken while the rings ran), %d tail drops in the model"
             % (len(set(injected[nm.PORT_A])), len(set(injected[nm.PORT_B])), il_count, il_during, drops),
             "  %d injected copies sent back around the ring: %d left the node again; ring DUPLICATE and STALE "
             "%d in the model, late copies included" % (len(back), len(returned_out), removed),
             "  peak buffer occupancy during the load %d cells of %d, %d free after the drain"
             % (sm.NCELL - fewest, sm.NCELL, now),
             "  wall time %.0f s" % (time.time() - began)]
    report(env.log, "load_%s" % case, lines)

    assert measured == max(skews), "stimulus skew %d, meant %d" % (measured, max(skews))
    assert paced, "ring inputs not at line rate: %s" % [g for g in gaps if g[0] != g[1]][:3]
    assert model_error is None, model_error
    assert not lost, "numbers never delivered: %s" % lost[:5]
    assert not doubled, "numbers delivered twice: %s" % doubled[:5]
    assert not fill_missing and not fill_twice, "fill: %d missing, %d twice" % (fill_missing, fill_twice)
    assert not turned, "%d ring frames left by their own port" % turned
    for pair, want in wanted_forward.items():
        assert forwarded.get(pair, 0) == want, "%d frames forwarded %s to %s, %d sent" % (
            forwarded.get(pair, 0), nm.PORT_NAMES[pair[0]], nm.PORT_NAMES[pair[1]], want)
    assert not any(il_lost.values()) and not any(il_twice.values()), \
        "interlink frames lost %s, twice %s by ring port" % (il_lost, il_twice)
    assert len(back) == 2 * il_count and not returned_out, \
        "%d of %d returning copies left the node again" % (len(returned_out), len(back))
    assert drops == 0, "the model tail-drops %d copies at default queue limits" % drops
    assert now == env.model.read(nm.REG["BUF_FREE"]) & 0xFFF, "BUF_FREE reads %d free cells after the drain" % now


# =============================================================================
# DANP: a LAN frame's last beat to its first interlink beat
# =============================================================================
DELAY_SIZES = (64, 65, 66, 67, 128, 256, 512, 1024, 1518, 1522)
DELAY_PHASES = 8
LATE_LAG = 40


@cocotb.test()
async def test_danp_delivery_delay(dut):
    """DANP, idle egress: each size from either LAN at each of eight start phases, the other LAN's copy
    40 cycles behind. The first m_il beat must follow the frame's LOOKUP; the delay from the frame's
    last beat on XGMII is reported, as the store-and-forward path has no latency target."""
    env = ModeEnv(dut, seed=431)
    await env.start()
    await env.set_mode(nm.MODE_DANP)
    source = source_mac(90)
    trials = []
    seq = 100
    for size in DELAY_SIZES:
        for first in (nm.PORT_A, nm.PORT_B):
            second = nm.PORT_B if first == nm.PORT_A else nm.PORT_A
            for phase in range(DELAY_PHASES):
                ident = 30000000 + seq
                while (env.now() - phase) % DELAY_PHASES:
                    await env.cycles(1)
                records = {}
                for port in (first, second):
                    lan = nm.LAN_A if port == nm.PORT_A else nm.LAN_B
                    frame = tp.prp_frame(GROUP, source, seq, lan, size, ident)
                    records[port] = env.rings[port].send(frame, ident=("delay", seq, port))
                    if port == first:
                        await env.cycles(LATE_LAG)
                trials.append((size, first, seq, records[first]))
                seq += 1
                await env.wait_sources()
                await env.cycles(size // 4 + 150)
    board = await env.check("danp_delay")
    paths = board.write_pcaps(os.path.join(build_dir(), "pcap"), "danp_delay")
    tp.decode_trailers(board, paths)
    assert not board.errors, board.errors[0]

    delivered = {}
    for m in board.matched(nm.PORT_IL):
        if isinstance(m.expected.ident, tuple) and m.expected.ident[0] == "delay":
            delivered.setdefault(m.expected.ident[1], []).append(m)
    rows = {}
    errors = []
    for size, first, number, record in trials:
        out = delivered.get(number, [])
        if len(out) != 1 or out[0].expected.ident[2] != first:
            errors.append("%d-byte frame %d from LAN %s delivered %d times" % (size, number,
                                                                            nm.PORT_NAMES[first], len(out)))
            continue
        if nm.trailer_of(out[0].observed.data) is not None:
            errors.append("%d-byte frame %d reached m_il with its trailer" % (size, number))
        beat = out[0].observed.start
        last = record.start + (8 + len(record.wire) - 1) // 4
        lookup = nm.danp_lookup_arrival(record.arrival())
        if beat <= lookup:
            errors.append("%d-byte frame %d: first m_il beat at cycle %d, its LOOKUP arrives at %d"
                          % (size, number, beat, lookup))
        rows.setdefault((size, first), []).append(beat - last)

    lines = ["DANP LAN to interlink, idle egress, cycles of 3.2 ns from the frame's last beat on XGMII to its "
             "first m_il beat (store and forward, no latency target), %d start phases" % DELAY_PHASES]
    for size in DELAY_SIZES:
        parts = []
        for port in (nm.PORT_A, nm.PORT_B):
            values = rows.get((size, port), [])
            text = "-" if not values else "%d" % values[0] if min(values) == max(values) else \
                "%d to %d" % (min(values), max(values))
            parts.append("LAN %s %s" % (nm.PORT_NAMES[port], text))
        lines.append("  DANP delivery delay, %d bytes: %s cycles" % (size, ", ".join(parts)))
    every = [v for values in rows.values() for v in values]
    if every:
        lines.append("  DANP delivery delay over all sizes: %d to %d cycles (%.1f to %.1f ns)"
                     % (min(every), max(every), min(every) * 3.2, max(every) * 3.2))
    report(env.log, "danp_delay", lines)
    assert not errors, "; ".join(errors[:4])
