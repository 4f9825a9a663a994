# =============================================================================
# test_top_egress.py : egress scheduling under backpressure at the top level
# =============================================================================
import random

import cocotb

import node_model as nm
import phc_model as pm
import tc_model as tc
import tm_ptp as tp
import tm_topframes as tf
from tm_env import TopEnv, report
from tm_fabric import host_sideband
from tm_ready import PATTERNS, PatternSink
from tm_sched import NEVER, Departure, check_drr, check_strict
from tm_tc_env import TcEnv
from tm_traffic import GROUP

A, B, IL, HOST = nm.PORT_A, nm.PORT_B, nm.PORT_IL, nm.PORT_HOST

SOURCE = {A: bytes.fromhex("02B1000000A1"), B: bytes.fromhex("02B1000000B1")}
PTP_SOURCE = {A: bytes.fromhex("02B1000000A7"), B: bytes.fromhex("02B1000000B7")}
OTHER_NODE = bytes.fromhex("02CC000000E1")
VID = 7

# beats the interlink and host editors and adapters can hold between the switch and the pins,
# with the beats an HSR tag strip removes
STREAM_HOLD = 20

# cycles from a ring frame's last beat at the switch to its Terminate on the pins, at most
RING_HOLD = 32

# a ring frame is decided and queued within ADMIT_LATEST cycles of its Start, and a stream
# frame within STREAM_ADMIT cycles of its last beat (interface specification, section 3.5)
RING_READY = nm.ADMIT_LATEST
STREAM_READY = nm.STREAM_ADMIT

# ring frames that hold two cells from their first 108 bytes (Switch datasheet, section 4.2)
TWO_CELLS = 120

# cycles from a ring frame's Terminate until its end is known to the switch, at most
COMPLETE = 16

# -----------------------------------------------------------------------------
# Egress set-up of the stream tests
# -----------------------------------------------------------------------------
IL_STRICT = 2
HOST_STRICT = 3
IL_QUANTA = {0: 600, 1: 200, 2: 900, 3: 300, 4: 1000, 5: 450}
HOST_QUANTA = {0: 600, 1: 4000, 2: 1500, 3: 1000, 4: 2500}
PTP_CLASS = 4
SUP_CLASS = 7
HOST_PTP_LIMIT = 8


def quanta_of(quanta, strict):
    out = {c: 0x5F8 for c in range(8 - strict)}
    out.update(quanta)
    return out


async def set_egress(env, egress, strict, quanta):
    await env.write("STRICT%d" % egress, strict)
    for klass, value in quanta.items():
        await env.write("QUANTUM%d_%d" % (egress, klass), value)


class Stimulus:
    """Frames offered to the node, each carrying its own number, with the send record of every
    ring frame and the tag of every host frame that asks for a transmit timestamp."""

    def __init__(self, env, seed):
        self.env = env
        self.rng = random.Random(seed)
        self.number = seed * 100000
        self.seq = {A: 1000, B: 30000}
        self.ptp_seq = {A: 0x100, B: 0x900}
        self.ring_records = {}
        self.host_tags = {}

    def _next(self):
        self.number += 1
        return self.number

    def ring(self, port, klass, size):
        """HSR multicast frame of one class, delivered to the interlink and forwarded."""
        number = self._next()
        frame = tf.hsr_frame(GROUP, SOURCE[port], self.seq[port], port, size, number, vlan=klass << 13 | VID)
        self.seq[port] = (self.seq[port] + 1) % nm.SEQ_MOD
        ident = ("ring", port, klass, number)
        self.ring_records[ident] = self.env.rings[port].send(frame, ident=ident)

    def to_node(self, port, klass, size):
        """HSR unicast to the node's own address: delivered to the interlink, never forwarded."""
        number = self._next()
        frame = tf.hsr_frame(self.env.own_mac, SOURCE[port], self.seq[port], port, size, number,
                             vlan=klass << 13 | VID)
        self.seq[port] = (self.seq[port] + 1) % nm.SEQ_MOD
        ident = ("node", port, klass, number)
        self.ring_records[ident] = self.env.rings[port].send(frame, ident=ident)
        return ident

    def pdelay_address(self, port, klass, size):
        """Untagged frame to the peer-delay address with a non-PTP EtherType: the host alone gets it."""
        number = self._next()
        frame = tf.plain_frame(tp.PDELAY_GROUP, SOURCE[port], size - 4, number, vlan=klass << 13 | VID)
        ident = ("pdelay", port, klass, number)
        self.ring_records[ident] = self.env.rings[port].send(frame, ident=ident)
        return ident

    def ptp(self, port):
        """HSR-tagged Sync, copied to the host in the PTP class."""
        self.ptp_seq[port] += 1
        frame = tf.hsr_ptp_frame(PTP_SOURCE[port], self.seq[port], port, self.ptp_seq[port], ident=port)
        self.seq[port] = (self.seq[port] + 1) % nm.SEQ_MOD
        ident = ("ptp", port, self.ptp_seq[port])
        self.ring_records[ident] = self.env.rings[port].send(frame, ident=ident)

    def host(self, klass, size, mask=None, redundant=False, ts_request=False, tag=0):
        number = self._next()
        side = host_sideband(port_mask=mask or 0, klass=klass, redundant=redundant, ts_request=ts_request, tag=tag)
        destination = GROUP if redundant else OTHER_NODE
        self.env.host.send(tf.plain_frame(destination, self.env.own_mac, size, number), sideband=side)
        if ts_request:
            self.host_tags[number] = tag
        return number

    def interlink(self, klass, size):
        number = self._next()
        self.env.il.send(tf.plain_frame(GROUP, OTHER_NODE, size, number, vlan=klass << 13 | VID))
        return number


