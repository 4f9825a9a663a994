# =============================================================================
# test_switch.py : tm_switch unit tests
# =============================================================================

import cocotb

import switch_model as sm
from switch_tb import Harness, check_drr_shares, make_frame, val


@cocotb.test()
async def test_basic_paths(dut):
    h = Harness(dut, seed=1)
    await h.start()
    for length in (60, 64, 100, 200):
        h.queue(sm.PORT_A, make_frame(h.rng, length), dest=0b0110)
    await h.run(3000)
    h.check("basic")


def random_traffic(h, count, lengths=(60, 1514), ports=(0, 1, 2, 3), holds=True, classes=8, bad=0.0):
    rng = h.rng
    for _ in range(count):
        p = rng.choice(ports)
        length = rng.randint(*lengths)
        cls = rng.randrange(classes)
        if p < 2:
            other = 1 - p
            dest = (1 << other) * rng.choice((0, 1, 1, 1)) | (1 << sm.PORT_IL) * rng.choice((0, 1)) \
                | (1 << sm.PORT_HOST) * rng.choice((0, 0, 0, 1))
            hold = holds and bool(dest >> sm.PORT_IL & 1) and rng.random() < 0.3
            status = sm_bad(rng, bad)
            h.queue(p, make_frame(rng, length), dest=dest, cls=cls, hold=hold, settle_ok=rng.randrange(2),
                    settle_delay=rng.randint(0, 60), status=status, known_len=rng.random() < 0.8,
                    meta=int(dest >> 3 & 1))
        else:
            if p == sm.PORT_IL:
                dest = 0b0011
            else:
                dest = rng.choice((0b0011, 0b0001, 0b0010, 0b0100, 0b0111))
            status = 8 if rng.random() < bad else 0
            h.queue(p, make_frame(rng, length), dest=dest, cls=cls, status=status,
                    seq_new=(p == sm.PORT_IL or dest == 0b0011))


def sm_bad(rng, bad):
    return rng.choice((1, 2, 8, 16)) if rng.random() < bad else 0


@cocotb.test()
async def test_random_all_ports(dut):
    h = Harness(dut, seed=7)
    await h.start()
    random_traffic(h, 90, bad=0.1)
    await h.run(60000)
    h.check("random")


def wire(size):
    """Frame bytes without FCS for a frame of `size` bytes on the wire."""
    return size - 4


@cocotb.test()
async def test_init_then_first_cycle_frames(dut):
    """init_done within 4,096 cycles, then frames in the first cycle after it."""
    h = Harness(dut, seed=11)
    await h.start(wait_init=False)
    await h.wait_init()
    dut._log.info("init_done %d cycles after reset", h.init_cycles)
    assert h.init_cycles <= 4096, "init took %d cycles" % h.init_cycles
    h.queue(sm.PORT_A, make_frame(h.rng, 200), dest=0b0110)
    h.queue(sm.PORT_IL, make_frame(h.rng, 120), dest=0b0011)
    h.queue(sm.PORT_HOST, make_frame(h.rng, 90), dest=0b0100, seq_new=False)
    h.drive()
    await h.run(3000)
    h.check("first cycle")
    first = [f.sof_cycle for f in h.model.frames[:1]]
    assert first[0] == 1, "ring frame started at cycle %d after init" % first[0]


@cocotb.test()
async def test_latency_figures(dut):
    """Decision to first egress beat, bypass and through the buffer."""
    h = Harness(dut, seed=12)
    h.ready_prob = [1.0, 1.0, 1.0, 1.0]
    await h.start()
    # eight start phases against the 8-cycle slot schedule, for each length
    for length in (60, 200, 1514):
        for phase in range(8):
            h.queue(sm.PORT_A, make_frame(h.rng, length), dest=0b0110, idle_before=150 + phase)
    await h.run(20000)
    h.check("latency")
    bypass = []
    buffered = []
    for e in (0, 1, 2):
        for rx in h.rx[e]:
            frame = rx["frame"]
            delay = rx["start"] - frame.dec_at
            (bypass if e < 2 else buffered).append(delay)
    dut._log.info("decision to first beat: bypass %d to %d, buffer to interlink %d to %d cycles",
                  min(bypass), max(bypass), min(buffered), max(buffered))
    assert max(bypass) <= 3, "bypass latency %s" % bypass
    assert max(buffered) <= 14, "buffer latency %s" % buffered


