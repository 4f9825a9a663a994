# =============================================================================
# test_top_dup_grid.py : duplicate table with sources laid out in fields
# =============================================================================
import random
from collections import Counter

import cocotb

import node_model as nm
import tm_topframes as tf
from tm_env import TopEnv, report

GROUP = bytes.fromhex("01AA00000002")
BASE_SOURCE = 0x020000000000
FRAME_BYTES = 64
# 64-byte frames at lane-0, 12-byte pacing take 21 cycles each
SLOT_CYCLES = (FRAME_BYTES + 8 + 12) // 4
SKEW_FRAMES = 12
# the group and local bits of the first address byte stay those of a local unicast source
FIXED_BITS = {40, 41}

# bit offsets of the two 5-bit fields, bit 0 being the last bit of the address
LAYOUTS = [(0, 16), (8, 16), (16, 8), (24, 8), (24, 16), (30, 5), (30, 8), (30, 16), (42, 8), (42, 20),
           (42, 26)]
LAYOUT_GROUPS = [LAYOUTS[0:3], LAYOUTS[3:6], LAYOUTS[6:9], LAYOUTS[9:]]


def address(value):
    return value.to_bytes(6, "big")


def field_sources(first, second, width=5, second_width=None):
    """Addresses equal to the base outside two fields, every value of each field."""
    second_width = width if second_width is None else second_width
    keep = BASE_SOURCE & ~(((1 << width) - 1) << first | ((1 << second_width) - 1) << second)
    return [address(keep | x << first | y << second)
            for x in range(1 << width) for y in range(1 << second_width)]


def random_layout(rng):
    """Two 5-bit fields at the same bit place of two different address bytes, where a byte-wise
    fold of the address would lay them on each other, clear of the group and local bits."""
    while True:
        widths = [5, 5]
        place = rng.randrange(8)
        first, second = rng.sample(range(6), 2)
        offsets = [8 * first + place, 8 * second + place]
        bits = [set(range(offset, offset + width)) for offset, width in zip(offsets, widths)]
        if all(max(field) < 48 for field in bits) and not bits[0] & bits[1] \
                and not FIXED_BITS & (bits[0] | bits[1]):
            return offsets, widths


async def read_evictions(env):
    low = await env.read("EVICT_LO")
    high = await env.read("EVICT_HI")
    return (high & 0xFFFF) << 32 | low


def twice_delivered(env, idents):
    """Numbers that reached the interlink more than once, by the identifier each frame carries."""
    seen = Counter(tf.ident_of(frame.data) for frame in env.observed()[nm.PORT_IL])
    return sorted(ident for ident in idents if seen[ident] > 1)


def queue_ring(env, port, items, path):
    records = []
    for source, number, ident in items:
        frame = tf.hsr_frame(GROUP, source, number, path, FRAME_BYTES, ident)
        records.append(env.rings[port].send(frame, ident=ident))
    return records


async def start_env(dut, seed):
    env = TopEnv(dut, seed=seed)
    env.gap_starts = True
    await env.start()
    return env


# -----------------------------------------------------------------------------
# Input A: a 16 x 16 grid at line rate, ring B 12 frames behind
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_grid_sources_at_line_rate(dut):
    """256 sources 02-00-00-00-0x-0y send 4,000 numbers in random source order at line rate on
    ring A, and ring B carries the same frames 12 frames behind: no eviction, and every number
    reaches the interlink once."""
    env = await start_env(dut, 4500)
    rng = random.Random(4500)
    sources = [address(BASE_SOURCE | x << 8 | y) for x in range(16) for y in range(16)]
    following = [0] * len(sources)
    items = []
    for slot in range(4000):
        index = rng.randrange(len(sources))
        items.append((sources[index], following[index], 500000 + slot))
        following[index] += 1

    early = queue_ring(env, nm.PORT_A, items, 0)
    await env.cycles(SKEW_FRAMES * SLOT_CYCLES)
    late = queue_ring(env, nm.PORT_B, items, 1)
    await env.wait_sources()
    skews = {b.start - a.start for a, b in zip(early, late)}
    assert skews == {SKEW_FRAMES * SLOT_CYCLES}, "ring B is not 12 frames behind: %s" % sorted(skews)
    await env.drain()

    evictions = await read_evictions(env)
    doubled = twice_delivered(env, [ident for _, _, ident in items])
    report(env.log, "grid_line_rate", ["256 sources, 4,000 numbers, ring B 12 frames behind: EVICT %d, "
                                   "%d numbers delivered twice" % (evictions, len(doubled))])
    assert evictions == 0 and not doubled, "EVICT reads %d and %d numbers reached the interlink twice" \
        % (evictions, len(doubled))
    await env.check("grid_line_rate")


