# =============================================================================
# test_switch_edges.py : tm_switch ring reserve, late decisions, host classes
# =============================================================================

import cocotb

import switch_model as sm
from switch_tb import Harness, make_frame, RING_GAP

RING_RESERVE = 6

# admission answers a ring decision 3 or 4 cycles after it arrives
ADMIT_LATE = 3


def reserve_in_use(frames, frame, stored):
    """Fewest and most cells of earlier stored frames of the same ingress that
    can still be undecided at the first beat of `frame`. A decision admitted
    within two cycles of that beat may fall on either side of it."""
    fewest = most = 0
    for other in frames:
        if other is frame:
            break
        if other.ingress != frame.ingress or not stored[other.index]:
            continue
        admitted = other.dec_at + ADMIT_LATE
        cells = sm.cells_of(len(other.data))
        if admitted > frame.sof_cycle + 2:
            fewest += cells
        if admitted >= frame.sof_cycle - 2:
            most += cells
    return fewest, most


@cocotb.test()
async def test_ring_reserve_used_up(dut):
    """Ring frames whose decisions come late use up their ingress reserve, so
    the next frame is stored empty and all its buffered copies are dropped,
    while the frames around it leave intact and every cell comes back."""
    h = Harness(dut, seed=31)
    await h.start()

    # ring A: two 3-cell frames fill the reserve, the third starts on it
    for n in range(5):
        h.queue(sm.PORT_A, make_frame(h.rng, 120), dest=0b0110, cls=n % 2, dec_delay=90 if n < 2 else 20,
                idle_before=10 if n == 3 else 0)

    # ring B: three 2-cell frames fill the reserve, the fourth starts on it
    for n in range(6):
        h.queue(sm.PORT_B, make_frame(h.rng, 60), dest=0b0101, cls=n % 2, dec_delay=75 if n < 3 else 20,
                idle_before=15 if n == 4 else 0)

    await h.run(6000)
    h.check("reserve used up", expect_no_drops=False)

    stored = {}
    empty = []
    for frame in h.model.frames:
        fewest, most = reserve_in_use(h.model.frames, frame, stored)
        assert (fewest < RING_RESERVE) == (most < RING_RESERVE), \
            "frame %d: a decision lands too close to its first beat" % frame.index
        stored[frame.index] = most < RING_RESERVE
        buffered = frame.fields["DEST"] & ~(1 << frame.ingress) & 0xF
        if stored[frame.index]:
            assert frame.dropped == 0, "frame %d stored but dropped at %x" % (frame.index, frame.dropped)
        else:
            empty.append(frame)
            assert frame.dropped == buffered, \
                "frame %d started on a used-up reserve, dropped at %x, want %x" % (frame.index, frame.dropped,
                                                                                  buffered)
    dut._log.info("reserve used up: frames %s started with no reserve left", [f.index for f in empty])
    assert {f.ingress for f in empty} == {sm.PORT_A, sm.PORT_B}, "the reserve was not used up on both rings"


@cocotb.test()
async def test_host_class_beside_backed_up_class(dut):
    """Egress A drains slowly while ring B fills its class 0 queue up to the
    limit. A host class 7 frame for A is taken at once and leaves A ahead of
    the class 0 backlog, and a host class 0 frame behind it waits until class
    0 at A can take a maximum frame again."""
    h = Harness(dut, seed=32)
    h.stream_valid_prob = [1.0, 1.0, 1.0, 1.0]
    h.ring_gap = [1200, 6]
    h.limit[0][0] = 160
    await h.start()

    # a lone frame first, so that egress A has shown its long gap before a chain
    h.queue(sm.PORT_B, make_frame(h.rng, 64), dest=0b0001, cls=0)
    backlog = [h.queue(sm.PORT_B, make_frame(h.rng, 1514), dest=0b0001, cls=0, idle_before=1300 if n == 0 else 0)
               for n in range(40)]
    top = h.queue(sm.PORT_HOST, make_frame(h.rng, 1514), dest=0b0001, cls=7, seq_new=False, idle_before=2900)
    low = h.queue(sm.PORT_HOST, make_frame(h.rng, 300), dest=0b0001, cls=0, seq_new=False)

    # egress A waits 1,200 cycles after each frame, so class 0 backs up
    offered = {}
    while h.busy():
        await h.step()
        cur = h.sending[sm.PORT_HOST]
        if cur is not None and cur[1] == 0:
            offered.setdefault(cur[0].index, h.cycle)
        if h.cycle > 200000:
            break
    # the backlog drains one frame per 1,600 cycles
    await h.run(200000, drain=3000)
    h.check("host class", expect_no_drops=False)

    rx = h.rx[0]
    order = [r["frame"] for r in rx]
    top_wait = top.sof_cycle - offered[top.index]
    low_wait = low.sof_cycle - offered[low.index]
    queued_after_top = sum(1 for f in order[order.index(top) + 1:] if f in backlog)
    dropped = sum(1 for f in backlog if f.dropped)
    dut._log.info("host class: class 7 first beat taken %d cycles after it was offered, class 0 after %d; "
                  "%d ring class 0 frames left A after the class 7 frame, %d were tail-dropped",
                  top_wait, low_wait, queued_after_top, dropped)
    assert dropped > 0, "class 0 at egress A never reached its limit"
    assert top_wait <= 40, "host class 7 frame held for %d cycles beside a backed-up class 0" % top_wait
    assert queued_after_top >= 2, "the class 7 frame did not overtake the class 0 backlog"
    assert low_wait > 1000, "host class 0 frame taken after %d cycles while class 0 was backed up" % low_wait


