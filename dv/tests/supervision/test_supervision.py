# =============================================================================
# test_supervision.py : supervision frames, node table and host multiplexer
# =============================================================================
import os
import random
import struct

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import hsr_frames as hf
import sup_ref as ref
from sup_bench import (LINE_GAP, NODE_COUNT, NODE_INDEX, NODE_INFO, OWN_MAC, RESET_VALUES, SUP_BREAK,
                       SUP_CLASS, SUP_CTRL, SUP_FORGET, SUP_INTERVAL, SUP_SEQ, SUP_STATUS, SUP_SWEEP,
                       SUP_TIME, SUP_UNIT, Bench, decode, padded, rx_sup_frame)

BUILD_DIR = os.environ.get("TM_BUILD_DIR")

CTRL_TX = 1
CTRL_TABLE = 2
CTRL_PROXY = 4


def prp_copy(frame, lan, seq):
    """Padded to 54 bytes, then the redundancy control trailer, as the transmit path sends it."""
    body = frame + bytes(max(0, 54 - len(frame)))
    size = len(body) + 6 - 14
    return body + struct.pack(">HHH", seq, (lan << 12) | size, ref.ETYPE_SUP)


def sideband(user):
    return {
        "sof": user & 1,
        "bad": user >> 1 & 1,
        "mask": user >> 2 & 0xF,
        "class": user >> 6 & 7,
        "redundant": user >> 9 & 1,
        "ts_request": user >> 10 & 1,
        "tag": user >> 11 & 0xFF,
    }


def macs(rng, count, multicast=False):
    out = set()
    while len(out) < count:
        mac = rng.getrandbits(48) & ~(1 << 40)
        if multicast:
            mac |= 1 << 40
        if mac != OWN_MAC:
            out.add(mac)
    return sorted(out)


def unicast_in_set(target, rng):
    while True:
        mac = ref.mac_in_set(target, rng.getrandbits(42) & ~(1 << 34))
        if mac != OWN_MAC:
            return mac


async def timed_table(bench, forget=0x7FFF, brk=0x7FFF, sweep=0xFFFFFF):
    """Settings where nothing ages during a test of the update rules."""
    await bench.write(SUP_FORGET, forget)
    await bench.write(SUP_BREAK, brk)
    await bench.write(SUP_SWEEP, sweep)


async def take_frames(bench, port_frames, settle=12, **kwargs):
    """Frames sent mid-unit, so that the reference time is the one the table writes."""
    await bench.mid_unit()
    now = bench.now()
    await bench.send_frames(port_frames, **kwargs)
    await bench.cycles(settle)
    assert bench.now() == now, "frames crossed a time unit"
    return now


# -----------------------------------------------------------------------------
# Registers and reset
# -----------------------------------------------------------------------------
async def first_cycle_access(bench):
    """A read and a NODE_INDEX write in the first cycle after reset; the window
    answers within 64 cycles with a free entry, because every entry is being freed."""
    dut = bench.dut
    dut.reg_rd_valid.value = 1
    dut.reg_rd_addr.value = SUP_INTERVAL
    dut.reg_wr_valid.value = 1
    dut.reg_wr_addr.value = NODE_INDEX
    dut.reg_wr_data.value = 0x47
    dut.reg_wr_strb.value = 0xF
    await ReadOnly()
    assert int(dut.reg_rd_hit.value) == 1
    assert int(dut.reg_rd_data.value) == RESET_VALUES[SUP_INTERVAL]
    assert int(dut.init_done.value) == 0, "init_done high in the first cycle after reset"
    await FallingEdge(dut.clk)
    dut.reg_wr_valid.value = 0
    dut.reg_rd_valid.value = 0
    for _ in range(65):
        info = await bench.read_value(NODE_INFO)
        if info >> 31:
            break
    assert info >> 31, "NODE_INFO not latched within 64 cycles"
    assert info == 1 << 31, "entry read during the sweep is not free: %08x" % info


@cocotb.test()
async def test_registers_first_cycle(dut):
    """Reset values, a read and a NODE_INDEX write in the first cycle after reset, write masks."""
    bench = Bench(dut, seed=1)
    await bench.start(reset=False)
    await bench.reset()
    await first_cycle_access(bench)

    for addr, value in RESET_VALUES.items():
        got = await bench.read_value(addr)
        expect = 0x47 if addr == NODE_INDEX else (1 << 31 if addr == NODE_INFO else value)
        assert got == expect, "register %04x reads %08x after reset, expected %08x" % (addr, got, expect)

    # undefined addresses in the region are not answered
    for addr in (0x0938, 0x09FC):
        hit, data = await bench.read(addr)
        assert not hit and data == 0

    # field widths and byte strobes
    widths = {SUP_CTRL: 0x0000FF07, SUP_INTERVAL: 0xFFFFFFFF, SUP_UNIT: 0x00FFFFFF,
              SUP_FORGET: 0x00007FFF, SUP_BREAK: 0x00007FFF, SUP_SWEEP: 0x00FFFFFF, NODE_INDEX: 0xFF}
    rng = random.Random(3)
    for addr, mask in widths.items():
        value = rng.getrandbits(32)
        before = await bench.read_value(addr)
        await bench.write(addr, value, strb=0x5)
        bytes_mask = 0x00FF00FF
        expect = ((before & ~bytes_mask) | (value & bytes_mask)) & mask
        got = await bench.read_value(addr)
        assert got == expect, "register %04x after a masked write %08x, expected %08x" % (addr, got, expect)
    await bench.write(SUP_CTRL, 0)

    await bench.init_done(limit=4096)
    assert bench.cycle <= 4096
    assert not bench.errors, bench.errors


