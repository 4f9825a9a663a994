# =============================================================================
# test_top_modes.py : mode register, RedBox modes and window rules at the top
# =============================================================================
import os
import random

import cocotb
from cocotb.triggers import Event

import node_model as nm
import tm_prp as tp
import tm_seqfault as sf
import tm_topframes as tf
from tm_env import build_dir, report
from tm_fabric import host_sideband
from tm_prp import LanPairPlan, ModeEnv
from tm_traffic import GROUP, PairPlan, random_round, source_mac

LATENCY_LIMIT = 48
SIZES = (64, 65, 128, 512, 1024, 1522)
SAN_A = bytes.fromhex("02DA000000A1")
SAN_B = bytes.fromhex("02DA000000A2")
RING_NODE = bytes.fromhex("02B7000000C1")
OTHER_NODE = bytes.fromhex("02CC000000C3")
FABRIC = bytes.fromhex("02EE000000E1")
CTRL = nm.REG["CTRL"]
STATUS = nm.REG["STATUS"]
IRQ_STATUS = nm.REG["IRQ_STATUS"]


async def check(env, name):
    board = await env.check(name)
    paths = board.write_pcaps(os.path.join(build_dir(), "pcap"), name)
    decoded = tp.decode_trailers(board, paths)
    if board.errors:
        raise AssertionError("%d trailer decode errors, first: %s" % (len(board.errors), board.errors[0]))
    return board, decoded


def replay(env):
    """Register state that the model gives for the writes and sweeps so far."""
    model = nm.NodeModel()
    model.run(writes=env.writes, inits=env.inits[1:])
    return model


# -----------------------------------------------------------------------------
# Mode register
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_mode_write_rule(dut):
    """A mode write while a port is enabled is ignored and flagged; a write with every port off sweeps."""
    env = ModeEnv(dut, seed=101)
    await env.start()
    await env.write("IRQ_ENABLE", 1 << nm.IRQ_IGNORED_WRITE)
    await env.write("IRQ_STATUS", 0xFFFFFFFF)
    problems = []

    async def expect(where):
        model = replay(env)
        for name, mask in (("CTRL", 0x7F), ("STATUS", nm.STATUS_IGNORED | nm.STATUS_INIT_DONE),
                           ("IRQ_STATUS", 1 << nm.IRQ_IGNORED_WRITE)):
            value = await env.read(name) & mask
            wanted = model.read(nm.REG[name]) & mask
            if value != wanted:
                problems.append("%s: %s reads 0x%x, model 0x%x" % (where, name, value, wanted))
        irq = int(dut.irq.value)
        wanted_irq = int(bool(model.read(IRQ_STATUS) & model.read(nm.REG["IRQ_ENABLE"])))
        if irq != wanted_irq:
            problems.append("%s: irq is %d, model %d" % (where, irq, wanted_irq))

    await env.write("CTRL", 1 << 4 | nm.CTRL_ALL)
    await expect("DANP written with every port on")
    await env.write("CTRL", nm.CTRL_RING_A)
    await expect("same mode, ring A only")
    await env.write("CTRL", 2 << 4 | nm.CTRL_RING_A)
    await expect("HSR-SAN RedBox written with ring A on")
    await env.write("IRQ_STATUS", 1 << nm.IRQ_IGNORED_WRITE)
    await env.write("CTRL", 0)
    await expect("every port off")
    await env.write("CTRL", 5 << 4)
    await expect("reserved mode 5")
    await env.write("CTRL", 7 << 4, strb=0x1)
    await expect("reserved mode 7 by one byte")

    # an accepted change: bit 0 falls, bit 1 shows the sweep, bit 0 and IRQ bit 0 rise again
    await env.write("IRQ_STATUS", 1 << nm.IRQ_INIT_DONE)
    await env.write("CTRL", 4 << 4)
    written = env.now()
    first = await env.read("STATUS")
    if first & nm.STATUS_INIT_DONE or not first & nm.STATUS_SWEEP:
        problems.append("STATUS reads 0x%x just after a mode change, expected bit 1 without bit 0" % first)
    await env.wait_sweep(written)
    status = await env.read("STATUS")
    if status & 7 != nm.STATUS_INIT_DONE:
        problems.append("STATUS reads 0x%x after the sweep" % status)
    if not await env.read("IRQ_STATUS") >> nm.IRQ_INIT_DONE & 1:
        problems.append("IRQ_STATUS bit 0 not set when the sweep ended")
    await env.write("CTRL", 4 << 4 | nm.CTRL_ALL)
    await expect("QuadBox enabled")
    assert not problems, "; ".join(problems)


