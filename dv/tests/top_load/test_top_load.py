# =============================================================================
# test_top_load.py : sustained line rate on every port without loss
# =============================================================================
import time

import cocotb
from cocotb.triggers import Event

import node_model as nm
import switch_model as sm
import tm_topframes as tf
from tm_env import TopEnv, report
from tm_prp import ModeEnv
from tm_traffic import PairPlan, source_mac

GROUP = "01:00:5e:00:00:01"
FABRIC = bytes.fromhex("02EE000000C1")

OTHER_NODE = "02:cc:00:00:00:c3"

# Size, sources, frames a source, skew of each source in frames, interlink frames offered, and the
# destination of the single-copy frames that fill the late input until its first copies arrive.
# Multicast fill is delivered as well, so the interlink takes up to twice the line rate while the
# skew builds up. That fits the buffer for minimum frames, but 128 maximum frames of fill would
# exceed it, so there the fill is addressed to another node and only forwarded.
CASES = {
    "minimum": (64, 4, 250, (0, 21, 45, 64), 1500, GROUP),
    "odd": (65, 4, 250, (64, 3, 33, 0), 1500, GROUP),
    "maximum": (1522, 2, 70, (8, 64), 150, OTHER_NODE),
}


@cocotb.parametrize(case=list(CASES))
@cocotb.test()
async def test_sustained_line_rate(dut, case):
    """Both ring inputs back to back at line rate with skew up to 64 and the interlink always offered."""
    size, sources, count, skews, il_count, fill = CASES[case]
    began = time.time()
    env = TopEnv(dut, seed=70 + size)
    await env.start()
    plan = PairPlan([source_mac(120 + s) for s in range(sources)], count, size, list(skews),
                    early=nm.PORT_A if size != 65 else nm.PORT_B, first_seq=size * 17,
                    ident_base=size * 10000, fill_dst=fill)

    # restart the low-water mark, then offer everything at once
    await env.read_buf_free()
    plan.send(env)
    il_size = max(60, size - 10)
    for n in range(il_count):
        env.il.send(tf.plain_frame(GROUP, FABRIC, il_size, 1900000 + n))
    await env.wait_sources(limit=2_000_000)
    measured = plan.measured_skew()
    assert measured == max(skews), "stimulus skew %d, meant %d" % (measured, max(skews))

    slot = (size + 8 + 12 + 3) // 4
    for port in (nm.PORT_A, nm.PORT_B):
        starts = [r.start for r, _ in plan.records[port]]
        assert all(b - a == slot for a, b in zip(starts, starts[1:])), "ring input not at line rate"
    per_port = min(len(plan.records[nm.PORT_A]), len(plan.records[nm.PORT_B]))
    span = max(r.end for records in plan.records.values() for r, _ in records) - \
        min(r.start for records in plan.records.values() for r, _ in records)
    ring_end = max(r.end for records in plan.records.values() for r, _ in records)

    board = await env.check("load_%s" % case)
    il_during = sum(1 for f in env.il.accepted if f.end is not None and f.end <= ring_end)
    now, fewest = await env.read_buf_free()

    # every number of every source reaches the interlink exactly once
    sent = {(bytes(plan.sources[s]), (plan.first_seq + j) % nm.SEQ_MOD) for s in range(sources) for j in range(count)}
    delivered = {}
    for m in board.matched(nm.PORT_IL):
        if m.expected.ingress in (nm.PORT_A, nm.PORT_B) and not m.observed.bad:
            x = m.expected
            key = x.key[1:] if x.key and x.key[0] == "deliver" else None
            if key is not None:
                delivered[key] = delivered.get(key, 0) + 1
    lost = sorted(sent - set(delivered))
    doubled = sorted(k for k, n in delivered.items() if n > 1)
    drops = sum(env.model.drops[e][c].high for e in range(4) for c in range(8))
    peak = sm.NCELL - fewest
    lines = ["Sustained line rate, %s case: %d-byte frames, %d a ring port over %d cycles, skew up to %d, "
             "%d interlink frames of %d bytes offered" % (case, size, per_port, span, measured, il_count, il_size),
             "  %d of %d numbers delivered once, %d lost, %d twice, %d tail drops in the model, "
             "%d interlink frames accepted by the end of the ring traffic"
             % (len(sent) - len(lost), len(sent), len(lost), len(doubled), drops, il_during),
             "  peak buffer occupancy %d cells of %d (BUF_FREE low-water mark %d, %d free after the drain)"
             % (peak, sm.NCELL, fewest, now),
             "  wall time %.0f s" % (time.time() - began)]
    report(env.log, "load_%s" % case, lines)
    assert per_port >= (1000 if size < 100 else 100), "stimulus: %d frames a ring port" % per_port
    assert not lost, "numbers never delivered: %s" % lost[:5]
    assert not doubled, "numbers delivered twice: %s" % doubled[:5]
    assert drops == 0, "the model tail-drops %d copies at default queue limits" % drops
    assert now == env.model.read(nm.REG["BUF_FREE"]) & 0xFFF, "BUF_FREE reads %d free cells after the drain" % now