@cocotb.test()
async def test_finding1_line_rate_busy_egress(dut):
    """Back-to-back 64, 65, 127 and 1,522-byte frames from A through a busy
    egress B leave with no loss and no bubble beyond the MAC gap."""
    h = Harness(dut, seed=13)
    await h.start()
    # a long interlink frame keeps egress B busy while the ring burst starts
    h.queue(sm.PORT_IL, make_frame(h.rng, 1500), dest=0b0010)
    first = True
    for size in (64, 65, 127, 1522):
        for _ in range(8 if size < 1000 else 3):
            h.queue(sm.PORT_A, make_frame(h.rng, wire(size)), dest=0b0010, idle_before=400 if first else 0)
            first = False
    await h.run(12000)
    h.check("finding 1")
    rx = h.rx[1]
    bubbles = 0
    waited = 0
    for before, after in zip(rx, rx[1:]):
        gap = after["start"] - before["end"] - 1 - h.ring_gap[1]
        # a frame decided well before the previous one ended was waiting in the queue
        if after["frame"].dec_at + 12 <= before["end"]:
            waited += 1
            bubbles += gap
    bypassed = sum(1 for r in rx if r["start"] - r["frame"].dec_at <= 3)
    dut._log.info("finding 1: %d frames, %d by the bypass, %d queued, %d bubble cycles", len(rx), bypassed, waited, bubbles)
    assert bubbles == 0, "egress B left %d idle cycles between queued frames" % bubbles
    assert waited >= len(rx) // 2, "too few frames found the egress busy"
    assert bypassed < len(rx), "the egress was never busy"


@cocotb.test()
async def test_finding6_top_class_behind_lower(dut):
    """A top-class frame behind saturating 1,522-byte class 0 traffic, with
    local frames due, waits at most one lower frame plus the local frames'
    place below it."""
    h = Harness(dut, seed=14)
    await h.start()
    for i in range(8):
        h.queue(sm.PORT_B, make_frame(h.rng, wire(1522)), dest=0b0001, cls=0)
    for i in range(14):
        h.queue(sm.PORT_IL, make_frame(h.rng, wire(1522)), dest=0b0001, cls=0, seq_new=True)
    top = []
    for i in range(6):
        top.append(h.queue(sm.PORT_B, make_frame(h.rng, wire(128)), dest=0b0001, cls=7, idle_before=67 * i))
        h.queue(sm.PORT_B, make_frame(h.rng, wire(1522)), dest=0b0001, cls=0)
        h.queue(sm.PORT_B, make_frame(h.rng, wire(1522)), dest=0b0001, cls=0)
    for _ in range(12):
        h.queue_local(0, sm_local(h.rng, 68))
    await h.run(40000)
    h.check("finding 6", conservation=True)
    waits = []
    for rx in h.rx[0]:
        if rx["frame"] in top:
            waits.append(rx["start"] - rx["frame"].dec_at)
    dut._log.info("finding 6: top-class decision to first beat %s cycles", waits)
    assert len(waits) == len(top)
    assert max(waits) <= 386 + 12, "top-class wait %s" % waits


def sm_local(rng, length):
    from switch_tb import LOCAL_DA
    return LOCAL_DA + bytes(rng.randrange(256) for _ in range(length - 6))


@cocotb.test()
async def test_finding11_interlink_full_rate(dut):
    """Interlink frames at the full frame rate with ring egress A saturated by
    ring B: no interlink frame is lost, ring forwarding keeps its share."""
    h = Harness(dut, seed=15)
    h.stream_valid_prob = [1.0, 1.0, 1.0, 1.0]
    await h.start()
    for i in range(60):
        h.queue(sm.PORT_IL, make_frame(h.rng, 60), dest=0b0011, cls=0)
    for i in range(40):
        h.queue(sm.PORT_B, make_frame(h.rng, 200), dest=0b0001, cls=1)
    await h.run(20000)
    h.check("finding 11", expect_no_drops=False)
    il_lost = [f for f in h.model.frames if f.ingress == sm.PORT_IL and f.dropped]
    assert not il_lost, "interlink frames tail-dropped"
    ring_bytes = sum(len(r["data"]) for r in h.rx[0] if r["frame"].ingress == sm.PORT_B)
    il_bytes = sum(len(r["data"]) for r in h.rx[0] if r["frame"].ingress == sm.PORT_IL)
    dut._log.info("finding 11: egress A carried %d ring and %d interlink bytes", ring_bytes, il_bytes)
    assert ring_bytes >= 0.4 * (ring_bytes + il_bytes)


