# =============================================================================
# test_top_registers.py : timestamp FIFO, PHC commands, queue limits and aging
# =============================================================================
import os
import struct

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge
from scapy.all import Ether, Raw

import hsr_frames as hf
import node_model as nm
import phc_model as pm
import tm_prp as tp
import tm_topframes as tf
from tm_env import TopEnv, build_dir
from tm_fabric import host_sideband
from tm_prp import ModeEnv
from tm_scoreboard import timestamp_units

PEER = bytes.fromhex("02BB00000051")
GROUP = "01:00:5e:00:00:01"
OTHER_NODE = bytes.fromhex("02CC00000003")
SFD_LANE_UNITS = pm.LANE_OFFSET[3]
NS_PER_SECOND = 1_000_000_000


def phc_units(seconds, nanoseconds, fraction=0):
    return ((seconds * NS_PER_SECOND + nanoseconds) << 16) + fraction


def cycle_units(cycles):
    return cycles * pm.NOMINAL_ADDEND >> 16


def reset_time(env, cycle):
    """PTP time of a cycle of a clock never set or trimmed since the last reset."""
    released = env.phc.last_reset(cycle)
    return (cycle - released - pm.BUS_DELAY) * pm.NOMINAL_ADDEND >> 16


def cells(length):
    """Buffer cells of a frame of length bytes without FCS."""
    return 1 if length <= 44 else 1 + (length - 44 + 63) // 64


class Responses:
    """Cycles in which a write response is on the pins with bready high."""

    def __init__(self, env):
        self.env = env
        self.cycles = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.s_axil_bvalid.value) and int(dut.s_axil_bready.value):
                self.cycles.append(self.env.now())


async def timed_write(env, responses, name, value):
    """Write from the current cycle and return the number of cycles to its response."""
    issued = env.now()
    await cocotb.start_soon(env.write(name, value))
    return responses.cycles[-1] - issued


async def source_delay(env, port, frame, ident):
    """Cycles from queueing a frame on an idle ring input to its Start."""
    await env.wait_sources()
    await env.cycles(8)
    queued = env.now()
    record = env.rings[port].send(frame, ident=ident)
    await env.wait_sources()
    return record.start - queued


async def write_at_boundary(env, responses, latency, delay, name, value, frames):
    """Issue a write and start frames so that each SFD falls a chosen number of cycles after the response.

    frames holds (port, frame, ident, cycles after the response) and the records come back in that order.
    """
    lead = [latency + after - 1 - delay for _, _, _, after in frames]
    begin = env.now() + 1 + max(0, -min(lead))
    schedule = {}
    for number, when in enumerate(lead):
        schedule.setdefault(begin + when, []).append(number)
    records = [None] * len(frames)
    writer = None
    while writer is None or schedule:
        await RisingEdge(env.dut.clk)
        cycle = env.now()
        if cycle == begin:
            writer = cocotb.start_soon(env.write(name, value))
        for number in schedule.pop(cycle, []):
            port, frame, ident, _ = frames[number]
            records[number] = env.rings[port].send(frame, ident=ident)
    await writer
    await env.wait_sources()
    response = responses.cycles[-1]
    for record, (port, _, ident, after) in zip(records, frames):
        placed = record.start + 1 - response
        assert placed == after, "stimulus: SFD of %s fell %d cycles after the response, meant %d" % (ident, placed, after)
    return response


def host_timestamps(board):
    """SFD cycle, ingress port, timestamp in 2^-16 ns, raw field and ident of every PTP copy at the host."""
    out = []
    for m in board.matched(nm.PORT_HOST):
        if m.expected.kind != nm.KIND_PTP:
            continue
        out.append((m.expected.sfd_cycle, m.expected.ingress, timestamp_units(m.observed.timestamp),
                    m.observed.timestamp, m.expected.ident))
    out.sort(key=lambda item: item[0])
    return out


