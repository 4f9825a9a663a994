# =============================================================================
# test_top_reg_reads.py : register reads while their values change
# =============================================================================
import random

import cocotb
from cocotb.triggers import RisingEdge, Timer
from cocotb.utils import get_sim_time

import node_model as nm
import ptp_regs_model as pr
import regs_model as rm
import tm_topframes as tf
from reads import NS, Entry, FifoTrace, ReadLog, Reader, ordered_merge, time_fields
from tm_env import TopEnv, report
from tm_fabric import host_sideband
from tm_ring import CLOCK_STEPS

INPUT_NAMES = ("event_in[0]", "event_in[1]", "pps_in")
GROUP = "01:00:5e:00:00:01"
OTHER_NODE = bytes.fromhex("02CC00000007")

# A capture is in EVT_INFO no later than this many cycles after the clock edge that samples
# its input high, and a transmit timestamp in TS_COUNT this many cycles after its SFD. Both
# leave room for the synchronizer, the FIFO write and the read stage.
CAPTURE_SEEN = 8
TIMESTAMP_SEEN = 16

# a flooded input takes this many edges with its FIFO empty and unread
FLOOD_EDGES = 6

# Stimulus loops give up after this many cycles, so that a FIFO that never empties ends in the
# checks rather than in the simulator's time limit. Each test needs less than a quarter of it.
LOOP_LIMIT = 60000


def evt(channel, field):
    return pr.evt_offset(channel, field)


def evt_info(count):
    return count | (1 << 31 if count else 0)


async def set_clock(env, seconds, nanoseconds):
    await env.write(0x0204, seconds >> 32)
    await env.write(0x0208, seconds & 0xFFFFFFFF)
    await env.write(0x020C, nanoseconds)
    await env.write(rm.PHC_CMD, 1)
    await env.cycles(8)


def units_at(env, cycle):
    window = env.phc.window(cycle)
    assert window is not None, "the PHC time of cycle %d is not modelled" % cycle
    return window[0] >> 16


def check_responses(reads, label):
    bad = [r for r in reads if r.resp != 0]
    assert not bad, "%s: %d reads answered other than OKAY, first %r" % (label, len(bad), bad[0])


# -----------------------------------------------------------------------------
# Capture inputs
# -----------------------------------------------------------------------------
class Edge:
    def __init__(self, channel, rise, lost):
        self.channel = channel
        self.rise = rise
        self.lost = lost

    @property
    def sampled(self):
        return int(self.rise) // CLOCK_STEPS + 1


