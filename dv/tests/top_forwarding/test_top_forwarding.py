# =============================================================================
# test_top_forwarding.py : forwarding, delivery and duplicate discard
# =============================================================================
import cocotb

import node_model as nm
import tm_seqfault as sf
import tm_topframes as tf
from tm_env import TopEnv
from tm_fabric import host_sideband
from tm_traffic import FILL_SOURCE, GROUP, PairPlan, source_mac

OTHER_NODE = bytes.fromhex("02CC00000003")
HOST_MAC = bytes.fromhex("02DD00000009")
SUP_ETYPE = nm.ETYPE_SUP


async def wait_sent(env):
    await env.wait_sources()


def check_skew(plan, wanted):
    measured = plan.measured_skew()
    assert measured == wanted, "stimulus skew was %d frames, meant %d" % (measured, wanted)


# -----------------------------------------------------------------------------
# Ring to ring and ring to interlink
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_ring_to_ring_and_interlink(dut):
    """Multicast, unicast to OWN_MAC, to another node and to a registered host address."""
    env = TopEnv(dut, seed=11)
    await env.start()
    await env.write(0x0040, nm.mac_int(HOST_MAC) & 0xFFFFFFFF)
    await env.write(0x0044, 0x80000000 | nm.mac_int(HOST_MAC) >> 32)

    cases = [
        (GROUP, [64, 65, 300, 1522], None),
        (env.own_mac, [64, 200], None),
        (OTHER_NODE, [64, 700], None),
        (HOST_MAC, [66, 128], None),
        (GROUP, [64, 1000], 0xA05C),
    ]
    ident = 0
    for number, (dst, sizes, vlan) in enumerate(cases):
        for size in sizes:
            plan = PairPlan([source_mac(number + 1)], 4, size, 1, early=nm.PORT_A if ident % 2 == 0 else nm.PORT_B,
                            first_seq=100 * number + ident * 8, dst=dst, ident_base=ident * 1000, vlan=vlan)
            plan.send(env)
            ident += 1
            await wait_sent(env)
    await env.check("ring_to_ring_and_interlink")


@cocotb.test()
async def test_same_cycle_copies(dut):
    """Both copies of each frame start in the same cycle on A and B."""
    env = TopEnv(dut, seed=12)
    await env.start()
    for size in (64, 1522):
        plan = PairPlan(3, 6 if size == 64 else 2, size, 0, ident_base=size * 10, first_seq=size)
        plan.send(env)
        await wait_sent(env)
        check_skew(plan, 0)
        for (a, _), (b, _) in zip(plan.records[nm.PORT_A], plan.records[nm.PORT_B]):
            assert a.start == b.start, "copies did not start in one cycle"
    board = await env.check("same_cycle_copies")
    assert len(board.matched(nm.PORT_IL)) == 3 * 6 + 3 * 2


@cocotb.parametrize(skew=[63, 64], early=[nm.PORT_A, nm.PORT_B])
@cocotb.test()
async def test_skew_window(dut, skew, early):
    """Late copy of s no later than the early copy of s + skew, in either direction."""
    env = TopEnv(dut, seed=13 + skew + early)
    await env.start()
    plan = PairPlan(1, 80, 64, skew, early=early, first_seq=1000, ident_base=50000)
    plan.send(env)
    await wait_sent(env)
    check_skew(plan, skew)
    board = await env.check("skew_%d_%s" % (skew, nm.PORT_NAMES[early].lower()))
    delivered = [m for m in board.matched(nm.PORT_IL) if m.expected.key[1] != FILL_SOURCE]
    assert len(delivered) == 80


@cocotb.test()
async def test_sequence_wrap_in_window(dut):
    """Sequence numbers wrap from 65535 to 0 while both copies are inside the window."""
    env = TopEnv(dut, seed=14)
    await env.start()
    plan = PairPlan(2, 60, 64, [20, 45], first_seq=65500, ident_base=70000)
    plan.send(env)
    await wait_sent(env)
    check_skew(plan, 45)
    board = await env.check("sequence_wrap")
    wrapped = {m.expected.key[2] for m in board.matched(nm.PORT_IL) if m.expected.key[1] != FILL_SOURCE}
    assert {65535, 0}.issubset(wrapped)


