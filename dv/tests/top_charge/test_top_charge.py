# =============================================================================
# test_top_charge.py : buffer charge, LSDU size, BUF_FREE and host admission
# =============================================================================
import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import node_model as nm
import switch_model as sm
import tm_topframes as tf
from tm_env import TopEnv
from tm_fabric import host_sideband

PEER = bytes.fromhex("02BB00000071")
OTHER_NODE = bytes.fromhex("02CC00000003")
FABRIC = bytes.fromhex("02EE000000E0")
GROUP = "01:00:5e:00:00:01"
HOST_FRAME = 1514


def queue_offset(egress, klass):
    return 0x0100 + 0x20 * egress + 4 * klass


async def busy_egress_b(env, count, ident_base, size=HOST_FRAME):
    """Queue host frames for B and wait until the first is on the wire, so B is not idle."""
    side = host_sideband(port_mask=0b010, klass=0)
    for n in range(count):
        env.host.send(tf.plain_frame(OTHER_NODE, env.own_mac, size, ident_base + n), sideband=side)
    dut = env.dut
    for _ in range(4000):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.xgmii_b_txc.value) != 0xF:
            break
    else:
        raise AssertionError("stimulus: host frames never reached ring B")
    await RisingEdge(dut.clk)


async def check_buffer_empty(env, label):
    """After a drain the free count is the model's idle figure, and a second read restarts the low-water mark."""
    idle = env.model.read(nm.REG["BUF_FREE"])
    now, fewest = await env.read_buf_free()
    env.log.info("%s: BUF_FREE now %d, fewest %d since the last read (peak %d cells)"
                 % (label, now, fewest, sm.NCELL - fewest))
    assert now == idle & 0xFFF, "%s: BUF_FREE reads %d free cells after the drain, model %d" % (
        label, now, idle & 0xFFF)
    assert fewest <= now, "%s: low-water mark %d above the free count %d" % (label, fewest, now)
    again = await env.read_buf_free()
    assert again == (idle & 0xFFF, idle >> 16), "%s: second read %s, model %s" % (
        label, again, (idle & 0xFFF, idle >> 16))
    return fewest


# -----------------------------------------------------------------------------
# LSDU size
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_lsdu_one_cell_short(dut):
    """A frame longer than its LSDU size fails: buffered copies are cut or discarded, never sent good."""
    env = TopEnv(dut, seed=51)
    await env.start()
    size = 1000
    ident = 640000

    def short(seq, cells=1, extra=0):
        frame = tf.hsr_frame(GROUP, PEER, seq, 0, size, ident + seq)
        return tf.with_lsdu(frame, tf.true_lsdu(frame) - sm.CELL_BYTES * cells - extra)

    # B busy with a short host frame: the copy is buffered and starts before the frame ends
    await busy_egress_b(env, 1, 641000, size=300)
    env.rings[nm.PORT_A].send(short(40), ident=("started", 40))
    await env.wait_sources()
    await env.cycles(1500)

    # the other copy, intact, follows on B and is delivered and forwarded
    env.rings[nm.PORT_B].send(tf.hsr_frame(GROUP, PEER, 40, 1, size, ident + 40), ident=("copy", 40))
    await env.wait_sources()
    await env.cycles(500)

    # idle B, where the forward copy may take the bypass
    env.rings[nm.PORT_A].send(short(41), ident=("idle", 41))
    await env.wait_sources()
    await env.cycles(500)

    # B busy past the end of the frame: the queued copy is discarded
    await busy_egress_b(env, 2, 641100)
    env.rings[nm.PORT_A].send(short(42), ident=("queued", 42))
    await env.wait_sources()

    board = await env.check("lsdu_one_cell_short")

    def seen(egress, name):
        return [m.observed for m in board.matched(egress)
                if isinstance(m.expected.ident, tuple) and m.expected.ident[0] == name]

    assert [o.stomped for o in seen(nm.PORT_B, "started")] == [True], "copy sent from the buffer not stomped"
    assert not seen(nm.PORT_B, "queued"), "copy queued past the end of its frame was sent"
    for name in ("started", "idle", "queued"):
        assert [o.bad for o in seen(nm.PORT_IL, name)] == [True], "interlink copy of %s not cut" % name
    errors = await env.read_counter(nm.PORT_A, nm.CNT_LENGTH_ERROR)
    path = [o.stomped for o in seen(nm.PORT_B, "idle")]
    env.log.info("LENGTH_ERROR of A reads %d; idle-egress copy %s", errors,
                 "stomped" if path and path[0] else "whole" if path else "not sent")
    await check_buffer_empty(env, "lsdu_one_cell_short")


