# =============================================================================
# tm_queue_writes.py : QUEUE writes against a full shared pool
# =============================================================================
import random
import zlib

import cocotb

import node_model as nm
import switch_model as sm
import tm_topframes as tf
from tm_fabric import host_sideband
from tm_review import check_with, queue_offset, queue_word, release_interlink, stall_interlink

# interface 4.5: the free-list sentinel, two spares per writer, six per ring ingress
KEPT_CELLS = 21
RING_FRAME = 1000
OTHER_NODE = bytes.fromhex("02CC00000038")
PEER = bytes.fromhex("02BB00000038")
FORWARD_PEER = bytes.fromhex("02BB00000039")
GROUP = "01:00:5e:00:00:38"
FABRIC_SOURCE = bytes.fromhex("02EE00000038")


def cells(length):
    """Cells of a stored frame of length bytes without FCS."""
    return 1 if length <= 44 else 1 + (length - 44 + 63) // 64


def reset_reserve(model, egress, klass):
    return model.read(nm.REG["QUEUE%d_%d" % (egress, klass)]) & 0xFFF


def reset_pool(model):
    """Shared pool at the reset values in DANH."""
    reserved = sum(reset_reserve(model, egress, klass) for egress in range(4) for klass in range(8))
    return sm.NCELL - KEPT_CELLS - reserved


def split_free(value):
    return value & 0xFFF, value >> 16 & 0xFFF


async def settle_empty(env, limit=20000):
    """BUF_FREE once every cell is back, or the last reading when the limit runs out."""
    started = env.now()
    value = await env.read("BUF_FREE")
    while split_free(value)[0] != sm.NCELL and env.now() - started < limit:
        await env.cycles(64)
        value = await env.read("BUF_FREE")
    return value


async def check_empty(env):
    """The buffer is empty again and BUF_FREE reads its value after initialization."""
    await settle_empty(env)
    value = await env.read("BUF_FREE")
    wanted = env.model_class().read(nm.REG["BUF_FREE"])
    assert value == wanted, "BUF_FREE reads %08X after the traffic ended, %08X when empty" % (value, wanted)