@cocotb.test()
async def test_raw_host_frame_beside_backed_up_ring(dut):
    """Egress B drains slowly while ring A fills it. A raw host frame whose
    port mask names ring A only is taken at once, and a raw host frame for
    both rings behind it waits until B can take a maximum frame again."""
    h = Harness(dut, seed=41)
    h.stream_valid_prob = [1.0, 1.0, 1.0, 1.0]
    h.ring_gap = [6, 1200]
    await h.start()

    # a lone frame first, so that egress B has shown its long gap before a chain
    h.queue(sm.PORT_A, make_frame(h.rng, 64), dest=0b0010, cls=0)
    backlog = [h.queue(sm.PORT_A, make_frame(h.rng, 1514), dest=0b0010, cls=0, idle_before=1300 if n == 0 else 0)
               for n in range(20)]
    solo = h.queue(sm.PORT_HOST, make_frame(h.rng, 600), dest=0b0001, cls=0, seq_new=False, idle_before=5400)
    both = h.queue(sm.PORT_HOST, make_frame(h.rng, 600), dest=0b0011, cls=0, seq_new=False)
    assert sm.host_reach(solo) == 0b001 and sm.host_reach(both) == 0b011

    offered = {}
    while h.busy():
        await h.step()
        cur = h.sending[sm.PORT_HOST]
        if cur is not None and cur[1] == 0:
            offered.setdefault(cur[0].index, h.cycle)
        if h.cycle > 100000:
            break
    await h.run(100000, drain=3000)
    h.check("raw host", expect_no_drops=False)

    solo_wait = solo.sof_cycle - offered[solo.index]
    both_wait = both.sof_cycle - offered[both.index]
    queued_b = sum(1 for f in backlog if f.sof_cycle < offered[solo.index]) - 1
    dut._log.info("raw host: A-only frame taken %d cycles after it was offered, A and B frame after %d; "
                  "%d ring frames had entered for B by then", solo_wait, both_wait, queued_b)
    assert queued_b > 3, "egress B was not backed up when the host frame came"
    assert solo_wait <= 40, "raw host frame for ring A held for %d cycles by egress B" % solo_wait
    assert both_wait > 1000, "raw host frame for both rings taken after %d cycles while B was backed up" % both_wait


# an idle ring egress takes a local first beat within this many cycles
IDLE_LOCAL_TAKE = 4


async def run_counting(h, ring, count, cycles=3000, drain=60):
    """Run until the traffic drains, counting the cycles in which the egress
    is committed to a local frame whose first beat is not offered."""
    egress = h.dut.g_eg[ring].u_egress
    quiet = 0
    for _ in range(cycles):
        await h.step()
        src = int(egress.src_reg.value)
        if src == 3 and int(egress.first_reg.value) and not int(egress.loc_valid.value):
            count[ring] += 1
        quiet = 0 if h.busy() else quiet + 1
        if quiet >= drain:
            return
    h.errors.append("traffic did not drain in %d cycles" % cycles)


def local_frame(rng, length):
    from switch_tb import LOCAL_DA
    return LOCAL_DA + bytes(rng.randrange(256) for _ in range(length - 6))