# -----------------------------------------------------------------------------
# Departures seen at the pins
# -----------------------------------------------------------------------------
def ingress_view(env, stimulus, m, egress):
    """Earliest cycle from which the matched frame was surely queued and free to start, and its
    length as stored, which its deficit round robin charge counts."""
    x = m.expected
    if x.ingress in (A, B):
        record = stimulus.ring_records[x.ident]
        stored = len(record.wire) - 4
        if egress == HOST or stored + 4 < TWO_CELLS and egress != IL:
            return max(record.start + RING_READY, record.end + COMPLETE), stored
        return record.start + RING_READY, stored
    number = tf.ident_of(m.observed.data)
    stream = env.il if x.ingress == IL else env.host
    for frame in stream.accepted:
        if frame.sof and tf.ident_of(frame.data) == number:
            return frame.end + STREAM_READY, len(frame.data)
    raise AssertionError("no %s input frame for departure %s" % (nm.PORT_NAMES[x.ingress], number))


def commit_bound(sink, index):
    """Earliest cycle of the switch's last beat of frame index at a stream egress. The editor and
    adapter hold at most STREAM_HOLD beats, and an HSR tag strip shortens each frame by up to two
    beats, so the pins had taken the beat that many beats back, frames crossed counted, by then."""
    last = sink.spans[index][1]
    back = STREAM_HOLD
    for _ in range(4):
        beat = last - back
        crossed = sum(1 for f, l in sink.spans[:index + 1] if l >= beat)
        back = STREAM_HOLD + 2 * crossed
    beat = last - back
    return sink.beats[beat] if beat >= 0 else NEVER


def stream_departures(env, stimulus, board, egress, sink):
    """Departures of a stream egress in pin order. The egress commits to a frame at the last beat of
    the frame before."""
    index_at = {sink.beats[first]: n for n, (first, last) in enumerate(sink.spans)}
    matched = {id(m.observed): m for m in board.matched(egress)}
    out = []
    before = None
    for o in env.observed()[egress]:
        low = NEVER if before is None else commit_bound(sink, before)
        before = index_at.get(o.start)
        m = matched.get(id(o))
        if m is None:
            continue
        ready, stored = ingress_view(env, stimulus, m, egress)
        out.append(Departure(len(out), m.expected.klass, stored, ready, low,
                             "%s at cycle %d" % (m.expected.ident or tf.ident_of(o.data), o.start)))
    return out


def ring_departures(env, stimulus, board, egress):
    """Departures of a ring egress in pin order. The egress commits to a frame at the last beat of
    the frame before, at most RING_HOLD cycles ahead of that frame's Terminate on the pins."""
    matched = {id(m.observed): m for m in board.matched(egress)}
    out = []
    before = None
    for o in env.observed()[egress]:
        low = NEVER if before is None or before.end is None else before.end - RING_HOLD
        before = o
        m = matched.get(id(o))
        if m is None:
            continue
        ready, stored = ingress_view(env, stimulus, m, egress)
        out.append(Departure(len(out), m.expected.klass, stored, ready, low,
                             "%s at cycle %d" % (m.expected.ident or tf.ident_of(o.data), o.start)))
    return out


