# =============================================================================
# test_top_thesis.py : sampled-values latency under PTP load
# =============================================================================
import os

import cocotb

import node_model as nm
import tm_ptp as tp
import tm_topframes as tf
from tm_env import build_dir
from tm_tc_env import TcEnv, masked

A = nm.PORT_A
B = nm.PORT_B

# time scale: one second of the experiment is SECOND_CYCLES clock cycles (1.28 ms)
SECOND_CYCLES = 400_000
PHASE_SECONDS = 0.1
SV_RATE = 4000
SV_SIZE = 141
SV_VLAN = 4 << 13 | 92
SV_ETYPE = 0x88BA
SV_GROUP = "01:0c:cd:04:00:01"
PTP_VLAN = 4 << 13 | 1588
LOADS = (0, 96, 128)

LATENCY_LIMIT = 48
TOP_CLASS_LIMIT = 48 + 386
BIG = 1522
SV_SOURCE = bytes.fromhex("02D0000000A1")
PTP_SOURCE = bytes.fromhex("02D0000000B1")
PTP_CLOCK = 0x02D000FFFE0000B1
TOP_SOURCE = bytes.fromhex("02D0000000C1")
RESULTS = "thesis_results.txt"
FILL_GROUP = "01:00:5e:00:00:07"


_started = []


def results(env, lines):
    path = os.path.join(build_dir(), RESULTS)
    with open(path, "a" if _started else "w") as handle:
        _started.append(path)
        handle.write("\n".join(lines) + "\n\n")
    for line in lines:
        env.log.info(line)


class Phase:

    def __init__(self, load, two_step):
        self.load = load
        self.two_step = two_step
        self.sv = []
        self.ptp_pairs = 0
        self.ptp_slots = set()
        self.ring = []
        self.gaps = {}
        self.ptp = {}


async def run_phase(env, phase, counters):
    """SV frames every SECOND_CYCLES / SV_RATE cycles on ring A, PTP messages placed in the gaps."""
    ring = env.rings[A]
    period = SECOND_CYCLES // SV_RATE
    slots = int(PHASE_SECONDS * SV_RATE)
    ptp_slots = set()
    if phase.load:
        pairs = int(round(PHASE_SECONDS * phase.load))
        for n in range(pairs):
            ptp_slots.add(int((n + 0.5) * slots / pairs))
    phase.ptp_slots = ptp_slots
    for slot in range(slots):
        ident = counters["ident"]
        counters["ident"] += 1
        data = tf.hsr_frame(SV_GROUP, SV_SOURCE, counters["sv_seq"], A, SV_SIZE, ident, vlan=SV_VLAN,
                            etype=SV_ETYPE)
        counters["sv_seq"] += 1
        phase.sv.append((ident, ring.send(data, ident=("sv", ident))))
        if slot in ptp_slots:
            await env.cycles(45)
            counters["ptp_seq"] += 1
            sync = tp.sync(counters["ptp_seq"], two_step=phase.two_step, clock_identity=PTP_CLOCK,
                           timestamp=(counters["ptp_seq"], 500))
            ring.send(tp.ptp_frame(sync, PTP_SOURCE, vlan=PTP_VLAN, hsr=(A, counters["hsr_seq"])),
                      ident=("sync", counters["ptp_seq"]))
            counters["hsr_seq"] += 1
            if phase.two_step:
                follow = tp.follow_up(counters["ptp_seq"], clock_identity=PTP_CLOCK,
                                      timestamp=(counters["ptp_seq"], 700))
                ring.send(tp.ptp_frame(follow, PTP_SOURCE, vlan=PTP_VLAN, hsr=(A, counters["hsr_seq"])),
                          ident=("follow_up", counters["ptp_seq"]))
                counters["hsr_seq"] += 1
            phase.ptp_pairs += 1
            await env.cycles(period - 45)
        else:
            await env.cycles(period)
    await env.wait_sources()
    await env.cycles(300)


def gap_before(frames, frame):
    """Idle cycles between the end of the frame before this one and its Start."""
    index = frames.index(frame)
    if index == 0 or frames[index - 1].end is None:
        return None
    return frame.start - frames[index - 1].end


