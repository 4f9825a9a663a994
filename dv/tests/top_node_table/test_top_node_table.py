# =============================================================================
# test_top_node_table.py : node table limits, aging edges and ring-break interrupt
# =============================================================================
import os
import random
import sys

import cocotb
from scapy.all import Ether, Raw

import node_model as nm
import regs_model as rm
import sup_model as su
from sup_model import SupModel

# the testbench of the top-level supervision suite, shared rather than copied
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top_supervision"))
from sup_bench import SupBench  # noqa: E402

A = nm.PORT_A
B = nm.PORT_B
PORT_NAME = "AB"
IRQ_ENABLE = 0x0304
IRQ_BITS = su.IRQ_RING_BREAK | su.IRQ_NODE_FULL
SAN_DEST = "02:ee:00:00:00:01"
DATA_DEST = "02:ee:00:00:00:02"
TEST_ETYPE = 0x88B5
NO_AGING = 0x7FFF
LONG_SWEEP = 0x8000

# a 60-byte interlink frame every 21 cycles: 15 beats and the start-grant wait of the top datasheet
FULL_RATE_GAP = 21

# A learn waits at most 9 cycles from its offer to its grant (supervision datasheet, section 5.3), so
# an offer of another MAC that many cycles or more after the one before finds the register free.
LEARN_WAIT_MAX = 9


# -----------------------------------------------------------------------------
# Frames and register views
# -----------------------------------------------------------------------------
def mac_text(mac):
    return ":".join("%02x" % b for b in su.mac_bytes(mac))


def san_frame(source, ident, length=60):
    payload = ident.to_bytes(4, "big") + bytes(max(0, length - 18))
    return bytes(Ether(dst=SAN_DEST, src=mac_text(source), type=TEST_ETYPE) / Raw(payload))[:length]


def entry_mac(info, low):
    return (info & 0xFFFF) << 32 | low


def summary(errors):
    return "%d errors, first: %s" % (len(errors), "; ".join(errors[:6]))


def set_entries(*targets):
    return [target * su.WAYS + way for target in targets for way in range(su.WAYS)]


def collect_learns(bench):
    """Interlink frames taken since the bench's last restart, as learn offers at their first beat."""
    env = bench.env
    env.il.collect()
    bench.learns = [(frame.start, su.mac_int(frame.data[6:12])) for frame in env.il.accepted
                    if frame.start is not None and frame.start > bench.after]
    return bench.learns


async def at_unit(bench, unit, phase):
    """Wait for a point a fraction into unit number unit of SUP_TIME, as the bench counts it."""
    target = bench.anchor + unit * bench.unit + int(phase * bench.unit)
    late = bench.now() - target
    if late > 0:
        bench.errors.append("stimulus: unit %d at %.2f reached %d cycles late" % (unit, phase, late))
        return
    if late < 0:
        await bench.env.cycles(-late)


async def check_state(bench, label, watched, names, settle=True):
    """Entries, NODE_COUNT, SUP_STATUS, counters and IRQ_STATUS bits 10 and 14 against the model."""
    env = bench.env
    if settle:
        await bench.settle(64)
    bench.advance(bench.now())
    found = bench.compare_table(await bench.read_table(watched))
    bench.advance(bench.now())
    count = await env.read(su.NODE_COUNT)
    if count != bench.model.table.count():
        found.append("NODE_COUNT %d, model %d" % (count, bench.model.table.count()))
    status = await env.read(su.SUP_STATUS)
    if status != bench.model.status():
        found.append("SUP_STATUS %d, model %d" % (status, bench.model.status()))
    _, wrong = await bench.check_counters(names=names)
    bits = await env.read(rm.IRQ_STATUS) & IRQ_BITS
    if bits != bench.model.irq & IRQ_BITS:
        found.append("IRQ_STATUS bits 14 and 10 read %04X, model %04X" % (bits, bench.model.irq & IRQ_BITS))
    bench.errors.extend("%s: %s" % (label, text) for text in found + wrong)


async def clear_irq(bench, bits):
    await bench.env.write(rm.IRQ_STATUS, bits)
    bench.model.irq &= ~bits


class DataSource:
    """HSR frames of a testbench node that are not supervision frames, lost where the ring is cut."""

    def __init__(self, bench, position, mac=0x02DD00000005):
        self.bench = bench
        self.node = su.mac_int(mac)
        self.position = position
        self.seq = 0x40
        self.ident = 0

    def send(self, count):
        bench = self.bench
        for _ in range(count):
            self.ident += 1
            payload = self.ident.to_bytes(4, "big") + bytes(42)
            frame = bytes(Ether(dst=DATA_DEST, src=mac_text(self.node), type=TEST_ETYPE) / Raw(payload))
            for port in (A, B):
                if bench.ring.reaches(self, port):
                    bench.ring.send(port, su.ring_copy(frame, su.MODE_DANH, port, self.seq), ident=("data", port))
            self.seq = (self.seq + 1) % su.SEQ_MOD
        bench.env.il.send(san_frame(self.node + 1, self.ident))