@cocotb.test()
async def test_reset_mid_sweep(dut):
    """Reset inside the initial sweep, sweep_start over a filled table, another inside its sweep."""
    bench = Bench(dut, seed=2)
    await bench.start()
    await bench.cycles(20)
    assert int(dut.init_done.value) == 0
    await bench.reset(cycles=2)
    await first_cycle_access(bench)
    await bench.write(SUP_UNIT, 2000)
    assert int(dut.init_done.value) == 0
    await bench.init_done()
    assert 60 <= bench.cycle <= 4096, "sweep took %d cycles" % bench.cycle

    # fill the table, then a mode change frees every entry and the own records
    await timed_table(bench, brk=2)
    await bench.write(SUP_CTRL, CTRL_TABLE | CTRL_TX)
    model = ref.NodeTable()
    rng = random.Random(5)
    for mac in macs(rng, 12):
        now = await take_frames(bench, {0: [rx_sup_frame(mac)]})
        model.supervision(0, mac, now)
    await bench.compare_table(model)

    await FallingEdge(dut.clk)
    dut.sweep_start.value = 1
    await FallingEdge(dut.clk)
    dut.sweep_start.value = 0
    assert int(dut.init_done.value) == 0
    await bench.cycles(30)
    dut.sweep_start.value = 1
    await FallingEdge(dut.clk)
    dut.sweep_start.value = 0
    start = bench.cycle
    await bench.init_done()
    assert bench.cycle - start <= 4096
    model.clear()
    await bench.compare_table(model)
    assert await bench.read_value(SUP_STATUS) == 0

    # a mode change right behind a NODE_INDEX write still answers the window
    for delay in range(4):
        for mac in macs(rng, 2):
            await take_frames(bench, {0: [rx_sup_frame(mac)]})
        await bench.write(NODE_INDEX, ref.set_of(mac) * 4)
        await bench.cycles(delay)
        dut.sweep_start.value = 1
        await FallingEdge(dut.clk)
        dut.sweep_start.value = 0
        for _ in range(65):
            info = await bench.read_value(NODE_INFO)
            if info >> 31:
                break
        assert info >> 31, "window not answered after a mode change, delay %d" % delay
        await bench.init_done()
        assert (await bench.read_value(NODE_COUNT)) == 0
    assert not bench.errors, bench.errors


# -----------------------------------------------------------------------------
# Transmit
# -----------------------------------------------------------------------------
def check_sent(bench, frames, expected, mode):
    """Exact bytes against the reference, sideband, and tshark's reading."""
    assert len(frames) == len(expected), "%d frames sent, %d expected" % (len(frames), len(expected))
    for frame, (seq, announced, redbox) in zip(frames, expected):
        data = ref.sup_frame(OWN_MAC, 0x5A, seq, ref.tlv_for_mode(mode), announced, redbox)
        assert frame["data"] == data, "frame %d bytes\n%s\n%s" % (seq, frame["data"].hex(), data.hex())
        side = sideband(frame["user"])
        assert side == {"sof": 1, "bad": 0, "mask": 0, "class": SUP_CLASS, "redundant": 1,
                        "ts_request": 0, "tag": 0}, side
    wire = []
    for frame in frames:
        plain = padded(frame["data"])
        wire.append(plain)
        if mode != ref.MODE_DANP:
            wire.append(hf.insert_tag(plain, 0, 0x1234))
        else:
            wire.append(prp_copy(frame["data"], 0xA, 0x1234))
    rows = decode(wire, BUILD_DIR)
    step = 2
    for n, (seq, announced, redbox) in enumerate(expected):
        plain, copy = rows[n * step:(n + 1) * step]
        if mode == ref.MODE_DANP:
            assert copy["frame.protocols"].endswith(":prp"), copy
        else:
            assert int(copy["hsr.sequence_nr"]) == 0x1234, copy
        for row in (plain, copy):
            assert "hsr_prp_supervision" in row["frame.protocols"], row
            assert row["hsr_prp_supervision.version"] == "1" and row["hsr_prp_supervision.path"] == "0"
            assert int(row["hsr_prp_supervision.supervision_seqno"]) == seq
            tlv = "%d,30,0" % ref.tlv_for_mode(mode) if redbox else "%d,0" % ref.tlv_for_mode(mode)
            assert row["hsr_prp_supervision.tlv.type"] == tlv, row
            assert hf.mac_int(row["hsr_prp_supervision.source_mac_address"]) == announced
            if redbox:
                assert hf.mac_int(row["hsr_prp_supervision.red_box_mac_address"]) == OWN_MAC
            assert hf.mac_int(row["eth.dst"]) == 0x01154E00015A
            assert hf.mac_int(row["eth.src"]) == OWN_MAC
            assert row["_ws.expert.message"] == "", row


@cocotb.test()
async def test_own_frames_every_mode(dut):
    """Own frames at the interval in every mode, decoded by tshark, counted, under backpressure."""
    bench = Bench(dut, seed=10)
    await bench.start(reset=False)
    for mode in (ref.MODE_DANH, ref.MODE_DANP, ref.MODE_REDBOX_SAN, ref.MODE_REDBOX_PRP,
                 ref.MODE_QUADBOX):
        bench.ready_prob = 1.0 if mode < 2 else 0.5
        await bench.restart(mode)
        await bench.init_done()
        interval = 700
        await bench.write(SUP_INTERVAL, interval)
        await bench.write(SUP_CTRL, CTRL_TX | 0x5A00 | CTRL_PROXY)
        enabled = bench.cycle
        await bench.cycles(4 * interval + 100)
        await bench.write(SUP_CTRL, 0x5A00)
        await bench.cycles(200)
        frames = bench.sup_frames()
        check_sent(bench, frames, [(n, OWN_MAC, None) for n in range(4)], mode)
        if bench.ready_prob == 1.0:
            starts = [f["cycle"] for f in frames]
            assert abs(starts[0] - enabled - interval) <= 12, "first frame %d cycles after enable" % (
                starts[0] - enabled)
            assert all(b - a == interval for a, b in zip(starts, starts[1:])), starts
        assert bench.counts["sup_tx"] == 4
        assert await bench.read_value(SUP_SEQ) == 4
        assert not bench.errors, bench.errors


@cocotb.test()
async def test_proxy_frames(dut):
    """RedBox modes: one proxy frame per proxy entry each interval, in entry order."""
    bench = Bench(dut, seed=20, ready_prob=0.7)
    await bench.start(reset=False)
    for mode in (ref.MODE_REDBOX_SAN, ref.MODE_REDBOX_PRP):
        await bench.restart(mode, unit=4000)
        await bench.init_done()
        await timed_table(bench)
        await bench.write(SUP_CTRL, CTRL_TABLE)
        model = ref.NodeTable()
        rng = random.Random(mode)
        learned = macs(rng, 6)
        for mac in learned:
            await bench.learn(mac)
            await bench.cycles(16)
            model.learn(mac, bench.now())
        # one of them heard on a ring port becomes a ring node and is not announced
        now = await take_frames(bench, {1: [rx_sup_frame(learned[2])]})
        model.supervision(1, learned[2], now)
        await bench.compare_table(model)

        interval = 256 * 24
        await bench.write(SUP_INTERVAL, interval)
        await bench.write(SUP_CTRL, CTRL_TABLE | CTRL_TX | CTRL_PROXY | 0x5A00)
        await bench.cycles(3 * interval + 100)
        await bench.write(SUP_CTRL, CTRL_TABLE | 0x5A00)
        await bench.cycles(300)
        expected = []
        for _ in range(3):
            expected.append((len(expected), OWN_MAC, None))
            for mac in model.proxies():
                expected.append((len(expected), mac, OWN_MAC))
        # the third walk is cut short by the disable, so it may have sent only a part
        sent = bench.sup_frames()
        rounds = 2 * (1 + len(model.proxies())) + 1
        assert rounds <= len(sent) <= len(expected), "%d frames sent" % len(sent)
        check_sent(bench, sent, expected[:len(sent)], mode)
        assert bench.counts["sup_tx"] == len(sent)
        assert not bench.errors, bench.errors