# -----------------------------------------------------------------------------
# Transmit timestamp FIFO
# -----------------------------------------------------------------------------
async def pop_timestamp(env):
    info = await env.read("TS_INFO")
    seconds = (await env.read("TS_SEC_HI") & 0xFFFF) << 32
    seconds |= await env.read("TS_SEC_LO")
    nanoseconds = await env.read("TS_NS")
    fraction = await env.read("TS_FRAC") & 0xFFFF
    return info, seconds, nanoseconds, phc_units(seconds, nanoseconds, fraction)


@cocotb.test()
async def test_transmit_timestamps(dut):
    """Host frames with ts_request leave entries with tag, port and egress SFD time; TS_FRAC pops."""
    env = TopEnv(dut, seed=41)
    await env.start()
    tx_latency = [0x00034000, 0x00071800]
    await env.write("PHY_TX_LAT_A", tx_latency[0])
    await env.write("PHY_TX_LAT_B", tx_latency[1])
    await env.write("IRQ_ENABLE", 1 << nm.IRQ_TS_NOT_EMPTY)

    # an ingress stamp beside the egress ones
    env.rings[nm.PORT_A].send(tf.hsr_ptp_frame(PEER, 1, 0, 0x700), ident=("reference", 0))
    await env.wait_sources()
    assert await env.read("TS_COUNT") == 0
    assert not int(dut.irq.value)

    # redundant and raw frames with and without a request
    frames = [
        (0x5A, host_sideband(redundant=True, ts_request=True, tag=0x5A, klass=2), 100, True),
        (0xA5, host_sideband(port_mask=0b111, ts_request=True, tag=0xA5, klass=5), 120, True),
        (0x33, host_sideband(port_mask=0b100, ts_request=True, tag=0x33), 90, False),
        (0x44, host_sideband(redundant=True, tag=0x44), 110, False),
    ]
    destinations = [GROUP, GROUP, OTHER_NODE, GROUP]
    idents = {}
    for number, (tag, side, size, _) in enumerate(frames):
        ident = 610000 + number
        idents[ident] = tag
        env.host.send(tf.plain_frame(destinations[number], env.own_mac, size, ident), sideband=side)
    board = await env.check("transmit_timestamps")

    # egress SFD cycle of every requested frame on each ring port
    wanted = {}
    for port in (nm.PORT_A, nm.PORT_B):
        for m in board.matched(port):
            tag = idents.get(tf.ident_of(m.observed.data))
            if tag is not None and any(t == tag and request for t, _, _, request in frames):
                wanted[(tag, port)] = m.observed.start + 1
    assert len(wanted) == 4, "requested frames left the rings as %s" % sorted(wanted)

    reference = [item for item in host_timestamps(board) if item[4] == ("reference", 0)]
    assert len(reference) == 1, "reference PTP frame not at the host"

    count = await env.read("TS_COUNT")
    assert count == 4, "TS_COUNT reads %d, four entries expected" % count
    assert await env.read("IRQ_STATUS") >> nm.IRQ_TS_NOT_EMPTY & 1
    assert int(dut.irq.value), "irq low with an entry in the FIFO and its interrupt enabled"

    # the status bit is a level while an entry remains
    await env.write("IRQ_STATUS", 1 << nm.IRQ_TS_NOT_EMPTY)
    assert await env.read("IRQ_STATUS") >> nm.IRQ_TS_NOT_EMPTY & 1, "FIFO bit cleared with entries left"

    entries = []
    for left in range(4, 0, -1):
        assert await env.read("TS_COUNT") == left
        info, seconds, nanoseconds, stamp = await pop_timestamp(env)
        assert info >> 31 & 1, "TS_INFO not valid with %d entries" % left
        assert nanoseconds < NS_PER_SECOND
        entries.append((info & 0xFF, info >> 8 & 3, stamp))
    assert await env.read("TS_COUNT") == 0
    assert not await env.read("TS_INFO") >> 31 & 1, "TS_INFO valid with the FIFO empty"
    await env.write("IRQ_STATUS", 1 << nm.IRQ_TS_NOT_EMPTY)
    assert not await env.read("IRQ_STATUS") >> nm.IRQ_TS_NOT_EMPTY & 1, "FIFO bit not cleared once empty"
    assert not int(dut.irq.value)

    # one entry for each requested frame and ring port, each at its own egress SFD time
    assert sorted((tag, port) for tag, port, _ in entries) == sorted(wanted), "entries %s" % entries
    for tag, port, stamp in entries:
        predicted = reset_time(env, wanted[(tag, port)]) + SFD_LANE_UNITS + tx_latency[port]
        assert stamp == predicted, "entry of tag 0x%02x on %s is %d units from its egress SFD time" % (
            tag, nm.PORT_NAMES[port], stamp - predicted)

    # entries in the order the frames left; two ports in one cycle may come in either order
    sfd = [wanted[(tag, port)] for tag, port, _ in entries]
    assert sfd == sorted(sfd), "entries out of egress order: SFD cycles %s" % sfd


