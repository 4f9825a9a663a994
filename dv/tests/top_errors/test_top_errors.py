# =============================================================================
# test_top_errors.py : bad frames, reset under traffic and register access
# =============================================================================
import struct

import cocotb
from cocotb.triggers import Event

import node_model as nm
import tm_topframes as tf
from tm_env import TopEnv
from tm_fabric import host_sideband
from tm_traffic import GROUP, PairPlan, source_mac

PEER = bytes.fromhex("02BB00000042")


async def wait_sent(env):
    await env.wait_sources()


def stomped_on(board, egress, ident):
    return [m for m in board.matched(egress) if m.expected.ident == ident and m.observed.bad]


# -----------------------------------------------------------------------------
# FCS error after cut-through began
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_fcs_error_after_cut_through(dut):
    """Early copy fails its FCS after forwarding and delivery began; the other copy is delivered."""
    env = TopEnv(dut, seed=21)
    await env.start()
    cases = []
    seq = 10
    for size, delays in ((1522, (0, 120, 383, 430)), (64, (0, 10, 18, 30))):
        for delay in delays:
            for early in (nm.PORT_A, nm.PORT_B):
                late = nm.PORT_B if early == nm.PORT_A else nm.PORT_A
                ident = 700000 + seq
                early_frame = tf.hsr_frame(GROUP, PEER, seq, early, size, ident)
                late_frame = tf.hsr_frame(GROUP, PEER, seq, late, size, ident)
                env.rings[early].send(early_frame, ident=("early", seq), corrupt=tf.corrupt_payload)
                if delay:
                    await env.cycles(delay)
                env.rings[late].send(late_frame, ident=("late", seq))
                cases.append((seq, size, early, late, delay))
                seq += 1
                await wait_sent(env)
                await env.cycles(500)

    # both copies corrupted
    for early in (nm.PORT_A, nm.PORT_B):
        late = nm.PORT_B if early == nm.PORT_A else nm.PORT_A
        env.rings[early].send(tf.hsr_frame(GROUP, PEER, seq, early, 800, 710000), ident=("early", seq),
                              corrupt=tf.corrupt_payload)
        await env.cycles(50)
        env.rings[late].send(tf.hsr_frame(GROUP, PEER, seq, late, 800, 710000), ident=("late", seq),
                             corrupt=tf.corrupt_payload)
        seq += 1
        await wait_sent(env)

    board = await env.check("fcs_error_after_cut_through")
    for number, size, early, late, delay in cases:
        if size < 1000:
            continue
        assert stomped_on(board, late, ("early", number)), \
            "no stomped copy of frame %d on %s" % (number, nm.PORT_NAMES[late])
        # in one cycle A is judged first, so a corrupted B copy is then held, never cut through
        if delay or early == nm.PORT_A:
            assert [m for m in board.matched(nm.PORT_IL)
                    if m.expected.ident == ("early", number) and m.observed.bad], \
                "no bad-frame copy of frame %d on the interlink" % number


@cocotb.test()
async def test_corrupt_sequence_keeps_window(dut):
    """A frame whose sequence number was corrupted must not move the window."""
    env = TopEnv(dut, seed=22)
    await env.start()
    plan = PairPlan([PEER], 6, 128, 0, first_seq=100, ident_base=720000)
    plan.send(env)
    await wait_sent(env)
    wire = bytearray(tf.with_fcs(tf.hsr_frame(GROUP, PEER, 106, 0, 128, 729999)))
    wire[16:18] = struct.pack(">H", 5000)
    env.rings[nm.PORT_A].send(None, wire=bytes(wire), ident="corrupt-number")
    await wait_sent(env)
    plan = PairPlan([PEER], 6, 128, 0, first_seq=106, ident_base=721000)
    plan.send(env)
    await wait_sent(env)
    board = await env.check("corrupt_sequence_keeps_window")
    delivered = [m for m in board.matched(nm.PORT_IL) if not m.observed.bad]
    assert len(delivered) == len(plan.sources) * 6 * 2, "stimulus: %d frames delivered" % len(delivered)
    assert env.model.counter_range(nm.PORT_A, nm.CNT_STALE).high == 0, "the model judged a frame stale"