# -----------------------------------------------------------------------------
# Receive and learning
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_node_learning(dut):
    """Nodes learned from received frames of every tag layout, bad and malformed frames ignored."""
    bench = Bench(dut, seed=30)
    await bench.start(unit=1000)
    await bench.init_done()
    await timed_table(bench)
    await bench.write(SUP_CTRL, CTRL_TABLE)
    model = ref.NodeTable()
    rng = random.Random(31)
    nodes = macs(rng, 40)
    taken = 0
    for n, mac in enumerate(nodes * 2):
        port = rng.randrange(2)
        frame = rx_sup_frame(mac, seq=n, vlan=rng.random() < 0.4, hsr=rng.random() < 0.7,
                             tlv_type=rng.choice((ref.TLV_HSR, ref.TLV_PRP)), version=rng.randrange(2),
                             path=rng.randrange(16), dest_byte=rng.randrange(256))
        now = await take_frames(bench, {port: [frame]})
        model.supervision(port, mac, now)
        taken += 1

    # ended bad: not used, not counted
    stranger = macs(rng, 1)[0]
    await take_frames(bench, {0: [rx_sup_frame(stranger)]}, status={(0, 0): 1})
    # malformed: TLV type, TLV length, version, frame too short for the TLV
    bad = [rx_sup_frame(stranger, tlv_type=30), rx_sup_frame(stranger, tlv_length=8),
           rx_sup_frame(stranger, version=2), rx_sup_frame(stranger, hsr=False, vlan=True, truncate=26),
           rx_sup_frame(stranger, hsr=True, vlan=True, truncate=34)]
    for frame in bad:
        await take_frames(bench, {rng.randrange(2): [frame]})
    # own frames count but do not enter the table
    await take_frames(bench, {0: [rx_sup_frame(OWN_MAC)], 1: [rx_sup_frame(OWN_MAC)]})
    taken += 2
    # the EtherType makes a supervision frame: another destination is malformed
    other = bytearray(rx_sup_frame(stranger))
    other[4] = 0x02
    bad.append(bytes(other))
    await take_frames(bench, {0: [bytes(other)]})
    # another EtherType is no supervision frame at all
    other = bytearray(rx_sup_frame(stranger, hsr=False))
    other[12:14] = b"\x88\xfc"
    await take_frames(bench, {1: [bytes(other)]})

    await bench.compare_table(model)
    assert bench.counts["sup_rx"] == taken, "SUP_RX %d, expected %d" % (bench.counts["sup_rx"], taken)
    assert bench.counts["malformed"] == len(bad), "SUP_MALFORMED %d" % bench.counts["malformed"]

    # table disabled: frames counted, table unchanged
    await bench.write(SUP_CTRL, 0)
    await take_frames(bench, {0: [rx_sup_frame(stranger)]})
    await bench.compare_table(model)
    assert bench.counts["sup_rx"] == taken + 1
    assert not bench.errors, bench.errors


@cocotb.test()
async def test_set_full(dut):
    """A fifth node of a set is not stored and counts NODE_FULL, for updates and learns."""
    bench = Bench(dut, seed=40)
    await bench.start(mode=ref.MODE_REDBOX_SAN, unit=1000)
    await bench.init_done()
    await timed_table(bench)
    await bench.write(SUP_CTRL, CTRL_TABLE)
    model = ref.NodeTable()
    rng = random.Random(41)
    target = 37
    same = [unicast_in_set(target, rng) for _ in range(6)]
    for n, mac in enumerate(same[:5]):
        now = await take_frames(bench, {n % 2: [rx_sup_frame(mac)]})
        model.supervision(n % 2, mac, now)
    await bench.learn(same[5])
    await bench.cycles(12)
    model.learn(same[5], bench.now())
    # a known node in a full set is still updated
    now = await take_frames(bench, {1: [rx_sup_frame(same[1])]})
    model.supervision(1, same[1], now)
    await bench.compare_table(model)
    assert model.full == 2
    assert bench.counts["node_full"] == 2 and bench.irq_node_full == 2
    assert not bench.errors, bench.errors


@cocotb.test()
async def test_learn_rules(dut):
    """Learn of new, proxy and ring MACs; multicast, own and non-RedBox learns ignored."""
    bench = Bench(dut, seed=50)
    await bench.start(mode=ref.MODE_REDBOX_PRP, unit=300)
    await bench.init_done()
    await timed_table(bench)
    await bench.write(SUP_CTRL, CTRL_TABLE)
    model = ref.NodeTable()
    rng = random.Random(51)
    a, b, c, d = macs(rng, 4)
    # learns spaced out, so that none finds the table busy
    for mac in (a, b):
        await bench.mid_unit(high=40)
        await bench.learn(mac)
        model.learn(mac, bench.now())
        await bench.cycles(10)
    await bench.cycles(700)
    await bench.mid_unit(high=40)
    await bench.learn(a)
    model.learn(a, bench.now())
    now = await take_frames(bench, {0: [rx_sup_frame(b)]})
    model.supervision(0, b, now)
    await bench.cycles(700)
    await bench.mid_unit(high=40)
    await bench.learn(b)
    model.learn(b, bench.now())
    for mac in (macs(rng, 1, multicast=True)[0], OWN_MAC):
        await bench.cycles(10)
        await bench.learn(mac)
    await bench.cycles(20)
    await bench.compare_table(model)

    # DANH: learns are not taken
    dut.cfg_mode.value = ref.MODE_DANH
    await bench.learn(c)
    await bench.cycles(20)
    await bench.compare_table(model)

    # learning does not depend on the table enable, which gates supervision updates
    dut.cfg_mode.value = ref.MODE_REDBOX_SAN
    await bench.write(SUP_CTRL, 0)
    await bench.mid_unit(high=40)
    await bench.learn(d)
    model.learn(d, bench.now())
    await take_frames(bench, {0: [rx_sup_frame(c)]})
    await bench.cycles(20)
    await bench.compare_table(model)
    assert bench.counts["learn_drop"] == 0
    assert not bench.errors, bench.errors