@cocotb.test()
async def test_early_copy_corrupted(dut):
    """The early copy fails its FCS and the late copy, up to 64 frames behind, is delivered."""
    env = TopEnv(dut, seed=15)
    await env.start()
    for number, (early, skew) in enumerate(((nm.PORT_A, 64), (nm.PORT_B, 63), (nm.PORT_A, 1))):
        corrupt = [(0, j) for j in (0, 5, 17, 40)]
        plan = PairPlan([source_mac(10 + number)], 70, 64, skew, early=early, first_seq=2000 + 100 * skew,
                        corrupt=corrupt, ident_base=10000 * skew, dst=GROUP)
        plan.send(env)
        await wait_sent(env)
        check_skew(plan, skew)
    await env.check("early_copy_corrupted")


@cocotb.parametrize(bit=[14, 6])
@cocotb.test()
async def test_flipped_sequence_bit(dut, bit):
    """Ring A's copy of 1001 arrives with one bit of its number flipped and a bad FCS, B's copy intact
    before, with and after it: every number reaches the interlink once and none is stale."""
    env = TopEnv(dut, seed=19 + bit)
    await env.start()
    cases = []
    for number, (lead, skew, delay) in enumerate(sf.OFFSETS):
        case = sf.FlipCase(number + 10 * bit, bit, lead, skew, delay, ident_base=1000000 * (number + 1))
        await case.send(env)
        cases.append(case)
    errors = [text for case in cases for text in case.stimulus_errors()]
    assert not errors, "; ".join(errors)
    board = await env.check("flipped_sequence_bit_%d" % bit)
    errors = sf.check_cases(env, board, cases)
    assert not errors, "%d errors, first: %s" % (len(errors), "; ".join(errors[:4]))


# -----------------------------------------------------------------------------
# Interlink and host ingress
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_interlink_tagging_and_return(dut):
    """Interlink frames go to both rings with one number and die when they come back."""
    env = TopEnv(dut, seed=16)
    await env.start()
    env.il.gaps(0.2)
    sources = [env.own_mac, bytes.fromhex("02EE00000001"), bytes.fromhex("02EE00000002")]
    sizes = [20, 60, 64, 333, 1514]
    ident = 0
    sent = set()
    for size in sizes:
        for number, src in enumerate(sources):
            vlan = 0x6064 if ident % 4 == 3 else None
            frame = tf.plain_frame(GROUP if number != 2 else OTHER_NODE, src, size, 300000 + ident, vlan=vlan)
            sent.add(tf.tag_key(nm.pad60(nm.insert_hsr(frame, 0, 0))))
            env.il.send(frame)
            ident += 1
    assert len(sent) == ident, "two interlink frames cannot be told apart once tagged"
    await env.drain()
    first = {p: list(env.rings[p].received) for p in (nm.PORT_A, nm.PORT_B)}
    assert len(first[nm.PORT_A]) == len(first[nm.PORT_B]) == ident

    # same number on both rings
    numbers = {}
    for port in (nm.PORT_A, nm.PORT_B):
        for frame in first[port]:
            h = nm.parse(frame.data)
            assert h.hsr and h.path == port
            numbers.setdefault(tf.tag_key(frame.data), []).append(h.seq)
    assert set(numbers) == sent, "ring copies do not correspond one to one with the interlink frames"
    for key, seqs in numbers.items():
        assert len(seqs) == 2 and seqs[0] == seqs[1], "frame %s numbered %s" % (key[:24].hex(), seqs)

    # loop the ring: what left A returns on B and the other way round
    for port, back in ((nm.PORT_A, nm.PORT_B), (nm.PORT_B, nm.PORT_A)):
        for frame in first[port]:
            env.rings[back].send(None, wire=frame.wire, ident=("returned", tf.tag_key(frame.data)))
    await wait_sent(env)
    board = await env.check("interlink_tagging_and_return")
    for port in (nm.PORT_A, nm.PORT_B):
        assert len(board.matched(port)) == ident
    assert not board.matched(nm.PORT_IL)


@cocotb.test()
async def test_host_raw_and_redundant(dut):
    """Raw host frames go to the ports of their mask, redundant ones get a tag and a number."""
    env = TopEnv(dut, seed=17)
    await env.start()
    for n, mask in enumerate((0b001, 0b010, 0b100, 0b111, 0b011)):
        side = host_sideband(port_mask=mask, klass=n % 8)
        env.host.send(tf.plain_frame(OTHER_NODE, env.own_mac, 60 + 37 * n, 400000 + n), sideband=side)
    for n in range(4):
        side = host_sideband(redundant=True, klass=7 if n == 0 else 2)
        env.host.send(tf.plain_frame(GROUP, env.own_mac, 80 + n, 410000 + n), sideband=side)
    env.il.send(tf.plain_frame(GROUP, bytes.fromhex("02EE00000005"), 90, 420000))
    await env.check("host_raw_and_redundant")