async def until(env, cycle):
    while env.now() < cycle:
        await RisingEdge(env.dut.clk)


async def pop_all(env):
    entries = []
    while await env.read("TS_COUNT"):
        info, _, _, stamp = await pop_timestamp(env)
        entries.append((info & 0xFF, info >> 8 & 3, stamp))
    return entries


def ring_start(env, port, ident):
    """Start cycle of a host frame on a ring output."""
    for frame in env.rings[port].collect():
        if tf.ident_of(frame.data) == ident:
            return frame.start
    raise AssertionError("host frame %d never left %s" % (ident, nm.PORT_NAMES[port]))


# transmit latencies written in turn, and the ring A Start cycles meant against each response
TX_LATENCIES = (0x00640000, 0x00238000, 0x00C80000, 0x00A00000, 0x00500000, 0x00034000)
TX_PLACES = (-2, -1, 0, 1, -2, -1, 0, 1)


@cocotb.test()
async def test_transmit_latency_write_at_the_start(dut):
    """PHY_TX_LAT_A written while host frames with ts_request start on ring A 2 and 1 cycles
    before the write's response, at it and after it: the first takes the old latency in its
    entry, the others the new. The host-to-ring time moves by a cycle between frames, so a missed
    Start is tried again with the timing corrected by the miss."""
    env = TopEnv(dut, seed=47)
    await env.start()
    sideband = host_sideband(port_mask=0b001, ts_request=True, tag=0x60)
    ident = 630000

    # host-to-ring time and write latency
    offered = env.now()
    env.host.send(tf.plain_frame(GROUP, env.own_mac, 100, ident), sideband=sideband)
    await env.wait_sources()
    await env.cycles(100)
    lead = ring_start(env, nm.PORT_A, ident) - offered
    issued = env.now()
    response = await env.write("PHY_TX_LAT_A", 0x00034000)
    latency = response - issued

    sent = [(0x60, ident, None)]
    entries = await pop_all(env)
    placed = []
    count = 0
    for offset in TX_PLACES:
        shift = 0
        for _ in range(4):
            tag = 0x61 + len(sent) - 1
            ident += 1
            target = env.now() + 300
            await until(env, target + offset - lead - shift)
            env.host.send(tf.plain_frame(GROUP, env.own_mac, 100, ident),
                          sideband=host_sideband(port_mask=0b001, ts_request=True, tag=tag))
            await until(env, target - latency)
            response = await env.write("PHY_TX_LAT_A", TX_LATENCIES[count % len(TX_LATENCIES)])
            count += 1
            await env.wait_sources()
            await env.cycles(100)
            seen = ring_start(env, nm.PORT_A, ident) - response
            sent.append((tag, ident, seen))
            entries += await pop_all(env)
            placed.append(seen)
            if seen == offset:
                break
            shift += seen - offset
    env.log.info("Starts on A against the responses: %s", placed)
    assert set(TX_PLACES) <= set(placed), "stimulus: Start on A %s cycles after the responses" % placed

    board = await env.check("transmit_latency_write")
    starts = {tf.ident_of(m.observed.data): m.observed.start for m in board.matched(nm.PORT_A)}
    entries += await pop_all(env)
    assert len(entries) == len(sent), "%d transmit entries for %d frames" % (len(entries), len(sent))
    errors = []
    for (tag, ident, seen), (entry_tag, port, stamp) in zip(sent, entries):
        # Start in lane 0 puts the SFD in lane 3 of the next cycle
        predicted = env.phc.stamp(starts[ident] + 1, 3, nm.PORT_A, transmit=True)[0]
        if (entry_tag, port) != (tag, nm.PORT_A) or stamp != predicted:
            errors.append("tag 0x%02X with its Start %s cycles after the response: entry tag 0x%02X port %d, "
                          "%d units from the model" % (tag, seen, entry_tag, port, stamp - predicted))
    assert not errors, "transmit entries against the model: %s" % "; ".join(errors)