# =============================================================================
# Ring line rate into the interlink
# =============================================================================
RATE_SOURCE = source_mac(140)
RATE_NETID = 3
RATE_MODES = {
    "danh": (nm.MODE_DANH, None),
    "quadbox": (nm.MODE_QUADBOX, None),
    "prp_redbox": (nm.MODE_REDBOX_PRP, RATE_NETID << 4 | 1 << 1),
}
RATE_SIZES = (64, 65, 127, 1522)
RATE_FRAMES = {64: 600, 65: 600, 127: 600, 1522: 60}

# ring B copies start this many cycles after ring A's, inside every A copy
RATE_LAG = 5
GAP_BYTES = 12
SAMPLE_CYCLES = 500

# A single delivery can move by a few cycles with the egress's read slots, while a deficit of
# one cycle a frame adds hundreds of cycles over a run. Growth is therefore judged by the
# least-squares slope of latency over the second half, in cycles a frame, and the drift of
# the period over that half by the same slope times its frames.
SLOPE_LIMIT = 0.02

# m_host gets both copies of every PTP and supervision frame, twice the ring's frame rate and more
# than its four bytes a cycle for any frame above 40 bytes, so it carries no such stream to test.


def ring_period(size):
    """Cycles between Starts at ring line rate: preamble, frame and gap, Start in lane 0."""
    return (size + 8 + GAP_BYTES + 3) // 4


async def sample_buffer(env, samples, stop):
    while not stop.is_set():
        now, fewest = await env.read_buf_free()
        samples.append((env.now(), now, fewest))
        await env.cycles(SAMPLE_CYCLES)


