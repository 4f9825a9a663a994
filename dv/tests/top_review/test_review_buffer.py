# =============================================================================
# test_review_buffer.py : admission, hold-off and queue accounting at the ports
# =============================================================================
import cocotb

import node_model as nm
import tm_review as rv
import tm_topframes as tf
from tm_env import TopEnv
from tm_fabric import host_sideband
from tm_traffic import GROUP, source_mac

OTHER_NODE = bytes.fromhex("02CC00000003")
PEER = bytes.fromhex("02BB00000071")
FABRIC = bytes.fromhex("02EE000000E1")

# wire sizes with FCS of ring frames of 25, 3 and 2 cells
WIRE_25 = 1522
WIRE_3 = 154
WIRE_2 = 64
IDLE_QUEUE = (nm.PORT_HOST, 1)


def ring_frame(dst, src, seq, wire, ident, klass=None, path=0):
    vlan = None if klass is None else (klass << 13 | 5)
    return tf.hsr_frame(dst, src, seq, path, wire, ident, vlan=vlan)


def frame_cells(wire):
    return rv.cells(wire - 4)


class OwnSender:
    """Ring frames addressed to the node, so each is delivered to the interlink only."""

    def __init__(self, env, port, source, ident_base):
        self.env = env
        self.port = port
        self.source = source
        self.seq = 0
        self.ident = ident_base

    def send(self, wire, klass=None):
        self.ident += 1
        frame = ring_frame(self.env.own_mac, self.source, self.seq, wire, self.ident, klass, self.port)
        self.seq += 1
        self.env.rings[self.port].send(frame, ident=self.ident)
        return self.ident

    async def one(self, wire, klass=None):
        """One frame, decided before the next starts, so that admissions come in a known order."""
        ident = self.send(wire, klass)
        await port_idle(self.env, self.port, 60)
        return ident


async def port_idle(env, port, extra=0):
    while not env.rings[port].idle():
        await env.cycles(8)
    await env.cycles(extra)


async def quiet(env, extra=120):
    await env.wait_sources()
    await env.cycles(extra)


async def shrink_pool(env, pool):
    """Reserve every cell but pool (and the class 7 reservations) at a queue that sees no traffic."""
    idle = rv.NCELL - rv.KEPT_CELLS - rv.total_reserve({}) - pool
    await rv.set_queue(env, IDLE_QUEUE[0], IDLE_QUEUE[1], idle, 2047)
    return idle


def delivered(board, egress, ident):
    return [m for m in board.matched(egress) if m.expected.ident == ident and not m.observed.bad]


# -----------------------------------------------------------------------------
# Queue limit below one maximum frame
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_small_limit_class_streams_flow(dut):
    """Interlink and host frames into a class limited to 4 cells are taken and leave (3.3, 3.8)."""
    env = TopEnv(dut, seed=101)
    await env.start()
    for egress in (nm.PORT_A, nm.PORT_B, nm.PORT_IL):
        await rv.set_queue(env, egress, 0, 0, 4)

    for seq in range(24):
        for port in (nm.PORT_A, nm.PORT_B):
            ident = 1010000 + 2 * seq + port
            env.rings[port].send(ring_frame(OTHER_NODE, source_mac(20 + port), seq, 200, ident, None, port),
                                 ident=ident)
    sizes = (1514, 60, 600, 1514, 200, 61, 1000)
    for n, size in enumerate(sizes):
        env.il.send(tf.plain_frame(GROUP, FABRIC, size, 1011000 + n))
    for n in range(3):
        env.host.send(tf.plain_frame(GROUP, env.own_mac, 900 - 300 * n, 1012000 + n),
                      sideband=host_sideband(redundant=True, klass=0))
        env.host.send(tf.plain_frame(GROUP, env.own_mac, 100 + 700 * n, 1012100 + n),
                      sideband=host_sideband(port_mask=0b100, klass=0))
    await rv.wait_taken(env, 30000)
    board = await rv.check_with(env, "small_limit_class_streams_flow", tail_drop=((nm.PORT_A, 0), (nm.PORT_B, 0)),
                                book=False)
    streams = [m for e in (nm.PORT_A, nm.PORT_B, nm.PORT_IL) for m in board.matched(e)
               if m.expected.ingress in (nm.PORT_IL, nm.PORT_HOST)]
    assert len(streams) == 2 * len(sizes) + 2 * 3 + 3, "%d stream copies left the node" % len(streams)
    await rv.check_empty(env)