# -----------------------------------------------------------------------------
# Input B and the other field layouts: 1,024 sources, number 100 on A, then on B
# -----------------------------------------------------------------------------
async def once_each_port(env, name, sources, rng, ident_base):
    """Number 100 of every source on ring A, then on ring B; a report line and whether it held."""
    order = list(sources)
    rng.shuffle(order)
    items = [(source, 100, ident_base + index) for index, source in enumerate(order)]
    queue_ring(env, nm.PORT_A, items, 0)
    await env.wait_sources()
    queue_ring(env, nm.PORT_B, items, 1)
    await env.wait_sources()
    await env.drain()
    evictions = await read_evictions(env)
    doubled = twice_delivered(env, [ident for _, _, ident in items])
    return "%s: EVICT %d, %d numbers delivered twice" % (name, evictions, len(doubled)), \
        evictions == 0 and not doubled


@cocotb.test()
async def test_field_sources_once_each_port(dut):
    """1,024 sources 02-00-00-00-xx-yy each send number 100 once on ring A and afterwards once on
    ring B: no eviction, and every number reaches the interlink once."""
    env = await start_env(dut, 4600)
    line, good = await once_each_port(env, "fields at bits 8 and 0", field_sources(8, 0), random.Random(4600),
                                      600000)
    report(env.log, "field_sources", [line])
    assert good, line
    await env.check("field_sources")


@cocotb.parametrize(group=range(len(LAYOUT_GROUPS)))
@cocotb.test()
async def test_field_layouts(dut, group):
    """1,024 sources made of two 5-bit fields at the listed bit offsets, each sending one number on
    ring A and then on ring B, with a reset between layouts: no eviction, each number delivered once."""
    env = await start_env(dut, 4700 + group)
    rng = random.Random(4700 + group)
    lines = []
    faults = []
    for index, (first, second) in enumerate(LAYOUT_GROUPS[group]):
        if index:
            await env.assert_reset()
            await env.release_reset()
            await env.configure()
        name = "fields at bits %d and %d" % (first, second)
        line, good = await once_each_port(env, name, field_sources(first, second), rng,
                                          700000 + 10000 * (4 * group + index))
        lines.append(line)
        if not good:
            faults.append(line)
    report(env.log, "field_layouts_%d" % group, lines)
    assert not faults, "; ".join(faults)
    await env.check("field_layouts_%d" % group)


@cocotb.parametrize(seed=(1, 2))
@cocotb.test()
async def test_random_field_layouts(dut, seed):
    """Sources equal outside two separate 5-bit fields, which the table holds without
    eviction wherever the fields lie (interface specification, section 3.4), placed at random in two
    bytes at the same bit place. Each sends one number on ring A and then on ring B, three layouts
    with a reset between them: EVICT 0, each number delivered once."""
    env = await start_env(dut, 4900 + seed)
    rng = random.Random(4900 + seed)
    lines = []
    faults = []
    for index in range(3):
        if index:
            await env.assert_reset()
            await env.release_reset()
            await env.configure()
        (first, second), (width, second_width) = random_layout(rng)
        sources = field_sources(first, second, width, second_width)
        name = "%d bits at bit %d and %d bits at bit %d" % (width, first, second_width, second)
        line, good = await once_each_port(env, name, sources, rng, 800000 + 10000 * index)
        lines.append("%s (%d sources)" % (line, len(sources)))
        if not good:
            faults.append(line)
    report(env.log, "random_field_layouts_%d" % seed, lines)
    assert not faults, "; ".join(faults)
    await env.check("random_field_layouts_%d" % seed)