@cocotb.test()
async def test_learn_collision(dut):
    """Updates of A and B with a learn at each offset around them: every update and every learn kept."""
    bench = Bench(dut, seed=60)
    await bench.start(mode=ref.MODE_REDBOX_SAN, unit=1000)
    await bench.init_done()
    await timed_table(bench)
    await bench.write(SUP_CTRL, CTRL_TABLE)
    rng = random.Random(61)
    pool = macs(rng, 200)
    sup_macs = []
    learned = []
    # a learn offered at each cycle offset around two frames ending together
    for offset in range(-4, 12):
        ma, mb, ml = pool.pop(), pool.pop(), pool.pop()
        sup_macs += [ma, mb]
        learned.append(ml)
        frames = {0: [rx_sup_frame(ma)], 1: [rx_sup_frame(mb)]}
        length = len(bench._beats(frames[0][0]))
        cocotb.start_soon(bench.send_frames(frames))
        await bench.cycles(length + offset)
        await bench.learn(ml)
        await bench.cycles(30)
    entries = await bench.table()
    stored = {e["mac"] for e in entries.values()}
    assert set(sup_macs) <= stored, "supervision updates lost: %s" % (set(sup_macs) - stored)
    assert set(learned) <= stored, "learns lost: %s" % (set(learned) - stored)
    assert bench.counts["learn_drop"] == 0, "%d learns dropped" % bench.counts["learn_drop"]
    assert bench.counts["node_full"] == 0
    assert not bench.errors, bench.errors


@cocotb.test()
async def test_line_rate_with_learning(dut):
    """Minimum frames at line rate on A and B with a learn every 15 cycles: nothing dropped."""
    bench = Bench(dut, seed=70)
    await bench.start(mode=ref.MODE_REDBOX_SAN, unit=100000)
    await bench.init_done()
    await timed_table(bench)
    await bench.write(SUP_CTRL, CTRL_TABLE)
    rng = random.Random(71)
    # distinct sets, so that no set fills
    chosen = {}
    while len(chosen) < 64:
        mac = macs(rng, 1)[0]
        chosen.setdefault(ref.set_of(mac), mac)
    node_macs = [chosen[s] for s in range(0, 64, 2)]
    learn_macs = [chosen[s] for s in range(1, 64, 2)]
    frames_a = [rx_sup_frame(m) for m in node_macs[:16]]
    frames_b = [rx_sup_frame(m) for m in node_macs[16:]]

    async def learner():
        for mac in learn_macs:
            await bench.learn(mac)
            await bench.cycles(13)

    start = bench.cycle
    cocotb.start_soon(learner())
    await bench.send_frames({0: frames_a, 1: frames_b}, gap=LINE_GAP)
    await bench.cycles(40)
    span = bench.cycle - start
    entries = await bench.table()
    stored = {e["mac"] for e in entries.values()}
    assert set(node_macs) <= stored, "supervision updates lost at line rate"
    assert set(learn_macs) <= stored, "learns lost at line rate"
    assert bench.counts["learn_drop"] == 0
    assert bench.counts["sup_rx"] == 32
    cocotb.log.info("line rate: 32 frames and %d learns in %d cycles", len(learn_macs), span)
    assert not bench.errors, bench.errors


@cocotb.test()
async def test_learn_worst_case(dut):
    """Minimum supervision frames at line rate on A and B, a new MAC learned every 15 cycles, a sweep
    visit asked for every cycle and host reads throughout: every MAC learned, LEARN_DROP zero."""
    bench = Bench(dut, seed=72)
    await bench.start(mode=ref.MODE_REDBOX_PRP, unit=100000)
    await bench.init_done()
    await timed_table(bench, sweep=1)
    await bench.write(SUP_CTRL, CTRL_TABLE)
    rng = random.Random(73)
    # at most four MACs a set, so that no set fills
    pool = []
    while len(pool) < 232:
        mac = unicast_in_set(len(pool) % 64, rng)
        if mac not in pool:
            pool.append(mac)
    rng.shuffle(pool)
    node_macs, learn_macs = pool[:32], pool[32:]
    rounds = 143
    frames_a = [rx_sup_frame(node_macs[n % 16], seq=n) for n in range(rounds)]
    frames_b = [rx_sup_frame(node_macs[16 + n % 16], seq=n) for n in range(rounds)]
    waits = []
    done = []

    async def learner():
        for mac in learn_macs:
            await bench.learn(mac)
            await bench.cycles(13)
        done.append(True)

    async def reader():
        while not done:
            entry = await bench.node(rng.randrange(256))
            waits.append(entry["waited"])
            await bench.cycles(rng.randrange(5, 40))
        done.append(True)

    await bench.mid_unit(high=20000)
    now = bench.now()
    cocotb.start_soon(learner())
    cocotb.start_soon(reader())
    await bench.send_frames({0: frames_a, 1: frames_b}, gap=LINE_GAP)
    while len(done) < 2:
        await bench.cycles(10)
    await bench.cycles(20)
    assert bench.now() == now, "run crossed a time unit"

    model = ref.NodeTable()
    for n in range(rounds):
        model.supervision(0, node_macs[n % 16], now)
        model.supervision(1, node_macs[16 + n % 16], now)
    for mac in learn_macs:
        model.learn(mac, now)
    entries = await bench.table()
    stored = {e["mac"]: e["proxy"] for e in entries.values()}
    expect = {row.mac: row.proxy for line in model.sets for row in line if row is not None}
    assert stored == expect, "table differs: missing %s, extra %s" % (
        sorted(set(expect) - set(stored)), sorted(set(stored) - set(expect)))
    assert bench.counts["learn_drop"] == 0, "%d learns dropped" % bench.counts["learn_drop"]
    assert bench.counts["node_full"] == 0 and bench.counts["sup_rx"] == 2 * rounds
    assert await bench.read_value(NODE_COUNT) == 232
    cocotb.log.info("worst case: %d learns, %d host reads, longest window wait %d", len(learn_macs),
                    len(waits), max(waits))
    assert waits and not bench.errors, bench.errors