# -----------------------------------------------------------------------------
# PHC set and step
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_phc_set_and_step(dut):
    """Set and step through the registers; ingress timestamps follow from the fourth cycle after the response."""
    env = TopEnv(dut, seed=42)
    await env.start()
    responses = Responses(env)
    env.rx_latency = [0x00012000, 0x00058000]
    await env.write("PHY_RX_LAT_A", env.rx_latency[0])
    await env.write("PHY_RX_LAT_B", env.rx_latency[1])
    number = [0]

    def ptp(port):
        number[0] += 1
        frame = tf.hsr_ptp_frame(PEER, number[0], port, 0x100 + number[0], ident=number[0])
        return port, frame, ("ptp", number[0])

    async def send_at(after, base, port):
        while env.now() < base + after - 1:
            await env.cycles(1)
        env.rings[port].send(*ptp(port)[1:])

    # free-running time before any command
    for n in range(4):
        port, frame, ident = ptp(nm.PORT_A if n % 2 == 0 else nm.PORT_B)
        delay = await source_delay(env, port, frame, ident)

    # set just below a second, so the second rolls over shortly after
    set_seconds = 0x0001_2345_6789
    set_ns = 999_999_000
    await timed_write(env, responses, "PHC_SEC_HI", set_seconds >> 32)
    await timed_write(env, responses, "PHC_SEC_LO", set_seconds & 0xFFFFFFFF)
    latency = await timed_write(env, responses, "PHC_NS", set_ns)
    around = [(port, frame, ident, after) for after, (port, frame, ident) in
              ((3, ptp(nm.PORT_A)), (4, ptp(nm.PORT_B)))]
    set_response = await write_at_boundary(env, responses, latency, delay, "PHC_CMD", 1, around)
    for after, port in ((60, nm.PORT_A), (300, nm.PORT_B), (318, nm.PORT_A), (330, nm.PORT_B), (700, nm.PORT_A)):
        await send_at(after, set_response, port)
    await env.wait_sources()

    # step back three seconds and forward 999,999,500 ns, which carries into the seconds
    step_seconds = -3
    step_ns = 999_999_500
    await timed_write(env, responses, "PHC_SEC_LO", step_seconds & 0xFFFFFFFF)
    latency = await timed_write(env, responses, "PHC_NS", step_ns)
    around = [(port, frame, ident, after) for after, (port, frame, ident) in
              ((4, ptp(nm.PORT_A)), (3, ptp(nm.PORT_B)))]
    step_response = await write_at_boundary(env, responses, latency, delay, "PHC_CMD", 2, around)
    for after, port in ((45, nm.PORT_B), (400, nm.PORT_A)):
        await send_at(after, step_response, port)
    await env.wait_sources()

    board = await env.check("phc_set_and_step")
    stamps = host_timestamps(board)
    assert len(stamps) == number[0], "host got %d PTP copies of %d" % (len(stamps), number[0])

    # The fourth cycle after the response is the first to show the set time, exactly, and the
    # step is in the time of that cycle (interface specification, section 4.7).
    set_from = set_response + 4
    step_from = step_response + 4
    assert any(cycle == set_from - 1 for cycle, *_ in stamps), "no frame in the last cycle before the set"
    assert any(cycle == set_from for cycle, *_ in stamps), "no frame in the fourth cycle after the set"

    def set_time(cycle):
        return phc_units(set_seconds, set_ns) + cycle_units(cycle - set_from)

    step_units = phc_units(step_seconds, step_ns)
    problems = []
    rolled = False
    for cycle, port, stamp, raw, ident in stamps:
        if cycle < set_from:
            time = reset_time(env, cycle)
        elif cycle < step_from:
            time = set_time(cycle)
        else:
            time = set_time(cycle) + step_units
        predicted = time + SFD_LANE_UNITS - env.rx_latency[port]
        nanoseconds = raw >> 16 & 0xFFFFFFFF
        if nanoseconds >= NS_PER_SECOND:
            problems.append("%s stamped with %d ns" % (ident, nanoseconds))
        if stamp != predicted:
            problems.append("%s with SFD in cycle %d is %d units off (set from %d, step from %d)"
                            % (ident, cycle, stamp - predicted, set_from, step_from))
        if set_from <= cycle < step_from and raw >> 48 == set_seconds + 1:
            rolled = True
    assert any(cycle == step_from - 1 for cycle, *_ in stamps), "no frame in the last cycle before the step"
    assert any(cycle == step_from for cycle, *_ in stamps), "no frame in the fourth cycle after the step"
    assert rolled, "no timestamp after the second rolled over"
    assert not problems, "; ".join(problems[:4])