# -----------------------------------------------------------------------------
# Reservation raised over a full pool
# -----------------------------------------------------------------------------
async def reservation_over_full_pool(env, count, name):
    """Ring A fills the pool behind a stopped interlink, then ring B class 0 gets a reservation of 60.

    Frames sent after the write to the own node find no pool and are dropped, while frames forwarded
    to ring B in class 0 fit its new reservation and are all sent.
    """
    model = env.model_class()
    frame_cells = cells(RING_FRAME - 4)
    pool = reset_pool(model)
    assert count * frame_cells > pool, "stimulus: %d frames do not fill a pool of %d cells" % (count, pool)

    stall_interlink(env)
    ring_a = env.rings[nm.PORT_A]
    for seq in range(count):
        ring_a.send(tf.hsr_frame(env.own_mac, PEER, seq, 0, RING_FRAME, 380000 + seq), ident=(name, "fill", seq))
    await env.wait_sources()
    await env.cycles(200)

    # the interlink class 0 queue holds every whole frame the pool has room for
    free_now, free_low = split_free(await env.read("BUF_FREE"))
    held = pool // frame_cells * frame_cells
    assert free_now == sm.NCELL - held, "BUF_FREE shows %d free cells with the pool full, %d expected" \
        % (free_now, sm.NCELL - held)
    assert free_low <= free_now

    await env.write(queue_offset(nm.PORT_B, 0), queue_word(60, 0x7FF))
    await env.cycles(100)

    extra = 10
    for seq in range(extra):
        ring_a.send(tf.hsr_frame(env.own_mac, PEER, count + seq, 0, RING_FRAME, 381000 + seq),
                    ident=(name, "late", seq))
        ring_a.send(tf.hsr_frame(OTHER_NODE, FORWARD_PEER, seq, 0, RING_FRAME, 382000 + seq),
                    ident=(name, "forward", seq))
    await env.wait_sources()
    await env.cycles(200)
    release_interlink(env)

    board = await env.check(name, tail_drop=((nm.PORT_IL, 0),))
    delivered = [m.expected.ident for m in board.matched(nm.PORT_IL)]
    forwarded = sorted(m.expected.ident for m in board.matched(nm.PORT_B))
    dropped = await env.read_drop(nm.PORT_IL, 0)
    late = [ident for ident in delivered if ident[1] == "late"]
    env.log.info("%s: %d delivered, %d tail-dropped at the interlink, %d forwarded to B",
                 name, len(delivered), dropped, len(forwarded))
    assert len(delivered) + dropped == count + extra, \
        "%d frames delivered and %d counted of %d" % (len(delivered), dropped, count + extra)
    assert len(delivered) == pool // frame_cells, \
        "%d frames delivered, the pool had room for %d" % (len(delivered), pool // frame_cells)
    assert not late, "frames taken from a full pool: %s" % late
    assert forwarded == [(name, "forward", seq) for seq in range(extra)], \
        "forwarded within the ring B reservation: %s" % forwarded
    await check_empty(env)


# -----------------------------------------------------------------------------
# Random QUEUE writes under traffic on every port
# -----------------------------------------------------------------------------
def seed_of(name):
    return zlib.crc32(name.encode()) & 0x7FFFFFFF


def random_ring_frame(rng, port, seq, ident, own_mac):
    klass = rng.randrange(8)
    dst = rng.choice((own_mac, own_mac, GROUP, OTHER_NODE))
    size = rng.choice((64, 300, RING_FRAME, 1518))
    source = bytes.fromhex("02BB000000%02X" % (0x40 + port))
    return tf.hsr_frame(dst, source, seq, port, size, ident, vlan=klass << 13 | 7)


async def write_queues(env, rng, name, writes, spacing, start):
    """Random reservations and limits; the reservations raised stay small beside the pool."""
    await env.cycles(start)
    for number in range(writes):
        await env.cycles(rng.randrange(*spacing))
        egress = rng.randrange(4)
        klass = rng.randrange(8)
        reserve = rng.choice((0, rng.randrange(1, 24), rng.randrange(24, 64)))
        limit = rng.choice((0x7FF, 0x7FF, rng.randrange(40, 400)))
        env.log.info("%s: write %d, QUEUE %s class %d reservation %d limit %d",
                     name, number, nm.PORT_NAMES[egress], klass, reserve, limit)
        await env.write(queue_offset(egress, klass), queue_word(reserve, limit))


async def queue_writes_under_traffic(env, name, rounds=6, writes=24):
    """Every port sends while QUEUE is written at random, with the interlink stopped for a while."""
    rng = random.Random(seed_of(name))
    stall_interlink(env)
    # the first writes fall while the pool is full
    writer = cocotb.start_soon(write_queues(env, rng, name, writes, (150, 900), 9000))
    seq = 0

    # both rings fill the pool behind the stopped interlink while the writes start
    for _ in range(70):
        for port in (nm.PORT_A, nm.PORT_B):
            source = bytes.fromhex("02BB000000%02X" % (0x40 + port))
            env.rings[port].send(tf.hsr_frame(env.own_mac, source, seq, port, RING_FRAME, 390000 + seq),
                                 ident=(name, port, seq))
            seq += 1
    for round_number in range(rounds):
        for port in (nm.PORT_A, nm.PORT_B):
            for _ in range(rng.randrange(10, 30)):
                env.rings[port].send(random_ring_frame(rng, port, seq, 390000 + seq, env.own_mac),
                                     ident=(name, port, seq))
                seq += 1
        for _ in range(rng.randrange(2, 6)):
            klass = rng.randrange(8)
            size = rng.choice((60, 500, 1000))
            env.il.send(tf.plain_frame(GROUP, FABRIC_SOURCE, size, 390000 + seq, vlan=klass << 13 | 7),
                        ident=(name, nm.PORT_IL, seq))
            seq += 1
        for _ in range(rng.randrange(2, 6)):
            side = host_sideband(port_mask=rng.randrange(1, 8), klass=rng.randrange(8))
            env.host.send(tf.plain_frame(OTHER_NODE, env.own_mac, rng.choice((60, 700, 1400)), 390000 + seq),
                          sideband=side, ident=(name, nm.PORT_HOST, seq))
            seq += 1
        await env.cycles(rng.randrange(1500, 4000))
        if round_number == rounds // 2:
            release_interlink(env)
    release_interlink(env)
    await writer
    await env.wait_sources(limit=400000)
    every_queue = tuple((egress, klass) for egress in range(4) for klass in range(8))
    # which ring copies fit is left to timing, so every queue may drop and count them
    board = await check_with(env, name, tail_drop=every_queue, book=False)
    streams = sum(1 for egress in range(4) for m in board.matched(egress)
                  if m.expected.ingress in (nm.PORT_IL, nm.PORT_HOST))
    env.log.info("%s: %d frames offered, %d stream copies sent", name, seq, streams)
    await check_empty(env)