@cocotb.test()
async def test_learn_merge(dut):
    """A learn waiting behind updates of A and B: an offer of the same MAC merges with it, an offer of
    another MAC while it waits is dropped and counted, and is learned when offered again."""
    bench = Bench(dut, seed=74)
    await bench.start(mode=ref.MODE_REDBOX_SAN, unit=100000)
    await bench.init_done()
    await timed_table(bench)
    await bench.write(SUP_CTRL, CTRL_TABLE)
    rng = random.Random(75)
    ma, mb, first, other = macs(rng, 4)
    table = dut.u_sup.u_table
    grants = []

    async def count_grants():
        while True:
            await RisingEdge(dut.clk)
            if int(table.grant_learn.value):
                grants.append(bench.cycle)

    cocotb.start_soon(count_grants())
    await bench.mid_unit()
    now = bench.now()
    cocotb.start_soon(bench.send_frames({0: [rx_sup_frame(ma)], 1: [rx_sup_frame(mb)]}))
    # offer while B waits behind A, so that the learn waits behind both
    for _ in range(100):
        await FallingEdge(dut.clk)
        if int(table.upd_b_reg.value):
            break
    else:
        raise AssertionError("stimulus: update of B never waited")
    for mac in (first, first, other):
        dut.learn_valid.value = 1
        dut.learn_mac.value = mac
        await FallingEdge(dut.clk)
    dut.learn_valid.value = 0
    await bench.cycles(40)
    assert len(grants) == 1, "learn granted %d times for one MAC offered twice" % len(grants)
    assert bench.counts["learn_drop"] == 1, "%d learns dropped" % bench.counts["learn_drop"]
    await bench.learn(other)
    await bench.cycles(20)
    assert bench.now() == now, "stimulus crossed a time unit"
    model = ref.NodeTable()
    model.supervision(0, ma, now)
    model.supervision(1, mb, now)
    model.learn(first, now)
    model.learn(other, now)
    await bench.compare_table(model, sets=sorted({ref.set_of(m) for m in (ma, mb, first, other)}))
    assert bench.counts["learn_drop"] == 1 and len(grants) == 2
    assert not bench.errors, bench.errors


async def learn_behind_updates(bench, ma, mb, learn_mac):
    """Frames end together on A and B and a learn is offered while B waits behind A, so the learn
    waits in its register; returns at the falling edge where it waits and is not granted."""
    dut = bench.dut
    table = dut.u_sup.u_table
    cocotb.start_soon(bench.send_frames({0: [rx_sup_frame(ma)], 1: [rx_sup_frame(mb)]}))
    for _ in range(100):
        await FallingEdge(dut.clk)
        if int(table.upd_b_reg.value):
            break
    else:
        raise AssertionError("stimulus: update of B never waited")
    dut.learn_valid.value = 1
    dut.learn_mac.value = learn_mac
    await FallingEdge(dut.clk)
    dut.learn_valid.value = 0
    assert int(table.learn_reg.value) == 1 and int(table.grant_learn.value) == 0, \
        "stimulus: the learn is not waiting"


@cocotb.test()
async def test_learn_cleared(dut):
    """HSR-SAN RedBox with a SAN's learn waiting behind A and B: disabling the interlink empties the
    register and keeps both updates, an offer while it is disabled is ignored; a mode change to
    HSR-PRP RedBox empties it too, and no proxy of the old mode appears after the sweep."""
    bench = Bench(dut, seed=76)
    await bench.start(mode=ref.MODE_REDBOX_SAN, unit=100000)
    await bench.init_done()
    await timed_table(bench)
    await bench.write(SUP_CTRL, CTRL_TABLE)
    rng = random.Random(77)
    ma, mb, san, other, ma2, mb2 = macs(rng, 6)
    table = dut.u_sup.u_table
    grants = []

    async def count_grants():
        while True:
            await RisingEdge(dut.clk)
            if int(table.grant_learn.value):
                grants.append(bench.cycle)

    cocotb.start_soon(count_grants())

    # interlink disabled while the learn waits, and an offer while it is disabled
    await bench.mid_unit()
    now = bench.now()
    await learn_behind_updates(bench, ma, mb, san)
    dut.cfg_il_enable.value = 0
    await bench.cycles(3)
    await bench.learn(other)
    await bench.cycles(30)
    assert not grants, "learn granted at cycles %s with the interlink disabled" % grants
    assert bench.counts["learn_drop"] == 0, "%d learns dropped" % bench.counts["learn_drop"]
    dut.cfg_il_enable.value = 1
    await bench.cycles(20)
    model = ref.NodeTable()
    model.supervision(0, ma, now)
    model.supervision(1, mb, now)
    sets = sorted({ref.set_of(m) for m in (ma, mb, san, other, ma2, mb2)})
    await bench.compare_table(model, sets=sets)
    # enabled again, the next offer of the SAN is learned
    await bench.learn(san)
    await bench.cycles(20)
    assert bench.now() == now, "stimulus crossed a time unit"
    model.learn(san, now)
    await bench.compare_table(model, sets=sets)
    assert len(grants) == 1

    # mode change to HSR-PRP RedBox while a learn of another SAN waits
    await bench.mid_unit()
    await learn_behind_updates(bench, ma2, mb2, other)
    dut.cfg_mode.value = ref.MODE_REDBOX_PRP
    dut.sweep_start.value = 1
    await FallingEdge(dut.clk)
    dut.sweep_start.value = 0
    await bench.init_done()
    await bench.cycles(40)
    assert len(grants) == 1, "learn granted at cycles %s across the mode change" % grants[1:]
    model.clear()
    await bench.compare_table(model, sets=sets)
    assert bench.counts["learn_drop"] == 0
    assert not bench.errors, bench.errors


# -----------------------------------------------------------------------------
# Sweep, aging and breaks
# -----------------------------------------------------------------------------
UNIT = 256
SWEEP = 4  # one round of 64 visits takes about one unit


async def aging_setup(bench, forget, brk, ctrl=CTRL_TABLE):
    await bench.write(SUP_FORGET, forget)
    await bench.write(SUP_BREAK, brk)
    await bench.write(SUP_SWEEP, SWEEP)
    await bench.write(SUP_CTRL, ctrl)