# -----------------------------------------------------------------------------
# Host top class against ring top class
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_host_top_class_keeps_ring_reservation(dut):
    """Egress A: ring class 0 backs up, sparse ring class 7 and host class 7 at full rate; no class 7 drop."""
    env = TopEnv(dut, seed=102)
    await env.start()
    await shrink_pool(env, 200)

    side = host_sideband(port_mask=0b001, klass=7)
    for n in range(24):
        env.host.send(tf.plain_frame(OTHER_NODE, env.own_mac, 1514, 1020000 + n), sideband=side)
    top = []
    for seq in range(40):
        if seq % 4 == 3:
            ident = 1021000 + seq
            env.rings[nm.PORT_B].send(ring_frame(OTHER_NODE, PEER, seq, 200, ident, 7, 1), ident=ident)
            top.append(ident)
        else:
            env.rings[nm.PORT_B].send(ring_frame(OTHER_NODE, PEER, seq, WIRE_25, 1021000 + seq, None, 1),
                                      ident=1021000 + seq)
    await env.wait_sources(limit=60000)
    board = await rv.check_with(env, "host_top_class_keeps_ring_reservation", tail_drop=((nm.PORT_A, 0),),
                                book=False)
    missing = [ident for ident in top if not delivered(board, nm.PORT_A, ident)]
    assert not missing, "ring class 7 frames not forwarded to A: %s" % missing
    assert await env.read_drop(nm.PORT_A, 7) == 0, "class 7 tail drops at A"
    dropped = await env.read_drop(nm.PORT_A, 0)
    env.log.info("class 0 at A: %d dropped of %d", dropped, 40 - len(top))
    assert dropped > 0, "class 0 at A never tail-dropped, so host class 7 was not taken beside its backlog"
    await rv.check_empty(env)


@cocotb.test()
async def test_host_top_class_passes_backed_up_class(dut):
    """A class 7 host frame is taken and sent while class 0 of its egress is backed up (3.8)."""
    env = TopEnv(dut, seed=103)
    await env.start()
    env.il.backpressure(0.5)
    # single copies from two sources, so no number waits on a tail-dropped interlink copy
    for seq in range(14):
        for port in (nm.PORT_A, nm.PORT_B):
            ident = 1030000 + 2 * seq + port
            env.rings[port].send(ring_frame(GROUP, source_mac(30 + port), seq, WIRE_25, ident, None, port),
                                 ident=ident)
    await env.cycles(6 * 385)
    host_ident = 1031000
    offered = env.now()
    env.host.send(tf.plain_frame(OTHER_NODE, env.own_mac, 1000, host_ident),
                  sideband=host_sideband(port_mask=0b100, klass=7))
    await env.wait_sources(limit=40000)
    env.il.backpressure(0)
    board = await env.check("host_top_class_passes_backed_up_class")

    taken = [f for f in env.host.accepted if tf.ident_of(f.data) == host_ident]
    assert taken, "host frame never taken"
    accepted = taken[0].start
    out = [m.observed for m in board.matched(nm.PORT_IL) if tf.ident_of(m.observed.data) == host_ident]
    assert out, "host frame not sent on the interlink"
    sent = out[0].start

    # class 0 frames that had ended on the ring before the host frame was taken and left after it
    ends = {}
    for port in (nm.PORT_A, nm.PORT_B):
        for record in env.rings[port].sent:
            ends[record.ident] = min(ends.get(record.ident, record.end), record.end)
    backlog = [m for m in board.matched(nm.PORT_IL)
               if m.expected.ingress in (nm.PORT_A, nm.PORT_B) and ends.get(m.expected.ident, 1 << 40) < accepted
               and m.observed.start > accepted]
    cells = sum(rv.cells(len(m.expected.data) + 6) for m in backlog)
    env.log.info("host frame offered at %d, taken at %d, sent at %d, class 0 backlog %d frames (%d cells)",
                 offered, accepted, sent, len(backlog), cells)
    assert cells > 2 * rv.cells(rv.MAX_FRAME), \
        "stimulus: class 0 backlog of %d cells when the host frame was taken" % cells
    # once its first beat is taken the frame is admitted, so the rest follows at about one beat a cycle
    beats = (1000 + 3) // 4
    assert taken[0].end - accepted <= 2 * beats, \
        "host frame first beat taken at %d, last beat only at %d (%d beats)" % (accepted, taken[0].end, beats)
    assert any(m.observed.start > sent for m in backlog), \
        "host frame first beat taken at %d, last beat at %d, sent at %d, after the %d class 0 frames queued before it" \
        % (accepted, taken[0].end, sent, len(backlog))