@cocotb.test()
async def test_mode_change_with_traffic(dut):
    """DANH, DANP, DANH with the same sources and numbers each time: no entry crosses a mode change."""
    env = ModeEnv(dut, seed=102)
    await env.start()
    source = source_mac(180)
    for phase in range(3):
        if phase == 1:
            await env.set_mode(nm.MODE_DANP)
            plan = LanPairPlan([source], 20, 150, [4], first_seq=300, ident_base=4000000 + 1000 * phase)
        else:
            if phase == 2:
                await env.set_mode(nm.MODE_DANH)
            plan = PairPlan([source], 20, 150, [4], first_seq=300, ident_base=4000000 + 1000 * phase)
        plan.send(env)
        for n in range(8):
            env.il.send(tp.ip_frame(GROUP, FABRIC, 60 + 40 * n, 4100000 + 100 * phase + n))
        env.host.send(tp.ip_frame(GROUP, env.own_mac, 90, 4200000 + phase),
                      sideband=host_sideband(redundant=True, klass=2))
        await env.wait_sources()
        await env.cycles(2000)
    board, decoded = await check(env, "mode_change")
    ring_frames = [m for m in board.matched(nm.PORT_IL) if m.expected.ingress in (nm.PORT_A, nm.PORT_B)]
    assert len(ring_frames) >= 60, "%d ring frames delivered, 20 numbers in each of 3 phases" % len(ring_frames)
    assert decoded["trailer"] >= 18


# -----------------------------------------------------------------------------
# HSR-SAN RedBox with a testbench ring
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_san_redbox_ring(dut):
    """Delivery rules of a RedBox, SAN frames numbered by the node, and a ring that brings them back."""
    env = ModeEnv(dut, seed=103)
    await env.start()
    await env.set_mode(nm.MODE_REDBOX_SAN, skew_time=0)

    # ring nodes: multicast, unicast to a SAN, unicast to the node
    for n, dst in enumerate((GROUP, SAN_A, env.own_mac, OTHER_NODE)):
        for port in (nm.PORT_A, nm.PORT_B):
            env.rings[port].send(tf.hsr_frame(dst, RING_NODE, 200 + n, port, 128 + 64 * n, 4300000 + n),
                                 ident=("ring", n, port))
    await env.wait_sources()

    # a unicast to the node whose first copy fails while the second is held behind it
    for port in (nm.PORT_A, nm.PORT_B):
        frame = tf.hsr_frame(env.own_mac, RING_NODE, 210, port, 1522, 4300010)
        env.rings[port].send(frame, ident=("held", port), corrupt=tf.corrupt_payload if port == nm.PORT_A else None)
        await env.cycles(60)
    await env.wait_sources()

    # SANs at line rate, one of them more than 64 numbers ahead before any copy comes back
    for n in range(100):
        env.il.send(tf.plain_frame(GROUP if n % 3 else RING_NODE, SAN_B if n % 5 == 0 else SAN_A,
                                   64 + (n % 7) * 50, 4400000 + n))
    await env.wait_sources(limit=400000)
    await env.cycles(3000)

    # the ring carries every injected frame once around and back in at the other port
    env.collect()
    back = []
    for egress, ingress in ((nm.PORT_A, nm.PORT_B), (nm.PORT_B, nm.PORT_A)):
        for frame in env.rings[egress].received:
            h = nm.parse(frame.data)
            if h is not None and h.hsr and h.sa in (SAN_A, SAN_B) and not frame.bad:
                back.append((ingress, frame.data))
    assert len(back) == 200, "%d injected frames seen on the rings, 200 sent" % len(back)
    for ingress, data in back:
        env.rings[ingress].send(data, ident=("back", ingress, nm.parse(data).seq))
    await env.wait_sources(limit=400000)
    board, _ = await check(env, "san_redbox")

    host = [m for m in board.matched(nm.PORT_HOST) if m.expected.kind == nm.KIND_OTHER]
    assert len(host) == 2 and all(nm.parse(m.observed.data).da == env.own_mac for m in host)
    returned = [m for m in board.matched(nm.PORT_IL) if m.expected.ident and m.expected.ident[0] == "back"]
    assert not returned, "%d injected frames came back to the interlink" % len(returned)
    stale = sum(env.model.counter_range(p, nm.CNT_STALE).low for p in (nm.PORT_A, nm.PORT_B))
    env.log.info("returning copies judged stale: %d", stale)
    assert stale >= 2 * 30, "stimulus: only %d returning copies are behind the window" % stale
    forwarded = [m for egress in (nm.PORT_A, nm.PORT_B) for m in board.matched(egress)
                 if m.expected.ident and m.expected.ident[0] == "back"]
    assert not forwarded, "%d returning copies went round the ring again" % len(forwarded)


