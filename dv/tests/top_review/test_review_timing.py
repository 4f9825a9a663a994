# =============================================================================
# test_review_timing.py : decision collisions, holds, length rules and rate
# =============================================================================
import struct

import cocotb

import node_model as nm
import tm_review as rv
import tm_topframes as tf
from tm_env import TopEnv
from tm_fabric import host_sideband
from tm_traffic import GROUP, source_mac

OTHER_NODE = bytes.fromhex("02CC00000004")
PEER = bytes.fromhex("02BB00000081")
FABRIC = bytes.fromhex("02EE000000F1")
LATENCY_LIMIT = 48


def other(port):
    return nm.PORT_B if port == nm.PORT_A else nm.PORT_A


def short_lsdu(frame):
    """Untagged HSR frame whose LSDU size states the largest length one cell below its own."""
    length = len(frame)
    stated = 44 + 64 * (rv.cells(length) - 2)
    assert stated >= 60 and rv.cells(stated) == rv.cells(length) - 1
    data = bytearray(frame)
    word = struct.unpack(">H", data[14:16])[0]
    data[14:16] = struct.pack(">H", (word & 0xF000) | (stated - 14))
    return bytes(data)


# -----------------------------------------------------------------------------
# Latency with colliding decisions
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_ring_to_interlink_latency_colliding_decisions(dut):
    """Ring A to m_il within 48 cycles while ring B and interlink decisions land beside A's, every phase."""
    env = TopEnv(dut, seed=201)
    await env.start()
    scheduler = rv.Scheduler(env)
    await scheduler.calibrate(nm.PORT_A, tf.hsr_frame(OTHER_NODE, PEER, 0, 0, 64, 2090000), 2090000)
    await scheduler.calibrate(nm.PORT_B, tf.hsr_frame(OTHER_NODE, PEER, 1, 1, 64, 2090001), 2090001)
    await scheduler.calibrate(nm.PORT_IL, tf.plain_frame(GROUP, FABRIC, 60, 2090002), None)

    trials = []
    number = 0
    for b_offset, il_offset in [(b, i) for b in (0, 6, 12) for i in (0, 5, 10)]:
        for delta in range(-10, 14):
            number += 1
            base = env.now() + 60

            # ring B: a forwarded frame whose lookup and commit crowd A's, then a peer-delay frame
            # decided without a lookup
            scheduler.at(base - 20 + b_offset, nm.PORT_B,
                         tf.hsr_frame(OTHER_NODE, PEER, 100 + number, 1, 64, 2091000 + number), 2091000 + number)
            pdelay = scheduler.at(base + 1 + b_offset, nm.PORT_B, tf.pdelay_frame(PEER, number), ("pdelay", number))
            scheduler.at(base + il_offset, nm.PORT_IL, tf.plain_frame(GROUP, FABRIC, 60, 2092000 + number))
            ident = 2093000 + number
            probe = scheduler.at(base + delta, nm.PORT_A,
                                 tf.hsr_frame(GROUP, source_mac(40 + number), number, 0, 128, ident), ident)
            await scheduler.run()
            trials.append(((b_offset, il_offset), delta, probe, pdelay))
            await env.cycles(120)
    await env.wait_sources()
    board = await env.check("latency_colliding_decisions")

    worst = 0
    late = []
    phases = set()
    for il_offset, delta, probe, pdelay in trials:
        record = probe["record"]
        out = [m.observed for m in board.matched(nm.PORT_IL) if m.expected.ident == probe["ident"]]
        assert out, "frame %d not delivered" % probe["ident"]
        latency = out[0].start - record.start
        worst = max(worst, latency)
        phases.add((record.start - pdelay["record"].start) % 8)
        if latency > LATENCY_LIMIT:
            late.append((il_offset, delta, latency))
    env.log.info("ring A to interlink with colliding decisions: worst %d cycles over %d trials", worst, len(trials))
    assert phases == set(range(8)), "stimulus covered phases %s" % sorted(phases)
    assert not late, "latency over %d cycles ((B offset, interlink offset), A offset, cycles): %s" % (
        LATENCY_LIMIT, late)