@cocotb.test()
async def test_local_first_beat_withdrawn(dut):
    """A local first beat offered for 1 to 3 cycles, at an idle ring egress and
    at the cycles around the end of a forwarded frame, is either taken and
    the frame sent whole or withdrawn with nothing sent, and the ring frames
    queued behind every withdrawal still leave."""
    h = Harness(dut, seed=47)
    await h.start()
    offered = [[], []]
    idle_cases = []
    gone_after_commit = [0, 0]

    for ring in range(2):
        other = 1 - ring

        # idle egress: a beat held for one cycle is never taken, two or more are
        for hold in range(1, 6):
            data = local_frame(h.rng, 64 + hold)
            h.offer_local(ring, data, h.cycle + 2, hold)
            offered[ring].append(data)
            idle_cases.append((ring, hold, data))
            for _ in range(3):
                h.queue(other, make_frame(h.rng, 80), dest=0b0100 | (1 << ring), idle_before=20)
            await run_counting(h, ring, gone_after_commit)

        # busy egress: the beat appears and goes around the forwarded frame's last beat
        for offset in range(10, 22):
            for hold in range(1, 4):
                h.queue(other, make_frame(h.rng, 64), dest=0b0100 | (1 << ring), idle_before=20)
                for _ in range(400):
                    await h.step()
                    if h.rx_cur[ring] is not None:
                        break
                data = local_frame(h.rng, 70)
                h.offer_local(ring, data, h.cycle + offset, hold)
                offered[ring].append(data)
                h.queue(other, make_frame(h.rng, 100), dest=0b0100 | (1 << ring), idle_before=30)
                await run_counting(h, ring, gone_after_commit)

    h.check("local first beat withdrawn")
    for ring in range(2):
        sent = set(h.local_sent[ring])
        gone = set(h.local_withdrawn[ring])
        assert not sent & gone, "ring %d: a withdrawn local frame was also sent" % ring
        assert sent | gone == set(offered[ring]), "ring %d: local frames neither sent nor withdrawn" % ring
        dut._log.info("ring %d: %d local frames sent, %d withdrawn", ring, len(sent), len(gone))
        assert gone and len(sent) > 3, "ring %d: withdrawals not exercised on both sides" % ring
        assert gone_after_commit[ring], "ring %d: no first beat withdrawn after the egress committed" % ring
    for ring, hold, data in idle_cases:
        if hold == 1:
            assert data in h.local_withdrawn[ring], "ring %d: one-cycle first beat taken at an idle egress" % ring
        elif hold >= IDLE_LOCAL_TAKE:
            assert data in h.local_sent[ring], "ring %d: %d-cycle first beat not taken at an idle egress" % (ring,
                                                                                                        hold)


# ring to ring on the bypass, decision to first beat (section 5)
BYPASS_LATENCY = 3


@cocotb.test()
async def test_bypass_back_to_back_min_gap(dut):
    """Ring frames of one ingress at the minimum gap to an idle egress all
    leave on the bypass, each at the latency of a lone bypassed frame."""
    h = Harness(dut, seed=53)
    h.dec_delay = 18
    await h.start()
    lone = []
    streams = []
    chained = [0, 0]
    for ingress in (sm.PORT_A, sm.PORT_B):
        dest = 1 << (1 - ingress)
        lone.append(h.queue(ingress, make_frame(h.rng, 64), dest=dest, idle_before=10))
        await h.run(2000, drain=60)
        frames = []
        for n in range(40):
            length = h.rng.choice((64, 72, 100, 141, 141, 256, 600, 1518)) if n % 3 else 141
            frames.append(h.queue(ingress, make_frame(h.rng, length), dest=dest))
        streams.append(frames)
        egress = h.dut.g_eg[1 - ingress].u_egress
        quiet = 0
        for _ in range(30000):
            await h.step()
            chained[ingress] += int(egress.chain_now.value)
            quiet = 0 if h.busy() else quiet + 1
            if quiet >= 60:
                break
    # decisions alternately early and late, so a frame is often decided while
    # the one ahead of it still leaves and must be taken on behind it
    mixed = []
    for ingress in (sm.PORT_A, sm.PORT_B):
        dest = 1 << (1 - ingress)
        frames = []
        for n in range(40):
            length = h.rng.choice((64, 100, 141, 256, 600))
            frames.append(h.queue(ingress, make_frame(h.rng, length), dest=dest, dec_delay=12 if n % 2 else 24,
                                  idle_before=200 if n == 0 else 0))
        mixed.append(frames)
        egress = h.dut.g_eg[1 - ingress].u_egress
        quiet = 0
        for _ in range(30000):
            await h.step()
            chained[ingress] += int(egress.chain_now.value)
            quiet = 0 if h.busy() else quiet + 1
            if quiet >= 60:
                break
    h.check("back-to-back bypass")

    starts = {}
    for e in range(2):
        for rx in h.rx[e]:
            starts[rx["frame"].index] = rx["start"]
    for frame in lone:
        assert starts[frame.index] - frame.dec_at == BYPASS_LATENCY, \
            "lone frame %d left %d cycles after its decision" % (frame.index, starts[frame.index] - frame.dec_at)
    for frame, frames in zip(lone, streams):
        want = starts[frame.index] - frame.sof_cycle
        got = [starts[f.index] - f.sof_cycle for f in frames]
        dut._log.info("ingress %d: lone frame %d cycles, stream %d to %d", frame.ingress, want, min(got), max(got))
        late = [(f.index, len(f.data), g) for f, g in zip(frames, got) if g != want]
        assert not late, "frames off the bypass latency %d: %s" % (want, late[:8])
        dut._log.info("ingress %d: %d frames taken on across a frame boundary", frame.ingress,
                      chained[frame.ingress])
        assert chained[frame.ingress] > 0, "no frame was taken on behind a bypassed frame"

    # on the bypass a frame leaves 3 cycles after its decision, or behind the
    # frame ahead of it and the MAC's gap, whichever is later
    ends = {}
    for e in range(2):
        for rx in h.rx[e]:
            ends[rx["frame"].index] = rx["end"]
    for frames in mixed:
        off = []
        for prev, frame in zip([None] + frames[:-1], frames):
            want = frame.dec_at + BYPASS_LATENCY
            if prev is not None:
                want = max(want, ends[prev.index] + RING_GAP + 1)
            if starts[frame.index] != want:
                off.append((frame.index, starts[frame.index] - want))
        assert not off, "frames off the bypass: %s" % off[:8]