# -----------------------------------------------------------------------------
# Ring ingress errors
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_ring_ingress_errors(dut):
    """Runt, untagged, bad preamble and SFD, oversize and own frames are dropped and counted."""
    env = TopEnv(dut, seed=23)
    await env.start()
    ring_a = env.rings[nm.PORT_A]
    ring_b = env.rings[nm.PORT_B]
    seq = 300

    def good(port, size=100):
        nonlocal seq
        env.rings[port].send(tf.hsr_frame(GROUP, PEER, seq, port, size, 730000 + seq), ident=("good", seq))
        seq += 1

    runt = tf.hsr_frame(GROUP, PEER, 999, 0, 64, 731000)[:40]
    ring_a.send(runt, ident="runt")
    good(nm.PORT_A)
    ring_b.send(tf.plain_frame(GROUP, PEER, 100, 731001), ident="untagged")
    good(nm.PORT_B)
    ring_a.send(tf.hsr_frame(GROUP, PEER, seq, 0, 100, 731002), ident="preamble",
                preamble=bytes([0x55] * 3 + [0x54] + [0x55] * 3 + [0xD5]))
    seq += 1
    good(nm.PORT_A)
    ring_b.send(tf.hsr_frame(GROUP, PEER, seq, 1, 100, 731003), ident="sfd", preamble=bytes([0x55] * 7 + [0xD4]))
    seq += 1
    good(nm.PORT_B)
    ring_a.send(tf.hsr_frame(GROUP, PEER, seq, 0, 1600, 731004), ident="oversize")
    seq += 1
    good(nm.PORT_A)
    ring_b.send(tf.hsr_frame(GROUP, env.own_mac, 77, 1, 100, 731005), ident="own")
    good(nm.PORT_B)
    ring_a.send(tf.hsr_frame(GROUP, PEER, seq, 0, 300, 731006), ident="fcs", corrupt=tf.corrupt_payload)
    seq += 1
    good(nm.PORT_A, 64)
    await wait_sent(env)
    board = await env.check("ring_ingress_errors")
    counts = {}
    for port in (nm.PORT_A, nm.PORT_B):
        for index in (nm.CNT_RUNT, nm.CNT_UNTAGGED, nm.CNT_BAD_PREAMBLE, nm.CNT_OVERSIZE, nm.CNT_OWN,
                      nm.CNT_FCS_ERROR):
            counts[(port, index)] = await env.read_counter(port, index)
    assert counts[(nm.PORT_A, nm.CNT_RUNT)] == 1
    assert counts[(nm.PORT_B, nm.CNT_UNTAGGED)] == 1
    assert counts[(nm.PORT_A, nm.CNT_BAD_PREAMBLE)] == 1 and counts[(nm.PORT_B, nm.CNT_BAD_PREAMBLE)] == 1
    assert counts[(nm.PORT_A, nm.CNT_OVERSIZE)] == 1
    assert counts[(nm.PORT_B, nm.CNT_OWN)] == 1
    assert len([m for m in board.matched(nm.PORT_IL) if not m.observed.bad]) == 7


# -----------------------------------------------------------------------------
# Stream ingress errors
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_stream_ingress_errors(dut):
    """Bad-frame bit, short, oversize and cut frames on s_il and s_host, with gaps and backpressure."""
    env = TopEnv(dut, seed=24)
    await env.start()
    env.il.gaps(0.3)
    env.host.gaps(0.2)
    env.il.backpressure(0.4)
    src = bytes.fromhex("02EE000000A1")
    n = 0

    def il(size, **kwargs):
        nonlocal n
        env.il.send(tf.plain_frame(GROUP, src, size, 740000 + n), **kwargs)
        n += 1

    il(100)
    il(100, bad=True)
    il(90)
    env.il.send(tf.plain_frame(GROUP, src, 30, 740100)[:10])
    il(70)
    il(1600)
    il(1510)

    # a start-of-frame beat inside an open frame: the first 40 bytes are cut off
    first = tf.plain_frame(GROUP, src, 40, 740200)
    second = tf.plain_frame(GROUP, src, 120, 740201)
    env.il.send(first + second, extra_sof=(40,))
    il(64)

    side = host_sideband(redundant=True, klass=1)
    env.host.send(tf.plain_frame(GROUP, env.own_mac, 100, 741000), sideband=side, bad=True)
    env.host.send(tf.plain_frame(GROUP, env.own_mac, 12, 741001), sideband=side)
    env.host.send(tf.plain_frame(GROUP, env.own_mac, 100, 741002), sideband=side)

    plan = PairPlan([PEER], 20, 200, 3, first_seq=900, ident_base=742000)
    plan.send(env)
    await wait_sent(env)
    await env.check("stream_ingress_errors")

    # each error was sent once, so the model must count it once; the registers were compared with it
    for port, index in ((nm.PORT_IL, nm.CNT_FCS_ERROR), (nm.PORT_IL, nm.CNT_RUNT), (nm.PORT_IL, nm.CNT_OVERSIZE),
                        (nm.PORT_IL, nm.CNT_BAD_PREAMBLE), (nm.PORT_HOST, nm.CNT_FCS_ERROR)):
        wanted = env.model.counter_range(port, index)
        assert wanted.low == wanted.high == 1, "stimulus: the model counts %s %s as %d..%d" % (
            nm.PORT_NAMES[port], nm.COUNTER_NAMES[index], wanted.low, wanted.high)