@cocotb.test()
async def test_finding12_ptp_prefix_cut_through(dut):
    """PTP frames with the timestamp prefix cut through from the buffer of a
    busy ring egress: no underrun, timestamps presented on the first beat."""
    h = Harness(dut, seed=16)
    await h.start()
    # a local frame sent just before each PTP frame's decision keeps egress B
    # busy, so the PTP frame is read from the buffer while it still arrives
    for size in (64, 90, 200, 700, 1522, 300, 1000):
        frame = h.queue(sm.PORT_A, make_frame(h.rng, wire(size), etype=0x88F7), dest=0b1110, cls=0, meta=1,
                        ptp=1, idle_before=60)
        frame.local_after_sof = (1, sm_local(h.rng, 68), 20)
    await h.run(12000)
    h.check("finding 12")
    cut = [r for r in h.rx[1] if r["frame"].ingress == sm.PORT_A and r["start"] < r["frame"].eof_cycle
           and r["start"] - r["frame"].dec_at > 3]
    dut._log.info("finding 12: %d of %d PTP frames left egress B from the buffer before their ingress ended",
                  len(cut), len(h.rx[1]))
    assert len(cut) >= 4, "too few PTP frames were cut through from the buffer"


@cocotb.test()
async def test_strict_and_drr_shares(dut):
    """Rings A (class 0) and B (class 1) overload the interlink egress: DRR
    with quanta 3:1 splits the bytes 3:1, and strict class 5 waits at most
    one frame."""
    h = Harness(dut, seed=17)
    h.ready_prob = [1.0, 1.0, 1.0, 1.0]
    h.quanta = [3000, 1000] + [1528] * 6
    h.strict = [3, 3, 3, 3]
    await h.start()
    for i in range(24):
        h.queue(sm.PORT_A, make_frame(h.rng, 1000), dest=0b0100, cls=0)
        h.queue(sm.PORT_B, make_frame(h.rng, 1000), dest=0b0100, cls=1)
        if i % 6 == 5:
            h.queue(sm.PORT_B, make_frame(h.rng, 300), dest=0b0100, cls=5)
    await h.run(30000)
    h.check("shares")
    out = h.rx[2]
    check_drr_shares(dut._log, out, h.quanta)
    for r in out:
        if r["frame"].fields["CLASS"] == 5:
            wait = r["start"] - r["frame"].dec_at
            assert wait <= 256 + 12, "strict frame waited %d" % wait


@cocotb.test()
async def test_tail_drop_and_top_reservation(dut):
    """Ring traffic overloads the interlink egress: class 0 is tail-dropped at
    its limit and counted, class 7 keeps its reservation and loses nothing."""
    h = Harness(dut, seed=18)
    h.ready_prob = [1.0, 1.0, 0.3, 1.0]
    h.limit[2][0] = 120
    await h.start()
    for i in range(30):
        for p in (0, 1):
            cls = 7 if i % 5 == 0 else 0
            h.queue(p, make_frame(h.rng, 600), dest=0b0100, cls=cls)
    await h.run(40000)
    h.check("tail drop", expect_no_drops=False)
    dropped0 = sum(1 for f in h.model.frames if f.dropped and f.fields["CLASS"] == 0)
    dropped7 = sum(1 for f in h.model.frames if f.dropped and f.fields["CLASS"] == 7)
    dut._log.info("tail drop: class 0 %d dropped, class 7 %d dropped, counters %s", dropped0, dropped7, h.tail_drops[2])
    assert dropped0 > 0, "no tail drop under overload"
    assert dropped7 == 0, "top class lost frames"
    assert h.tail_drops[2][0] == dropped0