def measure(env, phase):
    """Start in to Start out on ring B and to the first beat on m_il, in cycles, per SV frame."""
    env.collect()
    ring_in = {tf.ident_of(f.data): f for f in env.watch[(A, "rx")].frames if f.closed}
    ring_out = {tf.ident_of(f.data): f for f in env.watch[(B, "tx")].frames if f.closed}
    il_out = {tf.ident_of(f.data): f for f in env.il.received}
    ring_latency = []
    il_latency = []
    missing = 0
    for slot, (ident, record) in enumerate(phase.sv):
        source = ring_in.get(ident)
        if source is None:
            missing += 2
            continue
        if ident in ring_out:
            out = ring_out[ident]
            ring_latency.append(out.start - source.start)
            phase.ring.append((slot, ring_latency[-1]))
            phase.gaps[slot] = (gap_before(env.watch[(A, "rx")].frames, source),
                                gap_before(env.watch[(B, "tx")].frames, out))
        else:
            missing += 1
        if ident in il_out:
            il_latency.append(il_out[ident].start - source.start)
        else:
            missing += 1
    seen = env.__dict__.setdefault("ptp_seen", set())
    outputs = {masked(f.data): f for f in env.watch[(B, "tx")].frames if f.closed}
    for frame in env.watch[(A, "rx")].frames:
        view = tp.PtpView(frame.data)
        if frame.closed and view.is_ptp and id(frame) not in seen:
            seen.add(id(frame))
            out = outputs.get(masked(frame.data))
            if out is not None:
                phase.ptp.setdefault(view.message_type, []).append(out.start - frame.start)
    return ring_latency, il_latency, missing


# -----------------------------------------------------------------------------
# Sampled values against PTP load
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_sv_latency_independent_of_ptp(dut):
    """141-byte SV frames at 4,000 a second with 0, 96 and 128 PTP pairs a second, one-step and two-step."""
    env = TcEnv(dut, seed=501)
    await env.start()
    await env.enable_tc()
    counters = {"ident": 600000, "sv_seq": 0, "ptp_seq": 0, "hsr_seq": 0}
    rows = []
    phases = []
    problems = []
    for two_step in (False, True):
        for load in LOADS:
            phase = Phase(load, two_step)
            phases.append(phase)
            await run_phase(env, phase, counters)
            ring_latency, il_latency, missing = measure(env, phase)
            if missing or not ring_latency or not il_latency:
                problems.append("%d SV copies missing at load %d" % (missing, load))
                continue
            rows.append((two_step, load, phase.ptp_pairs, min(ring_latency), max(ring_latency),
                         min(il_latency), max(il_latency), len(phase.sv)))

    lines = ["Sampled-values latency under PTP load (1 s scaled to %d cycles, %.1f s a phase, %d SV frames "
             "of %d bytes a second on VLAN 92 priority 4, PTP on VLAN 1588 priority 4)"
             % (SECOND_CYCLES, PHASE_SECONDS, SV_RATE, SV_SIZE),
             "  mode      PTP/s  sent   A to B min  max   A to IL min  max   frames"]
    for two_step, load, pairs, rmin, rmax, imin, imax, count in rows:
        lines.append("  %-8s  %5d  %5d  %10d  %4d  %11d  %4d  %6d"
                     % ("two-step" if two_step else "one-step", load, pairs, rmin, rmax, imin, imax, count))
    for phase in phases:
        for kind, values in sorted(phase.ptp.items()):
            lines.append("  %s at %d PTP/s: %s A to B %d..%d cycles"
                         % ("two-step" if phase.two_step else "one-step", phase.load, tp.MESSAGE_NAMES[kind],
                            min(values), max(values)))
    for phase in phases:
        low = min((latency for _, latency in phase.ring), default=0)
        odd = [(slot, latency, phase.gaps.get(slot)) for slot, latency in phase.ring if latency != low]
        if odd:
            lines.append("  %s at %d PTP/s: A to B above %d cycles for (slot, latency, (gap in, gap out)) %s"
                         % ("two-step" if phase.two_step else "one-step", phase.load, low, odd[:12]))
            lines.append("    PTP messages follow slots %s" % sorted(phase.ptp_slots))
    results(env, lines)

    for two_step in (False, True):
        figures = {(r[3], r[4], r[5], r[6]) for r in rows if r[0] == two_step}
        if len(figures) > 1:
            problems.append("%s SV latency depends on the PTP load: %s"
                            % ("two-step" if two_step else "one-step", sorted(figures)))
    worst_ring = max((r[4] for r in rows), default=None)
    worst_il = max((r[6] for r in rows), default=None)
    if worst_ring is not None and worst_ring > LATENCY_LIMIT:
        problems.append("ring to ring latency %d cycles exceeds %d" % (worst_ring, LATENCY_LIMIT))
    if worst_il is not None and worst_il > LATENCY_LIMIT:
        problems.append("ring to interlink latency %d cycles exceeds %d" % (worst_il, LATENCY_LIMIT))
    try:
        await env.check_tc("thesis_sv")
    except AssertionError as error:
        problems.append(str(error))
    assert not problems, "; ".join(problems)