@cocotb.test()
async def test_lsdu_short_within_cells(dut):
    """A frame a few bytes longer than its LSDU size, inside its charged cells, is a length error too."""
    env = TopEnv(dut, seed=57)
    await env.start()
    for number, (size, extra) in enumerate(((1000, 3), (300, 1), (128, 10))):
        frame = tf.hsr_frame(GROUP, PEER, 50 + number, 0, size, 647000 + number)
        env.rings[nm.PORT_A].send(tf.with_lsdu(frame, tf.true_lsdu(frame) - extra), ident=("within", number))
        await env.wait_sources()
        await env.cycles(600)
    board = await env.check("lsdu_short_within_cells")
    delivered = [m.observed.bad for m in board.matched(nm.PORT_IL)]
    env.log.info("interlink copies bad: %s", delivered)
    assert env.model.counter_range(nm.PORT_A, nm.CNT_LENGTH_ERROR).low == 3, "stimulus: the model sees no length error"
    await check_buffer_empty(env, "lsdu_short_within_cells")


@cocotb.test()
async def test_lsdu_too_large(dut):
    """Frames shorter than their LSDU size are sent whole on every port and counted as no error."""
    env = TopEnv(dut, seed=52)
    await env.start()
    cases = [(700, 1400), (200, 1000), (1000, 4000)]
    await busy_egress_b(env, 1, 642000)
    for number, (size, lsdu) in enumerate(cases):
        frame = tf.with_lsdu(tf.hsr_frame(GROUP, PEER, 60 + number, 0, size, 643000 + number), lsdu)
        env.rings[nm.PORT_A].send(frame, ident=("large", number))
    await env.wait_sources()
    board = await env.check("lsdu_too_large")
    whole = [m for m in board.matched(nm.PORT_IL)
             if isinstance(m.expected.ident, tuple) and m.expected.ident[0] == "large" and not m.observed.bad]
    assert len(whole) == len(cases)
    await check_buffer_empty(env, "lsdu_too_large")


@cocotb.test()
async def test_lsdu_zero(dut):
    """LSDU size 0 states no length, so the frame is charged as a maximum frame."""
    env = TopEnv(dut, seed=53)
    await env.start()
    size = 700
    limit = sm.cells_of(1528 - 4) - 1

    # with the default limits both are sent whole
    for number in range(2):
        frame = tf.hsr_frame(GROUP, PEER, 80 + number, 0, size, 644000 + number)
        if number:
            frame = tf.with_lsdu(frame, 0)
        env.rings[nm.PORT_A].send(frame, ident=("open", number))
        await env.wait_sources()
        await env.cycles(600)

    # an interlink queue one cell short of a maximum frame takes the true frame only
    await env.write(queue_offset(nm.PORT_IL, 0), limit << 16)
    for number in range(2):
        frame = tf.hsr_frame(GROUP, PEER, 90 + number, 0, size, 645000 + number)
        if number:
            frame = tf.with_lsdu(frame, 0)
        env.rings[nm.PORT_A].send(frame, ident=("limited", number))
        await env.wait_sources()
        await env.cycles(600)
    board = await env.check("lsdu_zero")
    delivered = sorted(m.expected.ident for m in board.matched(nm.PORT_IL))
    env.log.info("delivered %s; tail drops at the interlink class 0: %d", delivered,
                 await env.read_drop(nm.PORT_IL, 0))
    assert env.model.drops[nm.PORT_IL][0].low == 1, "stimulus: the model sees no tail drop of the zero-LSDU frame"
    await check_buffer_empty(env, "lsdu_zero")