async def until_unit(bench, unit):
    while bench.now() < unit or bench.cycle % UNIT < 16:
        await FallingEdge(bench.dut.clk)


@cocotb.test()
async def test_aging_and_forget(dut):
    """Ring and proxy entries freed after the forget time, kept up to it."""
    bench = Bench(dut, seed=80)
    await bench.start(mode=ref.MODE_REDBOX_SAN, unit=UNIT)
    await bench.init_done()
    forget = 6
    await aging_setup(bench, forget, brk=20)
    rng = random.Random(81)
    ring, proxy, late = macs(rng, 3)
    sets = sorted({ref.set_of(m) for m in (ring, proxy, late)})
    model = ref.NodeTable()
    now = await take_frames(bench, {0: [rx_sup_frame(ring)], 1: [rx_sup_frame(ring)]}, settle=4)
    model.supervision(0, ring, now)
    model.supervision(1, ring, now)
    await bench.learn(proxy)
    await bench.cycles(8)
    model.learn(proxy, bench.now())
    assert bench.now() == now
    t0 = now

    await until_unit(bench, t0 + 5)
    now = await take_frames(bench, {1: [rx_sup_frame(late)]})
    model.supervision(1, late, now)
    t_late = now

    # up to t0 + forget every visit saw ages of at most forget
    await until_unit(bench, t0 + forget)
    await bench.compare_table(model, sets=sets)

    # two rounds after t0 + forget + 1 both are gone, the later node stays
    await until_unit(bench, t0 + forget + 3)
    model.sweep_all(bench.now(), forget, 20)
    await bench.compare_table(model, sets=sets)
    assert model.count() == 1

    await until_unit(bench, t_late + forget + 3)
    model.sweep_all(bench.now(), forget, 20)
    await bench.compare_table(model, sets=sets)
    assert model.count() == 0
    assert await bench.read_value(NODE_COUNT) == 0
    assert not bench.errors, bench.errors


async def heartbeat(bench, port_macs, units):
    """Supervision frames of the given MACs once a unit on the given ports."""
    for _ in range(units):
        await bench.mid_unit(high=120)
        await bench.send_frames({port: [rx_sup_frame(m) for m in group] for port, group in port_macs.items()})
        start = bench.now()
        while bench.now() == start:
            await FallingEdge(bench.dut.clk)


@cocotb.test()
async def test_one_path_and_ring_break(dut):
    """One-path flags rise once per break, each counted, four in one visit, and clear again."""
    bench = Bench(dut, seed=90)
    await bench.start(unit=UNIT)
    await bench.init_done()
    brk = 3
    await aging_setup(bench, forget=60, brk=brk)
    rng = random.Random(91)
    target = 11
    group = [unicast_in_set(target, rng) for _ in range(4)]
    other = macs(rng, 1)[0]

    await heartbeat(bench, {0: group + [other], 1: group + [other]}, 3)
    assert await bench.read_value(NODE_COUNT) == 5
    # B goes silent for the group: four flags rise, together in one visit
    await heartbeat(bench, {0: group + [other], 1: [other]}, brk + 7)
    for way in range(4):
        entry = await bench.node(target * 4 + way)
        assert entry["valid"] and entry["one_path"], entry
    entry = await bench.node(ref.set_of(other) * 4)
    assert entry["mac"] == other and not entry["one_path"]
    assert bench.counts["ring_break"] == 4 and bench.irq_ring_break == 4, bench.counts

    # B back: flags clear without a count
    await heartbeat(bench, {0: group, 1: group}, 6)
    for way in range(4):
        assert not (await bench.node(target * 4 + way))["one_path"]
    assert bench.counts["ring_break"] == 4

    # now A silent for one node: rises again
    await heartbeat(bench, {1: group[:1]}, brk + 7)
    assert (await bench.node(target * 4))["one_path"]
    assert bench.counts["ring_break"] == 5 and bench.irq_ring_break == 5
    assert await bench.read_value(SUP_STATUS) == 0
    assert not bench.errors, bench.errors


@cocotb.test()
async def test_break_in_every_visit(dut):
    """Sixteen full sets lose B together with a visit every cycle: every flag counted once."""
    bench = Bench(dut, seed=95)
    unit = 4096
    await bench.start(unit=unit)
    await bench.init_done()
    brk = 2
    await bench.write(SUP_FORGET, 60)
    await bench.write(SUP_BREAK, brk)
    await bench.write(SUP_SWEEP, 1)
    await bench.write(SUP_CTRL, CTRL_TABLE)
    rng = random.Random(96)
    nodes = [unicast_in_set(target, rng) for target in range(20, 36) for _ in range(4)]

    async def beat(ports):
        await bench.mid_unit(low=16, high=unit - 200)
        start = bench.now()
        await bench.send_frames({port: [rx_sup_frame(m) for m in nodes] for port in ports})
        while bench.now() == start:
            await FallingEdge(dut.clk)

    for _ in range(2):
        await beat((0, 1))
    assert await bench.read_value(NODE_COUNT) == 64
    for _ in range(brk + 3):
        await beat((0,))
    assert bench.counts["ring_break"] == 64, bench.counts
    assert bench.irq_ring_break == 64
    for target in (20, 27, 35):
        for way in range(4):
            assert (await bench.node(target * 4 + way))["one_path"]
    assert not bench.errors, bench.errors


@cocotb.test()
async def test_own_frame_records(dut):
    """Own frames seen on A and B: no entry, own one-path flag, break counted, cleared by a mode change."""
    bench = Bench(dut, seed=100)
    await bench.start(unit=UNIT)
    await bench.init_done()
    brk = 3
    await bench.write(SUP_INTERVAL, 0x7FFFFFFF)
    await aging_setup(bench, forget=60, brk=brk, ctrl=CTRL_TABLE | CTRL_TX)

    # never seen counts as seen at enable: both ages grow, no flag
    await heartbeat(bench, {}, brk + 6)
    assert await bench.read_value(SUP_STATUS) == 0
    await heartbeat(bench, {0: [OWN_MAC], 1: [OWN_MAC]}, 3)
    assert await bench.read_value(SUP_STATUS) == 0
    await heartbeat(bench, {0: [OWN_MAC]}, brk + 7)
    assert await bench.read_value(SUP_STATUS) == 1
    assert bench.counts["ring_break"] == 1 and bench.irq_ring_break == 1
    assert await bench.read_value(NODE_COUNT) == 0
    await heartbeat(bench, {0: [OWN_MAC], 1: [OWN_MAC]}, 6)
    assert await bench.read_value(SUP_STATUS) == 0
    await heartbeat(bench, {1: [OWN_MAC]}, brk + 7)
    assert await bench.read_value(SUP_STATUS) == 1
    assert bench.counts["ring_break"] == 2

    # a mode change clears both records: both old, no flag
    await FallingEdge(dut.clk)
    dut.sweep_start.value = 1
    await FallingEdge(dut.clk)
    dut.sweep_start.value = 0
    await bench.init_done()
    assert await bench.read_value(SUP_STATUS) == 0
    await heartbeat(bench, {}, 6)
    assert await bench.read_value(SUP_STATUS) == 0
    assert bench.counts["ring_break"] == 2
    assert bench.counts["sup_rx"] > 0
    assert not bench.errors, bench.errors