# -----------------------------------------------------------------------------
# Held copies settled around their hold
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_held_copy_settled_at_each_offset(dut):
    """The second copy is held, the first ends good or bad 0 to 6 cycles either side of the hold, under load."""
    env = TopEnv(dut, seed=202)
    await env.start()
    scheduler = rv.Scheduler(env)
    await scheduler.calibrate(nm.PORT_A, tf.hsr_frame(OTHER_NODE, PEER, 0, 0, 64, 2190000), 2190000)
    await scheduler.calibrate(nm.PORT_B, tf.hsr_frame(OTHER_NODE, PEER, 1, 1, 64, 2190001), 2190001)

    # admissions and releases all the time: interlink frames to both rings, host frames to the interlink
    for n in range(400):
        env.il.send(tf.plain_frame(GROUP, FABRIC, 60 + (n * 37) % 200, 2191000 + n))
        env.host.send(tf.plain_frame(OTHER_NODE, env.own_mac, 60 + (n * 53) % 150, 2192000 + n),
                      sideband=host_sideband(port_mask=0b100, klass=n % 8))

    size = 512
    frame_cycles = (size + 8 + 3) // 4
    seq = 1000
    cases = []
    for first in (nm.PORT_A, nm.PORT_B):
        for bad in (False, True):
            for lead in range(14, 40):
                base = env.now() + 40
                ident = 2193000 + seq
                early = tf.hsr_frame(GROUP, PEER, seq, first, size, ident)
                late = tf.hsr_frame(GROUP, PEER, seq, other(first), size, ident)
                scheduler.at(base, first, early, ("first", seq), corrupt=tf.corrupt_payload if bad else None)
                scheduler.at(base + frame_cycles - lead, other(first), late, ("held", seq))
                await scheduler.run()
                cases.append((first, bad, lead, seq))
                seq += 1
                await env.cycles(frame_cycles + 40)
    await env.wait_sources(limit=60000)
    board = await env.check("held_copy_settled_at_each_offset")
    delivered = {m.expected.ident for m in board.matched(nm.PORT_IL) if not m.observed.bad}
    for first, bad, lead, number in cases:
        wanted = ("held", number) if bad else ("first", number)
        assert wanted in delivered, "frame %d (first on %s, %s, lead %d) not delivered from the right copy" % (
            number, nm.PORT_NAMES[first], "bad" if bad else "good", lead)
    await rv.check_empty(env)


# -----------------------------------------------------------------------------
# Bypass against a local frame
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_bypass_meets_local_frame(dut):
    """A ring frame cut through to an idle egress while a stream frame for it is decided around the same cycle."""
    env = TopEnv(dut, seed=203)
    await env.start()
    scheduler = rv.Scheduler(env)
    await scheduler.calibrate(nm.PORT_B, tf.hsr_frame(OTHER_NODE, PEER, 0, 1, 64, 2290000), 2290000)
    await scheduler.calibrate(nm.PORT_IL, tf.plain_frame(GROUP, FABRIC, 60, 2290001), None)
    await scheduler.calibrate(nm.PORT_HOST, tf.plain_frame(OTHER_NODE, env.own_mac, 60, 2290002), None,
                              host_sideband(port_mask=0b001))
    number = 0
    for kind in ("short", "odd", "ptp", "long"):
        for stream in (nm.PORT_IL, nm.PORT_HOST):
            for offset in range(4, 32):
                number += 1
                base = env.now() + 40
                ident = 2291000 + number
                if kind == "ptp":
                    frame = tf.hsr_ptp_frame(PEER, 500 + number, 1, number, ident=number)
                else:
                    size = {"short": 64, "odd": 67, "long": 300}[kind]
                    frame = tf.hsr_frame(GROUP, PEER, 500 + number, 1, size, ident)
                scheduler.at(base, nm.PORT_B, frame, ident)
                local = tf.plain_frame(GROUP if stream == nm.PORT_IL else OTHER_NODE, FABRIC if stream == nm.PORT_IL
                                       else env.own_mac, 60, 2292000 + number)
                # a 60-byte stream frame is 15 beats, so its end and decision follow the offset
                scheduler.at(base + offset - 15, stream, local,
                             sideband=host_sideband(port_mask=0b001) if stream == nm.PORT_HOST else 0)
                await scheduler.run()
                await env.cycles(160)
    await env.wait_sources()
    board = await env.check("bypass_meets_local_frame")
    calibration = {2290000, 2290001, 2290002}
    sent_to_a = [m for m in board.matched(nm.PORT_A) if rv.ident_of(m.expected.data) not in calibration]
    ring_out = [m for m in sent_to_a if m.expected.ingress == nm.PORT_B]
    local_out = [m for m in sent_to_a if m.expected.ingress in (nm.PORT_IL, nm.PORT_HOST)]
    assert len(ring_out) == number and len(local_out) == number, \
        "A sent %d ring and %d local frames of %d each" % (len(ring_out), len(local_out), number)
    await rv.check_empty(env)


# -----------------------------------------------------------------------------
# MAX_LEN written inside frames
# -----------------------------------------------------------------------------
def frame_outcome(board, ident):
    """Egresses that sent a frame good, and those that sent it bad."""
    good, bad = [], []
    for egress in range(4):
        for m in board.matched(egress):
            if rv.ident_of(m.expected.data) == ident:
                (bad if m.observed.bad else good).append(egress)
    return good, bad