# -----------------------------------------------------------------------------
# BUF_FREE
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_buf_free_register(dut):
    """Zero before initialization, all cells after it, and the low-water mark of a backed-up interlink."""
    env = TopEnv(dut, seed=55)
    await env.start(configure=False)
    await env.assert_reset(8)
    dut.rst.value = 0
    await RisingEdge(dut.clk)
    released = env.now()
    early = await env.read("BUF_FREE")
    status = await env.read("STATUS")
    model = nm.NodeModel()
    model.reset()
    assert status & 1 == 0, "stimulus: initialization done before BUF_FREE was read"
    assert early == model.read(nm.REG["BUF_FREE"]), "BUF_FREE reads 0x%08x during initialization" % early
    await env.wait_init(released)
    await env.configure()
    model.finish_init()
    idle = model.read(nm.REG["BUF_FREE"])
    value = await env.read("BUF_FREE")
    assert value == idle, "BUF_FREE reads 0x%08x after initialization, model 0x%08x" % (value, idle)

    # ring frames delivered to an interlink that is often not ready
    env.il.backpressure(0.6)
    sizes = (1522, 64, 700, 1522, 300, 1522)
    for number, size in enumerate(sizes):
        env.rings[nm.PORT_A].send(tf.hsr_frame(GROUP, PEER, 200 + number, 0, size, 646000 + number),
                                  ident=("fill", number))
    await env.wait_sources()
    board = await env.check("buf_free_register")
    largest = max(sm.cells_of(len(m.expected.data) + 6) for m in board.matched(nm.PORT_IL))
    fewest = await check_buffer_empty(env, "buf_free_register")
    assert fewest <= sm.NCELL - largest, "low-water mark %d, yet a frame of %d cells was buffered" % (
        fewest, largest)


# -----------------------------------------------------------------------------
# Host admission by class
# -----------------------------------------------------------------------------
FRAME_TIME = (1522 + 8 + 12 + 3) // 4
BACKLOG_FRAMES = 40


async def host_frame_beside_backlog(env, name, source, ident_base, sideband):
    """Back up class 0 at ring B with 1,522-byte ring frames and hold the interlink off, then
    offer one 200-byte host frame with the given sideband. Returns the cycle it was offered,
    the interlink frames taken before it and the checked scoreboard."""
    for n in range(BACKLOG_FRAMES):
        env.rings[nm.PORT_A].send(tf.hsr_frame(GROUP, bytes.fromhex(source), n, 0, 1522, ident_base + n),
                                  ident=("ring", n))
    for n in range(30):
        env.il.send(tf.plain_frame(GROUP, FABRIC, 1514, ident_base + 1000 + n))
    await env.cycles(10 * FRAME_TIME)

    offered = env.now()
    env.host.send(tf.plain_frame(OTHER_NODE, env.own_mac, 200, ident_base + 2000), sideband=sideband)
    while True:
        await env.cycles(4)
        env.collect()
        if env.host.accepted or env.now() - offered > BACKLOG_FRAMES * FRAME_TIME:
            break
    il_before = sum(1 for f in env.il.accepted if f.start is not None and f.start <= offered)
    await env.wait_sources()
    board = await env.check(name)
    return offered, il_before, board


@cocotb.test()
async def test_host_top_class_past_backlog(dut):
    """A class 7 host frame is admitted and sent while class 0 at ring B is backed up."""
    env = TopEnv(dut, seed=56)
    await env.start()
    offered, il_before, board = await host_frame_beside_backlog(
        env, "host_top_class_past_backlog", "02BB00000072", 650000, host_sideband(port_mask=0b010, klass=7))

    accepted = env.host.accepted[0].start
    il_after = [f.start for f in env.il.accepted if f.start is not None and f.start > accepted]
    on_b = [m.observed for m in board.matched(nm.PORT_B) if m.expected.ingress == nm.PORT_HOST]
    ring_on_b = [m.observed.start for m in board.matched(nm.PORT_B) if m.expected.ingress == nm.PORT_A]
    env.log.info("class 7 host frame offered at %d, first beat taken after %d cycles, last at %s, on B at %s; "
                 "%d interlink frames taken before it, next one %s cycles after it", offered, accepted - offered,
                 env.host.accepted[0].end, on_b[0].start if on_b else None, il_before,
                 il_after[0] - accepted if il_after else None)
    assert il_before < 30 and il_after, "stimulus: the interlink was not held off around the host frame"
    stored = env.host.accepted[0].end
    assert accepted - offered <= FRAME_TIME and stored - offered <= FRAME_TIME, \
        "class 7 host frame of 200 bytes taken %d to %d cycles after it was offered, behind class 0 at B" % (
            accepted - offered, stored - offered)
    assert on_b and on_b[0].start < max(ring_on_b), "class 7 host frame did not overtake the class 0 backlog"

    # stored whole, it then waits at most for the frame on the wire, as a top-class ring frame does
    limit = 48 + 386
    assert on_b[0].start - stored <= limit, \
        "class 7 host frame left B %d cycles after its last beat, limit %d" % (on_b[0].start - stored, limit)