def arbitration(label, departures, strict, quanta, problems):
    errors, checked = check_strict(departures, strict, label)
    problems += errors
    drr_errors, cover = check_drr(departures, strict, quanta, label)
    problems += drr_errors
    return checked, cover


# -----------------------------------------------------------------------------
# Stream egresses under tready patterns
# -----------------------------------------------------------------------------
def phase(stimulus, rounds, deep):
    """One batch on both ring inputs, with host frames for the interlink.

    deep puts long runs of classes 0 and 1 on ring A, two shared classes of the interlink whose
    quanta are 3:1 and below the frame length, so that many turns pass while both are queued."""
    rng = stimulus.rng
    ring_a = []
    if deep:
        for _ in range(deep):
            ring_a += [(0, 256), (1, 256)]
    for klass in (2, 3, 5, 6, 7):
        ring_a += [(klass, rng.choice((64, 65, 130, 300, 700, 1522))) for _ in range(rounds)]
    rng.shuffle(ring_a)
    ring_b = [(klass, rng.choice((64, 96, 256, 600))) for klass in (0, 2, 3, 6, 7) for _ in range(rounds)]
    rng.shuffle(ring_b)
    # One frame of each class but the PTP class, whose queue is limited, from each ring port. These
    # frames state no length, so a copy decided before its end is charged a maximum frame, and the
    # batch keeps their charges well inside the shared pool.
    pdelay = {port: [(klass, rng.choice((64, 100, 200, 500))) for klass in range(8) if klass != PTP_CLASS]
              for port in (A, B)}
    for port in (A, B):
        rng.shuffle(pdelay[port])
    for n in range(max(len(ring_a), len(ring_b))):
        if n < len(ring_a):
            stimulus.ring(A, *ring_a[n])
        if n < len(ring_b):
            stimulus.ring(B, *ring_b[n])
        for port in (A, B):
            if pdelay[port] and n % 2:
                stimulus.pdelay_address(port, *pdelay[port].pop())
            if n % 7 == 3:
                stimulus.ptp(port)
    for port in (A, B):
        for klass, size in pdelay[port]:
            stimulus.pdelay_address(port, klass, size)
    for n in range(rounds + 2):
        stimulus.host(rng.randrange(8), rng.choice((60, 128, 400, 1000)), mask=0b100)


async def wait_rings(env, limit):
    """Wait until both ring inputs have sent all they were given."""
    started = env.now()
    while not all(ring.idle() for ring in env.rings.values()):
        if env.now() - started > limit:
            raise AssertionError("ring inputs still busy after %d cycles" % limit)
        await env.cycles(32)


async def wait_empty(env, limit):
    """Wait until every cell is back in the free list, reading BUF_FREE."""
    started = env.now()
    while True:
        free, _ = await env.read_buf_free()
        if free == nm.sm.NCELL and env.sources_idle():
            return
        if env.now() - started > limit:
            raise AssertionError("%d cells still held %d cycles after the last input" % (nm.sm.NCELL - free, limit))
        await env.cycles(256)