# -----------------------------------------------------------------------------
# Stale and skew-time rules in DANH
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_stale_and_skew_time(dut):
    """A number behind the window is neither delivered nor forwarded; after the skew time it restarts."""
    skew_time = 1
    env = ModeEnv(dut, seed=104)
    await env.start()
    await env.write("SKEW_TIME", skew_time)
    source = source_mac(190)
    for n in range(100):
        env.rings[nm.PORT_A].send(tf.hsr_frame(GROUP, source, n, 0, 64, 4500000 + n))
    await env.wait_sources()
    for n in (10, 20, 99):
        env.rings[nm.PORT_B].send(tf.hsr_frame(GROUP, source, n, 1, 64, 4500000 + n), ident=("late", n))
    env.rings[nm.PORT_A].send(tf.hsr_frame(GROUP, source, 40099, 0, 64, 4500200), ident=("far", 0))
    await env.wait_sources()
    await env.cycles((skew_time + 2) * nm.AGING_UNIT + 2000)
    env.rings[nm.PORT_A].send(tf.hsr_frame(GROUP, source, 40100, 0, 64, 4500201), ident=("far", 1))
    env.rings[nm.PORT_B].send(tf.hsr_frame(GROUP, source, 40100, 1, 64, 4500201), ident=("far", 2))
    await env.wait_sources()
    board, _ = await check(env, "stale_skew")
    model = env.model
    assert model.counter_range(nm.PORT_B, nm.CNT_STALE).low == 2
    assert model.counter_range(nm.PORT_A, nm.CNT_STALE).low == 1
    assert model.counter_range(nm.PORT_A, nm.CNT_WINDOW_RESTART).low == 1
    stale_out = [m for egress in (nm.PORT_A, nm.PORT_IL) for m in board.matched(egress)
                 if m.expected.ident in (("late", 10), ("late", 20), ("far", 0))]
    assert not stale_out


