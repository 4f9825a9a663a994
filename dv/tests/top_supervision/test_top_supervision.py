# =============================================================================
# test_top_supervision.py : supervision frames and node table at the top level
# =============================================================================
import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge
from scapy.all import Ether, Raw

import node_model as nm
import regs_model as rm
import sup_model as su
from sup_bench import SupBench
from sup_model import SupModel
from tm_fabric import host_sideband

A = nm.PORT_A
B = nm.PORT_B
PORT_NAME = "AB"
SAN_DEST = "02:ee:00:00:00:01"
TEST_ETYPE = 0x88B5

# path latency of a supervision frame from its due cycle to its Start on the ring, not given by the
# specification: a frame later than this, or frames spaced off the interval by more than the jitter,
# count as late
FIRST_FRAME_SLACK = 400

# tests that learn keep the sweep rare, so that learns meet no sweep visit; a whole sweep still fits in
# 16,384 units of 256 cycles
LONG_SWEEP = 0x8000
INTERVAL_JITTER = 64


def san_frame(source, ident):
    payload = ident.to_bytes(4, "big") + bytes(42)
    return bytes(Ether(dst=SAN_DEST, src=":".join("%02x" % b for b in su.mac_bytes(source)), type=TEST_ETYPE)
                 / Raw(payload))


def mac_text(mac):
    return ":".join("%02x" % b for b in su.mac_bytes(mac))


def check_decoded(row, port, mode, hsr_seq, sup_seq, announced, own):
    """tshark's reading of one supervision frame against the fields the model sent."""
    errors = []
    if row["_ws.malformed"]:
        errors.append("tshark marks it malformed")
    tlv = su.TLV_PRP if mode == su.MODE_DANP else su.TLV_HSR
    want_tlvs = "%d,%d" % (tlv, su.TLV_END) if announced is None else "%d,%d,%d" % (tlv, su.TLV_REDBOX, su.TLV_END)
    checks = [("hsr_prp_supervision.version", "1"), ("hsr_prp_supervision.path", "0"),
              ("hsr_prp_supervision.supervision_seqno", str(sup_seq)),
              ("hsr_prp_supervision.tlv.type", want_tlvs),
              ("hsr_prp_supervision.source_mac_address", mac_text(own if announced is None else announced)),
              ("eth.src", mac_text(own))]
    if announced is not None:
        checks.append(("hsr_prp_supervision.red_box_mac_address", mac_text(own)))
    if mode == su.MODE_DANP:
        checks += [("prp.trailer.prp_sequence_nr", str(hsr_seq)), ("prp.trailer.prp_lan", str(su.LAN_ID[port])),
                   ("prp.trailer.prp_size", "46"), ("hsr.sequence_nr", "")]
    else:
        checks += [("hsr.path", str(port)), ("hsr.sequence_nr", str(hsr_seq))]
    for name, want in checks:
        if row[name] != want:
            errors.append("%s is '%s', expected '%s'" % (name, row[name], want))
    return errors


async def read_irq(bench):
    return await bench.env.read(rm.IRQ_STATUS)