async def run_counting_chains(h, egress, cycles):
    """Run until the traffic drains and count the frames chained at `egress`."""
    unit = h.dut.g_eg[egress].u_egress
    chained = 0
    quiet = 0
    for _ in range(cycles):
        await h.step()
        chained += int(unit.chain_now.value)
        quiet = 0 if h.busy() else quiet + 1
        if quiet >= 400:
            break
    return chained


@cocotb.test()
async def test_bypass_burst_faster_than_egress(dut):
    """Bursts of 64 frames from ring A to B whose gaps are one cycle shorter
    than egress B's, so the bypass read falls behind the ring by a word a
    frame. A lone frame ahead of each burst lets egress B show its gap. The
    chain ends before the head FIFO fills, the rest of the burst goes
    through the buffer, and every frame leaves B whole and good."""
    for label, sizes, seed in (("long", (1400, 1517), 61), ("mixed", (60, 1000), 62)):
        h = Harness(dut, seed=seed)
        h.ring_gap = [RING_GAP - 1, RING_GAP]
        h.dec_delay = 12
        await h.start()
        frames = [h.queue(sm.PORT_A, make_frame(h.rng, 64), dest=0b0010)]
        frames += [h.queue(sm.PORT_A, make_frame(h.rng, h.rng.randint(*sizes)), dest=0b0010,
                           idle_before=100 if n == 0 else 0) for n in range(64)]
        chained = await run_counting_chains(h, 1, 200000)
        h.check("%s burst" % label)
        lag = [r["start"] - r["frame"].sof_cycle for r in h.rx[1]]
        dut._log.info("%s burst: %d frames chained, latency %d to %d cycles", label, chained, min(lag), max(lag))
        assert len(h.rx[1]) == len(frames)
        assert all(r["status"] == 0 for r in h.rx[1]), "a frame of the burst left bad"
        assert chained > 0, "no frame was chained, so the lag was never tested"


@cocotb.test()
async def test_bypass_trains_from_reset(dut):
    """The first traffic after reset: both rings start a train at the minimum
    gap in the same cycle, each bound for the other ring. Every frame of
    both trains leaves at the latency of the first frame of its ingress."""
    h = Harness(dut, seed=63)
    h.dec_delay = 18
    await h.start()
    wires = {sm.PORT_A: (525, 502, 586, 576, 411, 585, 500, 450),
             sm.PORT_B: (577, 559, 420, 511, 579, 531, 480, 520)}
    trains = {p: [h.queue(p, make_frame(h.rng, wire - 4), dest=1 << (1 - p)) for wire in sizes]
              for p, sizes in wires.items()}
    await h.run(20000)
    h.check("trains from reset")
    starts = {r["frame"].index: r["start"] for e in range(2) for r in h.rx[e]}
    for p, frames in trains.items():
        assert frames[0].sof_cycle == trains[sm.PORT_A][0].sof_cycle, "trains not started together"
        got = [starts[f.index] - f.sof_cycle for f in frames]
        dut._log.info("ingress %d: latency %s cycles", p, got)
        assert all(g == got[0] for g in got), "ingress %d left the bypass: %s" % (p, got)