async def stream_egress_patterns(dut, name, seed):
    env = TopEnv(dut, seed=seed)
    await env.start()
    sinks = {IL: PatternSink.take_over(env.il, dut, "il", dut.clk, PATTERNS[name](seed * 3 + 1)),
             HOST: PatternSink.take_over(env.host, dut, "host", dut.clk, PATTERNS[name](seed * 5 + 2))}
    for sink in sinks.values():
        sink.held = True
    await set_egress(env, IL, IL_STRICT, IL_QUANTA)
    await set_egress(env, HOST, HOST_STRICT, HOST_QUANTA)
    await env.write("SPECIAL_CLASS", SUP_CLASS << 4 | PTP_CLASS)
    await env.write("QUEUE%d_%d" % (HOST, PTP_CLASS), HOST_PTP_LIMIT << 16)
    stimulus = Stimulus(env, seed)

    # a backlog of every class behind both stopped outputs, then more while the pattern runs
    phase(stimulus, 4, 30)
    await wait_rings(env, 60000)
    await env.cycles(300)
    stopped = env.now()
    for sink in sinks.values():
        sink.held = False
    phase(stimulus, 2, 8)
    await env.wait_sources(limit=200000)
    await wait_empty(env, 300000)

    board = await env.check("egress_%s" % name)
    problems = []
    lines = ["Stream egresses with tready pattern %s (outputs stopped until cycle %d):" % (name, stopped)]
    for egress, strict, quanta in ((IL, IL_STRICT, quanta_of(IL_QUANTA, IL_STRICT)),
                                   (HOST, HOST_STRICT, quanta_of(HOST_QUANTA, HOST_STRICT))):
        sink = sinks[egress]
        departures = stream_departures(env, stimulus, board, egress, sink)
        checked, cover = arbitration(nm.PORT_NAMES[egress], departures, strict, quanta, problems)
        classes = sorted({d.klass for d in departures})
        lines.append("  %s: %d frames of classes %s, %d commits placed for the strict check, tready high in "
                     "%d of %d cycles, %d last beats waited on, %d taken as tready rose"
                     % (nm.PORT_NAMES[egress], len(departures), classes, checked, sink.ready_cycles, sink.cycles,
                        sink.last_waits, sink.last_at_rise))
        for pair, served in sorted(cover.items()):
            if min(served):
                lines.append("    classes %d and %d both queued over %d and %d bytes" % (pair + served))
        if len(classes) < 8:
            problems.append("stimulus: %s saw classes %s only" % (nm.PORT_NAMES[egress], classes))
        if checked < len(departures) // 3:
            problems.append("stimulus: only %d of %d %s commits placed" % (checked, len(departures),
                                                                           nm.PORT_NAMES[egress]))
        if name == "at_last" and sink.last_at_rise < len(departures) * 3 // 4:
            problems.append("stimulus: %d of %d %s frames ended as tready rose" % (sink.last_at_rise,
                                                                                    len(departures),
                                                                                    nm.PORT_NAMES[egress]))
    served = cover_of(board, env, stimulus, sinks[IL])
    if served[0] < 8 * IL_QUANTA[0] or served[1] < 8 * IL_QUANTA[1]:
        problems.append("stimulus: interlink classes 0 and 1 were both queued over %d and %d bytes only" % served)
    dropped = await env.read_drop(HOST, PTP_CLASS)
    lines.append("  host class %d (limit %d cells): %d PTP copies tail-dropped" % (PTP_CLASS, HOST_PTP_LIMIT, dropped))
    if not dropped:
        problems.append("stimulus: no PTP copy met the host class %d limit" % PTP_CLASS)
    report(env.log, "egress_%s" % name, lines)
    assert not problems, "%d problems, first: %s" % (len(problems), "; ".join(problems[:3]))


def cover_of(board, env, stimulus, sink):
    departures = stream_departures(env, stimulus, board, IL, sink)
    _, cover = check_drr(departures, IL_STRICT, quanta_of(IL_QUANTA, IL_STRICT), "IL")
    return cover.get((0, 1), (0, 0))


PATTERN_SEEDS = {"random": 71, "alternate": 72, "stalls": 73, "at_last": 74}


@cocotb.parametrize(pattern=list(PATTERN_SEEDS))
@cocotb.test()
async def test_stream_egress_ready_patterns(dut, pattern):
    """Frames of every class queue for the interlink and host outputs while both are stopped, and
    more arrive while tready follows a pattern (random, every other cycle, long stalls, or risen
    in the cycle a frame's last beat is taken). Two strict classes at the interlink and three at
    the host, the rest by deficit round robin with unequal quanta, and a host PTP class limited
    to 8 cells. Every frame against the model, counters and tail drops included, and the order of
    service against the strict ranks and the deficit round robin shares."""
    await stream_egress_patterns(dut, pattern, PATTERN_SEEDS[pattern])



# -----------------------------------------------------------------------------
# Peer-delay address frames behind stopped stream outputs
# -----------------------------------------------------------------------------
# shared pool of the 2,048-cell build at the reset reservations (interface specification, section 4.5)
SHARED_POOL = 1819
RESET_QUEUE = (0, 2047)
TOP_QUEUE = (52, 2047)
MAX_FRAME = 1524

# sizes on the wire, the peer-delay frames long enough to be decided before their end
SIZES = {"pdelay": (200, 256, 300, 400, 500), "node": (64, 120, 300, 700, 1000, 1522)}


def cells(length):
    """Cells of a frame of length bytes without FCS, behind its 20-byte prefix."""
    return 1 if length <= 44 else 1 + (length - 44 + 63) // 64