@cocotb.test()
async def test_max_len_writes_inside_frames(dut):
    """MAX_LEN moved across a frame's length at offsets inside ring and interlink frames (4.3)."""
    env = TopEnv(dut, seed=204)
    await env.start()
    scheduler = rv.Scheduler(env)
    await scheduler.calibrate(nm.PORT_A, tf.hsr_frame(OTHER_NODE, PEER, 0, 0, 64, 2390000), 2390000)
    await scheduler.calibrate(nm.PORT_B, tf.hsr_frame(OTHER_NODE, PEER, 1, 1, 64, 2390002), 2390002)
    await scheduler.calibrate(nm.PORT_IL, tf.plain_frame(GROUP, FABRIC, 60, 2390001), None)
    size = 1000
    small = 900
    straddlers = {}
    number = 0
    for port in (nm.PORT_A, nm.PORT_IL):
        for before, after in ((1528, small), (small, 1528)):
            for offset in (1, 8, 24, 60, 120, 200, 240, 251):
                number += 1
                await env.write(rv.REG_MAX_LEN, before)
                await env.cycles(20)
                base = env.now() + 30
                ident = 2391000 + number
                if port == nm.PORT_A:
                    frame = tf.hsr_frame(GROUP, PEER, 600 + number, 0, size, ident)
                    entry = scheduler.at(base, nm.PORT_A, frame, ident)
                else:
                    entry = scheduler.at(base, nm.PORT_IL, tf.plain_frame(GROUP, FABRIC, size - 4, ident))

                # unrelated short frames on the other inputs, below either value, from a source of
                # their own so that their numbers leave the straddlers' window alone
                scheduler.at(base + 5, nm.PORT_B, tf.hsr_frame(GROUP, source_mac(61), 5000 + number, 1, 64,
                                                               2392000 + number),
                             2392000 + number)
                await scheduler.run()
                while env.now() < base + offset:
                    await env.cycles(1)
                await env.write(rv.REG_MAX_LEN, after)
                straddlers[ident] = {"port": port, "before": before, "after": after, "offset": offset,
                                     "write": len(env.writes) - 1, "entry": entry}
                await env.wait_sources()
                await env.cycles(300)
    await env.write(rv.REG_MAX_LEN, 1528)
    await env.drain()

    # The value each frame was handled with is read from whether any copy left good, and its write
    # is moved to the far side of the frame for the model. A copy handled with the other value then
    # shows as a scoreboard error.
    observed = env.observed()
    whole = set()
    for egress in range(4):
        for frame in observed[egress]:
            if not frame.bad and rv.ident_of(frame.data) in straddlers:
                whole.add(rv.ident_of(frame.data))
    env.collect()
    lines = []
    for ident, item in sorted(straddlers.items()):
        if item["port"] == nm.PORT_A:
            begin, end = item["entry"]["record"].start, item["entry"]["record"].end
        else:
            taken = [f for f in env.il.accepted if rv.ident_of(f.data) == ident]
            begin, end = taken[0].start, taken[0].end
        used = 1528 if ident in whole else small
        cycle, offset, value, strb = env.writes[item["write"]]
        moved = end + 2 if used == item["before"] else begin - 2
        env.writes[item["write"]] = (moved, offset, value, strb)
        lines.append("%s MAX_LEN %d -> %d at +%d: handled with %d" % (nm.PORT_NAMES[item["port"]], item["before"],
                                                                     item["after"], item["offset"], used))
    env.writes.sort(key=lambda write: write[0])
    for line in lines:
        env.log.info(line)
    board = await env.check("max_len_writes_inside_frames")
    for ident, item in straddlers.items():
        good, bad = frame_outcome(board, ident)
        if ident in whole:
            wanted = [nm.PORT_B, nm.PORT_IL] if item["port"] == nm.PORT_A else [nm.PORT_A, nm.PORT_B]
            assert sorted(good) == wanted and not bad, "frame %d left good on %s and bad on %s" % (ident, good, bad)
    await rv.check_empty(env)