# -----------------------------------------------------------------------------
# Reset in DANP
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_reset_mid_traffic_danp(dut):
    """Reset with DANP traffic on every port, a register access in its first cycle, DANP again after."""
    env = ModeEnv(dut, seed=105)
    await env.start()
    await env.set_mode(nm.MODE_DANP)
    env.il.backpressure(0.3)
    before = LanPairPlan(2, 30, 300, [2, 5], first_seq=40, ident_base=4600000)
    before.send(env)
    for n in range(30):
        env.il.send(tp.ip_frame(GROUP, FABRIC, 200 + 13 * n, 4610000 + n))
    for n in range(8):
        env.host.send(tp.ip_frame(GROUP, env.own_mac, 150, 4620000 + n),
                      sideband=host_sideband(redundant=True, klass=3))
    await env.cycles(1200)

    quiet = Event()
    errors = []
    await env.assert_reset(8)
    guard = cocotb.start_soon(env.guard_quiet(quiet, errors))
    irq = cocotb.start_soon(env.watch_irq())
    access = await env.first_cycle_access(nm.REG["IRQ_ENABLE"], 1 << nm.IRQ_INIT_DONE, CTRL)
    env.log.info("first-cycle access: %s", access)
    assert access["aw"] == 1 and access["w"] == 1, "write not accepted in the first cycle after reset"
    assert access["ar"] == 1 and access["rdata"] == 0, "CTRL read 0x%s in the first cycle after reset" % (
        access["rdata"])
    await env.cycles(150)
    for ring in env.rings.values():
        ring.source.clear()
    while not all(r.idle() for r in env.rings.values()):
        await env.cycles(4)
    done = await irq
    quiet.set()
    await guard
    env.inits.append(done)
    env.mode = nm.MODE_DANH
    assert not errors, errors[0]
    assert done - env.released <= nm.INIT_CYCLES_MAX
    await env.configure(ctrl=0)
    await env.set_mode(nm.MODE_DANP)

    after = LanPairPlan(2, 20, 128, [1, 7], first_seq=40, ident_base=4630000)
    after.send(env)
    for n in range(10):
        env.il.send(tp.ip_frame(GROUP, FABRIC, 100 + 50 * n, 4640000 + n))
    await env.wait_sources()
    board, decoded = await check(env, "reset_danp")
    assert decoded["trailer"] >= 20


# -----------------------------------------------------------------------------
# Cut-through latency in HSR-SAN RedBox mode
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_redbox_cut_through_latency(dut):
    """Start on a ring input to Start on the other ring and to the first m_il beat, idle egress."""
    env = ModeEnv(dut, seed=106)
    await env.start()
    await env.set_mode(nm.MODE_REDBOX_SAN)
    rows = []
    seq = 0
    for size in SIZES:
        for ingress in (nm.PORT_A, nm.PORT_B):
            other = nm.PORT_B if ingress == nm.PORT_A else nm.PORT_A
            env.collect()
            ring_seen = len(env.rings[other].received)
            il_seen = len(env.il.received)
            # a unicast to a SAN: forwarded and delivered by a RedBox
            record = env.rings[ingress].send(tf.hsr_frame(SAN_A, source_mac(60 + ingress), seq, ingress, size,
                                                          4700000 + seq), ident=("latency", seq))
            seq += 1
            await env.wait_sources()
            await env.cycles(120)
            env.collect()
            ring_out = env.rings[other].received[ring_seen:]
            il_out = env.il.received[il_seen:]
            rows.append((size, ingress, ring_out[0].start - record.start if ring_out else None,
                         il_out[0].start - record.start if il_out else None))
    lines = ["Cut-through latency in HSR-SAN RedBox mode, cycles of 3.2 ns, Start in to first data out",
             "  bytes  from  ring  interlink"]
    worst = 0
    missing = []
    for size, ingress, ring, il in rows:
        lines.append("  %5d  %4s  %4s  %9s" % (size, nm.PORT_NAMES[ingress], ring, il))
        for value in (ring, il):
            if value is None:
                missing.append(size)
            else:
                worst = max(worst, value)
    lines.append("  worst %d cycles, limit %d" % (worst, LATENCY_LIMIT))
    report(env.log, "redbox_latency", lines)
    await check(env, "redbox_latency")
    assert not missing, "no output for sizes %s" % sorted(set(missing))
    assert worst <= LATENCY_LIMIT, "cut-through latency %d cycles exceeds %d" % (worst, LATENCY_LIMIT)


# -----------------------------------------------------------------------------
# HSR-PRP RedBox and QuadBox on one engine
# -----------------------------------------------------------------------------
NETID = 3


async def loop_back(env, sources):
    """Send every frame that left a ring port with one of the sources back in at the other port."""
    await env.cycles(3000)
    env.collect()
    count = 0
    for egress, ingress in ((nm.PORT_A, nm.PORT_B), (nm.PORT_B, nm.PORT_A)):
        for frame in env.rings[egress].received:
            h = nm.parse(frame.data)
            if h is not None and h.hsr and h.sa in sources and not frame.bad:
                env.rings[ingress].send(frame.data, ident=("back", ingress, count))
                count += 1
    await env.wait_sources()
    return count