def fill_queues(copies):
    """Admission of copies decided one after another while no copy leaves. A queue takes a copy
    within its reservation, or within its limit while the shared pool has the cells beyond it.
    Returns the admitted copies and the tail drops by (egress, class)."""
    held = {}
    used = 0
    admitted = set()
    drops = {}
    for ident, egress, klass, charge in copies:
        reserve, limit = TOP_QUEUE if klass == 7 else RESET_QUEUE
        now = held.get((egress, klass), 0)
        beyond = now + charge - max(reserve, now)
        if now + charge <= reserve or (now + charge <= limit and SHARED_POOL - used >= beyond):
            used += max(0, now + charge - reserve) - max(0, now - reserve)
            held[egress, klass] = now + charge
            admitted.add(ident)
        else:
            drops[egress, klass] = drops.get((egress, klass), 0) + 1
    return admitted, drops


async def wait_quiet_ring(env, limit):
    await wait_rings(env, limit)
    # the last frame's end reaches the switch and a dropped frame's cells return
    await env.cycles(200)


async def fill_round(env, stimulus, first):
    """Batches of one port at a time, so that every decision falls after the one before, while
    both stream outputs are stopped. Returns every copy offered as (ident, egress, class, charge)
    and the cells each frame occupies."""
    rng = stimulus.rng
    copies = []
    stored = {}
    for batch, port in enumerate((A, B, A, B, A)):
        frames = [("pdelay", klass) for klass in range(8) for _ in range(2)]
        frames += [("pdelay", rng.randrange(8)) for _ in range(2)] + [("node", rng.randrange(8)) for _ in range(10)]
        frames = [(kind, klass, rng.choice(SIZES[kind])) for kind, klass in frames]
        rng.shuffle(frames)
        if batch == 0:
            # long frames first at both outputs, which the stopped adapters cannot take whole
            frames = [("pdelay", first, 500), ("node", 7 - first, 1000)] + frames
        for kind, klass, size in frames:
            if kind == "pdelay":
                ident = stimulus.pdelay_address(port, klass, size)
                copies.append((ident, HOST, klass, cells(MAX_FRAME)))
            else:
                ident = stimulus.to_node(port, klass, size)
                copies.append((ident, IL, klass, cells(max(size - 4, 60))))
            stored[ident] = cells(size - 4)
        await wait_quiet_ring(env, 60000)
    return copies, stored