@cocotb.test()
async def test_time_and_window(dut):
    """SUP_TIME against the cycle count, NODE_INDEX answered within 64 cycles under load."""
    bench = Bench(dut, seed=110)
    await bench.start(unit=37)
    await bench.init_done()
    await bench.write(SUP_SWEEP, 1)
    rng = random.Random(1)
    for _ in range(5):
        await bench.cycles(rng.randrange(100, 400))
        while bench.cycle % 37 in (0, 36, 35):
            await FallingEdge(dut.clk)
        expect = bench.now()
        got = await bench.read_value(SUP_TIME)
        assert got == expect, "SUP_TIME %d, reference %d" % (got, expect)
    worst = 0
    for index in range(0, 256, 7):
        entry = await bench.node(index)
        worst = max(worst, entry["waited"])
    cocotb.log.info("read window: longest wait %d cycles with a sweep visit every cycle", worst)
    assert worst <= 64
    assert not bench.errors, bench.errors


# -----------------------------------------------------------------------------
# Host multiplexer
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_host_mux_turns(dut):
    """Host and supervision frames take turns at frame boundaries, host frames unchanged."""
    bench = Bench(dut, seed=120, ready_prob=0.6)
    await bench.start()
    await bench.init_done()
    interval = 90
    await bench.write(SUP_INTERVAL, interval)
    await bench.write(SUP_CTRL, CTRL_TX)
    rng = random.Random(121)
    host = []
    for n in range(30):
        length = rng.randrange(14, 120)
        host.append(bytes([0x02, 0, 0, 0, 0, n]) + bytes(rng.getrandbits(8) for _ in range(length - 6)))

    # sparse supervision frames first, then one always waiting
    for frame in host[:15]:
        await bench.send_host(frame, user=0x200 | (3 << 6), valid_prob=0.8)
    await bench.write(SUP_INTERVAL, 8)
    for frame in host[15:]:
        await bench.send_host(frame, user=0x200 | (3 << 6), valid_prob=0.8)
    await bench.write(SUP_CTRL, 0)
    await bench.cycles(100)
    out = bench.frames
    got_host = [f["data"] for f in out if f["data"][12:14] != b"\x88\xfb"]
    assert got_host == host, "host frames changed or reordered"
    for f in out:
        if f["data"][12:14] != b"\x88\xfb":
            assert sideband(f["user"])["class"] == 3
    sup = [f for f in out if f["data"][12:14] == b"\x88\xfb"]
    assert len(sup) >= 20, "only %d supervision frames passed" % len(sup)
    seqs = [int.from_bytes(f["data"][16:18], "big") for f in sup]
    assert seqs == list(range(len(sup)))
    assert not bench.errors, bench.errors


@cocotb.test()
async def test_host_mux_turn_after_supervision(dut):
    """A host frame that arrives with the next supervision frame, one cycle after the
    last one ended, goes first, because the supervision frame had the last turn."""
    bench = Bench(dut, seed=130, ready_prob=1.0)
    await bench.start()
    await bench.init_done()
    # an own frame due every cycle, so the next one is offered right after the gap
    await bench.write(SUP_INTERVAL, 1)
    await bench.write(SUP_CTRL, CTRL_TX)
    for trial in range(4):
        while True:
            await RisingEdge(dut.clk)
            if int(dut.m_tvalid.value) and int(dut.m_tready.value) and int(dut.m_tlast.value):
                break
        # SUP_SEQ has stepped past the frame that just ended
        await FallingEdge(dut.clk)
        dut.reg_rd_valid.value = 1
        dut.reg_rd_addr.value = SUP_SEQ
        await ReadOnly()
        ended = int(dut.reg_rd_data.value) - 1
        frame = bytes([0x02, 0, 0, 0, 0, trial]) + bytes(range(40))
        await bench.send_host(frame, user=0x200)
        dut.reg_rd_valid.value = 0
        await bench.cycles(4)
        seqs = [int.from_bytes(f["data"][16:18], "big") if f["data"][12:14] == b"\x88\xfb" else None
                for f in bench.frames]
        place = seqs.index(ended)
        assert bench.frames[place + 1]["data"] == frame, "supervision frame went twice while both waited"
    await bench.write(SUP_CTRL, 0)
    assert not bench.errors, bench.errors