@cocotb.test()
async def test_holds_settled_early_and_late(dut):
    """Held interlink copies: settled before, during and long after they
    reach the head of a backpressured interlink queue."""
    h = Harness(dut, seed=19)
    h.ready_prob = [1.0, 1.0, 0.2, 1.0]
    await h.start()
    for i in range(24):
        p = i % 2
        h.queue(p, make_frame(h.rng, h.rng.choice((60, 300, 1000))), dest=0b0100 | (1 << (1 - p)),
                cls=i % 3, hold=True, settle_ok=h.rng.randrange(2), settle_delay=h.rng.choice((0, 5, 40, 400)))
    await h.run(30000)
    h.check("holds")


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset with frames everywhere, then traffic from the first cycle after
    initialization; every cell is back after it drains."""
    h = Harness(dut, seed=20)
    await h.start()
    random_traffic(h, 30)
    for _ in range(1500):
        await h.step()
    dut.rst.value = 1
    h.rx_cur = [None] * 4
    h.in_reset = True
    await h.step()
    await h.step()
    dut.rst.value = 0
    h.in_reset = False
    h.model = sm.SwitchModel()
    h.reset_state()
    h.drive_idle()
    h.init_cycles = 0
    await h.wait_init()
    random_traffic(h, 20)
    h.drive()
    await h.run(30000)
    h.check("after reset")


@cocotb.test()
async def test_interlink_held_by_saturated_rings(dut):
    """Rings A and B forward to each other at line rate while the interlink
    offers 60-byte frames at full rate to both ring egresses: no ring frame is
    dropped, the interlink is held off, and every interlink frame leaves."""
    h = Harness(dut, seed=21)
    h.stream_valid_prob = [1.0, 1.0, 1.0, 1.0]
    await h.start()
    rings = []
    for _ in range(600):
        rings.append(h.queue(sm.PORT_A, make_frame(h.rng, wire(64)), dest=0b0010, cls=0))
        rings.append(h.queue(sm.PORT_B, make_frame(h.rng, wire(64)), dest=0b0001, cls=0))
    for _ in range(600):
        h.queue(sm.PORT_IL, make_frame(h.rng, 60), dest=0b0011, cls=0)

    # first beats of the interlink refused while the rings run
    held = 0
    while any(h.pending[p] or h.sending[p] is not None for p in (sm.PORT_A, sm.PORT_B)):
        await h.step()
        offered = val(dut.s_in_valid) & val(dut.s_in_sof) & ~val(dut.s_in_ready)
        held += offered >> sm.PORT_IL & 1
    await h.run(60000)
    h.check("interlink held")
    waits = [r["start"] - r["frame"].dec_at for e in (0, 1) for r in h.rx[e] if r["frame"].ingress < 2]
    dut._log.info("interlink held: first beat refused for %d cycles while the rings ran, ring frames waited "
                  "at most %d cycles at their egress", held, max(waits))
    assert held > 5000, "interlink was not held off while the rings were saturated"
    assert len(waits) == len(rings)


@cocotb.test()
async def test_stream_past_small_class_limit(dut):
    """Ring B class 0 limited to 4 cells: host class 7 frames and interlink
    frames bound for B are taken while that queue is empty and while it is
    full, and only ring class 0 frames are tail-dropped there."""
    h = Harness(dut, seed=22)
    h.stream_valid_prob = [1.0, 1.0, 1.0, 1.0]
    h.limit[1][0] = 4
    await h.start()
    host = [h.queue(sm.PORT_HOST, make_frame(h.rng, 1514), dest=0b0010, cls=7, seq_new=False) for _ in range(10)]
    for _ in range(8):
        h.queue(sm.PORT_IL, make_frame(h.rng, 200), dest=0b0011, cls=3, idle_before=300)
    for n in range(30):
        h.queue(sm.PORT_A, make_frame(h.rng, wire(64)), dest=0b0010, cls=0, idle_before=1000 if n == 0 else 0)
    await h.run(30000)
    h.check("small limit", expect_no_drops=False)
    taken = getattr(host[0], "sof_cycle", None)
    dut._log.info("small limit: first host beat taken at cycle %s, ring class 0 drops %d", taken,
                  h.tail_drops[1][0])
    assert taken is not None and taken < 200, "first host frame taken at cycle %s" % taken
    dropped = [f for f in h.model.frames if f.dropped]
    assert all(f.ingress == sm.PORT_A and f.fields["CLASS"] == 0 for f in dropped)
    assert h.tail_drops[1][0] == len(dropped) > 0


@cocotb.test()
async def test_stream_first_beat_held_outside(dut):
    """Ring A fills ring B at line rate with maximum frames while the
    interlink and the host hold each first beat outside until the switch
    grants it: every first beat waits for its grant, and every frame taken is
    taken at one beat a cycle, whatever the ring traffic does."""
    h = Harness(dut, seed=23)
    h.stream_valid_prob = [1.0, 1.0, 1.0, 1.0]
    h.start_wait = [False, False, True, True]
    await h.start()
    for _ in range(24):
        h.queue(sm.PORT_A, make_frame(h.rng, wire(1522)), dest=0b0010, cls=0)
    il = [h.queue(sm.PORT_IL, make_frame(h.rng, size), dest=0b0011, cls=0)
          for size in (1514, 1514, 1514, 1514, 600, 1514, 200, 1514)]
    host = [h.queue(sm.PORT_HOST, make_frame(h.rng, size), dest=0b0010, cls=0, seq_new=False)
            for size in (1514, 1514, 60, 1514)]
    await h.run(40000)
    h.check("first beat held outside")
    stalls = []
    for frame in il + host:
        beats = (len(frame.data) + 3) // 4
        taken = frame.eof_cycle - frame.sof_cycle + 1
        if taken > beats:
            stalls.append((frame.ingress, len(frame.data), frame.sof_cycle, taken - beats))
    dut._log.info("first beat held outside: start requests held %d cycles on the interlink, %d on the host",
                  h.start_held[sm.PORT_IL], h.start_held[sm.PORT_HOST])
    assert h.start_held[sm.PORT_IL] > 2000, "interlink was not held off at its first beat"
    assert not stalls, "frames stalled inside (ingress, bytes, first beat, cycles): %s" % stalls