# -----------------------------------------------------------------------------
# LSDU size one cell short
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_short_lsdu_same_outcome_any_decision_time(dut):
    """Ring frames one cell longer than their LSDU size states, decided before and after their end (3.7)."""
    env = TopEnv(dut, seed=205)
    await env.start()
    sizes = (113, 116, 120, 124, 128, 132, 140, 160, 300, 1522)
    wrong = {}
    number = 0
    for load in ("idle", "ring", "all"):
        if load in ("ring", "all"):
            for seq in range(len(sizes) * 6):
                ident = 2491000 + 100 * number + seq
                env.rings[nm.PORT_B].send(tf.hsr_frame(OTHER_NODE, source_mac(50), seq + 100 * number, 1, 64,
                                                       ident), ident=ident)
        if load == "all":
            for n in range(len(sizes) * 8):
                env.il.send(tf.plain_frame(GROUP, FABRIC, 60, 2492000 + number * 100 + n))
                env.host.send(tf.plain_frame(OTHER_NODE, env.own_mac, 60, 2493000 + number * 100 + n),
                              sideband=host_sideband(port_mask=0b100))
        for size in sizes:
            for good in (False, True):
                number += 1
                ident = 2494000 + number
                frame = tf.hsr_frame(GROUP, source_mac(60), number, 0, size, ident)
                if not good:
                    frame = short_lsdu(frame)
                record = env.rings[nm.PORT_A].send(frame, ident=ident)
                if not good:
                    wrong[ident] = (load, size, frame, record)
        await env.wait_sources(limit=60000)
        await env.cycles(200)

    # a forwarded copy that took the cut-through bypass is not charged and may leave whole and good
    def adjust(model, expected):
        for x in rv.mark_failed(expected, set(wrong)):
            if x.egress == nm.PORT_B:
                frame = wrong[rv.ident_of(x.data)][2]
                expected.append(nm.Expected(egress=x.egress, data=frame, required=False, ingress=x.ingress,
                                            klass=x.klass, order=x.order, ident=x.ident))
        rv.widen(model, nm.PORT_A, nm.CNT_UNIQUE, len(wrong), 0)

    # tshark would flag every bypassed copy, whose LSDU size is wrong on purpose
    board = await rv.check_with(env, "short_lsdu_same_outcome", adjust=adjust, tshark=False)
    forms = {}
    for ident, (load, size, _, record) in wrong.items():
        good, bad = frame_outcome(board, ident)
        late = [m.observed.start - record.start for m in board.matched(nm.PORT_B)
                if m.expected.ident == ident and not m.observed.bad
                and m.observed.start - record.start > LATENCY_LIMIT]
        assert good in ([], [nm.PORT_B]) and not late, \
            "frame of %d bytes under %s load left good on %s, %s cycles after its Start" % (size, load, good, late)
        form = ("whole through the bypass" if good else "bad") + " on %s" % [nm.PORT_NAMES[p] for p in good + bad]
        forms.setdefault(form, []).append((load, size))
    for form, cases in sorted(forms.items()):
        env.log.info("length errors %s: %d frames %s", form, len(cases), cases)
    counted = await env.read_counter(nm.PORT_A, rv.CNT_LENGTH_ERROR)
    assert counted == len(wrong), "LENGTH_ERROR of A reads %d, %d frames outgrew their LSDU size" % (
        counted, len(wrong))
    assert await env.read_counter(nm.PORT_B, rv.CNT_LENGTH_ERROR) == 0
    await rv.check_empty(env)


# -----------------------------------------------------------------------------
# Short stream frames back to back
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_short_stream_frames_back_to_back(dut):
    """60-byte frames back to back on the interlink and the host, both ring inputs at line rate."""
    env = TopEnv(dut, seed=206)
    await env.start()

    # each number three times on its own port: the first is forwarded, the repeats are suppressed,
    # so every ring frame is looked up and decided while the ring egresses keep room for the streams
    count = 150
    for port in (nm.PORT_A, nm.PORT_B):
        for n in range(count):
            seq = n // 3
            ident = 2591000 + port * 1000 + n
            env.rings[port].send(tf.hsr_frame(OTHER_NODE, source_mac(70 + port), seq, port, 64, ident), ident=ident)
    frames = 200
    for n in range(frames):
        env.il.send(tf.plain_frame(GROUP, FABRIC, 60, 2592000 + n))
        env.host.send(tf.plain_frame(OTHER_NODE, env.own_mac, 60, 2593000 + n),
                      sideband=host_sideband(port_mask=0b100, klass=n % 8))
    await rv.wait_taken(env, 40000)
    board = await env.check("short_stream_frames_back_to_back")
    il_out = [m for e in (nm.PORT_A, nm.PORT_B) for m in board.matched(e) if m.expected.ingress == nm.PORT_IL]
    host_out = [m for m in board.matched(nm.PORT_IL) if m.expected.ingress == nm.PORT_HOST]
    assert len(il_out) == 2 * frames and len(host_out) == frames, "%d interlink copies and %d host frames out" % (
        len(il_out), len(host_out))
    env.collect()
    starts = [f.start for f in env.host.accepted if f.start is not None]
    if len(starts) > 1:
        env.log.info("host frames taken every %.1f cycles on average", (starts[-1] - starts[0]) / (len(starts) - 1))
    await rv.check_empty(env)