@cocotb.test()
async def test_host_mux_host_disabled(dut):
    """A disabled host port holds its frame back at the boundary while supervision frames
    pass; a host frame already started when the port is disabled ends whole."""
    bench = Bench(dut, seed=150, ready_prob=1.0)
    await bench.start()
    await bench.init_done()
    await bench.write(SUP_INTERVAL, 64)
    await bench.write(SUP_CTRL, CTRL_TX)

    # disabled before the frame is offered: no host beat taken, supervision goes on
    dut.cfg_host_enable.value = 0
    held = bytes([0x02, 0, 0, 0, 0, 1]) + bytes(range(50))
    sender = cocotb.start_soon(bench.send_host(held, user=0x200))
    taken = 0
    for _ in range(700):
        await RisingEdge(dut.clk)
        taken += int(dut.s_host_tvalid.value) & int(dut.s_host_tready.value)
    assert taken == 0, "a disabled host port took %d beats" % taken
    sup_while_off = len(bench.sup_frames())
    assert sup_while_off >= 9, "only %d supervision frames while the host port was off" % sup_while_off
    assert all(f["data"] != held for f in bench.frames)

    # enabled again: the held frame passes
    await FallingEdge(dut.clk)
    dut.cfg_host_enable.value = 1
    await sender
    await bench.cycles(40)
    assert [f["data"] for f in bench.frames if f["data"][12:14] != b"\x88\xfb"] == [held]

    # disabled inside a frame: that frame ends whole, the next one waits
    long_frame = bytes([0x02, 0, 0, 0, 0, 2]) + bytes(200)
    next_frame = bytes([0x02, 0, 0, 0, 0, 3]) + bytes(30)
    sender = cocotb.start_soon(bench.send_host(long_frame, user=0x200))
    while not (int(dut.s_host_tvalid.value) and int(dut.s_host_tready.value)):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.cfg_host_enable.value = 0
    await sender
    sender = cocotb.start_soon(bench.send_host(next_frame, user=0x200))
    await bench.cycles(300)
    host_out = [f["data"] for f in bench.frames if f["data"][12:14] != b"\x88\xfb"]
    assert host_out == [held, long_frame], "frames out: %d" % len(host_out)
    await FallingEdge(dut.clk)
    dut.cfg_host_enable.value = 1
    await sender
    await bench.cycles(40)
    host_out = [f["data"] for f in bench.frames if f["data"][12:14] != b"\x88\xfb"]
    assert host_out == [held, long_frame, next_frame]
    seqs = [int.from_bytes(f["data"][16:18], "big") for f in bench.sup_frames()]
    assert seqs == list(range(len(seqs)))
    await bench.write(SUP_CTRL, 0)
    assert not bench.errors, bench.errors


@cocotb.test()
async def test_host_mux_withdrawn(dut):
    """A host frame granted while the ingress holds its first beat is withdrawn when the host port is
    disabled: s_host_tready stays low from the disable on, supervision frames pass, and the frame is
    taken whole once the port is enabled again, at the next frame boundary."""
    bench = Bench(dut, seed=160, ready_prob=1.0)
    await bench.start()
    await bench.init_done()
    await bench.write(SUP_INTERVAL, 64)
    await bench.write(SUP_CTRL, CTRL_TX)
    mux = dut.u_mux
    for trial in range(3):
        held = bytes([0x02, 0, 0, 0, 0, 0x10 + trial]) + bytes(range(60 + 20 * trial))
        bench.ready_prob = 0.0
        sender = cocotb.start_soon(bench.send_host(held, user=0x200))
        for _ in range(400):
            await RisingEdge(dut.clk)
            if int(mux.grant_reg.value) and not int(mux.owner_sup_reg.value) and int(dut.s_host_tvalid.value):
                break
        else:
            raise AssertionError("stimulus: the host frame was never granted")
        await bench.cycles(trial)
        await FallingEdge(dut.clk)
        dut.cfg_host_enable.value = 0
        before = len(bench.sup_frames())
        bench.ready_prob = 1.0
        taken = 0
        for _ in range(300):
            await RisingEdge(dut.clk)
            taken += int(dut.s_host_tready.value)
        assert taken == 0, "trial %d: s_host_tready high in %d cycles after the disable" % (trial, taken)
        assert len(bench.sup_frames()) >= before + 3, "trial %d: supervision frames held" % trial
        assert all(f["data"] != held for f in bench.frames)
        await FallingEdge(dut.clk)
        dut.cfg_host_enable.value = 1
        await sender
        await bench.cycles(40)
        assert [f["data"] for f in bench.frames if f["data"][12:14] != b"\x88\xfb"][-1] == held
    seqs = [int.from_bytes(f["data"][16:18], "big") for f in bench.sup_frames()]
    assert seqs == list(range(len(seqs)))
    await bench.write(SUP_CTRL, 0)
    assert not bench.errors, bench.errors


@cocotb.test()
async def test_short_settings(dut):
    """Zero time unit and sweep period, an interval below 256 cycles, a long received frame."""
    bench = Bench(dut, seed=140)
    await bench.start(mode=ref.MODE_REDBOX_SAN, unit=1000)
    await bench.init_done()
    await timed_table(bench, sweep=0)
    await bench.write(SUP_CTRL, CTRL_TABLE)

    # a long frame is taken like a short one
    rng = random.Random(141)
    long_mac = macs(rng, 1)[0]
    frame = rx_sup_frame(long_mac) + bytes(rng.getrandbits(8) for _ in range(90))
    await take_frames(bench, {1: [frame]})
    entry = await bench.node(ref.set_of(long_mac) * 4)
    assert entry["valid"] and entry["mac"] == long_mac

    # a proxy in set 0 is announced right after each own frame
    proxy = unicast_in_set(0, rng)
    await bench.learn(proxy)
    await bench.cycles(10)
    await bench.write(SUP_INTERVAL, 200)
    await bench.write(SUP_CTRL, CTRL_TABLE | CTRL_TX | CTRL_PROXY | 0x5A00)
    await bench.cycles(900)
    await bench.write(SUP_CTRL, CTRL_TABLE | 0x5A00)
    await bench.cycles(100)
    sent = bench.sup_frames()
    expected = []
    while len(expected) < len(sent):
        expected.append((len(expected), OWN_MAC, None))
        expected.append((len(expected), proxy, OWN_MAC))
    assert len(sent) >= 6, "%d frames sent" % len(sent)
    check_sent(bench, sent, expected[:len(sent)], bench.mode)

    # a zero unit counts every cycle
    await bench.write(SUP_UNIT, 0)
    await bench.cycles(3)
    first = await bench.read_value(SUP_TIME)
    await bench.cycles(40)
    second = await bench.read_value(SUP_TIME)
    assert (second - first) & 0xFFFF == 41, "SUP_TIME moved %d in 41 cycles" % (second - first)

    # an interval of 0 or 1: own frames back to back, numbers in order
    await bench.write(SUP_CTRL, CTRL_TABLE)
    await bench.cycles(20)
    bench.frames = []
    await bench.write(SUP_INTERVAL, 0)
    await bench.write(SUP_CTRL, CTRL_TABLE | CTRL_TX | 0x5A00)
    await bench.cycles(100)
    await bench.write(SUP_CTRL, CTRL_TABLE | 0x5A00)
    await bench.cycles(40)
    seqs = [int.from_bytes(f["data"][16:18], "big") for f in bench.sup_frames()]
    assert len(seqs) >= 8 and seqs == list(range(seqs[0], seqs[0] + len(seqs))), seqs
    assert all(f["data"][18] == ref.TLV_HSR and f["data"][20:26] == OWN_MAC.to_bytes(6, "big")
               for f in bench.sup_frames())
    assert not bench.errors, bench.errors