# -----------------------------------------------------------------------------
# Ring-break interrupt
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_break_interrupt_once_until_healed(dut):
    """Ring break with data traffic: bit 10 masked then enabled, cleared once, quiet while the break lasts,
    raised again when the break moves to the other direction and when the ring heals and breaks again."""
    unit = 512
    bench = SupBench(dut, 231, unit=unit, sweep=8, forget=200, brk=6, interval=2 * unit, loop=True)
    await bench.start()
    env = bench.env
    errors = bench.errors
    await env.write(IRQ_ENABLE, su.IRQ_NODE_FULL)
    await bench.set_ctrl(su.CTRL_TRANSMIT | su.CTRL_TABLE)
    nodes = bench.ring.add_nodes([su.mac_in_set(40 + 3 * n, 0x800 + n) for n in range(4)])
    traffic = DataSource(bench, position=2)
    watched = sorted(su.set_of(node.mac) * su.WAYS for node in nodes)
    names = ("SUP_RX", "SUP_MALFORMED", "RING_BREAK", "NODE_FULL")

    async def run(units):
        for _ in range(units):
            await bench.mid_unit()
            bench.ring.supervise(nodes)
            traffic.send(3)
            await env.cycles(unit // 2)

    def breaks():
        bench.advance(bench.now())
        return bench.model.counters[su.RING_BREAK]

    async def pin(label, want):
        await env.cycles(4)
        if int(dut.irq.value) != want:
            errors.append("%s: irq is %d, expected %d" % (label, int(dut.irq.value), want))

    settle_units = bench.brk + 4
    await run(settle_units)
    await check_state(bench, "whole ring", watched, names)
    if bench.irq_rises or breaks():
        errors.append("whole ring: irq rose at %s, model counts %d breaks" % (bench.irq_rises, breaks()))

    # toward B cut after node 2, bit 10 masked: status set, irq low
    bench.ring.cut(B, 2)
    await run(settle_units)
    await check_state(bench, "cut toward B, masked", watched, names)
    first = breaks()
    if first != 3:
        errors.append("stimulus: model counts %d breaks after the first cut, meant 3" % first)
    await pin("cut toward B, masked", 0)
    if bench.irq_rises:
        errors.append("irq rose at %s with bit 10 masked" % bench.irq_rises)

    # enabling the bit raises irq at once, writing 1 clears it
    await env.write(IRQ_ENABLE, IRQ_BITS)
    await pin("bit 10 enabled", 1)
    await clear_irq(bench, su.IRQ_RING_BREAK)
    await pin("bit 10 cleared", 0)

    # the break lasts with traffic: nothing raised again
    await run(settle_units)
    await check_state(bench, "break lasting", watched, names)
    if breaks() != first or len(bench.irq_rises) != 1:
        errors.append("break lasting: model %d breaks (was %d), irq rises %d, expected 1" % (
            breaks(), first, len(bench.irq_rises)))

    # the break moves to the direction toward A: flags clear as both paths come back, then rise again
    bench.ring.repair()
    bench.ring.cut(A, 0)
    await run(settle_units)
    await check_state(bench, "cut moved toward A", watched, names)
    second = breaks()
    if second != first + len(nodes) + 1:
        errors.append("stimulus: model counts %d breaks after the move, meant %d" % (second, first + len(nodes) + 1))
    if len(bench.irq_rises) != 2:
        errors.append("cut moved toward A: irq rose %d times in all, expected 2" % len(bench.irq_rises))
    await clear_irq(bench, su.IRQ_RING_BREAK)

    # healed: every flag clears without a count or an interrupt
    bench.ring.repair()
    await run(4)
    await check_state(bench, "healed", watched, names)
    if breaks() != second or len(bench.irq_rises) != 2:
        errors.append("healed: model %d breaks, irq rose %d times in all" % (breaks(), len(bench.irq_rises)))

    # broken again as at first: raised once more
    bench.ring.cut(B, 2)
    await run(settle_units)
    await check_state(bench, "cut toward B again", watched, names)
    if breaks() != second + 3 or len(bench.irq_rises) != 3:
        errors.append("cut toward B again: model %d breaks (meant %d), irq rose %d times in all, expected 3" % (
            breaks(), second + 3, len(bench.irq_rises)))
    await pin("cut toward B again", 1)
    env.log.info("RING_BREAK %d, irq rises at %s", breaks(), bench.irq_rises)
    assert not errors, summary(errors)


# -----------------------------------------------------------------------------
# Aging at its thresholds
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_margin_and_forget_edges(dut):
    """One path ending 0 to 4 units before the other (flag only from 3 on), entries read at the last unit
    of SUP_FORGET and the next, and a fifth node of a full set stored in the way that aging frees."""
    unit = 1024
    bench = SupBench(dut, 232, mode=su.MODE_REDBOX_SAN, unit=unit, sweep=8, forget=12, brk=6, loop=False)
    await bench.start()
    env = bench.env
    errors = bench.errors
    await bench.set_ctrl(su.CTRL_TABLE)
    b_first = bench.ring.add_nodes([su.mac_in_set(1 + gap, 0x900 + gap) for gap in range(5)])
    a_first = bench.ring.add_nodes([su.mac_in_set(6 + gap, 0x910 + gap) for gap in range(5)])
    steady = bench.ring.add_nodes([su.mac_in_set(11, 0x920)])
    full_set = 20
    members = bench.ring.add_nodes([su.mac_in_set(full_set, 0x930 + way) for way in range(su.WAYS)])
    fifth = bench.ring.add_nodes([su.mac_in_set(full_set, 0x940)])
    proxy = su.mac_in_set(30, 0x950)
    names = ("SUP_RX", "SUP_MALFORMED", "RING_BREAK", "NODE_FULL", "LEARN_DROP")

    # Units are counted from start. Copies land after the first sweep visit of the unit (the sweep goes
    # round twice a unit) and reads follow once they have ended, so each unit judges and reads what the
    # model judges at its boundary.
    start = bench.units(bench.now()) + 2
    last = 3
    learned = last + 4
    send_phase, read_phase = 0.56, 0.72
    paths = {}
    for gap, node in enumerate(b_first):
        paths[node.mac] = {A: last + gap, B: last}
    for gap, node in enumerate(a_first):
        paths[node.mac] = {A: last, B: last + gap}
    paths[members[1].mac] = {A: last, B: last}
    final = learned + bench.forget + 2

    def senders(step):
        out = []
        if step > last:
            out.append((fifth[0], (A, B)))
        for node in members + steady + b_first + a_first:
            ports = tuple(port for port in (A, B) if step <= paths.get(node.mac, {A: final, B: final})[port])
            if ports:
                out.append((node, ports))
        return out

    # one full check where nothing is near a threshold, then short reads in the units that decide
    settled = last + bench.brk + 3
    edges = {
        last + bench.forget: ("last unit before a way of the full set is freed", [80, 81, 82, 83, 4, 24]),
        last + bench.forget + 1: ("a way of the full set freed", [80, 81, 82, 83, 4, 24, 8, 28]),
        learned + bench.forget: ("last unit of the proxy and the 4-unit gaps", [120, 20, 40]),
        learned + bench.forget + 1: ("proxy and 4-unit gaps freed", [120, 20, 40]),
    }

    async def stimulus():
        for step in range(final + 1):
            await at_unit(bench, start + step, send_phase)
            for node, ports in senders(step):
                bench.ring.supervise([node], ports=ports)
            if step == learned:
                env.il.send(san_frame(proxy, step))

    sender = cocotb.start_soon(stimulus())
    read_cycles = []
    for step in sorted(list(edges) + [settled]):
        await at_unit(bench, start + step, read_phase)
        collect_learns(bench)
        began = bench.now()
        if step == settled:
            await check_state(bench, "unit %d, flags settled" % step, [target * su.WAYS for target in range(1, 12)],
                              names, settle=False)
        else:
            label, watched = edges[step]
            bench.advance(bench.now())
            found = bench.compare_table(await bench.read_table(watched))
            count = await env.read(su.NODE_COUNT)
            if count != bench.model.table.count():
                found.append("NODE_COUNT %d, model %d" % (count, bench.model.table.count()))
            errors.extend("unit %d, %s: %s" % (step, label, text) for text in found)
            if bench.units(bench.now()) != start + step:
                errors.append("stimulus: reads of unit %d ran into the next unit" % step)
        read_cycles.append(bench.now() - began)
    await sender
    await bench.settle(64)
    collect_learns(bench)
    await check_state(bench, "end", set_entries(full_set), names)

    # the gaps as the model saw them, and what they decided
    bench.advance(bench.now())
    model = bench.model
    for node in b_first + a_first:
        if model.table.find(node.mac) is not None:
            errors.append("stimulus: %012X still held at the end" % node.mac)
    if model.counters[su.RING_BREAK] != 4:
        errors.append("stimulus: model counts %d breaks, meant 4 (gaps of 3 and 4 both ways)" % (
            model.counters[su.RING_BREAK]))
    if model.counters[su.NODE_FULL] != 2 * bench.forget:
        errors.append("stimulus: model counts NODE_FULL %d, meant %d" % (model.counters[su.NODE_FULL],
                                                                        2 * bench.forget))
    where = model.table.find(fifth[0].mac)
    if where != full_set * su.WAYS + 1:
        errors.append("stimulus: model holds the fifth node at %s, meant way 1 of set %d" % (where, full_set))
    env.log.info("reads took %s cycles", read_cycles)
    assert not errors, summary(errors)


# -----------------------------------------------------------------------------
# Full table
# -----------------------------------------------------------------------------
async def learn_all(bench, macs, ident, length=60):
    """Interlink frames from each source back to back, then the offers they made handed to the model."""
    env = bench.env
    for number, mac in enumerate(macs):
        env.il.send(san_frame(mac, ident + number, length))
    await bench.settle(100)
    collect_learns(bench)


@cocotb.test()
async def test_full_table_and_mode_change(dut):
    """128 ring nodes and 128 proxies fill the table exactly; new nodes and learns are refused and counted
    (a learn even with the table disabled), known ones still updated; a mode change while full frees it all."""
    unit = 1024
    bench = SupBench(dut, 233, mode=su.MODE_REDBOX_SAN, unit=unit, sweep=LONG_SWEEP, forget=NO_AGING,
                     brk=NO_AGING, loop=False)
    await bench.start()
    env = bench.env
    errors = bench.errors
    rng = random.Random(233)
    await bench.set_ctrl(su.CTRL_TABLE)
    names = ("SUP_RX", "SUP_MALFORMED", "NODE_FULL", "LEARN_DROP", "RING_BREAK")
    ring_macs = [su.mac_in_set(target, 0x1000 * kind + target) for target in range(su.SETS) for kind in (1, 2)]
    sans = [su.mac_in_set(target, 0x1000 * kind + target) for target in range(su.SETS) for kind in (3, 4)]
    rng.shuffle(ring_macs)
    rng.shuffle(sans)
    nodes = bench.ring.add_nodes(ring_macs)

    # ring nodes first, then the proxies, so that no learn and update of one set meet
    bench.ring.supervise(nodes)
    await bench.settle(100)
    await learn_all(bench, sans, 0x100)
    await check_state(bench, "filled", range(su.ENTRIES), names)
    if bench.model.table.count() != su.ENTRIES or bench.model.counters[su.NODE_FULL]:
        errors.append("stimulus: model holds %d entries, NODE_FULL %d" % (
            bench.model.table.count(), bench.model.counters[su.NODE_FULL]))
    if bench.irq_rises:
        errors.append("irq rose at %s before the table was full" % bench.irq_rises)

    # a new ring node on both ports: refused twice, bit 14 raised
    first_set, second_set, third_set = rng.sample(range(su.SETS), 3)
    newcomer = bench.ring.add_nodes([su.mac_in_set(first_set, 0x5000)])
    await bench.mid_unit()
    bench.ring.supervise(newcomer)
    await check_state(bench, "new ring node", set_entries(first_set), names)
    if len(bench.irq_rises) != 1:
        errors.append("new ring node: irq rose %d times, expected 1" % len(bench.irq_rises))

    # cleared, then a learn into a full set raises it again
    await clear_irq(bench, su.IRQ_NODE_FULL)
    late_san = su.mac_in_set(second_set, 0x5001)
    await learn_all(bench, [late_san], 0x300)
    await check_state(bench, "new SAN", set_entries(second_set), names)
    if len(bench.irq_rises) != 2:
        errors.append("new SAN: irq rose %d times, expected 2" % len(bench.irq_rises))

    # known entries of full sets: proxy refreshed, ring node left alone, proxy turned ring node;
    # multicast and own sources offer nothing
    await env.cycles(3 * unit)
    refreshed, turned = sans[0], sans[1]
    known_ring = ring_macs[0]
    own = nm.mac_int(env.own_mac)
    await bench.mid_unit()
    await learn_all(bench, [refreshed, known_ring, own, 0x030000000000 | su.mac_in_set(third_set, 0x5002)], 0x400)
    turned_node = bench.ring.add_nodes([turned])
    bench.ring.supervise(turned_node, ports=(B,))
    touched = sorted({su.set_of(mac) for mac in (refreshed, turned, known_ring)})
    await check_state(bench, "known entries", set_entries(*touched), names)

    # with the table disabled a supervision frame is not used, but a learn still is
    await bench.set_ctrl(0)
    bench.ring.supervise(newcomer)
    third_san = su.mac_in_set(third_set, 0x5003)
    await learn_all(bench, [third_san], 0x500)
    await check_state(bench, "table disabled", set_entries(first_set, third_set), names)
    await bench.set_ctrl(su.CTRL_TABLE)
    full_count = bench.model.counters[su.NODE_FULL]
    if full_count != 4:
        errors.append("stimulus: model counts NODE_FULL %d before the mode change, meant 4" % full_count)
    await clear_irq(bench, su.IRQ_NODE_FULL)
    rises = len(bench.irq_rises)

    # mode change while full, with the refused node and SAN sending while the ports are held
    await env.write(rm.CTRL, bench.mode << rm.CTRL_MODE_SHIFT)
    collect_learns(bench)
    bench.advance(bench.now())
    bench.after = bench.now()
    bench.fed = 0
    bench.learns = []
    bench.ring.supervise(newcomer)
    env.il.send(san_frame(late_san, 0x600))
    await env.cycles(64)
    new_mode = su.MODE_REDBOX_PRP
    await env.write(rm.CTRL, new_mode << rm.CTRL_MODE_SHIFT | rm.CTRL_ENABLES)

    # the frames of the held ports never reach the model
    bench._sweep_to(bench.units(bench.now()))
    bench.model.change_mode(new_mode)
    bench.mode = new_mode
    bench.ring.mode = new_mode
    for node in bench.ring.nodes:
        node.mode = new_mode
    bench.after = bench.now()
    bench.fed = 0
    bench.learns = []
    await bench.wait_init("mode change while full")
    await bench.settle(100)
    collect_learns(bench)
    sample = sorted(set(set_entries(first_set, second_set, third_set)) | set(range(3, su.ENTRIES, 11)))
    await check_state(bench, "after the mode change", sample, names)
    if bench.model.table.count() != 1:
        errors.append("stimulus: model holds %d entries after the change, meant the held SAN alone" % (
            bench.model.table.count()))

    # the refused node now finds its set empty
    await bench.mid_unit()
    bench.ring.supervise(newcomer)
    await check_state(bench, "refused node again", set_entries(first_set, second_set), names)
    if len(bench.irq_rises) != rises:
        errors.append("irq rose after the mode change")

    # a supervision frame from the interlink is a learn of its source, not a supervision frame
    bridged, announced = su.mac_in_set(first_set, 0x5004), su.mac_in_set(third_set, 0x5005)
    frame = bytearray(su.pad(su.supervision_frame(bridged, 0, 7, su.MODE_DANH)))
    frame[20:26] = su.mac_bytes(announced)
    env.il.send(bytes(frame))
    await bench.settle(100)
    collect_learns(bench)
    await check_state(bench, "supervision frame from the interlink", set_entries(first_set, third_set), names)
    if bench.model.table.find(bridged) is None or bench.model.table.find(announced) is not None:
        errors.append("stimulus: the model did not learn exactly the interlink frame's source")
    env.log.info("NODE_FULL %d, irq rises %s", bench.model.counters[su.NODE_FULL], bench.irq_rises)
    assert not errors, summary(errors)


# -----------------------------------------------------------------------------
# Learning under load
# -----------------------------------------------------------------------------
def ring_load(bench, nodes):
    """Four copies of a supervision frame from every node on both ports. The repeats are suppressed, not
    forwarded, so the ring egresses keep room for the interlink while every copy reaches the table."""
    for repeat in range(4):
        bench.ring.supervise(nodes, repeat=repeat > 0)


@cocotb.test()
async def test_learn_overflow_at_full_rate(dut):
    """330 new SANs in 60-byte interlink frames back to back, among repeats, ring-node, multicast and own
    sources, with minimum supervision frames on both ports, a sweep visit every 16 cycles and host reads:
    the table fills as the model gives, every refusal counts in NODE_FULL and none in LEARN_DROP."""
    bench = SupBench(dut, 234, mode=su.MODE_REDBOX_SAN, unit=4096, sweep=16, forget=NO_AGING, brk=NO_AGING,
                     loop=False)
    await bench.start()
    env = bench.env
    errors = bench.errors
    rng = random.Random(234)
    await bench.set_ctrl(su.CTRL_TABLE)

    # With the host port off its queue of supervision copies cannot fill the buffer and hold off the
    # interlink, which then runs at its full frame rate.
    await env.write(rm.CTRL, bench.mode << rm.CTRL_MODE_SHIFT | (rm.CTRL_ENABLES & ~nm.CTRL_HOST))
    nodes = bench.ring.add_nodes([su.mac_in_set(target, 0x700 + target) for target in range(su.SETS)])
    bench.ring.supervise(nodes)
    await bench.settle(100)

    # whole 48-bit unicast sources, two of them one bit off OWN_MAC at either end
    own = nm.mac_int(env.own_mac)
    sans = [own ^ 1 << 47, own ^ 1 << 1]
    while len(sans) < 330:
        mac = rng.getrandbits(48) & ~(1 << 40)
        if mac not in sans and mac not in [node.mac for node in nodes] and mac != own:
            sans.append(mac)
    sources = []
    for number, mac in enumerate(sans):
        sources.append(mac)
        if number % 30 == 29:
            sources += [mac, nodes[number % len(nodes)].mac, 0x010000000000 | mac, own]
    ring_load(bench, nodes)
    await env.cycles(200)
    # Most frames end with the bad-frame bit: they are offered when their header is parsed but never
    # queued for the rings, so the rings never hold the interlink off. It then takes a 60-byte frame every
    # 21 cycles, 15 beats and the wait for the start grant at the first beat.
    for number, mac in enumerate(sources):
        env.il.send(san_frame(mac, 0x8000 + number), bad=number % 8 != 0)
    reads = 0
    while not env.il.idle():
        if env.rings[A].source.count() < len(nodes):
            ring_load(bench, nodes)
        await bench.read_entry(rng.randrange(su.ENTRIES))
        reads += 1
        await env.cycles(50)
    ring_busy = not env.rings[A].idle() and not env.rings[B].idle()
    await bench.settle(400)
    learns = collect_learns(bench)
    bench.advance(bench.now())

    if not ring_busy:
        errors.append("stimulus: supervision frames ended before the interlink frames")
    if len(learns) != len(sources):
        errors.append("stimulus: %d interlink frames taken, %d sent" % (len(learns), len(sources)))
    await check_state(bench, "after the load", range(su.ENTRIES), su.COUNTER_NAMES)
    model = bench.model
    refused = model.counters[su.NODE_FULL]
    if model.table.count() < su.ENTRIES - 16 or not refused:
        errors.append("stimulus: model holds %d entries and refused %d learns" % (model.table.count(), refused))
    starts = sorted(cycle for cycle, _ in learns)
    gaps = sorted(later - earlier for earlier, later in zip(starts, starts[1:]))
    close = sum(1 for gap in gaps if gap <= FULL_RATE_GAP)
    if close < len(gaps) * 9 // 10:
        errors.append("stimulus: only %d of %d offers %d cycles apart" % (close, len(gaps), FULL_RATE_GAP))
    env.log.info("%d supervision frames, %d learns (gaps %d to %d cycles, median %d), %d refused, %d reads",
                 model.counters[su.SUP_RX], len(learns), gaps[0], gaps[-1], gaps[len(gaps) // 2], refused, reads)
    assert not errors, summary(errors)


@cocotb.test()
async def test_short_frames_learn_accounting(dut):
    """160 new SANs in 16-byte interlink frames back to back, then groups of four frames of one SAN, under
    minimum supervision frames on both ports: every offer the learn rule cannot drop is stored as the model
    gives, and every other offer is stored or counted in LEARN_DROP, never both."""
    bench = SupBench(dut, 235, mode=su.MODE_REDBOX_SAN, unit=4096, sweep=16, forget=NO_AGING, brk=NO_AGING,
                     loop=False)
    await bench.start()
    env = bench.env
    errors = bench.errors
    rng = random.Random(235)
    await bench.set_ctrl(su.CTRL_TABLE)
    await env.write(rm.CTRL, bench.mode << rm.CTRL_MODE_SHIFT | (rm.CTRL_ENABLES & ~nm.CTRL_HOST))
    nodes = bench.ring.add_nodes([su.mac_in_set(target, 0x700 + target) for target in range(su.SETS)])
    bench.ring.supervise(nodes)
    await bench.settle(100)

    # at most three SANs a set beside its ring node, so that no set is ever full
    sans = [su.mac_in_set(target, 0x10000 * kind + target) for target in range(su.SETS) for kind in (1, 2)]
    sans += [su.mac_in_set(target, 0x30000 + target) for target in rng.sample(range(su.SETS), 32)]
    rng.shuffle(sans)
    groups = [su.mac_in_set(target, 0x40000 + target) for target in rng.sample(range(su.SETS), 24)]
    groups = [mac for mac in groups if sum(su.set_of(other) == su.set_of(mac) for other in sans) < 3]

    ring_load(bench, nodes)
    await env.cycles(200)
    for number, mac in enumerate(sans):
        env.il.send(san_frame(mac, number, length=16), bad=number % 8 != 0)
    while not env.il.idle():
        if env.rings[A].source.count() < len(nodes):
            ring_load(bench, nodes)
        await env.cycles(64)
    await env.cycles(100)
    drops = await bench.read_counter(su.counter_offset(su.LEARN_DROP))
    for number, mac in enumerate(groups):
        if env.rings[A].source.count() < len(nodes):
            ring_load(bench, nodes)
        for repeat in range(4):
            env.il.send(san_frame(mac, 0x100 + 4 * number + repeat, length=16), bad=repeat != 0)
        while not env.il.idle():
            await env.cycles(8)
        await env.cycles(40)
    await bench.settle(400)
    learns = collect_learns(bench)
    group_drops = await bench.read_counter(su.counter_offset(su.LEARN_DROP)) - drops

    read = await bench.read_table()
    proxies = {entry_mac(info, low) for info, low, _ in read.values() if info & su.INFO_VALID and info & su.INFO_PROXY}
    offered = set(sans)
    if len(learns) != len(sans) + 4 * len(groups):
        errors.append("stimulus: %d interlink frames taken, %d sent" % (len(learns), len(sans) + 4 * len(groups)))
    stray = proxies - offered - set(groups)
    if stray:
        errors.append("%d proxies never offered, first %012X" % (len(stray), min(stray)))
    stored = len(proxies & offered)
    if stored + drops != len(sans):
        errors.append("%d of %d SANs stored with LEARN_DROP %d: the sum must be the offers" % (
            stored, len(sans), drops))

    # An offer that comes while the learn before it may still wait can be dropped, and no other.
    # The offers are taken at their first beats, which the 16-byte frames keep equally far from the
    # learn offer itself.
    offers = sorted((cycle, mac) for cycle, mac in learns if mac in offered)
    open_offers = {mac for (before, earlier), (cycle, mac) in zip(offers, offers[1:])
                   if cycle - before < LEARN_WAIT_MAX and mac != earlier}
    bench.advance(bench.now())
    model_proxies = {bench.model.table.entries[index].mac for index in bench.model.table.proxies()}
    lost = sorted((offered - open_offers) & model_proxies - proxies)
    if lost:
        errors.append("%d SANs offered %d or more cycles after the offer before them not stored, first %012X"
                      % (len(lost), LEARN_WAIT_MAX, lost[0]))
    unmodelled = sorted(proxies & offered - model_proxies)
    if unmodelled:
        errors.append("%d SANs stored that the model refuses, first %012X" % (len(unmodelled), unmodelled[0]))
    if drops > len(open_offers):
        errors.append("LEARN_DROP %d with %d offers close enough to the one before to be dropped" % (
            drops, len(open_offers)))
    missing = [mac for mac in groups if mac not in proxies]
    if missing or group_drops:
        errors.append("groups of one SAN: %d of %d not stored, LEARN_DROP rose by %d" % (
            len(missing), len(groups), group_drops))

    # with nothing dropped the whole table follows the model, seen times included
    bench.advance(bench.now())
    if drops == 0:
        errors += bench.compare_table(read)
    else:
        errors += bench.compare_table({index: fields for index, fields in read.items() if index % su.WAYS == 0})
    count = await env.read(su.NODE_COUNT)
    valid = sum(1 for fields in read.values() if fields[0] & su.INFO_VALID)
    if count != valid:
        errors.append("NODE_COUNT %d, %d valid entries read" % (count, valid))
    starts = sorted(cycle for cycle, mac in learns if mac in offered)
    gaps = sorted(later - earlier for earlier, later in zip(starts, starts[1:]))
    env.log.info("%d SANs offered (gaps %d to %d cycles, median %d, %d within reach of a waiting learn), "
                 "%d stored, LEARN_DROP %d, %d groups", len(sans), gaps[0], gaps[-1], gaps[len(gaps) // 2],
                 len(open_offers), stored, drops, len(groups))
    assert not errors, summary(errors)


# -----------------------------------------------------------------------------
# Read window
# -----------------------------------------------------------------------------
async def read_window(bench, index, before=None):
    """Fields of the entry written to NODE_INDEX last (after before, when given) and the cycles from that
    write to the read that saw NODE_INFO bit 31; None when the bit stayed low past the limit."""
    env = bench.env
    if before is not None:
        await env.write(su.NODE_INDEX, before)
    await env.write(su.NODE_INDEX, index)
    written = bench.now()
    while True:
        info = await env.read(su.NODE_INFO)
        if info & su.INFO_LATCHED:
            break
        if bench.now() - written > su.READ_LIMIT + 8:
            return None
    waited = bench.now() - written
    return (info, await env.read(su.NODE_MAC_LO), await env.read(su.NODE_SEEN)), waited


@cocotb.test()
async def test_reads_while_sweep_runs(dut):
    """Host reads with a sweep visit asked for every cycle and minimum supervision frames on both ports:
    single reads, NODE_INDEX written twice before the fields latch, indices above 255, and reads asked for
    in the cycles after a mode change starts its sweep."""
    bench = SupBench(dut, 236, unit=4096, sweep=0, forget=NO_AGING, brk=NO_AGING, loop=False)
    await bench.start()
    env = bench.env
    errors = bench.errors
    rng = random.Random(236)
    await bench.set_ctrl(su.CTRL_TABLE)
    nodes = bench.ring.add_nodes([su.mac_in_set(target, 0x100 * way + target) for target in range(su.SETS)
                                  for way in range(2)])
    bench.ring.supervise(nodes)
    await bench.settle(100)
    bench.advance(bench.now())
    waits = []

    def judge(label, index, result):
        if result is None:
            errors.append("%s: NODE_INFO bit 31 still low %d cycles after NODE_INDEX = %d" % (
                label, su.READ_LIMIT + 8, index))
            return
        fields, waited = result
        waits.append(waited)
        bench.advance(bench.now())
        errors.extend("%s: %s" % (label, text) for text in bench.compare_table({index & 0xFF: fields}))

    loaded = nodes[::4]
    reads = 0
    while reads < 150:
        if env.rings[A].source.count() < len(loaded):
            ring_load(bench, loaded)
        kind = reads % 3
        index = rng.randrange(su.ENTRIES)
        if kind == 0:
            judge("single read", index, await read_window(bench, index))
        elif kind == 1:
            before = rng.randrange(su.ENTRIES)
            judge("NODE_INDEX %d then %d" % (before, index), index, await read_window(bench, index, before))
        else:
            high = index | rng.choice((0x100, 0x8000, 0xFFFFFF00))
            judge("NODE_INDEX %08X" % high, index, await read_window(bench, high))
            readback = await env.read(su.NODE_INDEX)
            if readback != index:
                errors.append("NODE_INDEX reads %08X after %08X was written" % (readback, high))
        reads += 1
    await bench.settle(100)
    await check_state(bench, "after the load", range(0, su.ENTRIES, 3), su.COUNTER_NAMES)

    # reads asked for while the mode change sweeps the table
    held = sorted(bench.model.table.valid())
    for delay in (0, 3, 30):
        await env.write(rm.CTRL, bench.mode << rm.CTRL_MODE_SHIFT)
        await env.cycles(64)
        new_mode = su.MODE_REDBOX_SAN if bench.mode == su.MODE_DANH else su.MODE_DANH
        await env.write(rm.CTRL, new_mode << rm.CTRL_MODE_SHIFT | rm.CTRL_ENABLES)
        await env.cycles(delay)
        index = held[(delay * 7) % len(held)]
        result = await read_window(bench, index)
        count = await env.read(su.NODE_COUNT)
        bench._sweep_to(bench.units(bench.now()))
        bench.model.change_mode(new_mode)
        bench.mode = new_mode
        bench.ring.mode = new_mode
        bench.after = bench.now()
        bench.fed = 0
        judge("%d cycles into the mode change" % delay, index, result)
        if count:
            errors.append("%d cycles into the mode change: NODE_COUNT %d" % (delay, count))
        await bench.wait_init("mode change")

        # the table fills again in the new mode
        await bench.mid_unit()
        bench.ring.supervise(nodes[:8])
        await check_state(bench, "after the mode change %d" % delay, [index] + set_entries(*range(4)),
                          ("SUP_RX", "NODE_FULL"))
        held = sorted(bench.model.table.valid())
    env.log.info("%d reads under load, waits %d to %d cycles", reads, min(waits), max(waits))
    assert not errors, summary(errors)


# -----------------------------------------------------------------------------
# Proxy walk
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_walk_behind_output(dut):
    """256 proxies and an interval of 2,048 cycles: the walk falls behind the ring rate, every walk starts at
    entry 0 and announces entries in order without a gap, frames numbered once each and equal to the model."""
    interval = 2048
    bench = SupBench(dut, 237, mode=su.MODE_REDBOX_SAN, unit=4096, sweep=LONG_SWEEP, forget=NO_AGING,
                     brk=NO_AGING, interval=interval, loop=False)
    await bench.start()
    env = bench.env
    errors = bench.errors
    rng = random.Random(237)
    own = nm.mac_int(env.own_mac)
    await bench.set_ctrl(su.CTRL_TABLE)
    sans = [su.mac_in_set(target, 0x20000 * kind + target) for target in range(su.SETS) for kind in range(1, 5)]
    rng.shuffle(sans)
    await learn_all(bench, sans, 0x900)
    bench.advance(bench.now())
    if len(bench.model.table.proxies()) != su.ENTRIES:
        errors.append("stimulus: model holds %d proxies" % len(bench.model.table.proxies()))
    count = await env.read(su.NODE_COUNT)
    if count != su.ENTRIES:
        errors.append("NODE_COUNT %d after 256 SANs" % count)

    before = {port: len(bench.ring.sent_supervision(port)) for port in (A, B)}
    dest = 0x5A
    enabled = bench.now()
    await bench.set_ctrl(su.CTRL_TRANSMIT | su.CTRL_TABLE | su.CTRL_PROXY | dest << su.CTRL_DEST_SHIFT)
    await env.cycles(3 * interval + interval // 2)
    await bench.set_ctrl(su.CTRL_TABLE)
    disabled = bench.now()
    await bench.settle(2000)
    sent = {port: bench.ring.sent_supervision(port)[before[port]:] for port in (A, B)}

    # both ports carry the model's frames in the model's numbering
    for port in (A, B):
        for number, frame in enumerate(sent[port]):
            verdict = su.parse_supervision(frame.data)
            announced = None if verdict.redbox is None else verdict.mac
            expected = su.supervision_frame(own, dest, number, bench.mode, announced)
            tag_seq = int.from_bytes(frame.data[16:18], "big")
            if frame.data != su.ring_copy(expected, bench.mode, port, tag_seq):
                errors.append("ring %s frame %d is %s, model %s" % (
                    PORT_NAME[port], number, frame.data.hex(), su.ring_copy(expected, bench.mode, port, tag_seq).hex()))
                break
    if [f.data[18:] for f in sent[A]] != [f.data[18:] for f in sent[B]]:
        errors.append("rings A and B carry different supervision frames (%d and %d)" % (len(sent[A]), len(sent[B])))
    for frame in sent[A]:
        verdict = su.parse_supervision(frame.data)
        bench.model.next_frame(verdict.mac if verdict.redbox is not None else None, dest=dest)

    # walks: each own frame starts one from entry 0; a proxy already due may go out first
    walks = []
    for frame in sent[A]:
        verdict = su.parse_supervision(frame.data)
        if verdict.redbox is None:
            walks.append([])
        elif not walks:
            errors.append("proxy frame for %012X before the first own frame" % verdict.mac)
        else:
            walks[-1].append(bench.model.table.find(verdict.mac))
    previous = None
    for number, walk in enumerate(walks):
        body = walk
        if walk and previous is not None and walk[0] == previous + 1 and walk[0] != 0:
            body = walk[1:]
        if body != list(range(len(body))):
            errors.append("walk %d announces entries %s" % (number, walk[:12]))
        previous = walk[-1] if walk else None
    due = (disabled - enabled) // interval
    if not due - 1 <= len(walks) <= due:
        errors.append("%d own frames in %d cycles at an interval of %d" % (len(walks), disabled - enabled, interval))
    if not any(0 < len(walk) < su.ENTRIES for walk in walks[:-1]):
        errors.append("stimulus: no walk was cut short, lengths %s" % [len(walk) for walk in walks])
    _, wrong = await bench.check_counters(names=("SUP_TX", "NODE_FULL", "LEARN_DROP"))
    errors += wrong
    seq = await env.read(su.SUP_SEQ)
    if seq != bench.model.sup_seq:
        errors.append("SUP_SEQ reads %d, model %d" % (seq, bench.model.sup_seq))
    env.log.info("walk lengths %s", [len(walk) for walk in walks])
    assert not errors, summary(errors)


# -----------------------------------------------------------------------------
# Spoiled copies
# -----------------------------------------------------------------------------
SHORT_MAX_LEN = 128


@cocotb.test()
async def test_spoiled_copies_leave_a_path_stale(dut):
    """Copies on B spoiled in one way for each node (bad FCS, TLV length 7, a type 30 TLV first, another
    destination group, runt, oversize) keep no path alive: each node is flagged as if B were cut, the
    malformed ones are counted, the bad ones counted by neither, and good copies clear every flag."""
    unit = 512
    bench = SupBench(dut, 238, unit=unit, sweep=8, forget=200, brk=6, loop=False)
    await bench.start()
    env = bench.env
    errors = bench.errors
    await env.write(nm.REG["MAX_LEN"], SHORT_MAX_LEN)
    await bench.set_ctrl(su.CTRL_TABLE)
    kinds = ("good", "bad FCS", "TLV length 7", "TLV type 30", "destination 01-15-4E-00-02", "runt", "oversize")
    nodes = dict(zip(kinds, bench.ring.add_nodes([su.mac_in_set(50 + n, 0xA00 + n) for n in range(len(kinds))])))
    watched = sorted(su.set_of(node.mac) * su.WAYS for node in nodes.values())
    names = ("SUP_RX", "SUP_MALFORMED", "RING_BREAK", "NODE_FULL")
    spoiled_sent = {"bad FCS": 0, "runt": 0, "oversize": 0}

    def flip_fcs(wire):
        return wire[:-1] + bytes([wire[-1] ^ 0x5A])

    def spoil(kind, node):
        """The copy toward B spoiled. Runts and oversize frames end with a nonzero status and never count as
        supervision frames, so they go straight to the ring input, past the bench's record of frames."""
        copy = node.copy(B)
        if kind == "bad FCS":
            bench.ring.send(B, copy, ident=("sup", node.mac), corrupt=flip_fcs)
        elif kind == "TLV length 7":
            bench.ring.send(B, node.copy(B, length=7), ident=("sup", node.mac))
        elif kind == "TLV type 30":
            bench.ring.send(B, node.copy(B, tlv=su.TLV_REDBOX), ident=("sup", node.mac))
        elif kind.startswith("destination"):
            bench.ring.send(B, copy[:4] + b"\x02" + copy[5:], ident=("sup", node.mac))
        elif kind == "runt":
            env.rings[B].send(copy[:40])
        else:
            frame = su.supervision_frame(node.mac, 0, node.sup_seq, su.MODE_DANH)
            env.rings[B].send(su.hsr_copy(su.pad(frame, SHORT_MAX_LEN + 60), B, node.seq))
        if kind in spoiled_sent:
            spoiled_sent[kind] += 1

    async def run(units, spoiled):
        for _ in range(units):
            await bench.mid_unit()
            for kind, node in nodes.items():
                if spoiled and kind != "good":
                    bench.ring.supervise([node], ports=(A,), repeat=False)
                    node.seq = (node.seq - 1) % su.SEQ_MOD
                    node.sup_seq = (node.sup_seq - 1) % su.SEQ_MOD
                    spoil(kind, node)
                    node.advance()
                else:
                    bench.ring.supervise([node])
            await env.cycles(unit // 2)

    async def port_counters():
        return {name: await env.read_counter(B, index) for name, index in
                (("bad FCS", nm.CNT_FCS_ERROR), ("runt", nm.CNT_RUNT), ("oversize", nm.CNT_OVERSIZE))}

    await run(bench.brk + 4, False)
    await check_state(bench, "good copies", watched, names)
    await run(bench.brk + 4, True)
    await check_state(bench, "copies on B spoiled", watched, names)
    flagged = [kind for kind, node in nodes.items() if bench.model.table.entries[bench.model.table.find(node.mac)].one_path]
    if flagged != list(kinds[1:]):
        errors.append("stimulus: model flags %s" % flagged)
    counted = await port_counters()
    if counted != spoiled_sent:
        errors.append("ring B counters %s, frames sent %s" % (counted, spoiled_sent))
    await run(4, False)
    await check_state(bench, "good copies again", watched, names)
    env.log.info("RING_BREAK %d, SUP_MALFORMED %d, ring B %s", bench.model.counters[su.RING_BREAK],
                 bench.model.counters[su.SUP_MALFORMED], counted)
    assert not errors, summary(errors)


# -----------------------------------------------------------------------------
# Control bits toggled during a break
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_control_bits_during_break(dut):
    """Own frames lost on B: the own flag is kept while SUP_CTRL bit 0 is clear, restarts from the records
    set at the rise and is counted again; with bit 1 clear the entries age together, unflagged, and are
    forgotten while their frames still arrive, then learned again."""
    unit = 512
    bench = SupBench(dut, 239, unit=unit, sweep=8, forget=20, brk=6, interval=2 * unit, loop=True)
    await bench.start()
    env = bench.env
    errors = bench.errors
    nodes = bench.ring.add_nodes([su.mac_in_set(60 + n, 0xB00 + n) for n in range(3)])
    watched = sorted(su.set_of(node.mac) * su.WAYS for node in nodes)
    names = ("SUP_RX", "SUP_MALFORMED", "RING_BREAK", "NODE_FULL")
    bench.ring.cut(B, 0)

    async def run(units):
        for _ in range(units):
            await bench.mid_unit()
            bench.ring.supervise(nodes)
            await env.cycles(unit // 2)

    def expect(label, status, breaks, count):
        model = bench.model
        if (model.status(), model.counters[su.RING_BREAK], model.table.count()) != (status, breaks, count):
            errors.append("stimulus: %s: model own flag %d, %d breaks, %d entries, meant %d, %d, %d" % (
                label, model.status(), model.counters[su.RING_BREAK], model.table.count(), status, breaks, count))

    both = su.CTRL_TRANSMIT | su.CTRL_TABLE
    await bench.set_ctrl(both)
    await run(bench.brk + 4)
    await check_state(bench, "own frames lost on B", watched, names)
    expect("own frames lost on B", 1, 1, 3)

    await bench.set_ctrl(su.CTRL_TABLE)
    await run(bench.brk + 4)
    await check_state(bench, "transmit off", watched, names)
    expect("transmit off", 1, 1, 3)

    await bench.set_ctrl(both)
    await run(3)
    await check_state(bench, "transmit on again", watched, names)
    expect("transmit on again", 0, 1, 3)
    await run(bench.brk + 2)
    await check_state(bench, "transmit on, break lasting", watched, names)
    expect("transmit on, break lasting", 1, 2, 3)

    await bench.set_ctrl(su.CTRL_TRANSMIT)
    await run(bench.brk + 4)
    await check_state(bench, "table off", watched, names)
    expect("table off", 1, 2, 3)
    await run(bench.forget - bench.brk)
    await check_state(bench, "table off past the forget time", watched, names)
    expect("table off past the forget time", 1, 2, 0)

    await bench.set_ctrl(both)
    await run(2)
    await check_state(bench, "table on again", watched, names)
    expect("table on again", 1, 2, 3)
    assert not errors, summary(errors)


# -----------------------------------------------------------------------------
# Sending with the host port disabled
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_own_frames_with_host_port_disabled(dut):
    """SUP_CTRL bit 0 set with both ring ports enabled, first with the host port enabled, then with it
    disabled (CTRL bit 3 clear): an own frame every interval on both rings either way."""
    interval = 1024
    frames = 3
    bench = SupBench(dut, 240, interval=interval, loop=False)
    await bench.start()
    env = bench.env
    errors = bench.errors
    dest = 0x33
    for label, ctrl in (("host port enabled", rm.CTRL_ENABLES), ("host port disabled", rm.CTRL_ENABLES & ~nm.CTRL_HOST)):
        await env.write(rm.CTRL, ctrl)
        before = {port: len(bench.ring.sent_supervision(port)) for port in (A, B)}
        await bench.set_ctrl(su.CTRL_TRANSMIT | dest << su.CTRL_DEST_SHIFT)
        await env.cycles(frames * interval + interval // 2)
        await bench.set_ctrl(0)
        await env.cycles(interval)
        seq = await env.read(su.SUP_SEQ)
        wanted = [bench.model.next_frame(dest=dest) for _ in range(frames)]
        if seq != bench.model.sup_seq:
            errors.append("%s: SUP_SEQ reads %d, model %d" % (label, seq, bench.model.sup_seq))
        for port in (A, B):
            seen = bench.ring.sent_supervision(port)[before[port]:]
            got = [frame.data for frame in seen]
            expected = [su.ring_copy(frame, su.MODE_DANH, port, int.from_bytes(data[16:18], "big"))
                        for frame, data in zip(wanted, got)]
            if len(got) != frames or got != expected:
                errors.append("%s: ring %s sent %d own frames, model %d%s" % (
                    label, PORT_NAME[port], len(got), frames, "" if got == expected else " with other bytes"))
    _, wrong = await bench.check_counters(names=("SUP_TX",))
    errors += wrong
    assert not errors, summary(errors)


@cocotb.test()
async def test_own_record_margin(dut):
    """The own frames stop coming back on one port, then on the other 2 or 3 units later, each order: only
    the gap of 3 raises the own flag, counted in RING_BREAK; a healed ring clears it in every case."""
    unit = 512
    bench = SupBench(dut, 241, unit=unit, sweep=4, forget=200, brk=6, interval=unit, loop=True)
    await bench.start()
    env = bench.env
    errors = bench.errors
    names = ("SUP_RX", "RING_BREAK")
    await bench.mid_unit(0.1)
    await bench.set_ctrl(su.CTRL_TRANSMIT | su.CTRL_TABLE)

    def last_return(port):
        ends = [record.end for ring_port, record in bench.ring.inputs
                if ring_port == port and record.sent and record.ident == ("own", 1 - port)]
        return bench.units(max(ends)) if ends else None

    for first, gap in ((B, 2), (B, 3), (A, 2), (A, 3)):
        label = "ring %s stopped %d units before ring %s" % (PORT_NAME[first], gap, PORT_NAME[1 - first])
        bench.ring.repair()
        await env.cycles(4 * unit)
        await check_state(bench, "healed before " + label, [], names)
        breaks = bench.model.counters[su.RING_BREAK]
        start = bench.units(bench.now()) + 1
        await at_unit(bench, start, 0.6)
        bench.ring.cut(first, 0)
        await at_unit(bench, start + gap, 0.6)
        bench.ring.cut(1 - first, 0)
        await env.cycles((bench.brk + 2) * unit)
        await check_state(bench, label, [], names)
        seen = (last_return(first), last_return(1 - first))
        if None in seen or seen[1] - seen[0] != gap:
            errors.append("stimulus: %s: own frames last back in units %s" % (label, seen))
        if bench.model.counters[su.RING_BREAK] - breaks != (1 if gap >= 3 else 0):
            errors.append("stimulus: %s: model counts %d breaks" % (label, bench.model.counters[su.RING_BREAK] - breaks))
    bench.ring.repair()
    await env.cycles(4 * unit)
    await check_state(bench, "healed", [], names)
    assert not errors, summary(errors)


@cocotb.test()
async def test_break_time_below_margin(dut):
    """SUP_BREAK of 1 and 0, where no age can be at most SUP_BREAK - 2: a node heard on A alone and own frames
    lost on B raise no flag; a flag raised under SUP_BREAK 6 is kept when the time drops to 1."""
    unit = 512
    bench = SupBench(dut, 242, unit=unit, sweep=8, forget=200, brk=6, interval=unit, loop=True)
    await bench.start()
    env = bench.env
    errors = bench.errors
    one_path, both = bench.ring.add_nodes([su.mac_in_set(33, 0xC00), su.mac_in_set(34, 0xC01)])
    watched = [33 * su.WAYS, 34 * su.WAYS]
    names = ("SUP_RX", "RING_BREAK")
    await bench.set_ctrl(su.CTRL_TRANSMIT | su.CTRL_TABLE)

    async def run(units):
        for _ in range(units):
            await bench.mid_unit()
            bench.ring.supervise([one_path], ports=(A,))
            bench.ring.supervise([both])
            await env.cycles(unit // 2)

    # under SUP_BREAK 6 the node on A alone and the own records raise their flags
    bench.ring.cut(B, 0)
    await run(bench.brk + 4)
    await check_state(bench, "SUP_BREAK 6", watched, names)
    raised = bench.model.counters[su.RING_BREAK]
    if raised != 2:
        errors.append("stimulus: model counts %d breaks under SUP_BREAK 6, meant 2" % raised)

    for brk in (1, 0):
        await env.write(su.SUP_BREAK, brk)
        bench.advance(bench.now())
        bench.model.set_times(brk=brk)
        await run(6)
        await check_state(bench, "SUP_BREAK %d, flags kept" % brk, watched, names)

        # healed, so both paths clear, then broken again: nothing rises
        bench.ring.repair()
        await run(3)
        await check_state(bench, "SUP_BREAK %d, healed" % brk, watched, names)
        bench.ring.cut(B, 0)
        await run(8)
        await check_state(bench, "SUP_BREAK %d, broken again" % brk, watched, names)
        await clear_irq(bench, su.IRQ_RING_BREAK)
    if bench.model.counters[su.RING_BREAK] != raised:
        errors.append("stimulus: model counts %d breaks below the margin" % (bench.model.counters[su.RING_BREAK] - raised))
    assert not errors, summary(errors)


# -----------------------------------------------------------------------------
# Counter events together
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_counter_events_together(dut):
    """Frames ending together on A and B in every mix of good and malformed, the good ones refused by a full
    set, with own frames every 256 cycles: SUP_RX, SUP_MALFORMED, NODE_FULL and SUP_TX count every event."""
    interval = 256
    bench = SupBench(dut, 243, unit=4096, sweep=LONG_SWEEP, forget=NO_AGING, brk=NO_AGING, interval=interval,
                     loop=False)
    await bench.start()
    env = bench.env
    errors = bench.errors
    target = 45
    members = bench.ring.add_nodes([su.mac_in_set(target, 0xD00 + way) for way in range(su.WAYS)])
    await bench.set_ctrl(su.CTRL_TABLE)
    bench.ring.supervise(members)
    await bench.settle(64)

    enabled = bench.now()
    await bench.set_ctrl(su.CTRL_TRANSMIT | su.CTRL_TABLE)
    mixes = [(False, False), (False, True), (True, False), (True, True)]
    newcomers = bench.ring.add_nodes([su.mac_in_set(target, 0xD10 + n) for n in range(8)])
    for round_number in range(40):
        for node, (spoil_a, spoil_b) in zip(newcomers, mixes + mixes):
            for port, spoil in ((A, spoil_a), (B, spoil_b)):
                bench.ring.send(port, node.copy(port, length=7 if spoil else None), ident=("sup", node.mac))
            node.advance()
    await bench.settle(200)
    await bench.set_ctrl(su.CTRL_TABLE)
    disabled = bench.now()
    await bench.settle(400)
    sent = len(bench.ring.sent_supervision(A))
    for _ in range(sent):
        bench.model.next_frame()
    bench.advance(bench.now())
    model = bench.model
    counts = (model.counters[su.SUP_RX], model.counters[su.SUP_MALFORMED], model.counters[su.NODE_FULL])
    if counts != (2 * su.WAYS + 320, 320, 320):
        errors.append("stimulus: model counts SUP_RX, SUP_MALFORMED, NODE_FULL %s" % (counts,))
    if not (disabled - enabled) // interval - 1 <= sent <= (disabled - enabled) // interval:
        errors.append("%d own frames on ring A in %d cycles at an interval of %d" % (sent, disabled - enabled, interval))
    await check_state(bench, "events together", set_entries(target), su.COUNTER_NAMES)
    assert not errors, summary(errors)