# -----------------------------------------------------------------------------
# Tail drop
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_tail_drop_small_limit(dut):
    """A class 0 ring queue limited to 4 cells behind strict class 7 traffic drops and counts the rest."""
    env = TopEnv(dut, seed=43)
    await env.start()
    limit = 4
    await env.write(0x0100 + 0x20 * nm.PORT_B, limit << 16)
    assert await env.read("IRQ_STATUS") >> nm.IRQ_TAIL_DROP & 1 == 0

    # the host keeps egress B busy with class 7
    side = host_sideband(port_mask=0b010, klass=7)
    for n in range(10):
        env.host.send(tf.plain_frame(OTHER_NODE, env.own_mac, 1514, 620000 + n), sideband=side)
    await env.cycles(2000)

    # class 0 ring frames from A, all bound for B and the interlink
    burst = []
    for seq in range(30):
        frame = tf.hsr_frame(GROUP, PEER, seq, 0, 64, 621000 + seq)
        burst.append(env.rings[nm.PORT_A].send(frame, ident=("burst", seq)))
    await env.wait_sources(limit=20000)
    burst_end = max(record.end for record in burst)

    board = await env.check("tail_drop_small_limit", tail_drop=((nm.PORT_B, 0),))
    forwarded = [m for m in board.matched(nm.PORT_B) if m.expected.ingress == nm.PORT_A]
    early = [m.observed.start for m in forwarded if m.observed.start <= burst_end]
    assert not early, "stimulus: class 0 was served on B during the burst, at cycles %s" % early
    assert len(board.matched(nm.PORT_IL)) == len(burst), "interlink copies lost with the tail drop"

    # while B never serves class 0 the queue takes exactly the frames that fit its limit
    fit = limit // cells(60)
    assert sorted(m.expected.ident for m in forwarded) == [("burst", seq) for seq in range(fit)], \
        "forwarded %s" % [m.expected.ident for m in forwarded]
    assert await env.read_drop(nm.PORT_B, 0) == len(burst) - fit
    assert await env.read("IRQ_STATUS") >> nm.IRQ_TAIL_DROP & 1, "tail-drop interrupt bit not set"