# -----------------------------------------------------------------------------
# Stalled interlink egress: exact accounting
# -----------------------------------------------------------------------------
async def stalled_start(env, pool, sender, plug_class=6):
    """Stall m_il, shrink the pool and park one frame of another class at the head of the egress."""
    rv.stall_interlink(env)
    await shrink_pool(env, pool)
    sender.send(WIRE_2, plug_class)
    await quiet(env, 200)
    return frame_cells(WIRE_2)


async def rings_quiet(env, extra=120):
    for port in (nm.PORT_A, nm.PORT_B):
        await port_idle(env, port)
    await env.cycles(extra)


async def read_free(env):
    await rings_quiet(env)
    free, _ = await rv.buf_free(env)
    return free


@cocotb.test()
async def test_host_top_class_waits_for_pool(dut):
    """Pool full of class 0: a class 7 host frame waits, two 25-cell ring class 7 frames take the reservation."""
    env = TopEnv(dut, seed=104)
    await env.start()
    sender = OwnSender(env, nm.PORT_A, PEER, 1040000)
    pool = 100
    plug = await stalled_start(env, pool, sender)

    fill = [await sender.one(WIRE_25) for _ in range(3)] + [await sender.one(WIRE_2) for _ in range(10)]
    await quiet(env)
    host_ident = 1041000
    env.host.send(tf.plain_frame(OTHER_NODE, env.own_mac, 1000, host_ident),
                  sideband=host_sideband(port_mask=0b100, klass=7))
    await env.cycles(400)
    top = [await sender.one(WIRE_25, 7) for _ in range(2)]
    free = await read_free(env)
    env.collect()
    early = [f for f in env.host.accepted if tf.ident_of(f.data) == host_ident]
    rv.release_interlink(env)
    await env.wait_sources(limit=20000)
    await env.drain()

    # the spec's outcomes first, then the model's check, all reported together
    out = {rv.ident_of(f.data) for f in env.observed()[nm.PORT_IL] if not f.bad}
    problems = []
    if early:
        problems.append("host class 7 frame taken at cycle %d with %d pool cells free" % (early[0].start, pool - 95))
    lost = [ident for ident in top if ident not in out]
    if lost:
        problems.append("class 7 ring frames within the reservation not delivered: %s" % lost)
    lost = [ident for ident in fill if ident not in out]
    if lost:
        problems.append("class 0 ring frames within the pool not delivered: %s" % lost)
    held = 3 * 25 + 10 * 2 + 2 * 25
    if not rv.NCELL - plug - held <= free <= rv.NCELL - held:
        problems.append("BUF_FREE %d with %d cells held (plus the %d-cell frame at the head)" % (free, held, plug))
    try:
        await env.check("host_top_class_waits_for_pool")
        await rv.check_empty(env)
    except AssertionError as error:
        problems.append(str(error))
    assert not problems, "; ".join(problems)