def numbers_by_first_port(env, sources):
    """Numbers of local frames in order of transmission on the ring port that sent each first."""
    first = {}
    sent = {nm.PORT_A: [], nm.PORT_B: []}
    for port in (nm.PORT_A, nm.PORT_B):
        for frame in env.rings[port].received:
            h = nm.parse(frame.data)
            if h is not None and h.hsr and h.sa in sources:
                sent[port].append((frame.start, h.seq, "IL" if h.sa != env.own_mac else "H"))
                if h.seq not in first or frame.start < first[h.seq][0]:
                    first[h.seq] = (frame.start, port)
    return {port: [(start, seq, kind) for start, seq, kind in sorted(sent[port]) if first[seq][1] == port]
            for port in (nm.PORT_A, nm.PORT_B)}


@cocotb.test()
async def test_numbers_rise_past_top_class(dut):
    """An interlink frame of class 3 and a class 7 host frame, released together by one CTRL write,
    complete a few cycles apart for idle rings: the numbers still rise on each ring port."""
    env = TopEnv(dut, seed=18)
    await env.start()
    fabric = bytes.fromhex("02EE00000006")
    rings_only = nm.CTRL_RING_A | nm.CTRL_RING_B
    for trial, host_size in enumerate(range(290, 360, 4)):
        await env.write("CTRL", rings_only)
        env.il.send(tf.plain_frame(GROUP, fabric, 322, 431000 + trial, vlan=3 << 13 | 7))
        env.host.send(tf.plain_frame(GROUP, env.own_mac, host_size, 432000 + trial),
                      sideband=host_sideband(redundant=True, klass=7))
        await env.cycles(40)
        await env.write("CTRL", nm.CTRL_ALL)
        await env.cycles(500)
    await wait_sent(env)
    await env.drain()

    falls = []
    for port, order in numbers_by_first_port(env, (fabric, env.own_mac)).items():
        env.log.info("%s sent first: %s", nm.PORT_NAMES[port],
                     " ".join("%s%d@%d" % (kind, seq, start) for start, seq, kind in order))
        falls += [(nm.PORT_NAMES[port], a, b) for a, b in zip(order, order[1:])
                  if not 1 <= nm.seq_ahead(b[1], a[1]) <= 32767]
    assert not falls, "numbers fall on the ring port that sent the frames first: %s" % falls[:3]
    await env.check("numbers_rise_past_top_class")


# -----------------------------------------------------------------------------
# PTP, peer delay and supervision
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_ptp_host_copies(dut):
    """PTP reaches the host from both ports with port and timestamp, the interlink once."""
    env = TopEnv(dut, seed=18)
    await env.start()
    env.rx_latency = [0x00012000, 0x00058000]
    await env.write("PHY_RX_LAT_A", env.rx_latency[0])
    await env.write("PHY_RX_LAT_B", env.rx_latency[1])
    peer = bytes.fromhex("02BB00000077")
    for n in range(6):
        message = (0, 8, 0, 8, 11, 1)[n]
        for port in (nm.PORT_A, nm.PORT_B):
            frame = tf.hsr_ptp_frame(peer, 500 + n, port, 0x300 + n, message_type=message, ident=n)
            env.rings[port].send(frame, ident=("ptp", n, port))
        await env.cycles(60 + 7 * n)
    for port in (nm.PORT_A, nm.PORT_B):
        env.rings[port].send(tf.pdelay_frame(peer, 0x900 + port), ident=("pdelay", port))
    sup = tf.hsr_frame(tf.SUP_GROUP, peer, 600, 0, 70, 600, etype=SUP_ETYPE)
    env.rings[nm.PORT_A].send(sup, ident=("sup", 0))
    await wait_sent(env)
    board = await env.check("ptp_host_copies")
    host = board.matched(nm.PORT_HOST)
    ptp = [m for m in host if m.expected.kind == nm.KIND_PTP]
    assert len(ptp) == 12
    assert sum(1 for m in board.matched(nm.PORT_IL) if nm.parse(m.observed.data).ptp) == 6
    assert sum(1 for m in host if m.expected.kind == nm.KIND_PDELAY) == 2
    assert sum(1 for m in host if m.expected.kind == nm.KIND_SUP) == 1