@cocotb.test()
async def test_prp_redbox(dut):
    """NetId filter, trailer to the interlink, trailer frames from the interlink with their path field."""
    env = ModeEnv(dut, seed=107)
    await env.start()
    await env.set_mode(nm.MODE_REDBOX_PRP, prp_cfg=NETID << 4 | 1 << 1)

    # ring: a DANH node, a frame from another RedBox and one carrying this RedBox's own NetId
    for n, path in enumerate((None, 2 << 1, NETID << 1)):
        for port in (nm.PORT_A, nm.PORT_B):
            field = port if path is None else path | port
            env.rings[port].send(tp.hsr_ip_frame(GROUP, RING_NODE, 600 + n, field, 200, 4800000 + n),
                                 ident=("ring", n, port))
        await env.wait_sources()

    # interlink: LAN B trailers, the same frame again, a LAN A trailer and a frame without trailer
    for n in range(6):
        frame = tp.prp_frame(GROUP, SAN_B, 900 + n, nm.LAN_B, 64 + 200 * n, 4810000 + n)
        env.il.send(frame)
        if n == 2:
            env.il.send(frame)
    env.il.send(tp.prp_frame(GROUP, SAN_B, 950, nm.LAN_A, 100, 4810100))
    env.il.send(tf.plain_frame(GROUP, SAN_A, 120, 4810200))
    env.il.send(tp.prp_frame(GROUP, SAN_B, 951, nm.LAN_B, 300, 4810300, vlan=5 << 13 | 92))
    await env.wait_sources()

    # a VLAN-tagged ring frame gets a trailer whose size counts the VLAN tag
    vlan_frame = nm.insert_hsr(tp.ip_frame(GROUP, RING_NODE, 250, 4810400, vlan=4 << 13 | 92), 0, 700)
    env.rings[nm.PORT_A].send(vlan_frame, ident=("vlan", 0))
    await env.wait_sources()

    # a ring copy still arriving when the same trailer frame ends on the interlink
    env.rings[nm.PORT_A].send(tf.hsr_frame(GROUP, SAN_B, 960, NETID << 1, 1522, 4820000), ident=("pending", 0))
    await env.cycles(150)
    env.il.send(tp.prp_frame(GROUP, SAN_B, 960, nm.LAN_B, 100, 4820001))
    await env.wait_sources()
    returned = await loop_back(env, (SAN_A, SAN_B))
    board, decoded = await check(env, "prp_redbox")
    assert returned >= 14, "%d injected frames came back" % returned
    assert decoded["trailer"] >= 3, "trailers on the interlink: %d" % decoded["trailer"]
    model = env.model
    assert model.interlink_holds == 1, "stimulus: the interlink frame was not held behind the ring copy"
    assert model.counter_range(nm.PORT_IL, nm.CNT_WRONG_LAN).low == 1
    assert model.counter_range(nm.PORT_IL, nm.CNT_NO_TRAILER).low == 1
    assert model.counter_range(nm.PORT_IL, nm.CNT_DUPLICATE).low >= 1