@cocotb.test()
async def test_queue_writes_under_traffic(dut):
    """Limit lowered below occupancy plus a frame, reservation withdrawn from a holding queue."""
    env = TopEnv(dut, seed=105)
    await env.start()
    sender = OwnSender(env, nm.PORT_A, PEER, 1050000)
    pool = 150
    plug = await stalled_start(env, pool, sender)

    # forwarded traffic keeps decisions and releases going through the writes, in the class 7
    # reservation of A so that it never takes pool cells
    background = [0]

    def forward_burst(count):
        for _ in range(count):
            seq = background[0]
            background[0] += 1
            ident = 1059000 + seq
            frame = ring_frame(OTHER_NODE, source_mac(7), seq, 64 + 7 * (seq % 60), ident, 7, 1)
            env.rings[nm.PORT_B].send(frame, ident=ident)

    held = 0
    expect = {}

    def take(ident, wire, admitted):
        nonlocal held
        expect[ident] = admitted
        if admitted:
            held += frame_cells(wire)

    # limit: class 3 at 28 cells, then the limit is lowered to 30
    forward_burst(40)
    take(await sender.one(WIRE_25, 3), WIRE_25, True)
    take(await sender.one(WIRE_3, 3), WIRE_3, True)
    await port_idle(env, nm.PORT_A, 60)
    await rv.set_queue(env, nm.PORT_IL, 3, 0, 30)
    take(await sender.one(WIRE_25, 3), WIRE_25, False)
    take(await sender.one(WIRE_2, 3), WIRE_2, True)
    take(await sender.one(WIRE_2, 3), WIRE_2, False)
    free_limit = await read_free(env)
    held_limit = held

    # reservation: 50 cells held in the class 7 reservation, class 0 leaves the pool 20 to 22 short
    for _ in range(2):
        take(await sender.one(WIRE_25, 7), WIRE_25, True)
    for _ in range(3):
        take(await sender.one(WIRE_25), WIRE_25, True)
    take(await sender.one(WIRE_3), WIRE_3, True)
    for _ in range(10):
        take(await sender.one(WIRE_2), WIRE_2, True)
    await quiet(env, 40)
    forward_burst(12)
    await env.cycles(300)
    await rv.set_queue(env, nm.PORT_IL, 7, 0, 2047)
    await quiet(env, 40)
    take(await sender.one(WIRE_25), WIRE_25, False)
    for _ in range(10):
        take(await sender.one(WIRE_2), WIRE_2, True)
    take(await sender.one(WIRE_25), WIRE_25, False)
    free_reserve = await read_free(env)
    held_reserve = held

    rv.release_interlink(env)
    await env.wait_sources(limit=20000)
    await env.drain()

    # the queue rules first, then the model's check, all reported together
    out = {rv.ident_of(f.data) for f in env.observed()[nm.PORT_IL] if not f.bad}
    problems = []
    wrong = [(ident, admitted) for ident, admitted in expect.items() if (ident in out) != admitted]
    if wrong:
        problems.append("frames delivered against the queue rules (ident, should be delivered): %s" % wrong)
    for klass, wanted in ((3, 2), (0, 2)):
        drops = await env.read_drop(nm.PORT_IL, klass)
        if drops != wanted:
            problems.append("interlink class %d counts %d tail drops, %d expected" % (klass, drops, wanted))
    for free, cells_held, step in ((free_limit, held_limit, "limit"), (free_reserve, held_reserve, "reservation")):
        low, high = rv.NCELL - plug - cells_held, rv.NCELL - cells_held
        if not low <= free <= high:
            problems.append("BUF_FREE %d after the %s write with %d cells queued" % (free, step, cells_held))
    try:
        await env.check("queue_writes_under_traffic", tail_drop=((nm.PORT_IL, 0), (nm.PORT_IL, 3)))
        await rv.check_empty(env)
    except (AssertionError, nm.AdmissionMargin) as error:
        problems.append("%s: %s" % (type(error).__name__, error))
    assert not problems, "; ".join(problems)