# -----------------------------------------------------------------------------
# Top class behind a maximum frame
# -----------------------------------------------------------------------------
async def next_start(env, watch, after):
    while len(watch.frames) <= after:
        await env.cycles(1)
    return watch.frames[-1], len(watch.frames)


@cocotb.test()
async def test_top_class_sweep(dut):
    """A class 7 frame swept across the end of a 1,522-byte class 0 frame with another queued behind it."""
    env = TcEnv(dut, seed=502)
    await env.start()
    await env.enable_tc()
    for n in range(260):
        env.il.send(tf.plain_frame(FILL_GROUP, bytes.fromhex("02EE000000F1"), BIG - 10, 610000 + n),
                    ident=("fill", n))
    await env.cycles(3000)
    watch = env.watch[(B, "tx")]
    frame_cycles = (BIG + 8 + 3) // 4
    offsets = list(range(-64, 5))
    waits = []
    seen = len(watch.frames)
    for number, offset in enumerate(offsets):
        lower, seen = await next_start(env, watch, seen)
        end = lower.cycle - 1 + frame_cycles
        target = end + offset
        if target > env.now():
            await env.cycles(target - env.now())
        data = tf.hsr_frame(tf.mac(SV_GROUP), TOP_SOURCE, 9000 + number, A, 200, 620000 + number,
                            vlan=7 << 13 | 5)
        record = env.rings[A].send(data, ident=("top", number))
        waits.append((offset, record))
        await env.cycles(frame_cycles + 20)
        seen = len(watch.frames)
    await env.wait_sources(limit=400000)
    await env.cycles(400)
    env.collect()
    out = {tf.ident_of(f.data): f for f in env.rings[B].received}
    measured = []
    for number, (offset, record) in enumerate(waits):
        frame = out.get(620000 + number)
        measured.append((offset, record.start, None if frame is None else frame.start - record.start))
    values = [m[2] for m in measured if m[2] is not None]
    missing = [m[0] for m in measured if m[2] is None]
    lines = ["Class 7 frame of 200 bytes behind 1,522-byte class 0 frames with a maximum frame queued, "
             "Start on A swept from %d to %d cycles around the end of the frame on B" % (offsets[0], offsets[-1]),
             "  waits %d..%d cycles, limit %d (%d of %d trials measured)"
             % (min(values or [0]), max(values or [0]), TOP_CLASS_LIMIT, len(values), len(offsets))]
    lines += ["  offset %4d  wait %s" % (m[0], m[2]) for m in measured]
    results(env, lines)
    problems = []
    if missing:
        problems.append("class 7 frames missing at offsets %s" % missing)
    if values and max(values) > TOP_CLASS_LIMIT:
        problems.append("class 7 frame waited %d cycles, limit %d" % (max(values), TOP_CLASS_LIMIT))
    try:
        await env.check_tc("thesis_sweep")
    except AssertionError as error:
        problems.append(str(error))
    assert not problems, "; ".join(problems)