@cocotb.parametrize(mode=list(RATE_MODES), size=list(RATE_SIZES))
@cocotb.test()
async def test_ring_rate_to_interlink(dut, mode, size):
    """Both copies of one source at ring line rate: m_il keeps the ring's frame period without backlog."""
    began = time.time()
    code, prp_cfg = RATE_MODES[mode]
    count = RATE_FRAMES[size]
    period = ring_period(size)
    env = ModeEnv(dut, seed=170 + 10 * code + RATE_SIZES.index(size))
    await env.start()
    if code != nm.MODE_DANH:
        await env.set_mode(code, prp_cfg=prp_cfg)

    # numbers wrap half way through the run
    first_seq = nm.SEQ_MOD - count // 2
    ident_base = 6000000 + 10000 * code + size
    records = {}
    for port in (nm.PORT_A, nm.PORT_B):
        if port == nm.PORT_B:
            await env.cycles(RATE_LAG)
        records[port] = [env.rings[port].send(tf.hsr_frame(GROUP, RATE_SOURCE, (first_seq + j) % nm.SEQ_MOD,
                                                           port, size, ident_base + j), ident=ident_base + j)
                         for j in range(count)]

    # free cells while the rings run
    await env.read_buf_free()
    samples = []
    stop = Event()
    sampler = cocotb.start_soon(sample_buffer(env, samples, stop))
    await env.wait_sources(limit=4 * count * period + 10000)
    stop.set()
    await sampler
    await env.drain()

    # stimulus: both inputs at line rate, B a constant lag behind A
    starts = {port: [r.start for r in records[port]] for port in records}
    for port in records:
        steps = {b - a for a, b in zip(starts[port], starts[port][1:])}
        assert steps == {period}, "ring %s input spacing %s, line rate is %d" % (nm.PORT_NAMES[port], steps, period)
    lags = {b - a for a, b in zip(starts[nm.PORT_A], starts[nm.PORT_B])}
    assert len(lags) == 1 and 0 < min(lags) < (size + 8) // 4, "ring B lags A by %s cycles" % sorted(lags)
    ring_first = starts[nm.PORT_A][0]
    ring_last = records[nm.PORT_B][-1].end

    # m_il from the pins: frames of this run in order of their first beat
    delivered = []
    for frame in env.il.received:
        ident = tf.ident_of(frame.data)
        if frame.start is not None and ident is not None and 0 <= ident - ident_base < count:
            delivered.append((frame.start, ident - ident_base))
    delivered.sort()
    latency = {j: start - starts[nm.PORT_A][j] for start, j in delivered}
    half = len(delivered) // 2
    frames_late = len(delivered) - 1 - half
    span = delivered[-1][0] - delivered[half][0] if frames_late > 0 else 0
    drift = span - period * frames_late
    first_latency = latency.get(0)
    last_latency = latency.get(count - 1)
    late = [(j, latency[j]) for _, j in delivered[half:]]
    slope = 0.0
    if len(late) > 1:
        mean_j = sum(j for j, _ in late) / len(late)
        mean_l = sum(l for _, l in late) / len(late)
        spread = sum((j - mean_j) ** 2 for j, _ in late)
        slope = sum((j - mean_j) * (l - mean_l) for j, l in late) / spread if spread else 0.0

    # peak cells in use in each quarter of the ring traffic
    quarter = max(1, (ring_last - ring_first + 3) // 4)
    peaks = [None] * 4
    for cycle, _, fewest in samples:
        index = min(3, max(0, (cycle - ring_first) // quarter))
        used = sm.NCELL - fewest
        peaks[index] = used if peaks[index] is None else max(peaks[index], used)
    margin = 2 * sm.cells_of(size - 4)

    # model check, kept to report the figures before any failure
    name = "rate_%s_%d" % (mode, size)
    try:
        board = await env.check(name)
        model_error = None
    except AssertionError as error:
        board = None
        model_error = str(error)
    numbers = {}
    if board is not None:
        for m in board.matched(nm.PORT_IL):
            x = m.expected
            if x.ingress in (nm.PORT_A, nm.PORT_B) and not m.observed.bad and x.ident is not None:
                numbers[x.ident - ident_base] = numbers.get(x.ident - ident_base, 0) + 1
    lost = [j for j in range(count) if j not in numbers]
    doubled = [j for j, n in numbers.items() if n > 1]
    now, _ = await env.read_buf_free()

    lines = ["Ring line rate into m_il, %s, %d-byte frames: %d numbers on A and B, B %d cycles behind A, "
             "ring period %d cycles" % (mode, size, count, min(lags), period),
             "  model check: %s" % (model_error or "%d of %d numbers delivered once, %d lost, %d twice"
                                    % (count - len(lost), count, len(lost), len(doubled))),
             "  m_il period over the second half %.2f cycles (%d frames over %d cycles), expected %d, drift %d"
             % (span / frames_late if frames_late else 0.0, frames_late, span, period, drift),
             "  latency, Start of the A copy to the first m_il beat: first %s, last %s, most %d cycles, "
             "slope over the second half %.4f cycles a frame"
             % (first_latency, last_latency, max(latency.values()) if latency else -1, slope),
             "  peak cells in use by quarter %s, margin %d; %d free after the drain"
             % (", ".join(str(p) for p in peaks), margin, now),
             "  %d BUF_FREE reads, wall time %.0f s" % (len(samples), time.time() - began)]
    report(env.log, name, lines)

    assert board is not None, model_error
    assert not lost, "%d numbers never delivered, first %s" % (len(lost), lost[:5])
    assert not doubled, "numbers delivered twice: %s" % doubled[:5]
    assert first_latency is not None and last_latency is not None, "first or last number not seen on m_il"
    assert abs(slope) <= SLOPE_LIMIT, \
        "m_il period %.2f cycles over the second half, ring period %d, latency slope %.4f cycles a frame" % (
            span / frames_late, period, slope)
    assert None not in peaks and peaks[3] <= peaks[1] + margin, "buffer use grows to %s by quarter" % peaks
    assert now == env.model.read(nm.REG["BUF_FREE"]) & 0xFFF, "BUF_FREE reads %d free cells after the drain" % now