@cocotb.test()
async def test_peer_delay_address_backlog(dut):
    """Interlink and host outputs stopped while both rings send, one port at a time, untagged
    VLAN frames to 01-80-C2-00-00-0E (EtherType 0x88B5, 200 to 500 bytes, every class) and HSR
    unicasts to the node (every class, 64 to 1,522 bytes), until the shared pool is overrun. Each
    peer-delay copy is decided before its end, so it is charged a maximum frame of 25 cells. The
    tail drops at the host and interlink, the frames kept and BUF_FREE against admission of the
    copies one by one at those charges. The outputs are then released with random tready and the
    fill is repeated once the buffer is empty, so every charge must have been returned. Short
    peer-delay frames follow beside ring traffic, and every frame and counter against the model."""
    env = TopEnv(dut, seed=61)
    await env.start()
    assert nm.sm.NCELL == 2048, "the pool figures are those of the 2,048-cell build"
    sinks = {IL: PatternSink.take_over(env.il, dut, "il", dut.clk, PATTERNS["random"](611)),
             HOST: PatternSink.take_over(env.host, dut, "host", dut.clk, PATTERNS["random"](612))}
    stimulus = Stimulus(env, 61)
    rng = stimulus.rng

    problems = []
    lines = ["Peer-delay address backlog:"]
    offered = []
    admitted = set()
    drops = {}
    for round_index in range(2):
        for sink in sinks.values():
            sink.held = True
        await env.read_buf_free()
        copies, stored = await fill_round(env, stimulus, 2 + round_index)
        kept, dropped = fill_queues(copies)
        offered += copies
        admitted |= kept
        for key, count in dropped.items():
            drops[key] = drops.get(key, 0) + count

        read = {(egress, klass): await env.read_drop(egress, klass) for egress in (IL, HOST) for klass in range(8)}
        free, fewest = await env.read_buf_free()
        held = nm.sm.NCELL - sum(stored[ident] for ident in kept)
        for key, value in sorted(read.items()):
            if value != drops.get(key, 0):
                problems.append("round %d: TAIL_DROP of %s class %d reads %d before the release, %d expected"
                                % (round_index, nm.PORT_NAMES[key[0]], key[1], value, drops.get(key, 0)))
        if free != held:
            problems.append("round %d: BUF_FREE shows %d free cells before the release, %d expected"
                            % (round_index, free, held))
        if fewest > free:
            problems.append("round %d: BUF_FREE low-water mark %d above the %d free cells"
                            % (round_index, fewest, free))
        host = [c for c in copies if c[1] == HOST]
        interlink = [c for c in copies if c[1] == IL]
        lines += ["  round %d: %d peer-delay and %d interlink copies offered, %d and %d admitted, released at "
                  "cycle %d" % (round_index, len(host), len(interlink), sum(1 for c in host if c[0] in kept),
                                sum(1 for c in interlink if c[0] in kept), env.now()),
                  "    %d cells charged to peer-delay copies, BUF_FREE %d (low-water %d) before the release"
                  % (sum(c[3] for c in host if c[0] in kept), free, fewest),
                  "    tail drops so far by class: host %s, interlink %s"
                  % ([read[HOST, k] for k in range(8)], [read[IL, k] for k in range(8)])]
        for sink in sinks.values():
            sink.held = False
        await wait_empty(env, 200000)

    # short frames to the peer-delay address beside ring traffic for both outputs
    for n in range(12):
        for port in (A, B):
            stimulus.pdelay_address(port, rng.randrange(8), rng.choice((64, 65, 100, 130)))
            stimulus.ring(port, rng.randrange(8), rng.choice((64, 300, 700)))
    await env.wait_sources(limit=100000)
    await wait_empty(env, 200000)

    # the model check runs even after a failed fill, so that both verdicts are reported
    try:
        board = await env.check("pdelay_backlog")
    except (AssertionError, nm.AdmissionMargin) as error:
        problems.append("model check: %s" % error)
        board = None
    if board is not None:
        left = {m.expected.ident for egress in (IL, HOST) for m in board.matched(egress)}
        lost = sorted(c[0] for c in offered if c[0] in admitted and c[0] not in left)
        extra = sorted(c[0] for c in offered if c[0] in left and c[0] not in admitted)
        if lost:
            problems.append("%d admitted copies never left, first %s" % (len(lost), lost[0]))
        if extra:
            problems.append("%d copies left that admission had no room for, first %s" % (len(extra), extra[0]))
    report(env.log, "pdelay_backlog", lines)
    host_classes = sorted(k for (e, k), v in drops.items() if e == HOST and v)
    il_classes = sorted(k for (e, k), v in drops.items() if e == IL and v)
    if len(host_classes) < 3 or len(il_classes) < 2:
        problems.append("stimulus: tail drops at host classes %s and interlink classes %s only"
                        % (host_classes, il_classes))
    assert not problems, "%d problems, first: %s" % (len(problems), "; ".join(problems[:3]))


# -----------------------------------------------------------------------------
# Ring egresses: local, forwarded and PTP frames at once
# -----------------------------------------------------------------------------
RING_STRICT = 2
RING_QUANTA = {0: 600, 1: 200, 2: 900, 3: 300, 4: 1500, 5: 450}
TX_LATENCY = {A: 0x0004_4000, B: 0x0006_4000}


class Master:
    """A PTP master behind one ring neighbour, with one-step and two-step Syncs."""

    def __init__(self, stimulus, port, index):
        self.stimulus = stimulus
        self.port = port
        self.source = bytes([0x02, 0xC0, 0x00, 0x00, port, index])
        self.clock = 0x00C0FFFEE0000000 | port << 8 | index
        self.sequence_id = 0x200 * index

    def _send(self, kind, two_step, correction):
        message = tp.PtpMessage(kind, self.sequence_id, clock_identity=self.clock, two_step=two_step,
                                correction=correction, timestamp=(500 + self.sequence_id, 1000))
        stimulus = self.stimulus
        frame = tp.ptp_frame(message, self.source, hsr=(self.port, stimulus.seq[self.port]))
        stimulus.seq[self.port] = (stimulus.seq[self.port] + 1) % nm.SEQ_MOD
        ident = ("master", self.port, kind, self.sequence_id)
        stimulus.ring_records[ident] = stimulus.env.rings[self.port].send(frame, ident=ident)

    def sync(self, two_step, correction):
        self.sequence_id += 1
        self._send(tp.SYNC, two_step, correction)

    def follow_up(self, correction):
        self._send(tp.FOLLOW_UP, False, correction)


def reset_time(env, cycle):
    """PTP time of a cycle of a clock never set or trimmed since the last reset, in 2^-16 ns."""
    released = env.phc.last_reset(cycle)
    return (cycle - released - pm.BUS_DELAY) * pm.NOMINAL_ADDEND >> 16