@cocotb.test()
async def test_quadbox(dut):
    """Tag kept both ways, interlink LOOKUP of tagged frames, untagged interlink frames dropped."""
    env = ModeEnv(dut, seed=108)
    await env.start()
    await env.set_mode(nm.MODE_QUADBOX)
    plan = PairPlan([RING_NODE], 20, 128, [5], first_seq=100, ident_base=4900000)
    plan.send(env)
    await env.wait_sources()

    # the other ring's half sends tagged frames, one twice, and an untagged one
    for n in range(6):
        frame = tf.hsr_frame(GROUP, SAN_A, 3000 + n, 1, 80 + 100 * n, 4910000 + n)
        env.il.send(frame)
        if n == 4:
            env.il.send(frame)
    env.il.send(tf.plain_frame(GROUP, SAN_A, 90, 4910100))
    env.host.send(tf.plain_frame(GROUP, env.own_mac, 90, 4910200), sideband=host_sideband(redundant=True))
    await env.wait_sources()

    # a ring copy still arriving when the same tagged frame ends on the interlink, which it fails
    pending = tf.hsr_frame(GROUP, SAN_B, 3100, 0, 1522, 4920000)
    env.rings[nm.PORT_A].send(pending, ident=("pending", 0), corrupt=tf.corrupt_payload)
    await env.cycles(150)
    env.il.send(tf.hsr_frame(GROUP, SAN_B, 3100, 1, 100, 4920001))
    await env.wait_sources()
    returned = await loop_back(env, (SAN_A, env.own_mac))
    board, _ = await check(env, "quadbox")
    assert returned >= 12
    tagged = [m for m in board.matched(nm.PORT_IL)
              if nm.parse(m.observed.data).hsr and nm.parse(m.observed.data).sa == RING_NODE]
    assert len(tagged) == 20, "%d ring frames reached the interlink with their tag" % len(tagged)
    assert env.model.counter_range(nm.PORT_IL, nm.CNT_UNTAGGED).low == 1
    assert env.model.counter_range(nm.PORT_IL, nm.CNT_DUPLICATE).low == 1
    assert env.model.interlink_holds == 1, "stimulus: the interlink frame was not held behind the ring copy"
    sent = [m for egress in (nm.PORT_A, nm.PORT_B) for m in board.matched(egress)
            if nm.parse(m.observed.data).sa == SAN_B and not m.observed.bad]
    assert len(sent) == 2, "the held interlink frame left %d ring ports after its ring copy failed" % len(sent)


@cocotb.test()
async def test_prp_redbox_sparse_interlink_source(dut):
    """A trailer source on the PRP LAN seen every 40,000 numbers: each restarts its window and is sent."""
    skew_time = 1
    env = ModeEnv(dut, seed=109)
    await env.start()
    await env.set_mode(nm.MODE_REDBOX_PRP, prp_cfg=NETID << 4, skew_time=skew_time)
    numbers = (2000, 42000)
    for i, seq in enumerate(numbers):
        env.il.send(tp.prp_frame(GROUP, SAN_A, seq, nm.LAN_A, 120, 4930000 + i))
        await env.wait_sources()
        if i + 1 < len(numbers):
            await env.cycles((skew_time + 2) * nm.AGING_UNIT + 2000)
    # the same number again inside the skew time is a duplicate
    env.il.send(tp.prp_frame(GROUP, SAN_A, numbers[-1], nm.LAN_A, 120, 4930001))
    await env.wait_sources()
    board, _ = await check(env, "prp_redbox_sparse")
    sent = [m for m in board.matched(nm.PORT_A) if m.expected.ingress == nm.PORT_IL]
    assert len(sent) == 2, "%d trailer frames reached ring A" % len(sent)
    assert env.model.counter_range(nm.PORT_IL, nm.CNT_WINDOW_RESTART).low == 1


@cocotb.parametrize(mode=[nm.MODE_REDBOX_SAN, nm.MODE_REDBOX_PRP, nm.MODE_QUADBOX])
@cocotb.test()
async def test_random_mix_in_mode(dut, mode):
    """Random rounds of ring pairs with skew, errors and wrong LSDU sizes, interlink and host frames."""
    env = ModeEnv(dut, seed=110 + mode)
    await env.start()
    await env.set_mode(mode, prp_cfg=NETID << 4 | 1 << 1)
    rng = random.Random(8000 + mode)
    for number in range(2):
        random_round(env, rng, number, 20000000 + 1000000 * number)
        await env.wait_sources(limit=400000)
        await env.cycles(rng.randint(0, 400))
    # the ring frames carry no IPv4, so their trailers are compared byte for byte but not by tshark
    board = await env.check("mix_mode_%d" % mode)
    env.log.info("mode %d: %d ring frames, delivered %d, forwarded %d and %d, %d to the host", mode,
                 sum(len(r.sent) for r in env.rings.values()), len(board.matched(nm.PORT_IL)),
                 len(board.matched(nm.PORT_A)), len(board.matched(nm.PORT_B)), len(board.matched(nm.PORT_HOST)))