@cocotb.test()
async def test_raw_host_frame_beside_backed_up_ring(dut):
    """A raw host frame for ring A only is admitted while ring B is backed up."""
    env = TopEnv(dut, seed=57)
    await env.start()
    offered, il_before, board = await host_frame_beside_backlog(
        env, "raw_host_frame_beside_backed_up_ring", "02BB00000074", 655000,
        host_sideband(port_mask=0b001, klass=0))

    accepted = env.host.accepted[0].start
    il_after = [f.start for f in env.il.accepted if f.start is not None and f.start > accepted]
    on_a = [m.observed for m in board.matched(nm.PORT_A) if m.expected.ingress == nm.PORT_HOST]
    on_b = [m.observed for m in board.matched(nm.PORT_B) if m.expected.ingress == nm.PORT_HOST]
    env.log.info("raw host frame for A offered at %d, first beat taken after %d cycles, on A at %s; "
                 "%d interlink frames taken before it, next one %s cycles after it", offered, accepted - offered,
                 on_a[0].start if on_a else None, il_before, il_after[0] - accepted if il_after else None)
    assert il_before < 30 and il_after, "stimulus: the interlink was not held off around the host frame"
    assert on_a and not on_b, "raw host frame for ring A left by A %d times and by B %d times" % (
        len(on_a), len(on_b))

    # A holds at most its frame on the wire and one granted interlink frame
    limit = 2 * FRAME_TIME
    assert accepted - offered <= limit, \
        "raw host frame for ring A taken %d cycles after it was offered, limit %d, while B was backed up" % (
            accepted - offered, limit)


@cocotb.test()
async def test_interlink_held_at_first_beat(dut):
    """An interlink frame held off by a backed-up egress is held at its first beat, not inside the frame."""
    env = TopEnv(dut, seed=58)
    await env.start()
    source = bytes.fromhex("02BB00000073")
    for n in range(24):
        env.rings[nm.PORT_A].send(tf.hsr_frame(GROUP, source, n, 0, 1522, 653000 + n), ident=("ring", n))
    sizes = (1514, 1514, 1514, 1514, 600, 1514, 200, 1514)
    offered = env.now()
    for n, size in enumerate(sizes):
        env.il.send(tf.plain_frame(GROUP, FABRIC, size, 654000 + n))
    await env.wait_sources()
    await env.check("interlink_held_at_first_beat")

    # with no gaps offered, a frame taken at its first beat streams in at one beat a cycle, and at least
    # one frame must have waited at its first beat for a frame time or more
    stalls = []
    waits = []
    previous = offered
    for frame in env.il.accepted:
        beats = (len(frame.data) + 3) // 4
        taken = frame.end - frame.start + 1
        waits.append(frame.start - previous)
        previous = frame.end
        env.log.info("interlink frame of %d bytes taken over %d cycles from cycle %d, %d cycles after the one "
                     "before", len(frame.data), taken, frame.start, waits[-1])
        if taken > beats + 4:
            stalls.append((len(frame.data), frame.start, taken))
    assert not stalls, "interlink frames stalled inside the frame (bytes, first beat, cycles): %s" % stalls
    assert max(waits) > FRAME_TIME, "stimulus: no interlink frame was held at its first beat, waits %s" % waits