async def pop_stamps(env):
    """Every entry of the transmit timestamp FIFO as (tag, egress port, time in 2^-16 ns)."""
    entries = []
    for _ in range(await env.read("TS_COUNT")):
        info = await env.read("TS_INFO")
        seconds = (await env.read("TS_SEC_HI") & 0xFFFF) << 32 | await env.read("TS_SEC_LO")
        nanoseconds = await env.read("TS_NS")
        fraction = await env.read("TS_FRAC") & 0xFFFF
        entries.append((info & 0xFF, info >> 8 & 3, ((seconds * 10**9 + nanoseconds) << 16) + fraction))
    return entries


@cocotb.test()
async def test_ring_egress_local_and_forwarded(dut):
    """Both ring egresses fed at once, back to back, by forwarded frames of four classes, one-step
    and two-step Syncs with their Follow_Ups, interlink frames and host frames (raw to one or both
    ring ports and redundant, some with a timestamp request), with the transparent clock on. The
    ring outputs against the model, order, bytes and corrections, ORPHAN and REPLACE, every
    transmit timestamp against its frame's SFD on the pins, and the order of service against the
    strict ranks and the deficit round robin shares."""
    env = TcEnv(dut, seed=81)
    await env.start()
    for egress in (A, B):
        await set_egress(env, egress, RING_STRICT, RING_QUANTA)
        await env.write(tc.PHY_TX_LAT[egress], TX_LATENCY[egress])
    await env.enable_tc()
    stimulus = Stimulus(env, 81)
    rng = stimulus.rng
    masters = {port: Master(stimulus, port, 3 + port) for port in (A, B)}

    # interlink and host frames queue first, so every ring egress has a backlog when the rings start
    for n in range(10):
        stimulus.interlink(rng.choice((0, 1, 3, 6)), rng.choice((60, 200, 600, 1200)))
    tag = 0x40
    for n in range(9):
        klass = rng.choice((0, 1, 2, 5, 6, 7))
        request = n % 3 != 1
        if n % 3 == 0:
            stimulus.host(klass, rng.choice((60, 300, 900)), redundant=True, ts_request=request, tag=tag)
        else:
            stimulus.host(klass, rng.choice((60, 300, 900)), mask=(0b001, 0b010, 0b011)[n % 3],
                          ts_request=request, tag=tag)
        tag += 1

    for n in range(36):
        for port in (A, B):
            klass, size = rng.choice(((0, 246), (1, 246), (1, 120), (3, 700), (6, 64), (0, 1522)))
            stimulus.ring(port, klass, size)
            if n % 6 == 2:
                masters[port].sync(False, rng.randint(-10**6, 10**9))
            elif n % 6 == 4:
                masters[port].sync(True, rng.randint(0, 10**8))
                stimulus.ring(port, 0, 64)
                masters[port].follow_up(rng.randint(0, 10**6))
    await env.wait_sources(limit=100000)
    await wait_empty(env, 100000)

    board = await env.check_tc("ring_local_forwarded")
    problems = []
    lines = ["Ring egresses with local, forwarded and PTP frames:"]
    quanta = quanta_of(RING_QUANTA, RING_STRICT)
    for egress in (A, B):
        departures = ring_departures(env, stimulus, board, egress)
        checked, cover = arbitration(nm.PORT_NAMES[egress], departures, RING_STRICT, quanta, problems)
        kinds = {}
        for m in board.matched(egress):
            kinds[nm.PORT_NAMES[m.expected.ingress]] = kinds.get(nm.PORT_NAMES[m.expected.ingress], 0) + 1
        lines.append("  %s: %d frames %s, %d commits placed for the strict check" % (
            nm.PORT_NAMES[egress], len(departures), sorted(kinds.items()), checked))
        for pair, served in sorted(cover.items()):
            if min(served):
                lines.append("    classes %d and %d both queued over %d and %d bytes" % (pair + served))
        if checked < len(departures) // 2:
            problems.append("stimulus: only %d of %d commits placed at %s" % (checked, len(departures),
                                                                            nm.PORT_NAMES[egress]))
    edited = [r for r in env.tc_records if r["action"] == "edit"]
    lines.append("  %d PTP frames edited and checked against the model" % len(edited))
    if len(edited) < 20:
        problems.append("stimulus: %d edited PTP frames" % len(edited))

    # transmit timestamps: one entry per requested frame and ring port, at its SFD on the pins
    wanted = {}
    for port in (A, B):
        for m in board.matched(port):
            number = tf.ident_of(m.observed.data)
            if number in stimulus.host_tags:
                sfd = m.observed.start + 1
                wanted[(stimulus.host_tags[number], port)] = (reset_time(env, sfd) + pm.LANE_OFFSET[3]
                                                              + TX_LATENCY[port])
    entries = await pop_stamps(env)
    lines.append("  %d transmit timestamps, %d requested frame copies on the rings" % (len(entries), len(wanted)))
    if sorted((tag, port) for tag, port, _ in entries) != sorted(wanted):
        problems.append("timestamp entries %s, requested copies %s" % (sorted((t, p) for t, p, _ in entries),
                                                                       sorted(wanted)))
    for tag, port, stamp in entries:
        if (tag, port) in wanted and stamp != wanted[(tag, port)]:
            problems.append("timestamp of tag 0x%02x on %s is %d units from its SFD time"
                            % (tag, nm.PORT_NAMES[port], stamp - wanted[(tag, port)]))
    if len(wanted) < 8:
        problems.append("stimulus: %d requested copies left the rings" % len(wanted))
    report(env.log, "ring_local_forwarded", lines)
    assert not problems, "%d problems, first: %s" % (len(problems), "; ".join(problems[:3]))