# -----------------------------------------------------------------------------
# Frames sent
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_frames_every_mode(dut):
    """Own supervision frames in all five modes: one number on both ring ports, interval, TLV 23 or 20, tshark."""
    interval = 1024
    frames_per_mode = 3
    bench = SupBench(dut, 201, interval=interval, loop=False)
    await bench.start()
    env = bench.env
    own = nm.mac_int(env.own_mac)
    errors = bench.errors
    captured = []
    node_seq = 0
    for mode in su.MODES:
        if mode != bench.mode:
            await bench.change_mode(mode)
        dest = 0x20 + mode
        before = {port: len(bench.ring.sent_supervision(port)) for port in (A, B)}
        enabled = bench.now()
        await bench.set_ctrl(su.CTRL_TRANSMIT | dest << su.CTRL_DEST_SHIFT)
        await env.cycles(frames_per_mode * interval + interval // 2)
        await bench.set_ctrl(0)
        await env.cycles(interval)
        seen = {port: bench.ring.sent_supervision(port)[before[port]:] for port in (A, B)}
        for port in (A, B):
            if len(seen[port]) != frames_per_mode:
                errors.append("mode %d: %d own frames on ring %s, expected %d" % (
                    mode, len(seen[port]), PORT_NAME[port], frames_per_mode))
        for number in range(min(len(seen[A]), len(seen[B]), frames_per_mode)):
            sup_seq = bench.model.sup_seq
            frame = bench.model.next_frame(dest=dest)
            for port in (A, B):
                observed = seen[port][number]
                expected = su.ring_copy(frame, mode, port, node_seq)
                if observed.data != expected:
                    errors.append("mode %d frame %d on ring %s is %s, model %s" % (
                        mode, number, PORT_NAME[port], observed.data.hex(), expected.hex()))
                captured.append((observed.data, port, mode, node_seq, sup_seq, None))
            node_seq += 1

        # first frame one interval after the enable, then one every interval
        starts = [frame.start for frame in seen[A]]
        if starts:
            first = starts[0] - enabled
            if not interval <= first <= interval + FIRST_FRAME_SLACK:
                errors.append("mode %d: first frame starts %d cycles after the enable, interval %d" % (
                    mode, first, interval))
            for earlier, later in zip(starts, starts[1:]):
                if abs(later - earlier - interval) > INTERVAL_JITTER:
                    errors.append("mode %d: frames %d cycles apart, interval %d" % (mode, later - earlier, interval))

    rows = bench.decode([item[0] for item in captured], "sup_every_mode")
    for row, (_, port, mode, node_seq, sup_seq, announced) in zip(rows, captured):
        for text in check_decoded(row, port, mode, node_seq, sup_seq, announced, own):
            errors.append("mode %d ring %s SupSequenceNumber %d: %s" % (mode, PORT_NAME[port], sup_seq, text))
    got, wrong = await bench.check_counters(names=("SUP_TX",))
    errors += wrong
    next_seq = await env.read(su.SUP_SEQ)
    if next_seq != bench.model.sup_seq:
        errors.append("SUP_SEQ reads %d, model %d" % (next_seq, bench.model.sup_seq))
    env.log.info("%d supervision frames decoded by tshark in five modes", len(rows))
    assert not errors, "%d errors, first: %s" % (len(errors), "; ".join(errors[:6]))


async def learn_sans(bench, sans, rounds=2):
    """Interlink frames from each SAN, far apart, so every learn is served at once."""
    env = bench.env
    for round_number in range(rounds):
        for number, san in enumerate(sans):
            env.il.send(san_frame(san, round_number * 100 + number))
            try:
                await env.wait_sources(limit=8000)
            except AssertionError as error:
                bench.errors.append("mode %d: %s" % (bench.mode, error))
                await env.cycles(200)
                env.il.collect()
                bench.learns = [(frame.start, su.mac_int(frame.data[6:12])) for frame in env.il.accepted
                                if frame.start is not None and frame.start > bench.after]
                return
            await env.cycles(64)
    await env.cycles(200)
    env.il.collect()
    bench.learns = [(frame.start, su.mac_int(frame.data[6:12])) for frame in env.il.accepted
                    if frame.start is not None and frame.start > bench.after]


@cocotb.test()
async def test_proxy_frames_both_redbox_modes(dut):
    """Proxy frames for SANs learned from the interlink, walked across the interval, in both RedBox modes."""
    interval = 8192
    bench = SupBench(dut, 202, mode=su.MODE_REDBOX_SAN, interval=interval, sweep=LONG_SWEEP, forget=0x7FFF,
                     brk=0x7FFF, loop=False)
    await bench.start()
    env = bench.env
    own = nm.mac_int(env.own_mac)
    sans = [su.mac_in_set(0, 1), su.mac_in_set(0, 2), su.mac_in_set(5, 3), su.mac_in_set(17, 4),
            su.mac_in_set(40, 5), su.mac_in_set(63, 6)]
    errors = bench.errors
    captured = []
    for mode in (su.MODE_REDBOX_SAN, su.MODE_REDBOX_PRP):
        if mode != bench.mode:
            await bench.change_mode(mode)
        await bench.set_ctrl(su.CTRL_TABLE)
        await learn_sans(bench, sans)
        bench.advance(bench.now())
        proxies = bench.model.table.proxies()
        if len(proxies) != len(sans):
            errors.append("mode %d: model learned %d of %d SANs" % (mode, len(proxies), len(sans)))
        neighbours = [index + 1 for index in proxies if index + 1 not in proxies and index + 1 < su.ENTRIES]
        read = await bench.read_table(proxies + neighbours)
        errors += ["mode %d: %s" % (mode, text) for text in bench.compare_table(read)]
        count = await env.read(su.NODE_COUNT)
        if count != bench.model.table.count():
            errors.append("mode %d: NODE_COUNT %d, model %d" % (mode, count, bench.model.table.count()))

        before = {port: len(bench.ring.sent_supervision(port)) for port in (A, B)}
        enabled = bench.now()
        await bench.set_ctrl(su.CTRL_TRANSMIT | su.CTRL_TABLE | su.CTRL_PROXY)
        await env.cycles(2 * interval + interval // 2)
        await bench.set_ctrl(su.CTRL_TABLE)
        await env.cycles(600)
        stop = bench.now() - 600
        due = su.schedule(enabled, interval, stop, lambda cycle, proxies=set(proxies): proxies)
        seen = {port: bench.ring.sent_supervision(port)[before[port]:] for port in (A, B)}
        for port in (A, B):
            if len(seen[port]) != len(due):
                errors.append("mode %d: %d frames on ring %s, model %d" % (mode, len(seen[port]), PORT_NAME[port],
                                                                         len(due)))
        for number, (cycle, index) in enumerate(due[:min(len(seen[A]), len(seen[B]))]):
            announced = None if index is None else bench.model.table.entries[index].mac
            sup_seq = bench.model.sup_seq
            frame = bench.model.next_frame(announced)
            for port in (A, B):
                observed = seen[port][number]
                tag = observed.data[16:18] if mode != su.MODE_DANP else observed.data[-6:-4]
                node_seq = int.from_bytes(tag, "big")
                expected = su.ring_copy(frame, mode, port, node_seq)
                if observed.data != expected:
                    errors.append("mode %d frame %d (entry %s) on ring %s is %s, model %s" % (
                        mode, number, index, PORT_NAME[port], observed.data.hex(), expected.hex()))
                if observed.start < cycle:
                    errors.append("mode %d frame %d (entry %s) starts at %d, due at %d" % (
                        mode, number, index, observed.start, cycle))
                captured.append((observed.data, port, mode, node_seq, sup_seq, announced))
            if seen[A][number].data[16:18] != seen[B][number].data[16:18]:
                errors.append("mode %d frame %d: sequence numbers differ on A and B" % (mode, number))

    rows = bench.decode([item[0] for item in captured], "sup_proxy")
    for row, (_, port, mode, node_seq, sup_seq, announced) in zip(rows, captured):
        for text in check_decoded(row, port, mode, node_seq, sup_seq, announced, own):
            errors.append("mode %d ring %s SupSequenceNumber %d: %s" % (mode, PORT_NAME[port], sup_seq, text))
    _, wrong = await bench.check_counters(names=("SUP_TX", "LEARN_DROP", "NODE_FULL"))
    errors += wrong
    env.log.info("%d own and proxy frames decoded by tshark", len(rows))
    assert not errors, "%d errors, first: %s" % (len(errors), "; ".join(errors[:6]))


# -----------------------------------------------------------------------------
# Node table
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_table_full(dut):
    """256 nodes learned from supervision frames read back through NODE_INDEX, then a full set counted."""
    bench = SupBench(dut, 203, unit=4096, sweep=64, forget=0x7FFF, brk=0x7FFF, loop=False)
    await bench.start()
    env = bench.env
    await bench.set_ctrl(su.CTRL_TABLE)
    rng = random.Random(203)
    macs = [su.mac_in_set(target, 0x1000 * way + target) for target in range(su.SETS) for way in range(su.WAYS)]
    rng.shuffle(macs)
    nodes = bench.ring.add_nodes(macs)
    for start in range(0, len(nodes), 32):
        bench.ring.supervise(nodes[start:start + 32], ports=(A,))
        await env.wait_sources()
    await bench.settle()
    bench.advance(bench.now())

    errors = bench.errors
    count = await env.read(su.NODE_COUNT)
    if count != su.ENTRIES:
        errors.append("NODE_COUNT %d after 256 nodes, model %d" % (count, bench.model.table.count()))
    errors += bench.compare_table(await bench.read_table())
    status = await read_irq(bench)
    if status & su.IRQ_NODE_FULL:
        errors.append("IRQ bit 14 set before any set was full")

    extra = bench.ring.add_nodes([su.mac_in_set(rng.randrange(su.SETS), 0x7777)])
    bench.ring.supervise(extra, ports=(A,))
    await bench.settle()
    bench.advance(bench.now())
    got, wrong = await bench.check_counters(names=("SUP_RX", "NODE_FULL", "SUP_MALFORMED", "RING_BREAK"))
    errors += wrong
    count = await env.read(su.NODE_COUNT)
    if count != su.ENTRIES:
        errors.append("NODE_COUNT %d after a full set, model 256" % count)
    status = await read_irq(bench)
    if not status & su.IRQ_NODE_FULL:
        errors.append("IRQ_STATUS %04X without bit 14 after a full set" % status)
    if not int(dut.irq.value):
        errors.append("irq low with bit 14 enabled and set")
    await env.write(rm.IRQ_STATUS, su.IRQ_NODE_FULL)
    if await read_irq(bench) & su.IRQ_NODE_FULL:
        errors.append("IRQ bit 14 not cleared by writing 1")
    full_set = su.set_of(extra[0].mac)
    errors += bench.compare_table(await bench.read_table(range(full_set * su.WAYS, full_set * su.WAYS + su.WAYS)))
    env.log.info("256 entries read back, NODE_FULL %d", got[su.NODE_FULL])
    assert not errors, "%d errors, first: %s" % (len(errors), "; ".join(errors[:6]))


WATCHED = list(range(44, 48)) + list(range(120, 124))


@cocotb.test()
async def test_aging_and_return(dut):
    """A node that goes silent is forgotten after SUP_FORGET, not before; a node that returns is new again."""
    unit = 512
    bench = SupBench(dut, 204, unit=unit, sweep=8, forget=16, brk=6, loop=False)
    await bench.start()
    env = bench.env
    await bench.set_ctrl(su.CTRL_TABLE)
    macs = [su.mac_in_set(11, serial) for serial in range(3)] + [su.mac_in_set(30, 9)]
    nodes = bench.ring.add_nodes(macs)
    silent = nodes[:2]
    errors = bench.errors

    async def supervise(group, periods):
        await supervise_for(bench, periods, group)

    await supervise(nodes, 4)
    await bench.settle(64)
    bench.advance(bench.now())
    errors += bench.compare_table(await bench.read_table(WATCHED))

    # the silent nodes are kept up to the forget time and gone once a sweep has seen it pass
    await supervise(nodes[2:], bench.forget - 3)
    bench.advance(bench.now())
    kept = [bench.model.table.find(node.mac) is not None for node in silent]
    if not all(kept):
        errors.append("model forgot a silent node early, stimulus off")
    errors += ["before the forget time: " + text for text in bench.compare_table(await bench.read_table(WATCHED))]
    await supervise(nodes[2:], 6)
    bench.advance(bench.now())
    errors += ["after the forget time: " + text for text in bench.compare_table(await bench.read_table(WATCHED))]
    count = await env.read(su.NODE_COUNT)
    if count != bench.model.table.count():
        errors.append("NODE_COUNT %d, model %d" % (count, bench.model.table.count()))

    # the second silent node returns and takes the lowest free way
    await supervise([silent[1]] + nodes[2:], 2)
    await bench.settle(64)
    bench.advance(bench.now())
    errors += ["after the return: " + text for text in bench.compare_table(await bench.read_table(WATCHED))]
    _, wrong = await bench.check_counters(names=("SUP_RX", "RING_BREAK", "NODE_FULL"))
    errors += wrong
    await bench.check_time()
    assert not errors, "%d errors, first: %s" % (len(errors), "; ".join(errors[:6]))


@cocotb.test()
async def test_malformed_frames(dut):
    """Malformed supervision frames are counted and unused; a frame with a bad FCS is neither counted nor used."""
    bench = SupBench(dut, 205, loop=False)
    await bench.start()
    env = bench.env
    await bench.set_ctrl(su.CTRL_TABLE)
    good, version, tlv, plain = bench.ring.add_nodes([su.mac_in_set(3, 1), su.mac_in_set(4, 2),
                                                      su.mac_in_set(5, 3), su.mac_in_set(6, 4)])
    bench.ring.supervise([good])
    bench.ring.supervise([version], version=2)
    bench.ring.supervise([tlv], tlv=su.TLV_REDBOX)

    # SupVersion 0, a SupPath other than 0 and TLV type 20 in an HSR mode are all taken
    version0, path1, prp_tlv = bench.ring.add_nodes([su.mac_in_set(8, 6), su.mac_in_set(9, 7), su.mac_in_set(10, 8)])
    bench.ring.supervise([version0], version=0)
    bench.ring.supervise([path1], version=0x1001)
    bench.ring.supervise([prp_tlv], tlv=su.TLV_PRP)

    # TLV length, destination group, no HSR tag, VLAN and HSR tags
    bench.ring.send(A, good.copy(A, length=4))
    other_group = bytearray(good.copy(B))
    other_group[4] = 0x02
    bench.ring.send(B, bytes(other_group))
    bench.ring.send(A, su.pad(su.supervision_frame(plain.mac, 0x99, 0, su.MODE_DANH)))
    tagged = good.copy(B)
    bench.ring.send(B, tagged[:12] + bytes.fromhex("81000005") + tagged[12:])

    # a frame that ends with a bad FCS
    lost = bench.ring.add_nodes([su.mac_in_set(7, 5)])[0]
    bench.ring.send(A, lost.copy(A), corrupt=lambda wire: wire[:-1] + bytes([wire[-1] ^ 0xFF]))
    await bench.settle()
    bench.advance(bench.now())

    errors = bench.errors
    _, wrong = await bench.check_counters(names=("SUP_RX", "SUP_MALFORMED"))
    errors += wrong
    errors += bench.compare_table(await bench.read_table(range(12, 44)))
    if bench.model.counters[su.SUP_MALFORMED] != 6 or bench.model.table.count() != 5:
        errors.append("stimulus: model counts %d malformed and holds %d entries, meant 6 and 5" % (
            bench.model.counters[su.SUP_MALFORMED], bench.model.table.count()))
    assert not errors, "%d errors: %s" % (len(errors), "; ".join(errors[:6]))


# -----------------------------------------------------------------------------
# Ring break
# -----------------------------------------------------------------------------
async def supervise_for(bench, periods, nodes=None):
    """One supervision frame from every node each unit, placed a quarter into the unit."""
    for _ in range(periods):
        await bench.mid_unit()
        if nodes or nodes is None and bench.ring.nodes:
            bench.ring.supervise(nodes)
        await bench.env.cycles(bench.unit // 2)


async def ring_break(dut, seed, node_count, segment):
    unit = 512
    bench = SupBench(dut, seed, unit=unit, sweep=8, forget=200, brk=6, interval=2 * unit, loop=True)
    await bench.start()
    env = bench.env
    await bench.set_ctrl(su.CTRL_TRANSMIT | su.CTRL_TABLE)
    nodes = bench.ring.add_nodes([su.mac_in_set(8 + 2 * n, n) for n in range(node_count)])
    watched = sorted(su.set_of(node.mac) * su.WAYS for node in nodes)
    errors = bench.errors

    async def check(label):
        await bench.settle(64)
        bench.advance(bench.now())
        found = bench.compare_table(await bench.read_table(watched))
        status = await env.read(su.SUP_STATUS)
        if status != bench.model.status():
            found.append("SUP_STATUS %d, model %d" % (status, bench.model.status()))
        _, wrong = await bench.check_counters(names=("SUP_RX", "RING_BREAK", "SUP_MALFORMED"))
        irq = await read_irq(bench) & su.IRQ_RING_BREAK
        if irq != bench.model.irq & su.IRQ_RING_BREAK:
            found.append("IRQ_STATUS bit 10 is %d, model %d" % (bool(irq), bool(bench.model.irq & su.IRQ_RING_BREAK)))
        errors.extend("%s: %s" % (label, text) for text in found + wrong)

    await supervise_for(bench, bench.brk + 4)
    await check("whole ring")

    # one direction cut: the copies toward B of nodes up to the segment and the own frames sent out of A
    if bench.irq_rises:
        errors.append("irq rose at %s before any cut" % bench.irq_rises)
    cut = bench.now()
    rises = len(bench.irq_rises)
    bench.ring.cut(B, segment)
    await supervise_for(bench, bench.brk + 4)
    affected = {("own", A)} | {("sup", node.mac) for node in nodes if node.position <= segment}
    last_b = max((record.end for port, record in bench.ring.inputs
                  if port == B and record.sent and record.ident in affected), default=cut)
    await check("direction toward B cut after node %d" % segment)
    raised = bench.irq_rises[rises:]
    latest = cut + (bench.brk + 2) * unit + su.SETS * bench.sweep + 200
    earliest = last_b + (bench.brk - 1) * unit
    if not raised:
        errors.append("irq did not rise after the cut")
    elif not earliest <= raised[0] <= latest:
        errors.append("irq rose %d cycles after the cut, expected %d to %d" % (
            raised[0] - cut, earliest - cut, latest - cut))
    flagged = [n.position for n in nodes
               if (lambda i: i is not None and bench.model.table.entries[i].one_path)(bench.model.table.find(n.mac))]
    if flagged != [n.position for n in nodes if n.position <= segment] or not bench.model.own_flag:
        errors.append("stimulus: model flags nodes %s and own %s" % (flagged, bench.model.own_flag))

    # repaired: every flag clears at the next visit, nothing more counted
    bench.ring.repair()
    await supervise_for(bench, 4)
    await check("repaired")
    return bench, errors


@cocotb.test()
async def test_ring_break_flags_affected_nodes(dut):
    """One direction of the ring cut: IRQ bit 10 within the break time, the nodes behind the cut flagged."""
    bench, errors = await ring_break(dut, 206, node_count=6, segment=3)
    bench.env.log.info("RING_BREAK model %d", bench.model.counters[su.RING_BREAK])
    assert not errors, "%d errors, first: %s" % (len(errors), "; ".join(errors[:6]))


@cocotb.test()
async def test_ring_break_own_frames_only(dut):
    """With no other node on the ring, the own frames alone show the break and its repair."""
    bench, errors = await ring_break(dut, 207, node_count=0, segment=0)
    assert not errors, "%d errors, first: %s" % (len(errors), "; ".join(errors[:6]))
    assert bench.model.counters[su.RING_BREAK] == 1, "stimulus: model counts %d breaks" % (
        bench.model.counters[su.RING_BREAK])


# -----------------------------------------------------------------------------
# Load
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_line_rate_updates(dut):
    """Minimum supervision frames at line rate on both ports with interlink learning at full rate."""
    bench = SupBench(dut, 208, mode=su.MODE_REDBOX_SAN, unit=4096, sweep=16, forget=0x7FFF, brk=0x7FFF,
                     loop=False)
    await bench.start()
    env = bench.env
    await bench.set_ctrl(su.CTRL_TABLE)
    ring_macs = [su.mac_in_set(target, 0x100 * way + target) for target in range(32) for way in range(3)]
    sans = [su.mac_in_set(target, 0x9000 + 0x100 * way + target) for target in range(32, 64) for way in range(2)]
    nodes = bench.ring.add_nodes(ring_macs)

    # each frame goes round four times: the copies after the first are suppressed, not forwarded, so the
    # ring egresses leave room for the interlink while the snoops still take every copy
    for round_number in range(2):
        for repeat in range(4):
            bench.ring.supervise(nodes, repeat=repeat > 0)
    frames = 0
    reads = 0
    while not env.rings[A].idle() or not env.rings[B].idle():
        for _ in range(16):
            env.il.send(san_frame(sans[frames % len(sans)], frames))
            frames += 1

        # host reads keep their 64-cycle bound under the full load
        await bench.read_entry((reads * 37) % su.ENTRIES)
        reads += 1
        await env.cycles(100)
        while env.il.source.count() > 8:
            await env.cycles(16)
    await bench.settle(400)
    env.il.collect()
    offers = [(frame.start, su.mac_int(frame.data[6:12])) for frame in env.il.accepted if frame.start is not None]
    bench.advance(bench.now())

    errors = bench.errors
    read = await bench.read_table()
    ring_entries = {index: fields for index, fields in read.items() if index < 32 * su.WAYS}
    errors += bench.compare_table(ring_entries)
    counters, wrong = await bench.check_counters(names=("SUP_RX", "SUP_MALFORMED", "NODE_FULL"))
    errors += wrong

    # learns: every stored proxy was offered, and every offered source stored, because a learn offered by a
    # frame of 60 bytes or more is served before the next one comes (interface specification, section 3.15)
    learned = {}
    for index, (info, mac_lo, _) in read.items():
        if index >= 32 * su.WAYS and info & su.INFO_VALID:
            learned[(info & 0xFFFF) << 32 | mac_lo] = index
            if not info & su.INFO_PROXY:
                errors.append("entry %d learned from the interlink is not a proxy" % index)
            if index // su.WAYS != su.set_of((info & 0xFFFF) << 32 | mac_lo):
                errors.append("entry %d holds a MAC of set %d" % (index, su.set_of((info & 0xFFFF) << 32 | mac_lo)))
    offered = {mac for _, mac in offers}
    stray = set(learned) - offered
    missing = offered - set(learned)
    drops = counters[su.LEARN_DROP]
    if stray:
        errors.append("%d proxies never offered, first %012X" % (len(stray), min(stray)))
    if missing or drops:
        errors.append("%d offered sources not stored and LEARN_DROP %d, where no learn is dropped at line rate"
                      % (len(missing), drops))
    count = await env.read(su.NODE_COUNT)
    valid = sum(1 for fields in read.values() if fields[0] & su.INFO_VALID)
    if count != valid:
        errors.append("NODE_COUNT %d, %d valid entries read" % (count, valid))
    env.log.info("%d supervision frames, %d interlink frames offered, %d learns dropped, %d proxies, %d reads in the load",
                 bench.model.counters[su.SUP_RX], len(offers), drops, len(learned), reads)
    assert not errors, "%d errors, first: %s" % (len(errors), "; ".join(errors[:6]))


def plan_sans(bench, ring_nodes, rng):
    """Random SAN addresses, each taken only where a model of the table after the ring nodes has a free way,
    until the table is full; no set is ever offered a MAC it has no room for."""
    plan = SupModel(nm.mac_int(bench.env.own_mac), bench.mode)
    plan.set_ctrl(su.CTRL_TABLE, 0)
    for node in ring_nodes:
        plan.receive(A, node.copy(A), 0)
    sans = []
    while plan.table.count() < su.ENTRIES:
        mac = 0x020000000000 | rng.getrandbits(40)
        if plan.table.find(mac) is None and plan.table.free_way(mac) is not None:
            plan.learn(mac, 0)
            sans.append(mac)
    assert not plan.counters[su.NODE_FULL]
    return sans


@cocotb.test()
async def test_learning_at_full_load(dut):
    """Minimum supervision frames on both ports and a learn from every minimum interlink frame: no learn dropped."""
    bench = SupBench(dut, 219, mode=su.MODE_REDBOX_SAN, unit=4096, sweep=16, forget=0x7FFF, brk=0x7FFF,
                     loop=False)
    await bench.start()
    env = bench.env
    await bench.set_ctrl(su.CTRL_TABLE)
    rng = random.Random(219)

    # With the host port off its queue of supervision copies cannot fill the buffer and hold off the
    # interlink, which then runs at its full frame rate.
    await env.write(rm.CTRL, bench.mode << rm.CTRL_MODE_SHIFT | (rm.CTRL_ENABLES & ~nm.CTRL_HOST))

    # one ring node in way 0 of every set before the load, then 192 SANs in the ways left
    nodes = bench.ring.add_nodes([su.mac_in_set(target, 0x700 + target) for target in range(su.SETS)])
    bench.ring.supervise(nodes)
    await bench.settle(100)
    sans = plan_sans(bench, nodes, rng)
    repeated = rng.sample(sans, 96)

    # Four copies of each frame: the repeats are suppressed, not forwarded, so the ring egresses leave room
    # for the interlink, and every copy updates the table. Rounds are added until the interlink is done.
    def supervise_round():
        for repeat in range(4):
            bench.ring.supervise(nodes, repeat=repeat > 0)

    supervise_round()
    await env.cycles(200)
    for number, mac in enumerate(sans + [mac for mac in repeated for _ in range(2)]):
        env.il.send(san_frame(mac, 0x5000 + number))
    reads = 0
    while not env.il.idle():
        if env.rings[A].source.count() < len(nodes):
            supervise_round()
        await bench.read_entry((reads * 37) % su.ENTRIES)
        reads += 1
        await env.cycles(50)
    il_done = bench.now()
    ring_busy = not env.rings[A].idle() and not env.rings[B].idle()
    await bench.settle(400)
    env.il.collect()
    bench.learns = [(frame.start, su.mac_int(frame.data[6:12])) for frame in env.il.accepted
                    if frame.start is not None and frame.start > bench.after]
    bench.advance(bench.now())

    errors = bench.errors
    if not ring_busy:
        errors.append("stimulus: supervision frames ended before the interlink frames, at cycle %d" % il_done)
    if len(bench.learns) != len(sans) + 2 * len(repeated):
        errors.append("stimulus: %d interlink frames taken, %d sent" % (len(bench.learns), len(sans) + 2 * len(repeated)))
    if bench.model.table.count() != su.ENTRIES or len(bench.model.table.proxies()) != len(sans):
        errors.append("stimulus: the model holds %d entries, %d proxies" % (
            bench.model.table.count(), len(bench.model.table.proxies())))
    read = await bench.read_table()
    proxies = {(info & 0xFFFF) << 32 | mac_lo for info, mac_lo, _ in read.values()
               if info & su.INFO_VALID and info & su.INFO_PROXY}
    missing = [mac for mac in sans if mac not in proxies]
    if missing:
        errors.append("%d of %d SANs not in the table, first %012X" % (len(missing), len(sans), missing[0]))
    errors += bench.compare_table(read)
    counters, wrong = await bench.check_counters()
    errors += wrong
    if counters[su.LEARN_DROP]:
        errors.append("LEARN_DROP reads %d after %d learns" % (counters[su.LEARN_DROP], len(bench.learns)))
    count = await env.read(su.NODE_COUNT)
    if count != bench.model.table.count():
        errors.append("NODE_COUNT %d, model %d" % (count, bench.model.table.count()))
    starts = sorted(cycle for cycle, _ in bench.learns)
    gaps = sorted(later - earlier for earlier, later in zip(starts, starts[1:]))
    env.log.info("%d supervision frames, %d learns (gaps %d to %d cycles, median %d), LEARN_DROP %d, %d reads",
                 bench.model.counters[su.SUP_RX], len(starts), gaps[0], gaps[-1], gaps[len(gaps) // 2],
                 counters[su.LEARN_DROP], reads)
    assert not errors, "%d errors, first: %s" % (len(errors), "; ".join(errors[:6]))


# -----------------------------------------------------------------------------
# Reset and mode change
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_reset_mid_sweep(dut):
    """Reset in mid-sweep with supervision running, an access in the first cycle after it, then a clean table."""
    bench = SupBench(dut, 209, unit=256, sweep=4, forget=100, brk=40, interval=1024, loop=True)
    await bench.start()
    env = bench.env
    rng = random.Random(209)
    nodes = bench.ring.add_nodes([su.mac_in_set(20 + n, n) for n in range(4)])
    errors = bench.errors
    for attempt in range(3):
        await bench.set_ctrl(su.CTRL_TRANSMIT | su.CTRL_TABLE)
        for _ in range(4):
            bench.ring.supervise(nodes)
            await env.cycles(256)
        await env.cycles(rng.randrange(1, 64 * bench.sweep))
        await env.assert_reset(8)
        result = await env.first_cycle_access(su.SUP_FORGET, 0x1234 + attempt, su.SUP_FORGET)
        if result["aw"] != 1 or result["ar"] != 1:
            errors.append("reset %d: access taken in cycles %s and %s after reset, expected the first" % (
                attempt, result["aw"], result["ar"]))
        if result["rdata"] != 0x1234 + attempt:
            errors.append("reset %d: first-cycle read of SUP_FORGET %s, expected the value written" % (
                attempt, result["rdata"]))
        await env.wait_init(env.released)
        reset_done = bench.now()

        # everything of the unit back to reset
        expected = {su.SUP_CTRL: 0, su.NODE_COUNT: 0, su.SUP_STATUS: 0, su.SUP_SEQ: 0, su.SUP_UNIT: 0x00098968,
                    su.SUP_FORGET: 0x1234 + attempt, su.NODE_INFO: 0}
        for offset, want in expected.items():
            got = await env.read(offset)
            if got != want:
                errors.append("reset %d: %04X reads %08X, expected %08X" % (attempt, offset, got, want))
        counters = await bench.sup_counters()
        if any(counters):
            errors.append("reset %d: supervision counters %s after reset" % (attempt, counters))
        entries = await bench.read_table(range(80, 96))
        valid = [index for index, fields in entries.items() if fields[0] & su.INFO_VALID]
        if valid:
            errors.append("reset %d: entries %s valid after reset" % (attempt, valid))
        sent_before = sum(len(bench.ring.sent_supervision(port)) for port in (A, B))
        await env.cycles(3 * bench.interval)
        if sum(len(bench.ring.sent_supervision(port)) for port in (A, B)) != sent_before:
            errors.append("reset %d: supervision frames sent before SUP_CTRL was written" % attempt)

        # the unit works again from a fresh start
        bench.after = reset_done
        await bench.configure()
        await bench.set_ctrl(su.CTRL_TABLE)
        bench.ring.supervise(nodes)
        await bench.settle()
        bench.advance(bench.now())
        errors += ["reset %d, table again: %s" % (attempt, text)
                   for text in bench.compare_table(await bench.read_table(range(80, 96)))]
        _, wrong = await bench.check_counters(names=("SUP_RX", "SUP_TX"))
        errors += ["reset %d: %s" % (attempt, text) for text in wrong]

        # the first frame after the reset starts both counters from 0
        before = {port: len(bench.ring.sent_supervision(port)) for port in (A, B)}
        bench.ring.loop = False
        await bench.set_ctrl(su.CTRL_TRANSMIT | su.CTRL_TABLE)
        await env.cycles(bench.interval + bench.interval // 2)
        await bench.set_ctrl(su.CTRL_TABLE)
        await bench.settle()
        frame = bench.model.next_frame()
        for port in (A, B):
            seen = bench.ring.sent_supervision(port)[before[port]:]
            expected = su.ring_copy(frame, su.MODE_DANH, port, 0)
            if [f.data for f in seen] != [expected]:
                errors.append("reset %d: ring %s sent %s after the reset, model %s" % (
                    attempt, PORT_NAME[port], [f.data.hex() for f in seen], expected.hex()))
        bench.ring.loop = True
    assert not errors, "%d errors, first: %s" % (len(errors), "; ".join(errors[:6]))


@cocotb.test()
async def test_mode_change_clears_table(dut):
    """A mode change frees every entry and clears the own-frame records; learning follows the new mode."""
    bench = SupBench(dut, 210, mode=su.MODE_REDBOX_SAN, unit=256, sweep=LONG_SWEEP, forget=100, brk=8,
                     interval=1024, loop=True)
    await bench.start()
    env = bench.env
    await bench.set_ctrl(su.CTRL_TRANSMIT | su.CTRL_TABLE)
    nodes = bench.ring.add_nodes([su.mac_in_set(50, 1), su.mac_in_set(51, 2)])
    await learn_sans(bench, [su.mac_in_set(52, 3)], rounds=1)
    await bench.mid_unit()
    bench.ring.supervise(nodes)
    await bench.settle()
    bench.advance(bench.now())
    errors = bench.errors
    errors += bench.compare_table(await bench.read_table(range(200, 212)))
    if bench.model.table.count() != 3:
        errors.append("stimulus: model holds %d entries, meant 3" % bench.model.table.count())

    # QuadBox learns nothing from the interlink
    await bench.change_mode(su.MODE_QUADBOX)
    count = await env.read(su.NODE_COUNT)
    status = await env.read(su.SUP_STATUS)
    if count or status:
        errors.append("after the mode change NODE_COUNT %d and SUP_STATUS %d" % (count, status))
    await bench.set_ctrl(su.CTRL_TABLE)
    await bench.set_ctrl(su.CTRL_TRANSMIT | su.CTRL_TABLE)
    await learn_sans(bench, [su.mac_in_set(52, 3)], rounds=1)
    await bench.mid_unit()
    bench.ring.supervise(nodes)
    await bench.settle()
    bench.advance(bench.now())
    errors += ["QuadBox: " + text for text in bench.compare_table(await bench.read_table(range(200, 212)))]
    _, wrong = await bench.check_counters(names=("LEARN_DROP", "NODE_FULL", "RING_BREAK"))
    errors += wrong
    assert not errors, "%d errors, first: %s" % (len(errors), "; ".join(errors[:6]))


# -----------------------------------------------------------------------------
# Host and supervision frames
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_host_and_supervision_take_turns(dut):
    """With the host sending without pause, each supervision frame passes at most one host frame begun after it fell due."""
    interval = 1024
    bench = SupBench(dut, 211, interval=interval, loop=False)
    await bench.start()
    env = bench.env
    own = nm.mac_int(env.own_mac)
    side = host_sideband(klass=7, redundant=True)
    count = 240
    for ident in range(count):
        payload = (0x7A000000 + ident).to_bytes(4, "big") + bytes(42)
        env.host.send(bytes(Ether(dst=SAN_DEST, src=mac_text(own), type=TEST_ETYPE) / Raw(payload)), sideband=side)
    await env.cycles(200)
    enabled = bench.now()
    await bench.set_ctrl(su.CTRL_TRANSMIT)
    await env.wait_sources(limit=60000)
    stopped = bench.now()
    await bench.set_ctrl(0)
    await bench.settle(600)
    env.host.collect()

    # host frames by their identifier: the cycle the host port took their first beat
    taken = {}
    for frame in env.host.accepted:
        if frame.start is not None and len(frame.data) >= 18:
            taken[int.from_bytes(frame.data[14:18], "big")] = frame.start
    order = []
    for frame in bench.ring.egress[A]:
        if frame.data[6:12] != su.mac_bytes(own):
            continue
        if su.parse_supervision(frame.data) is not None:
            order.append(("sup", int.from_bytes(frame.data[22:24], "big")))
        elif len(frame.data) >= 24:
            order.append(("host", int.from_bytes(frame.data[20:24], "big")))

    errors = bench.errors
    sups = [position for position, (kind, _) in enumerate(order) if kind == "sup"]
    if len(sups) < (stopped - enabled) // interval - 1:
        errors.append("%d supervision frames among %d host frames, %d were due" % (
            len(sups), len(order) - len(sups), (stopped - enabled) // interval))
    for number, position in enumerate(sups):
        due = enabled + (number + 1) * interval
        passed = [value for kind, value in order[:position] if kind == "host"
                  and taken.get(value, 0) > due + INTERVAL_JITTER]
        if len(passed) > 1:
            errors.append("supervision frame %d, due at %d, followed %d host frames taken after that" % (
                number, due, len(passed)))
    hosts = [value for kind, value in order if kind == "host"]
    if sorted(hosts) != [0x7A000000 + n for n in range(count)]:
        errors.append("%d of %d host frames left ring A" % (len(set(hosts)), count))
    env.log.info("%d supervision frames between %d host frames", len(sups), len(hosts))
    assert not errors, "%d errors, first: %s" % (len(errors), "; ".join(errors[:6]))


@cocotb.test()
async def test_learn_rules(dut):
    """Learning: new proxies, refresh of a proxy, ring nodes left alone, multicast and own sources ignored, aging."""
    unit = 256
    bench = SupBench(dut, 212, mode=su.MODE_REDBOX_SAN, unit=unit, sweep=LONG_SWEEP, forget=30, brk=0x7FFF,
                     loop=False)
    await bench.start()
    env = bench.env
    await bench.set_ctrl(su.CTRL_TABLE)
    ring_node, = bench.ring.add_nodes([su.mac_in_set(33, 1)])
    first, second = su.mac_in_set(33, 2), su.mac_in_set(34, 3)
    group = 0x030000000000 | su.mac_in_set(35, 4)
    own = nm.mac_int(env.own_mac)
    watched = list(range(33 * su.WAYS, 37 * su.WAYS)) + list(range(su.set_of(own) * su.WAYS, su.set_of(own) * su.WAYS + 4))

    await bench.mid_unit()
    bench.ring.supervise([ring_node])
    await bench.settle(64)
    await learn_sans(bench, [first, second, group, own, ring_node.mac], rounds=1)
    await env.cycles(4 * unit)
    await learn_sans(bench, [first], rounds=1)

    # a frame that ends bad is offered when its header is parsed; a full set refuses a learn
    late = su.mac_in_set(34, 5)
    env.il.send(san_frame(late, 77), bad=True)
    fillers = bench.ring.add_nodes([su.mac_in_set(36, 10 + way) for way in range(su.WAYS)])
    await bench.mid_unit()
    bench.ring.supervise(fillers, ports=(A,))
    await bench.settle(64)
    await learn_sans(bench, [su.mac_in_set(36, 20)], rounds=1)
    await bench.mid_unit()
    bench.ring.send(B, su.ring_copy(su.supervision_frame(second, 0, 0, su.MODE_DANH), su.MODE_DANH, B, 9))
    await bench.settle(64)
    bench.advance(bench.now())
    errors = bench.errors
    errors += ["learned: " + text for text in bench.compare_table(await bench.read_table(watched))]
    kinds = [(bench.model.table.find(mac) is not None, bench.model.table.find(mac) is not None
              and bench.model.table.entries[bench.model.table.find(mac)].proxy)
             for mac in (ring_node.mac, first, second, group, own)]
    if kinds != [(True, False), (True, True), (True, False), (False, False), (False, False)]:
        errors.append("stimulus: model entries %s" % kinds)

    # a fast sweep forgets the proxy; the ring nodes are kept by supervision
    await env.write(su.SUP_SWEEP, 4)
    for _ in range(bench.forget + 6):
        await bench.mid_unit()
        bench.ring.supervise([ring_node])
        bench.ring.send(A, su.ring_copy(su.supervision_frame(second, 0, 0, su.MODE_DANH), su.MODE_DANH, A, 10))
        bench.ring.send(B, su.ring_copy(su.supervision_frame(second, 0, 0, su.MODE_DANH), su.MODE_DANH, B, 10))
        await env.cycles(unit // 2)
    await bench.settle(64)
    bench.advance(bench.now())
    errors += ["aged: " + text for text in bench.compare_table(await bench.read_table(watched))]
    if bench.model.table.find(first) is not None:
        errors.append("stimulus: the model kept the proxy")
    _, wrong = await bench.check_counters(names=("SUP_RX", "LEARN_DROP", "NODE_FULL", "RING_BREAK"))
    errors += wrong
    if bench.model.counters[su.NODE_FULL] != 1:
        errors.append("stimulus: model counts NODE_FULL %d" % bench.model.counters[su.NODE_FULL])
    if not await read_irq(bench) & su.IRQ_NODE_FULL:
        errors.append("IRQ bit 14 not set by a learn into a full set")
    assert not errors, "%d errors, first: %s" % (len(errors), "; ".join(errors[:6]))


@cocotb.test()
async def test_danp_lan_down(dut):
    """In DANP the two paths are the two LANs: PRP supervision frames fill the table and a LAN down flags every node."""
    unit = 512
    bench = SupBench(dut, 213, mode=su.MODE_DANP, unit=unit, sweep=8, forget=200, brk=6, interval=2 * unit,
                     loop=False)
    await bench.start()
    env = bench.env
    await bench.set_ctrl(su.CTRL_TRANSMIT | su.CTRL_TABLE)
    nodes = bench.ring.add_nodes([su.mac_in_set(12 + n, n) for n in range(3)])
    watched = sorted(su.set_of(node.mac) * su.WAYS for node in nodes)
    errors = bench.errors

    async def check(label):
        await bench.settle(64)
        bench.advance(bench.now())
        found = bench.compare_table(await bench.read_table(watched))
        status = await env.read(su.SUP_STATUS)
        if status != bench.model.status():
            found.append("SUP_STATUS %d, model %d" % (status, bench.model.status()))
        _, wrong = await bench.check_counters(names=("SUP_RX", "RING_BREAK", "SUP_MALFORMED"))
        errors.extend("%s: %s" % (label, text) for text in found + wrong)

    await supervise_for(bench, bench.brk + 4)
    await check("both LANs")
    bench.ring.cut(B, len(nodes))
    await supervise_for(bench, bench.brk + 4)
    await check("LAN B down")
    if bench.model.counters[su.RING_BREAK] != len(nodes):
        errors.append("stimulus: model counts %d breaks" % bench.model.counters[su.RING_BREAK])
    bench.ring.repair()
    await supervise_for(bench, 4)
    await check("LAN B back")
    assert not errors, "%d errors, first: %s" % (len(errors), "; ".join(errors[:6]))


@cocotb.test()
async def test_proxy_frame_returns_around_ring(dut):
    """A proxy frame of this node that comes back around the ring is an own frame: the entry stays a proxy."""
    interval = 8192
    bench = SupBench(dut, 214, mode=su.MODE_REDBOX_SAN, interval=interval, sweep=LONG_SWEEP, forget=0x7FFF,
                     brk=0x7FFF, loop=True)
    await bench.start()
    env = bench.env
    own = nm.mac_int(env.own_mac)
    san = su.mac_in_set(1, 9)
    await bench.set_ctrl(su.CTRL_TABLE)
    await learn_sans(bench, [san], rounds=1)
    enabled = bench.now()
    await bench.set_ctrl(su.CTRL_TRANSMIT | su.CTRL_TABLE | su.CTRL_PROXY)
    await env.cycles(2 * interval + interval // 2)
    disabled = bench.now()
    await bench.set_ctrl(su.CTRL_TABLE)
    await bench.settle(600)
    bench.advance(bench.now())

    errors = bench.errors
    index = bench.model.table.find(san)
    due = su.schedule(enabled, interval, disabled - FIRST_FRAME_SLACK, lambda cycle: {index})
    want_own = sum(1 for _, entry in due if entry is None)
    want_proxy = len(due) - want_own
    proxies = {port: [f for f in bench.ring.sent_supervision(port) if len(f.data) > 40
                      and f.data[32:34] == bytes([su.TLV_REDBOX, 6])] for port in (A, B)}
    owns = {port: len(bench.ring.sent_supervision(port)) - len(proxies[port]) for port in (A, B)}
    for port in (A, B):
        if len(proxies[port]) != want_proxy or owns[port] != want_own:
            errors.append("ring %s sent %d own and %d proxy frames, model %d and %d" % (
                PORT_NAME[port], owns[port], len(proxies[port]), want_own, want_proxy))
    errors += bench.compare_table(await bench.read_table(range(4, 8)))
    got, wrong = await bench.check_counters(names=("SUP_RX", "NODE_FULL"))
    errors += wrong
    if got[su.SUP_TX] != len(due):
        errors.append("SUP_TX reads %d, schedule %d" % (got[su.SUP_TX], len(due)))
    if index is None or not bench.model.table.entries[index].proxy or want_proxy < 2:
        errors.append("stimulus: the model holds the SAN as %s with %d proxy frames due" % (
            "nothing" if index is None else "proxy" if bench.model.table.entries[index].proxy else "ring node",
            want_proxy))
    if bench.ring.returned < 2 * (want_own + want_proxy):
        errors.append("stimulus: %d frames returned around the ring" % bench.ring.returned)
    env.log.info("proxy frames of %012X on A and B: %d, %d; own %012X", san, len(proxies[A]), len(proxies[B]), own)
    assert not errors, "%d errors, first: %s" % (len(errors), "; ".join(errors[:6]))


@cocotb.test()
async def test_proxy_frames_of_this_node_keep_own_record(dut):
    """Returned proxy frames alone keep the own-frame record of their port; other proxy frames make entries."""
    unit = 512
    bench = SupBench(dut, 217, mode=su.MODE_REDBOX_SAN, unit=unit, sweep=8, forget=200, brk=5,
                     interval=4 * unit, loop=False)
    await bench.start()
    env = bench.env
    own = nm.mac_int(env.own_mac)
    san, other_san, short_san, other_redbox = (su.mac_in_set(40, 1), su.mac_in_set(41, 2), su.mac_in_set(42, 3),
                                               su.mac_in_set(43, 4))
    watched = [target * su.WAYS for target in (40, 41, 42)]
    await bench.set_ctrl(su.CTRL_TRANSMIT | su.CTRL_TABLE)
    errors = bench.errors
    sequence = [0x200]

    def send(port, redbox, announced, length=su.TLV_MAC_LENGTH):
        frame = bytearray(su.supervision_frame(redbox, 0, sequence[0], bench.mode, announced))
        frame[27] = length
        bench.ring.send(port, su.ring_copy(bytes(frame), bench.mode, port, sequence[0]), ident=("proxy", port))
        sequence[0] += 1

    async def returns(ports, periods):
        for _ in range(periods):
            await bench.mid_unit()
            for port in ports:
                send(port, own, san)
            await env.cycles(unit // 2)

    async def check(label, want_status):
        await bench.settle(64)
        bench.advance(bench.now())
        found = bench.compare_table(await bench.read_table(watched))
        status = await env.read(su.SUP_STATUS)
        if status != bench.model.status():
            found.append("SUP_STATUS %d, model %d" % (status, bench.model.status()))
        if bench.model.status() != want_status:
            found.append("stimulus: model own flag %d, meant %d" % (bench.model.status(), want_status))
        _, wrong = await bench.check_counters(names=("SUP_RX", "RING_BREAK", "SUP_MALFORMED", "NODE_FULL"))
        irq = await read_irq(bench) & su.IRQ_RING_BREAK
        if irq != bench.model.irq & su.IRQ_RING_BREAK:
            found.append("IRQ_STATUS bit 10 is %d, model %d" % (bool(irq), bool(bench.model.irq & su.IRQ_RING_BREAK)))
        errors.extend("%s: %s" % (label, text) for text in found + wrong)

    # another RedBox's proxy frame and a type 30 TLV of length 4 announce ring nodes
    await bench.mid_unit()
    send(B, other_redbox, other_san)
    send(B, own, short_san, length=4)
    await returns([A], bench.brk + 4)
    await check("proxy frames returned on A only", 1)
    await returns([A, B], 3)
    await check("proxy frames returned on both ports", 0)
    if bench.model.table.count() != 2 or bench.model.counters[su.RING_BREAK] != 1:
        errors.append("stimulus: model holds %d entries and counts %d breaks, meant 2 and 1" % (
            bench.model.table.count(), bench.model.counters[su.RING_BREAK]))
    assert not errors, "%d errors, first: %s" % (len(errors), "; ".join(errors[:6]))


@cocotb.test()
async def test_departure_not_flagged(dut):
    """Nodes whose last copies on A and B end in adjacent units go silent: no flag, no RING_BREAK, no IRQ bit 10."""
    unit = 512
    bench = SupBench(dut, 218, unit=unit, sweep=8, forget=20, brk=5, loop=False)
    await bench.start()
    env = bench.env
    await bench.set_ctrl(su.CTRL_TABLE)
    targets = (20, 21, 22)
    leaving_ab, leaving_ba, staying = bench.ring.add_nodes([su.mac_in_set(t, 0x600 + t) for t in targets])
    watched = [target * su.WAYS for target in targets]
    errors = bench.errors

    async def check(label):
        await bench.settle(64)
        bench.advance(bench.now())
        found = bench.compare_table(await bench.read_table(watched))
        count = await env.read(su.NODE_COUNT)
        if count != bench.model.table.count():
            found.append("NODE_COUNT %d, model %d" % (count, bench.model.table.count()))
        _, wrong = await bench.check_counters(names=("SUP_RX", "RING_BREAK"))
        if await read_irq(bench) & su.IRQ_RING_BREAK:
            found.append("IRQ_STATUS bit 10 set")
        if bench.model.counters[su.RING_BREAK] or bench.model.irq & su.IRQ_RING_BREAK:
            found.append("stimulus: the model counts a break")
        errors.extend("%s: %s" % (label, text) for text in found + wrong)

    await supervise_for(bench, 3)

    # the last copies: one path of each leaving node in one unit, the other path in the next
    await bench.mid_unit()
    bench.ring.supervise([leaving_ab], ports=(A,))
    bench.ring.supervise([leaving_ba], ports=(B,))
    bench.ring.supervise([staying])
    await env.cycles(unit // 2)
    await bench.mid_unit()
    bench.ring.supervise([leaving_ab], ports=(B,), repeat=True)
    bench.ring.supervise([leaving_ba], ports=(A,), repeat=True)
    bench.ring.supervise([staying])
    await env.cycles(unit // 2)
    await check("last copies")
    for node, later in ((leaving_ab, B), (leaving_ba, A)):
        index = bench.model.table.find(node.mac)
        seen = bench.model.table.entries[index].seen if index is not None else None
        if seen is None or (seen[later] - seen[1 - later]) % su.TIME_MOD != 1:
            errors.append("stimulus: last-seen of %012X is %s, meant one unit apart" % (node.mac, seen))

    # silent past the break time, then past the forget time
    await supervise_for(bench, bench.brk + 3, [staying])
    await check("silent past the break time")
    await supervise_for(bench, bench.forget - bench.brk, [staying])
    await check("silent past the forget time")
    if [bench.model.table.find(node.mac) is None for node in (leaving_ab, leaving_ba, staying)] != [True, True, False]:
        errors.append("stimulus: the model did not forget exactly the leaving nodes")
    if bench.irq_rises:
        errors.append("irq rose at %s" % bench.irq_rises)
    assert not errors, "%d errors, first: %s" % (len(errors), "; ".join(errors[:6]))


@cocotb.test()
async def test_random_epochs(dut):
    """Random joins, departures and cuts of either direction, held for epochs long enough to settle, against the model."""
    unit = 512
    epoch_units = 20
    epochs = 5
    bench = SupBench(dut, 215, unit=unit, sweep=8, forget=12, brk=5, interval=2 * unit, loop=True)
    await bench.start()
    env = bench.env
    rng = random.Random(215)
    sets = rng.sample(range(su.SETS), 16)
    nodes = bench.ring.add_nodes([su.mac_in_set(target, 0x500 + target) for target in sets])
    watched = sorted(target * su.WAYS + way for target in sets for way in range(2))
    await bench.set_ctrl(su.CTRL_TRANSMIT | su.CTRL_TABLE)
    errors = bench.errors
    active = list(nodes)
    for epoch in range(epochs):
        # one change of each kind at the start of the epoch, then steady
        active = [node for node in nodes if rng.random() < 0.7]
        bench.ring.repair()
        cut = rng.choice([None, A, B])
        if cut is not None:
            bench.ring.cut(cut, rng.randrange(len(nodes) + 1))
        await supervise_for(bench, epoch_units, active)
        await bench.settle(64)
        bench.advance(bench.now())
        label = "epoch %d (cut %s, %d nodes active)" % (epoch, "none" if cut is None else sorted(bench.ring.cuts),
                                                        len(active))
        found = bench.compare_table(await bench.read_table(watched))
        status = await env.read(su.SUP_STATUS)
        if status != bench.model.status():
            found.append("SUP_STATUS %d, model %d" % (status, bench.model.status()))
        _, wrong = await bench.check_counters(names=("SUP_RX", "RING_BREAK", "NODE_FULL", "SUP_MALFORMED"))
        irq = await read_irq(bench) & su.IRQ_RING_BREAK
        if irq != bench.model.irq & su.IRQ_RING_BREAK:
            found.append("IRQ_STATUS bit 10 is %d, model %d" % (bool(irq), bool(bench.model.irq & su.IRQ_RING_BREAK)))
        await env.write(rm.IRQ_STATUS, su.IRQ_RING_BREAK)
        bench.model.irq &= ~su.IRQ_RING_BREAK
        errors.extend("%s: %s" % (label, text) for text in found + wrong)
        env.log.info("%s: %d entries, %d breaks", label, bench.model.table.count(), bench.model.counters[su.RING_BREAK])
    assert not errors, "%d errors, first: %s" % (len(errors), "; ".join(errors[:6]))


@cocotb.test()
async def test_reset_while_frame_multiplexed(dut):
    """Reset while an own frame passes the host ingress: afterwards host and supervision frames leave whole."""
    interval = 1024
    bench = SupBench(dut, 216, interval=interval, loop=False)
    await bench.start()
    env = bench.env
    own = nm.mac_int(env.own_mac)
    side = host_sideband(klass=7, redundant=True)
    errors = bench.errors
    for attempt, offset in enumerate((2, 6, 12)):
        enabled = bench.now()
        await bench.set_ctrl(su.CTRL_TRANSMIT)
        while bench.now() < enabled + interval + offset:
            await env.cycles(1)
        await env.assert_reset(4)
        result = await env.first_cycle_access(su.SUP_INTERVAL, interval, su.SUP_SEQ)
        if result["aw"] != 1 or result["ar"] != 1 or result["rdata"] != 0:
            errors.append("reset %d: first-cycle access %s, expected both taken at once and SUP_SEQ 0" % (
                attempt, result))
        await env.wait_init(env.released)
        bench.after = bench.now()
        await bench.configure()

        # one host frame and one own frame, both whole on both ring ports
        before = {port: len(bench.ring.egress[port]) for port in (A, B)}
        payload = (0x7B000000 + attempt).to_bytes(4, "big") + bytes(42)
        env.host.send(bytes(Ether(dst=SAN_DEST, src=mac_text(own), type=TEST_ETYPE) / Raw(payload)), sideband=side)
        await bench.set_ctrl(su.CTRL_TRANSMIT)
        await env.cycles(interval + interval // 2)
        await bench.set_ctrl(0)
        await bench.settle(400)
        frame = bench.model.next_frame()
        for port in (A, B):
            sent = bench.ring.egress[port][before[port]:]
            hosts = [f for f in sent if f.data[20:24] == payload[:4]]
            sups = [f for f in sent if su.parse_supervision(f.data) is not None]
            if len(hosts) != 1 or hosts[0].bad:
                errors.append("reset %d: ring %s sent %d copies of the host frame after the reset" % (
                    attempt, PORT_NAME[port], len(hosts)))
            seq = int.from_bytes(sups[0].data[16:18], "big") if sups else None
            if len(sups) != 1 or sups[0].data != su.ring_copy(frame, su.MODE_DANH, port, seq):
                errors.append("reset %d: ring %s sent %s after the reset, model one frame %s" % (
                    attempt, PORT_NAME[port], [f.data.hex() for f in sups], frame.hex()))
            if any(f.bad for f in sent):
                errors.append("reset %d: ring %s sent a bad frame after the reset" % (attempt, PORT_NAME[port]))
    assert not errors, "%d errors, first: %s" % (len(errors), "; ".join(errors[:6]))


# -----------------------------------------------------------------------------
# Learn offers at a mode change and an interlink disable
# -----------------------------------------------------------------------------
# cycles from the last interlink beat of a new SAN to the address of the CTRL write that disables, the
# most negative still with the frame's first beat before the write
MODE_OFFSETS = (24, 12, 6, 2, 0, -2, -4, -6, -8, -10)
INTERLINK_OFFSETS = (40, 8, 2, -2, -6, -10)
LOAD_LEAD = 200
PROXY_INTERVAL = 512

# An offer made this long before the interlink is disabled has been granted: the specification serves it
# within 9 cycles, and the rest allows for parsing the header, for which it gives no time.
OFFER_SETTLED = 32


class PortWatch:
    """Cycles of every AXI4-Lite write address and of every first and last interlink beat taken."""

    def __init__(self, env):
        self.env = env
        self.writes = []
        self.first_beats = []
        self.last_beats = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle = self.env.now()
            if int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value):
                self.writes.append((cycle, int(dut.s_axil_awaddr.value)))
            if int(dut.s_il_tvalid.value) and int(dut.s_il_tready.value):
                if int(dut.s_il_tuser.value) & 1:
                    self.first_beats.append(cycle)
                if int(dut.s_il_tlast.value):
                    self.last_beats.append(cycle)

    def write_after(self, offset, cycle):
        return min(c for c, address in self.writes if address == offset and c >= cycle)


class OfferBench:
    """Supervision bench in a RedBox mode with load nodes on both ports and self-timed SAN frames."""

    def __init__(self, dut, seed):
        self.bench = SupBench(dut, seed, mode=su.MODE_REDBOX_SAN, unit=4096, sweep=LONG_SWEEP, forget=0x7FFF,
                              brk=0x7FFF, interval=PROXY_INTERVAL, loop=False)
        self.watch = None
        self.nodes = []
        self.trim = 0
        self.timing = None

    async def start(self):
        bench = self.bench
        await bench.start()
        self.watch = PortWatch(bench.env)
        self.nodes = bench.ring.add_nodes([su.mac_in_set(target, 0x400 + target) for target in range(8, 32)])
        await bench.set_ctrl(su.CTRL_TABLE)

    async def san_at_write(self, mac, ident, offset, ctrl):
        """A supervision frame from every load node on both ports, and a frame of a new SAN on the interlink
        whose last beat falls offset cycles before the address of a CTRL write of ctrl. Returns the write's
        cycle."""
        bench = self.bench
        env = bench.env
        bench.ring.supervise(self.nodes)
        base = bench.now() + LOAD_LEAD
        frame = san_frame(mac, ident)
        beats = (len(frame) + 3) // 4
        while bench.now() < base - beats + self.trim:
            await env.cycles(1)
        env.il.send(frame)
        while bench.now() < base + offset:
            await env.cycles(1)
        called = bench.now()
        await env.write(rm.CTRL, ctrl)
        written = self.watch.write_after(rm.CTRL, called)
        self.timing = (base - 2 * beats, offset + beats - 1, written)
        return written

    def measured(self):
        """Cycles from the SAN frame's first and last beat to the write, the last None while it is held.

        The first beat corrects the timing of the next frame."""
        after, lead, written = self.timing
        firsts = [cycle for cycle in self.watch.first_beats if cycle > after]
        lasts = [cycle for cycle in self.watch.last_beats if cycle > after]
        if not firsts:
            return None, None
        self.trim += written - firsts[0] - lead
        return written - firsts[0], written - lasts[0] if lasts else None

    def taken(self, mac):
        env = self.bench.env
        env.il.collect()
        return [(frame.start, su.mac_int(frame.data[6:12])) for frame in env.il.accepted
                if frame.start is not None and frame.data[6:12] == su.mac_bytes(mac)]

    async def read_set(self, mac):
        base = su.set_of(mac) * su.WAYS
        return await self.bench.read_table(range(base, base + su.WAYS))


def holds(read, mac):
    return any(info & su.INFO_VALID and (info & 0xFFFF) << 32 | low == mac for info, low, _ in read.values())


def proxy_frames(bench, after):
    """MACs announced by proxy frames that started on ring A after a cycle, and the number of own frames."""
    own = nm.mac_int(bench.env.own_mac)
    proxies, owns = [], 0
    for frame in bench.ring.sent_supervision(A):
        if frame.start is None or frame.start <= after:
            continue
        verdict = su.parse_supervision(frame.data)
        if verdict.redbox is not None or verdict.mac != own:
            proxies.append(verdict.mac)
        else:
            owns += 1
    return proxies, owns


@cocotb.test()
async def test_offer_across_mode_change(dut):
    """A frame of a new SAN ends around the CTRL write that disables the ports before a change between the two
    RedBox modes, under supervision load: after the sweep the table is empty and no proxy frame announces it."""
    offer = OfferBench(dut, 220)
    await offer.start()
    bench = offer.bench
    env = bench.env
    errors = bench.errors
    modes = (su.MODE_REDBOX_PRP, su.MODE_REDBOX_SAN)
    lines = []
    offsets = []
    for number, offset in enumerate(MODE_OFFSETS):
        old, new = bench.mode, modes[number % 2]
        mac = su.mac_in_set(40 + number, 0x600 + number)
        written = await offer.san_at_write(mac, 0x7000 + number, offset, old << rm.CTRL_MODE_SHIFT)
        await env.write(rm.CTRL, new << rm.CTRL_MODE_SHIFT | rm.CTRL_ENABLES)
        changed = offer.watch.write_after(rm.CTRL, written + 1)
        for ring in env.rings.values():
            ring.source.clear()
        label = "mode %d to %d, SAN frame %d" % (old, new, number)

        # The model takes the learns and frames up to the mode write, then frees every entry. The ring
        # inputs are idle before the ports are let go, and the interlink has nothing more to send.
        taken = offer.taken(mac)
        bench.learns = [item for item in taken if item[0] <= changed]
        if len(bench.learns) != len(taken):
            errors.append("%s: stimulus: the SAN frame was taken after the mode write" % label)
        bench.advance(changed)
        bench.model.change_mode(new)
        bench.mode = new
        bench.ring.mode = new
        while not all(ring.idle() for ring in env.rings.values()):
            await env.cycles(4)
        bench.after = bench.now()
        bench.fed = 0
        bench.learns = []
        await bench.wait_init(label)
        await env.cycles(100)
        first, last = offer.measured()
        label = "mode %d to %d, SAN beats %s to %s cycles before the disable, mode %d cycles after it" % (
            old, new, first, last, changed - written)
        offsets.append((first, last))

        # NODE_COUNT through a whole walk of the new mode, then the SAN's set read back
        enabled = bench.now()
        await bench.set_ctrl(su.CTRL_TRANSMIT | su.CTRL_TABLE | su.CTRL_PROXY)
        counts = set()
        while bench.now() < enabled + 2 * PROXY_INTERVAL + 64:
            counts.add(await env.read(su.NODE_COUNT))
            await env.cycles(64)
        await bench.set_ctrl(su.CTRL_TABLE)
        await bench.settle(300)
        bench.advance(bench.now())
        read = await offer.read_set(mac)
        wanted = bench.model.table.count()
        if counts != {wanted}:
            errors.append("%s: NODE_COUNT read %s, model %d" % (label, sorted(counts), wanted))
        errors += ["%s: %s" % (label, text) for text in bench.compare_table(read)]
        proxies, owns = proxy_frames(bench, changed)
        announced = {bench.model.table.entries[index].mac for index in bench.model.table.proxies()}
        if set(proxies) != announced:
            errors.append("%s: proxy frames for %s in the new mode, model %s" % (
                label, ["%012X" % value for value in proxies], ["%012X" % value for value in announced]))
        if not owns:
            errors.append("%s: stimulus: no own frame sent in the new mode" % label)
        lines.append("%s: NODE_COUNT %s, SAN %s, %d proxy frames" % (
            label, sorted(counts), "held" if holds(read, mac) else "free", len(proxies)))

    _, wrong = await bench.check_counters(names=("LEARN_DROP", "NODE_FULL"))
    errors += wrong
    for line in lines:
        env.log.info(line)
    # from frames that ended well before the disable to frames held across the sweep
    lasts = [last for _, last in offsets]
    if None in lasts or min(lasts) > -100 or max(lasts) < 10:
        errors.append("stimulus: first and last beats at %s cycles before the disabling write" % offsets)
    assert not errors, "%d errors, first: %s" % (len(errors), "; ".join(errors[:6]))


@cocotb.test()
async def test_offer_at_interlink_disable(dut):
    """A frame of a new SAN ends around the CTRL write that disables the interlink alone, under supervision
    load: a learn offered well before is kept, one still waiting may be cleared, and the table follows."""
    offer = OfferBench(dut, 221)
    await offer.start()
    bench = offer.bench
    env = bench.env
    errors = bench.errors
    decided = []
    lines = []
    for number, offset in enumerate(INTERLINK_OFFSETS):
        mac = su.mac_in_set(40 + number, 0x500 + number)
        ctrl = bench.mode << rm.CTRL_MODE_SHIFT | (rm.CTRL_ENABLES & ~nm.CTRL_IL)
        written = await offer.san_at_write(mac, 0x6000 + number, offset, ctrl)
        await env.cycles(100)
        _, measured = offer.measured()
        await env.write(rm.CTRL, bench.mode << rm.CTRL_MODE_SHIFT | rm.CTRL_ENABLES)
        enabled = offer.watch.write_after(rm.CTRL, written + 1)
        await bench.settle(200)
        read = await offer.read_set(mac)
        learned = holds(read, mac)

        # An offer still waiting when the interlink is disabled is cleared and one granted before is kept.
        # Which of the two met an offer made just before the disable the specification leaves to timing.
        taken = offer.taken(mac)
        settled = measured is not None and measured >= OFFER_SETTLED
        after_enable = bool(taken) and taken[0][0] > enabled
        if learned or settled or after_enable:
            decided += taken
        bench.learns = sorted(decided)
        bench.advance(bench.now())
        label = "interlink disabled %s cycles after the last beat" % measured
        errors += ["%s: %s" % (label, text) for text in bench.compare_table(read)]
        lines.append("%s: SAN %s" % (label, "learned" if learned else "not learned"))

    count = await env.read(su.NODE_COUNT)
    if count != bench.model.table.count():
        errors.append("NODE_COUNT %d, model %d" % (count, bench.model.table.count()))
    _, wrong = await bench.check_counters(names=("SUP_RX", "LEARN_DROP", "NODE_FULL"))
    errors += wrong
    for line in lines:
        env.log.info(line)
    assert not errors, "%d errors, first: %s" % (len(errors), "; ".join(errors[:6]))