@cocotb.test()
async def test_sweep_holds_ports(dut):
    """A write that changes the mode and enables every port: nothing is taken or sent until the sweep ends."""
    env = ModeEnv(dut, seed=113)
    await env.start()
    await env.write("CTRL", 0)
    await env.write("IRQ_ENABLE", 1 << nm.IRQ_INIT_DONE)
    await env.write("IRQ_STATUS", 0xFFFFFFFF)
    await env.cycles(500)

    # traffic on every input across the mode write
    early = LanPairPlan([source_mac(230)], 30, 64, [2], first_seq=10, ident_base=5800000)
    early.send(env)
    for n in range(6):
        env.il.send(tp.ip_frame(GROUP, FABRIC, 100 + 20 * n, 5810000 + n))
    await env.cycles(100)
    quiet = Event()
    errors = []
    irq = cocotb.start_soon(env.watch_irq())
    await env.write("CTRL", nm.MODE_DANP << 4 | nm.CTRL_ALL)
    written = env.now()
    guard = cocotb.start_soon(env.guard_quiet(quiet, errors))
    await env.cycles(150)
    for ring in env.rings.values():
        ring.source.clear()
    while not all(r.idle() for r in env.rings.values()):
        await env.cycles(4)
    done = await irq
    quiet.set()
    await guard
    env.inits.append(done)
    env.sweeps.append((written, done))
    env.mode = nm.MODE_DANP
    assert not errors, errors[0]
    assert done - written <= nm.INIT_CYCLES_MAX, "the sweep took %d cycles" % (done - written)

    late = LanPairPlan([source_mac(231)], 20, 128, [3], first_seq=10, ident_base=5820000)
    late.send(env)
    await env.wait_sources()
    board, decoded = await check(env, "sweep_holds_ports")
    delivered = [m for m in board.matched(nm.PORT_IL) if m.expected.ingress in (nm.PORT_A, nm.PORT_B)]
    assert len(delivered) >= 20 and decoded["trailer"] >= 12


@cocotb.test()
async def test_quadbox_interlink_verdicts(dut):
    """Interlink frames of a number behind the window, inside it and ahead of it, in QuadBox mode."""
    env = ModeEnv(dut, seed=114)
    await env.start()
    await env.set_mode(nm.MODE_QUADBOX, skew_time=0)
    for n in range(80):
        env.rings[nm.PORT_A].send(tf.hsr_frame(GROUP, RING_NODE, n, 0, 64, 5900000 + n))
    await env.wait_sources()
    for seq in (5, 79, 80):
        env.il.send(tf.hsr_frame(GROUP, RING_NODE, seq, 1, 100, 5910000 + seq))
        await env.wait_sources()
    board, _ = await check(env, "quadbox_verdicts")
    model = env.model
    assert model.counter_range(nm.PORT_IL, nm.CNT_STALE).low == 1
    assert model.counter_range(nm.PORT_IL, nm.CNT_DUPLICATE).low == 1
    sent = [m for m in board.matched(nm.PORT_B) if m.expected.ingress == nm.PORT_IL]
    assert len(sent) == 1 and nm.parse(sent[0].observed.data).seq == 80


@cocotb.parametrize(bit=[14, 6])
@cocotb.test()
async def test_quadbox_flipped_sequence_bit(dut, bit):
    """QuadBox: ring A's copy of 1001 with one bit of its number flipped and a bad FCS, B's copy intact
    before, with and after it: every number reaches the interlink once with its tag, none stale."""
    env = ModeEnv(dut, seed=115 + bit)
    await env.start()
    await env.set_mode(nm.MODE_QUADBOX)
    cases = []
    for number, (lead, skew, delay) in enumerate(sf.OFFSETS):
        case = sf.FlipCase(number + 10 * bit, bit, lead, skew, delay, ident_base=1000000 * (number + 1))
        await case.send(env)
        cases.append(case)
    errors = [text for case in cases for text in case.stimulus_errors()]
    assert not errors, "; ".join(errors)
    board, _ = await check(env, "quadbox_flipped_sequence_bit_%d" % bit)
    errors = sf.check_cases(env, board, cases)
    untagged = [m for m in board.matched(nm.PORT_IL) if not nm.parse(m.observed.data).hsr]
    if untagged:
        errors.append("%d ring frames reached the interlink without their tag" % len(untagged))
    assert not errors, "%d errors, first: %s" % (len(errors), "; ".join(errors[:4]))