@cocotb.test()
async def test_stream_grant_races_ring_admission(dut):
    """Room for one maximum frame: exactly one of two competing admissions or grants gets it."""
    env = TopEnv(dut, seed=106)
    await env.start()
    await env.write("CTRL", nm.CTRL_RING_A | nm.CTRL_IL | nm.CTRL_HOST)
    sender = OwnSender(env, nm.PORT_A, PEER, 1060000)
    scheduler = rv.Scheduler(env)
    await scheduler.calibrate(nm.PORT_A, ring_frame(OTHER_NODE, source_mac(9), 0, 64, 1069000), 1069000)
    await scheduler.calibrate(nm.PORT_IL, tf.plain_frame(GROUP, FABRIC, 60, 1069001), None)
    await scheduler.calibrate(nm.PORT_HOST, tf.plain_frame(GROUP, env.own_mac, 60, 1069002), None,
                              host_sideband(port_mask=0b001))
    pool = 74
    trials = []
    stuck = []
    number = 0
    await scheduler.calibrate(nm.PORT_B, ring_frame(OTHER_NODE, source_mac(10), 0, 64, 1069003, None, 1), 1069003)
    sweeps = ((nm.PORT_IL, range(12, 34)), (nm.PORT_HOST, range(12, 34)), (nm.PORT_B, range(-4, 5)))
    for stream, offsets in sweeps:
        if stream == nm.PORT_B:
            await env.write("CTRL", nm.CTRL_ALL)
        for offset in offsets:
            number += 1
            await stalled_start(env, pool, sender)
            sender.send(WIRE_25)
            await quiet(env)

            # room 47 to 49 cells: one 25-cell admission fits, two do not
            base = env.now() + 40
            sender.ident += 1
            ring_ident = sender.ident
            scheduler.at(base, nm.PORT_A, ring_frame(env.own_mac, PEER, sender.seq, WIRE_25, ring_ident), ring_ident)
            sender.seq += 1
            stream_ident = 1061000 + number
            if stream == nm.PORT_IL:
                scheduler.at(base + offset, nm.PORT_IL, tf.plain_frame(GROUP, FABRIC, 1514, stream_ident))
            elif stream == nm.PORT_B:
                scheduler.at(base + offset, nm.PORT_B,
                             ring_frame(env.own_mac, source_mac(10), number, WIRE_25, stream_ident, 2, 1), stream_ident)
            else:
                scheduler.at(base + offset, nm.PORT_HOST, tf.plain_frame(OTHER_NODE, env.own_mac, 1514, stream_ident),
                             sideband=host_sideband(port_mask=0b100))
            await scheduler.run()
            await env.cycles(500)
            env.collect()
            stream_port = env.host if stream == nm.PORT_HOST else env.il
            taken = [f.start for f in stream_port.accepted if tf.ident_of(f.data) == stream_ident]
            release = env.now()
            env.log.info("trial %d: %s offset %d, stream taken at %s, released at %d", number,
                         nm.PORT_NAMES[stream], offset, taken, release)
            rv.release_interlink(env)
            try:
                await env.wait_sources(limit=4000)
            except AssertionError:
                # the pool is widened so that the frame can go and the sweep goes on
                free, _ = await rv.buf_free(env)
                stuck.append("%s frame of trial %d (offset %d) not taken within 4,000 cycles of the release "
                             "with the buffer drained, BUF_FREE %d" % (nm.PORT_NAMES[stream], number, offset, free))
                env.log.error(stuck[-1])
                await shrink_pool(env, 1500)
                await env.wait_sources(limit=4000)
            await env.drain(quiet=300)

            # the next trial stalls m_il again, so the buffer must be empty first, the last frame out whole
            while env.il.sink.active or env.host.sink.active:
                await env.cycles(16)
            free, _ = await rv.settle_free(env)
            if free != rv.NCELL:
                stuck.append("BUF_FREE %d after trial %d had drained" % (free, number))
            trials.append({"stream": stream, "offset": offset, "ring": ring_ident, "other": stream_ident,
                           "taken": taken[0] if taken and taken[0] < release else None})

    # the sweep's own verdicts come first, the model's check after, and all are reported together
    await env.drain()
    ring_out = {rv.ident_of(f.data) for f in env.observed()[nm.PORT_IL] if not f.bad}
    problems = []
    both = []
    neither = []
    for trial in trials:
        admitted = trial["ring"] in ring_out
        if trial["stream"] == nm.PORT_B:
            trial["taken"] = trial["other"] if trial["other"] in ring_out else None
        env.log.info("%s offset %2d: competing frame %s before the release, ring A frame %s",
                     nm.PORT_NAMES[trial["stream"]], trial["offset"], "taken" if trial["taken"] else "not taken",
                     "admitted" if admitted else "dropped")
        where = "%s frame at offset %d" % (nm.PORT_NAMES[trial["stream"]], trial["offset"])
        if admitted and trial["taken"] is not None:
            both.append(where)
        if not admitted and trial["taken"] is None:
            neither.append(where)
    if both:
        problems.append("pool overdrawn, both the ring A frame and the competing frame got cells: %s" % both)
    if neither:
        problems.append("neither the ring A frame nor the competing frame got the room for one: %s" % neither)
    if stuck:
        problems.append("%d stream frames never taken with room in the pool, first: %s" % (len(stuck), stuck[0]))
    try:
        await rv.check_with(env, "stream_grant_races_ring_admission", tail_drop=((nm.PORT_IL, 0), (nm.PORT_IL, 2)),
                            book=False)
        drops = await env.read_drop(nm.PORT_IL, 0)
        dropped = sum(1 for t in trials if t["ring"] not in ring_out)
        if drops != dropped:
            problems.append("%d tail drops at interlink class 0, %d ring frames dropped there" % (drops, dropped))
        await rv.check_empty(env, traffic_since_read=False)
    except AssertionError as error:
        problems.append(str(error))
    assert not problems, "; ".join(problems)