# -----------------------------------------------------------------------------
# Mode write with frames queued behind stalled outputs
# -----------------------------------------------------------------------------
async def wait_sweep(env, written):
    while not await env.read("STATUS") & nm.STATUS_INIT_DONE:
        if env.now() - written > nm.INIT_CYCLES_MAX + 64:
            raise AssertionError("STATUS bit 0 still low %d cycles after the mode write" % (env.now() - written))
        await env.cycles(16)
    env.inits.append(env.now())


@cocotb.test()
async def test_mode_write_behind_stalled_outputs(dut):
    """Frames of every class queue for the interlink and host outputs, which follow the stall
    pattern, and for both ring ports. Every port is disabled and QuadBox mode written while the
    backlog stands. Frames already leaving are sent whole, every other queued frame is discarded
    and counted in TAIL_DROP of its egress and class, as the model gives, and none is sent twice."""
    env = TopEnv(dut, seed=93)
    await env.start()
    sinks = {IL: PatternSink.take_over(env.il, dut, "il", dut.clk, PATTERNS["stalls"](301)),
             HOST: PatternSink.take_over(env.host, dut, "host", dut.clk, PATTERNS["stalls"](302))}
    await set_egress(env, IL, IL_STRICT, IL_QUANTA)
    await set_egress(env, HOST, HOST_STRICT, HOST_QUANTA)
    stimulus = Stimulus(env, 93)
    rng = stimulus.rng
    for n in range(48):
        for port in (A, B):
            stimulus.ring(port, rng.randrange(8), rng.choice((64, 150, 246, 700)))
            if n % 4 == 1:
                stimulus.pdelay_address(port, rng.randrange(8), rng.choice((64, 100, 300)))
    await wait_rings(env, 60000)
    await env.cycles(rng.randint(20, 200))

    await env.write("CTRL", 0)
    await env.write("CTRL", nm.MODE_QUADBOX << 4)
    written = env.now()
    # a stream output whose first beat waits on tready at the write is already leaving
    for egress, name in ((IL, "m_il"), (HOST, "m_host")):
        if int(getattr(dut, name + "_tvalid").value) and not sinks[egress].active:
            env.offered.append((written, egress))
    await wait_sweep(env, written)
    await wait_empty(env, 20000)

    board = await env.check("mode_write_stalled")
    counts = {egress: [await env.read_drop(egress, klass) for klass in range(8)] for egress in range(4)}
    lines = ["Mode write at cycle %d, %d interlink and %d host frames sent before the sweep ended:"
             % (written, len(board.matched(IL)), len(board.matched(HOST)))]
    for egress in range(4):
        lines.append("  %s: TAIL_DROP by class %s" % (nm.PORT_NAMES[egress], counts[egress]))
    report(env.log, "mode_write_stalled", lines)
    busy = sum(1 for klass in range(8) if counts[IL][klass])
    assert busy >= 5, "stimulus: interlink discards in %d classes only" % busy
    assert sum(counts[HOST]) >= 4, "stimulus: %d host discards" % sum(counts[HOST])