@cocotb.test()
async def test_stream_oversize_and_bad_frame_bit(dut):
    """Frames around MAX_LEN - 4 bytes on s_il and s_host, with and without the bad-frame bit on their
    tlast beat, at the reset MAX_LEN and at 102 bytes; a good frame follows each."""
    env = TopEnv(dut, seed=28)
    await env.start()
    env.il.gaps(0.2)
    env.host.gaps(0.2)
    env.il.backpressure(0.3)
    src = bytes.fromhex("02EE000000A2")
    side = host_sideband(port_mask=0b101, klass=2)
    ident = 760000

    def frame(port, size):
        nonlocal ident
        ident += 1
        return tf.plain_frame(GROUP, src if port == nm.PORT_IL else env.own_mac, size, ident)

    def send(port, size, bad=False, cut_at=None):
        stream = env.il if port == nm.PORT_IL else env.host
        extra = {} if port == nm.PORT_IL else {"sideband": side}
        if cut_at is None:
            stream.send(frame(port, size), bad=bad, **extra)
        else:
            # the frame after the start beat carries no sideband, so a host one goes nowhere
            stream.send(frame(port, size)[:cut_at] + frame(port, 64), extra_sof=(cut_at,), **extra)
        stream.send(frame(port, 64), **extra)

    reset_max_len = nm.REG_BY_OFFSET[nm.REG["MAX_LEN"]].reset
    for max_len in (reset_max_len, 102):
        if max_len != reset_max_len:
            await env.write("MAX_LEN", max_len)
        limit = max_len - 4
        beat_end = limit // nm.STREAM_BEAT * nm.STREAM_BEAT + nm.STREAM_BEAT
        for port in (nm.PORT_IL, nm.PORT_HOST):
            for size in (limit, limit + 1, beat_end, beat_end + 1):
                send(port, size)
                send(port, size, bad=True)
            send(port, limit + 40, bad=True)
            send(port, beat_end + 40, cut_at=beat_end + 8)
        await wait_sent(env)
        await env.cycles(300)

    await env.check("stream_oversize_and_bad_frame_bit")

    # the stimulus must reach both outcomes on both ports
    for port in (nm.PORT_IL, nm.PORT_HOST):
        for index in (nm.CNT_OVERSIZE, nm.CNT_FCS_ERROR):
            wanted = env.model.counter_range(port, index)
            assert wanted.low == wanted.high > 0, "stimulus: the model counts %s %s as %d..%d" % (
                nm.PORT_NAMES[port], nm.COUNTER_NAMES[index], wanted.low, wanted.high)


# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------
async def reset_under_traffic(env, name, hold_cycles, cut_interlink=False):
    dut = env.dut
    env.il.backpressure(0.3)

    # traffic on every port
    before = PairPlan(2, 30, 300, [2, 5], first_seq=40, ident_base=750000)
    before.send(env)
    for n in range(40):
        env.il.send(tf.plain_frame(GROUP, bytes.fromhex("02EE000000B1"), 200 + 13 * n, 751000 + n))
    for n in range(10):
        env.host.send(tf.plain_frame(GROUP, env.own_mac, 150, 752000 + n),
                      sideband=host_sideband(redundant=True, klass=3))
    await env.cycles(hold_cycles)

    # reset in mid-frame, then a write and a read in the first cycle after it
    quiet = Event()
    errors = []
    await env.assert_reset(8)
    reset_at = env.resets[-1]
    guard = cocotb.start_soon(env.guard_quiet(quiet, errors))
    irq = cocotb.start_soon(env.watch_irq())
    access = await env.first_cycle_access(nm.REG["IRQ_ENABLE"], 1 << nm.IRQ_INIT_DONE, nm.REG["ID"])
    env.log.info("first-cycle access: %s", access)
    assert access["aw"] == 1 and access["w"] == 1, "write not accepted in the first cycle after reset"
    assert access["ar"] == 1, "read not accepted in the first cycle after reset"
    assert access["bresp"] == 0 and access["rresp"] == 0
    assert access["rdata"] == 0x544D4852, "ID read 0x%08x in the first cycle after reset" % access["rdata"]

    # ring inputs go quiet, then resume once initialization is done
    await env.cycles(150)
    for ring in env.rings.values():
        ring.source.clear()
    while not all(r.idle() for r in env.rings.values()):
        await env.cycles(4)
    done = await irq
    quiet.set()
    await guard
    env.inits.append(done)
    assert done - env.released <= nm.INIT_CYCLES_MAX, "initialization took %d cycles" % (done - env.released)
    for ring in env.rings.values():
        for record in ring.sent:
            if record.sent and abs(record.start - done) <= 3:
                raise AssertionError("a ring frame started within 3 cycles of initialization done")
    assert not errors, errors[0]
    await env.configure()

    after = PairPlan(2, 20, 128, [1, 7], first_seq=40, ident_base=753000)
    after.send(env)
    for n in range(12):
        env.il.send(tf.plain_frame(GROUP, bytes.fromhex("02EE000000B2"), 100 + 50 * n, 754000 + n))
    env.host.send(tf.plain_frame(GROUP, env.own_mac, 150, 755000), sideband=host_sideband(redundant=True))
    await wait_sent(env)
    if cut_interlink:
        env.il.collect()
        cut = [f for f in env.il.accepted
               if f.start is not None and f.start < reset_at and (f.end is None or f.end >= reset_at)]
        assert cut, "stimulus: no interlink frame was in flight at the reset in cycle %d" % reset_at
    board = await env.check(name)
    assert len([m for m in board.matched(nm.PORT_IL)
                if m.expected.deadline is None and not m.observed.bad]) >= 40
    return board


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset with frames in flight on all ports; first-cycle register access; resynchronization."""
    env = TopEnv(dut, seed=25)
    await env.start()
    await reset_under_traffic(env, "reset_mid_traffic", 1500)


@cocotb.test()
async def test_reset_cuts_interlink_frame(dut):
    """A reset lands inside a long interlink frame, whose rest must never be taken as a frame."""
    env = TopEnv(dut, seed=26)
    await env.start()
    await reset_under_traffic(env, "reset_cuts_interlink_frame", 333, cut_interlink=True)


# -----------------------------------------------------------------------------
# Registers
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_register_reset_and_access(dut):
    """Reset values, writable bits, strobes, write-1-to-clear and a write and read in one cycle."""
    env = TopEnv(dut, seed=27)
    await env.start(configure=False)
    model = nm.NodeModel()
    problems = []
    for reg in nm.REGISTERS:
        if reg.access == "WO" or reg.name.startswith("TS_") or reg.name.startswith("PHC_LATCH"):
            continue
        value = await env.read(reg.offset)
        if value != model.read(reg.offset):
            problems.append("%s reads 0x%08x after reset, expected 0x%08x" % (reg.name, value, model.read(reg.offset)))
    for reg in nm.REGISTERS:
        if reg.access != "RW" or reg.name.startswith("PHC_") or reg.name == "CTRL":
            continue
        await env.write(reg.offset, 0xFFFFFFFF)
        model.write(reg.offset, 0xFFFFFFFF)
        value = await env.read(reg.offset)
        if value != model.read(reg.offset):
            problems.append("%s reads 0x%08x after writing ones, expected 0x%08x"
                            % (reg.name, value, model.read(reg.offset)))
        await env.write(reg.offset, reg.reset)
        model.write(reg.offset, reg.reset)
    await env.write("OWN_MAC_LO", 0x11223344, strb=0b0101)
    model.write(nm.REG["OWN_MAC_LO"], 0x11223344, strb=0b0101)
    value = await env.read("OWN_MAC_LO")
    if value != model.read(nm.REG["OWN_MAC_LO"]):
        problems.append("OWN_MAC_LO reads 0x%08x after a strobed write" % value)
    await env.write("ID", 0)
    if await env.read("ID") != 0x544D4852:
        problems.append("ID changed by a write")
    if await env.read(0x0FF0) != 0:
        problems.append("an undefined address does not read 0")
    status = await env.read("IRQ_STATUS")
    if not status & 1:
        problems.append("IRQ_STATUS bit 0 not set after initialization")
    await env.write("IRQ_STATUS", 1)
    if await env.read("IRQ_STATUS") & 1:
        problems.append("IRQ_STATUS bit 0 not cleared by writing 1")

    # a write and a read of the same address in one cycle
    await env.assert_reset(4)
    access = await env.first_cycle_access(nm.REG["OWN_MAC_LO"], 0xCAFE0042, nm.REG["OWN_MAC_LO"])
    env.log.info("first-cycle access: %s", access)
    if access["aw"] != 1 or access["ar"] != 1:
        problems.append("transfer not accepted in the first cycle after reset: %s" % access)
    if access["rdata"] != 0xCAFE0042:
        problems.append("read in the cycle of a write returned 0x%08x, not the written value" % (access["rdata"] or 0))
    await env.wait_init(env.released)
    for problem in problems:
        env.log.error(problem)
    assert not problems, problems[0]