# -----------------------------------------------------------------------------
# Aging
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_aging_forgets_source(dut):
    """With AGING = 1 a source idle for three units is new again; one idle under a unit is still known."""
    env = TopEnv(dut, seed=44)
    await env.start()
    await env.write("AGING", 1)
    unit = nm.AGING_UNIT
    forgotten = bytes.fromhex("02BB00000061")
    kept = bytes.fromhex("02BB00000062")

    first = env.rings[nm.PORT_A].send(tf.hsr_frame(GROUP, forgotten, 10, 0, 64, 630000), ident=("aged", 0))
    env.rings[nm.PORT_A].send(tf.hsr_frame(GROUP, kept, 20, 0, 64, 630001), ident=("kept", 0))
    await env.wait_sources()
    await env.cycles(unit // 2)
    env.rings[nm.PORT_B].send(tf.hsr_frame(GROUP, kept, 20, 1, 64, 630001), ident=("kept", 1))
    await env.wait_sources()
    while env.now() < first.end + 3 * unit + 1000:
        await env.cycles(4096)
    env.rings[nm.PORT_A].send(tf.hsr_frame(GROUP, forgotten, 10, 0, 64, 630000), ident=("aged", 1))
    await env.wait_sources()

    board = await env.check("aging_forgets_source")
    delivered = sorted(m.expected.ident for m in board.matched(nm.PORT_IL))
    assert delivered == [("aged", 0), ("aged", 1), ("kept", 0)], "delivered %s" % delivered
    forwarded = sorted(m.expected.ident for m in board.matched(nm.PORT_B))
    assert forwarded == [("aged", 0), ("aged", 1), ("kept", 0)], "forwarded to B %s" % forwarded


@cocotb.test()
async def test_tail_drop_counted_by_class(dut):
    """Line-rate class 5 ring frames into a queue limited to 4 cells: every frame not forwarded is counted there."""
    env = TopEnv(dut, seed=45)
    await env.start()
    klass = 5
    await env.write(0x0100 + 0x20 * nm.PORT_B + 4 * klass, 4 << 16)
    count = 40
    for seq in range(count):
        frame = tf.hsr_frame(GROUP, PEER, 500 + seq, 0, 64, 622000 + seq, vlan=klass << 13 | 5)
        env.rings[nm.PORT_A].send(frame, ident=("class5", seq))
    await env.wait_sources()

    # Which frames fit depends on when the egress frees their cells, which the specification leaves
    # to the scheduler, so the check is that every frame is either forwarded or counted at B class 5.
    board = await env.check("tail_drop_counted_by_class", tail_drop=((nm.PORT_B, klass),))
    forwarded = [m.expected.ident for m in board.matched(nm.PORT_B)]
    dropped = await env.read_drop(nm.PORT_B, klass)
    assert ("class5", 0) in forwarded, "the first frame met an empty queue and was not forwarded"
    assert len(forwarded) + dropped == count
    assert len(board.matched(nm.PORT_IL)) == count, "interlink copies lost with the tail drop"
    assert await env.read("IRQ_STATUS") >> nm.IRQ_TAIL_DROP & 1 == int(dropped > 0)
    env.log.info("class %d at B: %d forwarded, %d tail-dropped", klass, len(forwarded), dropped)



# -----------------------------------------------------------------------------
# Trailer counters of release 3
# -----------------------------------------------------------------------------
def prp_frame(source, ident, lan, suffix=0x88FB, size_error=0, ether_type=tf.TEST_ETYPE, length=70):
    """A frame of length bytes without FCS ending in a redundancy control trailer."""
    body = bytes(Ether(dst=GROUP, src=tf.mac(source), type=ether_type) / Raw(tf.filler(ident, length - 20)))
    body += bytes(max(0, 54 - len(body)))
    size = len(body) + 6 - 14 + size_error
    return body + struct.pack("!HHH", ident & 0xFFFF, lan << 12 | (size & 0xFFF), suffix)


@cocotb.test()
async def test_trailer_counters_danp(dut):
    """In DANP, NO_TRAILER (k = 14) and WRONG_LAN (k = 4) of each LAN port count by the trailer rules."""
    env = TopEnv(dut, seed=46)
    await env.start(configure=False)
    own = nm.mac_int(env.own_mac)
    await env.write(0x0010, own & 0xFFFFFFFF)
    await env.write(0x0014, own >> 32)
    await env.write(0x000C, 1 << 4 | nm.CTRL_ALL)
    await env.wait_init(env.now())

    plain = bytes(Ether(dst=GROUP, src=tf.mac(PEER), type=tf.TEST_ETYPE) / Raw(tf.filler(640100, 60)))
    ptp = bytes(Ether(dst=tf.PTP_GROUP, src=tf.mac(PEER), type=nm.ETYPE_PTP) / Raw(hf.ptp_message(hf.PTP_SYNC)))
    cases = {nm.PORT_A: [(prp_frame(PEER, 640000 + n, 0xA), "valid") for n in range(3)]
             + [(plain, "none"), (prp_frame(PEER, 640010, 0xA, suffix=0x88FA), "none"),
                (prp_frame(PEER, 640011, 0xA, size_error=2), "none"), (prp_frame(PEER, 640012, 0xA, length=64), "valid"),
                (prp_frame(PEER, 640013, 0xB), "wrong"), (prp_frame(PEER, 640014, 0xB, length=120), "wrong")],
             nm.PORT_B: [(plain, "none"), (prp_frame(PEER, 640020, 0xB), "valid"), (prp_frame(PEER, 640021, 0xA), "wrong")]}
    for port, frames in cases.items():
        for number, (frame, _) in enumerate(frames):
            env.rings[port].send(frame, ident=("prp", port, number))
    env.rings[nm.PORT_A].send(ptp, ident=("ptp", 0))
    await env.wait_sources()
    await env.cycles(600)

    problems = []
    for port, frames in cases.items():
        for index, kind in ((14, "none"), (4, "wrong")):
            want = sum(1 for _, verdict in frames if verdict == kind)
            got = await env.read_counter(port, index)
            if got != want:
                problems.append("%s of LAN %s reads %d, expected %d" % (
                    "NO_TRAILER" if index == 14 else "WRONG_LAN", "AB"[port], got, want))
        received = await env.read_counter(port, 1)
        sent = len(frames) + (1 if port == nm.PORT_A else 0)
        if received != sent:
            problems.append("RX of LAN %s reads %d, %d frames sent" % ("AB"[port], received, sent))
    assert not problems, "; ".join(problems)


# -----------------------------------------------------------------------------
# PRP_CFG at reset
# -----------------------------------------------------------------------------
DANH_NODE = bytes.fromhex("02BB00000081")
SAN = bytes.fromhex("02DD00000082")


@cocotb.test()
async def test_prp_redbox_at_reset_netid(dut):
    """An HSR-PRP RedBox left at the PRP_CFG reset value delivers a DANH node's ring frames to its LAN."""
    env = ModeEnv(dut, seed=47)
    await env.start()
    problems = []
    reset_value = nm.NodeModel().read(nm.REG["PRP_CFG"])
    got = await env.read("PRP_CFG")
    if got != reset_value:
        problems.append("PRP_CFG reads %02X after reset, model %02X" % (got, reset_value))
    await env.set_mode(nm.MODE_REDBOX_PRP)

    # a DANH node tags its copies with path 0 on ring A and 1 on ring B; the B copies come later
    count = 12
    for port in (nm.PORT_A, nm.PORT_B):
        for seq in range(count):
            dst = GROUP if seq % 3 else OTHER_NODE
            frame = tp.hsr_ip_frame(dst, DANH_NODE, 700 + seq, port, 100 + 40 * seq, 650000 + seq)
            env.rings[port].send(frame, ident=("danh", seq, port))
        await env.wait_sources()

    # trailer frames of the RedBox's LAN go into the ring with the path field of the reset NetId
    for seq in range(4):
        env.il.send(tp.prp_frame(GROUP, SAN, 900 + seq, nm.LAN_A, 80 + 100 * seq, 651000 + seq))
    await env.wait_sources()

    try:
        await env.check("prp_redbox_at_reset")
    except AssertionError as error:
        problems.append(str(error))
    board = env.scoreboard
    if board is None:
        raise AssertionError("; ".join(problems))
    checked = len(board.errors)
    paths = board.write_pcaps(os.path.join(build_dir(), "pcap"), "prp_redbox_at_reset")
    decoded = tp.decode_trailers(board, paths)
    problems += board.errors[checked:]
    delivered = [m for m in board.matched(nm.PORT_IL) if m.expected.ingress in (nm.PORT_A, nm.PORT_B)]
    if len(delivered) != count:
        problems.append("%d of %d DANH frames reached the interlink" % (len(delivered), count))
    if env.model.netid == 0:
        problems.append("stimulus: the model's NetId at reset is 0, the NetId of the DANH tags")
    env.log.info("%d DANH frames delivered, %d trailers decoded by tshark", len(delivered), decoded["trailer"])
    assert not problems, "%d problems, first: %s" % (len(problems), "; ".join(problems[:4]))