class CaptureBench:
    """Edges on the three capture inputs, paced so that a FIFO overflows only when flooded."""

    def __init__(self, env, seed):
        self.env = env
        self.dut = env.dut
        self.rng = random.Random(seed)
        self.level = 0
        self.edges = [[] for _ in range(3)]
        self.pops = [0, 0, 0]
        self.counts = [0, 0, 0]
        self.empty = [True, True, True]
        self.hold_wanted = set()
        self.held = set()
        self.done = False
        self.deadline = env.now() + LOOP_LIMIT

    def late(self):
        return self.env.now() > self.deadline

    def _drive(self, channel, high):
        if high:
            self.level |= 1 << channel
        else:
            self.level &= ~(1 << channel)
        self.dut.event_in.value = self.level & 3
        self.dut.pps_in.value = self.level >> 2 & 1

    def _picoseconds(self, cycles_low, cycles_high):
        while True:
            value = self.rng.randrange(cycles_low * CLOCK_STEPS, cycles_high * CLOCK_STEPS)
            if value % CLOCK_STEPS:
                return value

    async def pulse(self, channel, lost=False):
        # at times rise on a grid shared by all inputs, so that edges meet in one cycle
        now = int(get_sim_time("step"))
        if self.rng.random() < 0.3:
            grid = 16 * CLOCK_STEPS
            await Timer((now // grid + 1) * grid + 1300 - now, unit="step")
        elif not 300 < now % CLOCK_STEPS < CLOCK_STEPS - 300:
            await Timer(self.rng.randrange(600, CLOCK_STEPS - 600), unit="step")
        self._drive(channel, 1)
        self.edges[channel].append(Edge(channel, get_sim_time("step"), lost))
        await Timer(self._picoseconds(2, 5), unit="step")
        self._drive(channel, 0)
        await Timer(self._picoseconds(2, 9), unit="step")

    async def flow(self, channel, count):
        """Edges that never find four entries waiting, whatever the reads have popped since."""
        for _ in range(count):
            while len([e for e in self.edges[channel] if not e.lost]) - self.pops[channel] >= 4:
                if self.late():
                    return
                await RisingEdge(self.dut.clk)
            await self.pulse(channel)

    async def flood(self, channel):
        """With the FIFO empty and its reads stopped, FLOOD_EDGES edges, of which the last two are lost."""
        self.hold_wanted.add(channel)
        while channel not in self.held:
            if self.late():
                return
            await RisingEdge(self.dut.clk)
        for number in range(FLOOD_EDGES):
            await self.pulse(channel, lost=number >= 4)
        await self.env.cycles(CAPTURE_SEEN)
        self.hold_wanted.discard(channel)
        self.held.discard(channel)

    def surely_empty(self, channel, issued):
        last = max((e.sampled for e in self.edges[channel]), default=0)
        return self.counts[channel] == 0 and issued >= last + CAPTURE_SEEN

    def entries(self, channel):
        out = []
        for number, edge in enumerate(e for e in self.edges[channel] if not e.lost):
            fields = time_fields(units_at(self.env, edge.sampled))
            out.append(Entry(number, edge.sampled, edge.sampled + CAPTURE_SEEN, fields,
                             "%s edge %d" % (INPUT_NAMES[channel], number)))
        return out


async def capture_reader(bench, reader, rng):
    """Visits of the head entries, fields in random order with repeats and EVT_FRAC last, of all
    three inputs interleaved, then EVT_INFO of each. An input with no entry gets a lone probe."""
    while True:
        for channel in list(bench.hold_wanted):
            if bench.empty[channel]:
                bench.held.add(channel)
        if bench.done and all(bench.empty) and not bench.held or bench.late():
            return
        streams = []
        visits = [0, 0, 0]
        for channel in range(3):
            if channel in bench.held:
                continue
            visits[channel] = min(bench.counts[channel], rng.choice((1, 1, 2, 3)))
            stream = []
            for _ in range(visits[channel]):
                fields = [1, 2, 3]
                rng.shuffle(fields)
                if rng.random() < 0.4:
                    fields.insert(rng.randrange(4), rng.choice((0, 1, 2, 3)))
                stream += [evt(channel, f) for f in fields] + [evt(channel, 4)]
            if not visits[channel] and rng.random() < 0.5:
                stream.append(evt(channel, rng.choice((1, 2, 3, 4, 4))))
            streams.append(stream)
        if rng.random() < 0.2:
            streams.append([pr.evt_ovf_offset(rng.randrange(3))])
        if rng.random() < 0.2:
            streams.append([rm.IRQ_STATUS])
        watched = [c for c in range(3) if c not in bench.held]
        rng.shuffle(watched)
        issued = bench.env.now()
        values = await reader.burst(ordered_merge(rng, streams) + [evt(c, 0) for c in watched])
        for channel in range(3):
            bench.pops[channel] += visits[channel]
        for channel, value in zip(watched, values[-len(watched):] if watched else []):
            bench.counts[channel] = value & 7
            bench.empty[channel] = bench.surely_empty(channel, issued)
        if rng.random() < 0.15:
            await bench.env.cycles(rng.randint(1, 12))


def check_bracketed(reads, events, label, bit=None):
    """A read counts at least the events seen CAPTURE_SEEN cycles before it and at most those
    sampled by its data cycle, never fewer than the read before."""
    errors = []
    last = 0
    for read in reads:
        low = sum(1 for cycle in events if cycle + CAPTURE_SEEN <= read.issued)
        high = sum(1 for cycle in events if cycle <= read.done)
        if bit is None:
            value = read.data
            if not low <= value <= high or value < last:
                errors.append("%s: %r counts %d, %d to %d events, %d before" % (label, read, value, low, high, last))
            last = value
        else:
            value = read.data >> bit & 1
            if (low and not value) or (value and not high):
                errors.append("%s: %r has bit %d %s with %d to %d events" % (
                    label, read, bit, "set" if value else "clear", low, high))
    return errors


@cocotb.test()
async def test_capture_reads_while_edges_arrive(dut):
    """Edges on all three inputs, in the same and nearby cycles as pipelined reads of their
    registers, against the capture times of the PHC model: counts, valid bits, heads and pop
    order, every entry popped once, flooded FIFOs losing exactly their extra edges."""
    env = TopEnv(dut, seed=501)
    await env.start(configure=False)
    await set_clock(env, 0x0000_1234_89AB_CDEF, NS - 9000)
    log = ReadLog(env)
    mark = log.mark()
    reader = Reader(env, 501, gaps=0.2, stalls=0.35)
    bench = CaptureBench(env, 501)
    rng = random.Random(502)
    reading = cocotb.start_soon(capture_reader(bench, reader, rng))

    async def channel_run(channel):
        await bench.flow(channel, 40 + 10 * channel)
        await bench.flood(channel)
        await bench.flow(channel, 60)
        await bench.flood(channel)
        await bench.flow(channel, 30)

    runs = [cocotb.start_soon(channel_run(channel)) for channel in range(3)]
    for run in runs:
        await run
    bench.done = True
    await reading
    reads = log.since(mark)
    check_responses(reads, "capture reads")

    errors = []
    for channel in range(3):
        block = {evt(channel, field) for field in range(5)}
        trace = FifoTrace(INPUT_NAMES[channel], bench.entries(channel), {evt(channel, 0): evt_info},
                          {evt(channel, f): f - 1 for f in (1, 2, 3, 4)}, evt(channel, 4))
        for read in reads:
            if read.address in block:
                trace.apply(read)
        errors += trace.finish()
        lost = [e.sampled for e in bench.edges[channel] if e.lost]
        errors += check_bracketed([r for r in reads if r.address == pr.evt_ovf_offset(channel)], lost,
                                  "EVT_OVF of %s" % INPUT_NAMES[channel])
    every = sorted(e.sampled for edges in bench.edges for e in edges)
    lost = sorted(e.sampled for edges in bench.edges for e in edges if e.lost)
    status = [r for r in reads if r.address == rm.IRQ_STATUS]
    errors += check_bracketed(status, every, "IRQ_STATUS", bit=5)
    errors += check_bracketed(status, lost, "IRQ_STATUS", bit=6)

    # the end state read once more, the stream quiet
    for channel in range(3):
        info = await env.read(evt(channel, 0))
        overflow = await env.read(pr.evt_ovf_offset(channel))
        if info != 0 or overflow != 2 * (FLOOD_EDGES - 4):
            errors.append("%s at the end: EVT_INFO %08X, EVT_OVF %d" % (INPUT_NAMES[channel], info, overflow))

    # how close the edges came to the reads of their own input
    near = 0
    for channel in range(3):
        spans = [(r.issued, r.done) for r in reads if r.address in {evt(channel, f) for f in range(5)}]
        near += sum(1 for e in bench.edges[channel] if any(a - 2 <= e.sampled <= d for a, d in spans))
    shared = len(every) - len(set(every))
    report(env.log, "capture_reads", [
        "reads %d, most open at once %d" % (len(reads), log.most_open),
        "edges %s, lost %d" % ([len(e) for e in bench.edges], len(lost)),
        "edges sampled while a read of their input was open %d" % near,
        "edges sharing a sampling cycle with another input %d" % shared])
    assert not errors, "%d errors, first: %s" % (len(errors), "; ".join(errors[:3]))
    assert not bench.late(), "the FIFOs were not read empty within %d cycles" % LOOP_LIMIT
    assert log.most_open >= 2, "stimulus: never two reads open at once"
    assert near >= 50 and shared >= 10, "stimulus: %d edges near reads, %d shared cycles" % (near, shared)
    assert len({(units_at(env, cycle) >> 16) // NS for cycle in every}) > 1, \
        "stimulus: every capture fell in one second"


# -----------------------------------------------------------------------------
# Transmit timestamps
# -----------------------------------------------------------------------------
TS_FIELDS = {rm.TS_INFO: 0, rm.TS_SEC_HI: 1, rm.TS_SEC_LO: 2, rm.TS_NS: 3, rm.TS_FRAC: 4}
TS_BLOCK = set(TS_FIELDS) | {rm.TS_COUNT}


class TimestampBench:
    """Host frames with and without a timestamp request, paced so that the FIFO never overflows."""

    def __init__(self, env, seed):
        self.env = env
        self.rng = random.Random(seed)
        self.frames = {}
        self.promised = 0
        self.pops = 0
        self.count = 0
        self.quiet = None
        self.deadline = env.now() + LOOP_LIMIT

    def late(self):
        return self.env.now() > self.deadline

    async def send(self, number):
        kinds = (("redundant", 2), ("ring A", 1), ("ring B", 1), ("rings and interlink", 2),
                 ("redundant, no request", 0), ("interlink", 0))
        for n in range(number):
            while self.promised - self.pops > 12:
                if self.late():
                    return
                await self.env.cycles(4)
            kind, entries = self.rng.choice(kinds)
            tag = n & 0xFF
            request = "no request" not in kind
            klass = self.rng.randrange(8)
            if kind.startswith("redundant"):
                side = host_sideband(redundant=True, ts_request=request, tag=tag, klass=klass)
                destination = GROUP
            else:
                mask = {"ring A": 0b001, "ring B": 0b010, "rings and interlink": 0b111, "interlink": 0b100}[kind]
                side = host_sideband(port_mask=mask, ts_request=request, tag=tag, klass=klass)
                destination = OTHER_NODE
            ident = 720000 + n
            self.frames[ident] = (tag, request)
            self.promised += entries
            size = self.rng.choice((60, 64, 90, 128, 200, 333))
            self.env.host.send(tf.plain_frame(destination, self.env.own_mac, size, ident), sideband=side)
            await self.env.cycles(self.rng.choice((0, 0, 5, 20, 60)))

    def entries(self):
        out = []
        for port in (nm.PORT_A, nm.PORT_B):
            for frame in self.env.rings[port].collect():
                tag, request = self.frames.get(tf.ident_of(frame.data), (None, False))
                if not request:
                    continue
                sfd = frame.start + 1
                units = self.env.phc.stamp(sfd, 3, port, transmit=True)[0]
                info = 1 << 31 | port << 8 | tag
                out.append(Entry(sfd, sfd, sfd + TIMESTAMP_SEEN, (info,) + time_fields(units),
                                 "tag %02X on %s" % (tag, nm.PORT_NAMES[port])))
        return out


async def timestamp_reader(bench, reader, rng):
    while True:
        visits = min(bench.count, rng.choice((1, 1, 2, 3)))
        stream = []
        for _ in range(visits):
            fields = [rm.TS_INFO, rm.TS_SEC_HI, rm.TS_SEC_LO, rm.TS_NS]
            rng.shuffle(fields)
            if rng.random() < 0.4:
                fields.insert(rng.randrange(5), rng.choice((rm.TS_COUNT, rm.TS_INFO, rm.TS_NS)))
            stream += fields + [rm.TS_FRAC]
        if not visits and rng.random() < 0.5:
            stream.append(rng.choice((rm.TS_INFO, rm.TS_SEC_LO, rm.TS_NS, rm.TS_FRAC)))
        issued = bench.env.now()
        values = await reader.burst(stream + [rm.TS_COUNT])
        bench.pops += visits
        bench.count = values[-1] & 0x1F
        if bench.quiet is not None and issued >= bench.quiet and not bench.count or bench.late():
            return
        if rng.random() < 0.2:
            await bench.env.cycles(rng.randint(1, 40))


@cocotb.test()
async def test_timestamp_reads_while_frames_leave(dut):
    """Host frames with timestamp requests leave both ring ports while TS_COUNT, TS_INFO and the
    time words are read back to back and TS_FRAC pops: each entry has the tag, port and egress
    SFD time of the model, in egress order, and is popped once."""
    env = TopEnv(dut, seed=511)
    await env.start()
    await env.write("PHY_TX_LAT_A", 0x00012000)
    await env.write("PHY_TX_LAT_B", 0x0003A800)
    await set_clock(env, 0x0000_0002_FFFF_FFFF, NS - 12000)
    log = ReadLog(env)
    mark = log.mark()
    reader = Reader(env, 511, gaps=0.2, stalls=0.35)
    bench = TimestampBench(env, 512)
    rng = random.Random(513)
    reading = cocotb.start_soon(timestamp_reader(bench, reader, rng))
    await bench.send(220)
    await env.drain()
    bench.quiet = env.now()
    await reading
    reads = log.since(mark)
    check_responses(reads, "timestamp reads")
    reader.set_pace(0, 0)
    await env.check("timestamp_reads")

    entries = bench.entries()
    trace = FifoTrace("transmit timestamps", entries, {rm.TS_COUNT: lambda count: count}, TS_FIELDS, rm.TS_FRAC)
    for read in reads:
        if read.address in TS_BLOCK:
            trace.apply(read)
    errors = trace.finish()
    ties = len(entries) - len({e.rank for e in entries})
    report(env.log, "timestamp_reads", [
        "reads %d, most open at once %d" % (len(reads), log.most_open),
        "entries %d, %d of them in the SFD cycle of another" % (len(entries), ties),
        "seconds seen %s" % sorted({(e.fields[1] << 32 | e.fields[2]) for e in entries})])
    assert not errors, "%d errors, first: %s" % (len(errors), "; ".join(errors[:3]))
    assert not bench.late(), "the FIFO was not read empty within %d cycles" % LOOP_LIMIT
    assert len(entries) >= 200, "stimulus: only %d timestamp entries" % len(entries)
    assert len({e.fields[2] for e in entries}) > 1, "stimulus: every entry in one second"
    assert await env.read(rm.TS_COUNT) == 0


# -----------------------------------------------------------------------------
# Counters under traffic
# -----------------------------------------------------------------------------
# A frame counts in TX or RX of its port no later than this many cycles after its end at the pins.
COUNTER_SLACK = 64


def queue_traffic(env, rng):
    """Both copies of four sources' frames on the rings, some corrupted, with interlink and host
    frames of every kind beside them."""
    sources = [bytes.fromhex("02B3000000%02X" % s) for s in range(4)]
    for number in range(70):
        source = rng.randrange(4)
        size = rng.choice((64, 65, 70, 128, 200, 333))
        frame = tf.hsr_frame(GROUP if rng.random() < 0.8 else OTHER_NODE, sources[source], number, 0, size,
                             730000 + number)
        corrupt = tf.corrupt_payload if rng.random() < 0.08 else None
        env.rings[nm.PORT_A].send(frame, ident=730000 + number, corrupt=corrupt)
        if rng.random() < 0.85:
            copy = tf.hsr_frame(GROUP if frame[0] & 1 else OTHER_NODE, sources[source], number, 1, size,
                                730000 + number)
            env.rings[nm.PORT_B].send(copy, ident=830000 + number)
    for number in range(50):
        ident = 740000 + number
        roll = rng.random()
        if roll < 0.1:
            env.il.send(tf.plain_frame(GROUP, OTHER_NODE, rng.randint(20, 300), ident), bad=True)
        elif roll < 0.15:
            env.il.send(tf.plain_frame(GROUP, OTHER_NODE, 20, ident)[:rng.randint(1, 13)])
        else:
            env.il.send(tf.plain_frame(GROUP, OTHER_NODE, rng.randint(14, 400), ident))
    for number in range(30):
        ident = 750000 + number
        if rng.random() < 0.5:
            side = host_sideband(port_mask=rng.randint(1, 7), klass=rng.randrange(8))
        else:
            side = host_sideband(redundant=True, klass=rng.randrange(8))
        env.host.send(tf.plain_frame(GROUP, env.own_mac, rng.randint(14, 300), ident), sideband=side)


def pin_spans(env):
    """(start, end) cycles at the pins of the frames each port sent and received."""
    env.collect()
    sent = {port: [(f.start, f.end) for f in env.rings[port].received] for port in (nm.PORT_A, nm.PORT_B)}
    sent[nm.PORT_IL] = [(f.start, f.end) for f in env.il.received]
    sent[nm.PORT_HOST] = [(f.start, f.end) for f in env.host.received]
    taken = {port: [(f.start, f.end) for f in env.rings[port].sent if f.sent] for port in (nm.PORT_A, nm.PORT_B)}
    taken[nm.PORT_IL] = [(f.start, f.end) for f in env.il.accepted if f.sof]
    taken[nm.PORT_HOST] = [(f.start, f.end) for f in env.host.accepted if f.sof]
    return {nm.CNT_TX: sent, nm.CNT_RX: taken}


async def counter_reader(env, reader, rng, offsets, stop):
    while not stop[0]:
        burst = [rng.choice(offsets) for _ in range(rng.randint(4, 24))]
        for index, offset in enumerate(burst):
            if offset >= 0x1000 and offset & 4 == 0 and rng.random() < 0.3:
                burst.insert(index + 1, offset + 4)
        await reader.burst(burst)
        if rng.random() < 0.2:
            await env.cycles(rng.randint(1, 30))


@cocotb.test()
async def test_counter_reads_under_traffic(dut):
    """Counters, BUF_FREE, STATUS and IRQ_STATUS read back to back while frames flow on every
    port: each counter never falls, stays within the frames seen at the pins and ends at the
    model's total; the low-water mark never exceeds the count of the read before."""
    env = TopEnv(dut, seed=521)
    await env.start()
    log = ReadLog(env)
    mark = log.mark()
    reader = Reader(env, 521, gaps=0.15, stalls=0.3, longest=10)
    rng = random.Random(522)
    env.il.backpressure(0.2)
    env.host.backpressure(0.1)
    counters = [nm.counter_offset(p, k) for p in range(4) for k in range(nm.NCOUNT)]
    counters += [nm.drop_offset(e, c) for e in range(4) for c in range(8)] + [rm.EVICT_OFFSET]
    watched = counters + [rm.BUF_FREE] * 20 + [rm.STATUS] * 5 + [rm.IRQ_STATUS] * 5
    stop = [False]
    reading = cocotb.start_soon(counter_reader(env, reader, rng, watched, stop))
    queue_traffic(env, rng)
    await env.wait_sources(limit=200000)
    await env.cycles(400)
    stop[0] = True
    await reading
    reads = log.since(mark)
    check_responses(reads, "counter reads")
    reader.set_pace(0, 0)
    await env.check("counter_reads")
    spans = pin_spans(env)

    final = {}
    for offset in counters:
        final[offset] = await env.read(offset)
        assert await env.read(offset + 4) == 0, "%04X high half not 0" % (offset + 4)
    errors = []
    for offset in counters:
        port, index = (offset - 0x1000) // 0x80, (offset - 0x1000) % 0x80 // 8
        pins = spans.get(index, {}).get(port) if offset < 0x1400 else None
        if pins is not None and len(pins) != final[offset]:
            errors.append("%s %s ends at %d, %d frames at the pins" % (
                nm.PORT_NAMES[port], nm.COUNTER_NAMES[index], final[offset], len(pins)))
        last = 0
        for read in (r for r in reads if r.address == offset):
            if read.data < last or read.data > final[offset]:
                errors.append("%r after %d, total %d" % (read, last, final[offset]))
            if pins is not None:
                low = sum(1 for start, end in pins if end is not None and end + COUNTER_SLACK <= read.issued)
                high = sum(1 for start, end in pins if start <= read.done)
                if not low <= read.data <= high:
                    errors.append("%s %s: %r with %d to %d frames at the pins" % (
                        nm.PORT_NAMES[port], nm.COUNTER_NAMES[index], read, low, high))
            last = read.data
    for read in reads:
        if read.address & 4 and read.address >= 0x1000 and read.data != 0:
            errors.append("%r: a high half above 0" % read)

    # BUF_FREE: count within the buffer, low-water mark at most the count of this read and the one before
    previous = None
    for read in (r for r in reads if r.address == rm.BUF_FREE):
        now, fewest = read.data & 0xFFF, read.data >> 16 & 0xFFF
        if read.data & 0xF000F000 or now > rm.NCELL or fewest > now or (previous is not None and fewest > previous):
            errors.append("BUF_FREE %r after a count of %s" % (read, previous))
        previous = now
    busy = [r for r in reads if r.address == rm.BUF_FREE and r.data & 0xFFF < rm.NCELL]
    idle = await env.read(rm.BUF_FREE), await env.read(rm.BUF_FREE)
    if idle[1] != rm.NCELL << 16 | rm.NCELL:
        errors.append("BUF_FREE reads %08X then %08X with the buffer empty" % idle)

    # STATUS steady, IRQ_STATUS bits only ever set
    seen = 0
    for read in reads:
        if read.address == rm.STATUS and read.data != rm.STATUS_INIT_DONE:
            errors.append("STATUS %r" % read)
        if read.address == rm.IRQ_STATUS:
            if seen & ~read.data or not read.data & rm.IRQ_INIT:
                errors.append("IRQ_STATUS %r after %03X" % (read, seen))
            seen |= read.data

    moving = sum(1 for offset in counters if len({r.data for r in reads if r.address == offset}) > 2)
    report(env.log, "counter_reads", [
        "reads %d, most open at once %d" % (len(reads), log.most_open),
        "counters read at three values or more %d" % moving,
        "BUF_FREE reads below the cell count %d" % len(busy)])
    assert not errors, "%d errors, first: %s" % (len(errors), "; ".join(errors[:3]))
    assert moving >= 8 and len(busy) >= 10, "stimulus: %d counters moved, %d BUF_FREE reads busy" % (
        moving, len(busy))


# -----------------------------------------------------------------------------
# Back-to-back reads over the map
# -----------------------------------------------------------------------------
# written with random values; the others start engines or count when written
CALM = sorted(set(pr.RW) - {rm.CTRL, 0x0800, 0x0900, 0x0908, 0x0914, 0x0918, 0x0500, 0x0540,
                            0x0180, 0x0184, 0x0188, 0x0190, 0x0194, 0x0198})
HOLES = ([0x0034, 0x0038, 0x003C, 0x0238, 0x023C, 0x024C, 0x025C, 0x02C0, 0x02FC, 0x0308, 0x030C, 0x0328,
          0x0408, 0x04FC, 0x0580, 0x07FC, 0x080C, 0x081C, 0x0854, 0x0858, 0x085C, 0x0894, 0x08FC, 0x0938,
          0x09FC, 0x1628, 0x1658, 0x16FC, 0x1730, 0x173C, 0x1770, 0x17FC, 0x1870, 0x187C, 0x18B0, 0x18FC]
         + [0x0274 + 0x20 * i + 4 * k for i in range(3) for k in range(3)]
         + [0x0520 + 0x40 * p + 4 * k for p in range(2) for k in range(8)])


@cocotb.test()
async def test_back_to_back_reads_over_the_map(dut):
    """Every readable register and a set of holes read in random order, back to back with random
    address gaps and rready stalls of up to 20 cycles, each against the register model: counters
    at the node model's totals, capture and timestamp FIFOs holding entries and popping them, the
    servo and supervision regions, and registers written with random values."""
    env = TopEnv(dut, seed=531)
    await env.start()
    rng = random.Random(532)
    model = pr.PtpRegsModel()
    model.set_init_done(1)
    for name in ("OWN_MAC_LO", "OWN_MAC_HI", "CTRL"):
        model.write(nm.REG[name], await env.read(name))
    await set_clock(env, 0x0000_00AB_0000_0010, 5000)
    for offset, value in ((0x0204, 0xAB), (0x0208, 0x10), (0x020C, 5000)):
        model.write(offset, value)

    # a little traffic for the counters and the timestamp FIFO
    bench = TimestampBench(env, 533)
    for number in range(8):
        frame = tf.hsr_frame(GROUP, bytes.fromhex("02B40000000%d" % (number % 3)), number, 0, 100 + 40 * number,
                             760000 + number)
        env.rings[nm.PORT_A if number % 3 else nm.PORT_B].send(frame, ident=760000 + number)
    for number in range(3):
        env.il.send(tf.plain_frame(GROUP, OTHER_NODE, 80 + 50 * number, 761000 + number))
    await bench.send(6)
    board = await env.check("map_reads_traffic")
    observed = env.observed()
    for port in range(4):
        for index in range(nm.NCOUNT):
            offset = nm.counter_offset(port, index)
            if index == nm.CNT_TX:
                model.counters[offset] = len(observed[port])
                continue
            span = env.model.counter_range(port, index)
            assert span.low == span.high, "stimulus: %s %s is %d..%d in the model" % (
                nm.PORT_NAMES[port], nm.COUNTER_NAMES[index], span.low, span.high)
            model.counters[offset] = span.low
        for klass in range(8):
            model.counters[nm.drop_offset(port, klass)] = env.model.drops[port][klass].low
    entries = sorted(bench.entries(), key=lambda e: (e.rank, e.fields[0] >> 8 & 3))
    for entry in entries:
        seconds = entry.fields[1] << 32 | entry.fields[2]
        model.timestamp(entry.fields[0] >> 8 & 3, True, entry.fields[0] & 0xFF,
                        seconds << 48 | entry.fields[3] << 16 | entry.fields[4])
    assert len(entries) >= 4, "stimulus: %d timestamp entries" % len(entries)
    assert len(board.matched(nm.PORT_IL)) >= 8

    # captures, one of them lost
    captures = CaptureBench(env, 534)
    for channel, count in ((0, 2), (1, 5), (2, 1)):
        for _ in range(count):
            await captures.pulse(channel)
    await env.cycles(CAPTURE_SEEN)
    for channel in range(3):
        for edge in captures.edges[channel]:
            sec_hi, sec_lo, nanoseconds, fraction = time_fields(units_at(env, edge.sampled))
            model.capture(channel, (sec_hi << 32 | sec_lo) << 48 | nanoseconds << 16 | fraction)

    # the first read after traffic shows its low-water mark, and restarts it
    free = await env.read(rm.BUF_FREE)
    assert free & 0xFFFF == rm.NCELL and free >> 16 < rm.NCELL, "BUF_FREE %08X after the traffic" % free

    # the latch takes the time of a cycle between the write's address and its response
    issued = env.now()
    response = await env.write(rm.PHC_CMD, 4)
    latches = {c: time_fields(units_at(env, c)) for c in range(issued, response + 1)}

    # random values into the calm registers, some by byte strobes
    for offset in CALM:
        value = rng.getrandbits(32)
        strb = 0xF if rng.random() < 0.7 else rng.randint(1, 14)
        await env.write(offset, value, strb=strb)
        model.write(offset, value, strb=strb)

    addresses = sorted(set(model.defined_offsets()) | set(HOLES) - {rm.PHC_CMD})
    while len(addresses) < len(model.defined_offsets()) + len(HOLES) + 40:
        offset = rng.randrange(0, 0x10000, 4)
        if offset not in model.defined_offsets() and offset != rm.PHC_CMD:
            addresses.append(offset)
    log = ReadLog(env)
    mark = log.mark()
    reader = Reader(env, 531)
    errors = []
    latched = {}
    for round_number in range(6):
        reader.set_pace(rng.choice((0, 0.1, 0.3, 0.6)), rng.choice((0, 0.2, 0.5, 0.8)), rng.choice((1, 4, 20)))
        order = list(addresses)
        rng.shuffle(order)
        while order:
            size = rng.randint(1, 40)
            burst, order = order[:size], order[size:]
            burst = [a | rng.randrange(4) if rng.random() < 0.1 else a for a in burst]
            first = log.mark()
            await reader.burst(burst)
            for read in log.since(first):
                if read.address in rm.PHC_LATCH:
                    latched.setdefault(read.address, set()).add(read.data)
                    continue
                want = model.read(read.address)
                if read.data != want:
                    errors.append("round %d: %r, model %08X" % (round_number, read, want))
    reads = log.since(mark)
    check_responses(reads, "map reads")

    # one latch for all reads, the time of one of the write's cycles
    fields = tuple(sorted(latched.get(offset, {None}))[0] for offset in rm.PHC_LATCH)
    if any(len(values) != 1 for values in latched.values()) or fields not in latches.values():
        errors.append("PHC_LATCH reads %s, the write's cycles give %s" % (
            {"%04X" % o: sorted(v) for o, v in latched.items()}, sorted(set(latches.values()))))
    report(env.log, "map_reads", [
        "reads %d over %d addresses, most open at once %d" % (len(reads), len(addresses), log.most_open),
        "timestamp entries %d, captures %s" % (len(entries), [len(e) for e in captures.edges])])
    assert not errors, "%d errors, first: %s" % (len(errors), "; ".join(errors[:4]))
    assert log.most_open >= 2
