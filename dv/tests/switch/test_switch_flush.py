# =============================================================================
# test_switch_flush.py : queue flush of a mode change or disabled port
# =============================================================================

import cocotb

import switch_model as sm
from switch_tb import Harness, make_frame, val

NPORT = 4
# cycles from the flush input to the first edge at which no egress may commit
FLUSH_LATENCY = 2
# sweep of the duplicate table after a mode change (Duplicate table datasheet)
SWEEP = 256
# stream consumers stalled until this many cycles into the flush
STALL_END = 100


class StartMonitor:
    """Cycle in which each egress first presents each frame, whether or not
    the consumer takes that beat."""

    def __init__(self, h):
        self.h = h
        self.open = [False] * NPORT
        self.starts = [[] for _ in range(NPORT)]
        self.init_edges = []
        self.init_last = 1

    def sample(self):
        dut = self.h.dut
        valid = val(dut.m_eg_valid)
        ready = val(dut.m_eg_ready)
        sof = val(dut.m_eg_sof)
        eof = val(dut.m_eg_eof)
        init = val(dut.init_done)
        if init != self.init_last:
            self.init_edges.append((self.h.cycle, init))
            self.init_last = init
        for e in range(NPORT):
            if not valid >> e & 1:
                continue
            if sof >> e & 1 and not self.open[e]:
                self.open[e] = True
                self.starts[e].append(self.h.cycle)
            if ready >> e & 1 and eof >> e & 1:
                self.open[e] = False


async def steps(h, monitor, count):
    for _ in range(count):
        await h.step()
        monitor.sample()


def offer_traffic(h, count, hold=True):
    """Frames for every egress in every class: stream frames to both rings
    and to the interlink, ring frames to the other ring, the interlink and
    the host, some with a held interlink copy."""
    rng = h.rng
    for i in range(count):
        cls = rng.randrange(8)
        pick = i % 4
        if pick == 0:
            h.queue(sm.PORT_IL, make_frame(rng, rng.randint(120, 400)), dest=0b0011, cls=cls, seq_new=True)
        elif pick == 1:
            dest = rng.choice((0b0011, 0b0100))
            h.queue(sm.PORT_HOST, make_frame(rng, rng.randint(120, 400)), dest=dest, cls=cls,
                    seq_new=dest == 0b0011)
        else:
            p = pick - 2
            dest = (1 << (1 - p)) | (1 << sm.PORT_IL) | (1 << sm.PORT_HOST) * rng.choice((0, 1))
            h.queue(p, make_frame(rng, rng.randint(80, 300)), dest=dest, cls=cls,
                    hold=hold and rng.random() < 0.3, settle_ok=rng.randrange(2), settle_delay=rng.randint(2, 20),
                    meta=int(dest >> 3 & 1))


def received_frames(h, egress, count):
    """Model frames of the first `count` frames taken at `egress`."""
    frames = []
    for rx in h.rx[egress][:count]:
        ingress = sm.unpack_desc(rx["desc"])["INGRESS"]
        match = [f for f in h.model.frames if f.ingress == ingress and f.data == rx["data"]]
        frames.extend(match[:1])
    return frames


def withdraw_pending(h):
    """Frames not yet offered, and stream frames whose first beat was not taken, leave the stimulus
    and the model, as at a write that stops the ports taking new frames."""
    dut = h.dut
    withdrawn = []
    for p in range(NPORT):
        withdrawn.extend(h.pending[p])
        h.pending[p].clear()
        cur = h.sending[p]
        if p >= 2 and cur is not None and cur[1] == 0:
            withdrawn.append(cur[0])
            h.sending[p] = None
            dut.s_in_valid.value = val(dut.s_in_valid) & ~(1 << p)
    for frame in withdrawn:
        h.model.frames.remove(frame)
    for index, frame in enumerate(h.model.frames):
        frame.index = index


def admission_drops(h):
    """Tail drops at admission per egress and class, from the model."""
    admission = [[0] * 8 for _ in range(NPORT)]
    for frame in h.model.frames:
        for e in range(NPORT):
            if frame.dropped >> e & 1:
                admission[e][frame.fields["CLASS"]] += 1
    return admission


def check_discards(h, monitor, e, at, event, discards_of, admission):
    """Frames of egress e that started by `at` plus the flush latency are taken whole, the model's
    discards at the event (`discards_of`) fill several classes, and the tail drops counted per
    class are those discards plus the admission drops. Returns how many were still leaving."""
    started = [c for c in monitor.starts[e] if c <= at + FLUSH_LATENCY]
    kept = received_frames(h, e, len(started))
    if len(kept) != len(started):
        h.errors.append("egress %d: %d frames started before the %s, %d taken whole"
                        % (e, len(started), event, len(kept)))
    leaving = sum(1 for rx in h.rx[e][:len(started)] if rx["end"] > at)
    drops = discards_of(e, kept)
    classes = [c for c in range(8) if drops[c]]
    h.dut._log.info("egress %d: %d sent before the %s, %d leaving at it, discarded per class %s",
                    e, len(started), event, leaving, drops)
    if sum(drops) < 3 or len(classes) < 2:
        h.errors.append("egress %d: only %d frames in %d classes were queued at the %s"
                        % (e, sum(drops), len(classes), event))
    for c in range(8):
        want = drops[c] + admission[c]
        if h.tail_drops[e][c] != want:
            h.errors.append("egress %d class %d: %d tail drops counted, want %d (%d discarded)"
                            % (e, c, h.tail_drops[e][c], want, drops[c]))
        h.tail_drops[e][c] -= drops[c]
    return leaving


@cocotb.test()
async def test_mode_flush_every_egress(dut):
    """Frames queued in several classes at all four egresses when a mode
    change's flush rises, with the interlink and host consumers stalled, so
    each has a frame leaving: every queued frame, and every frame still
    arriving at the flush, is discarded and counted as a tail drop of its
    egress and class, the frames already leaving are sent whole, init_done
    stays low until the queues are empty and every cell is back, and traffic
    flows again afterwards."""
    h = Harness(dut, seed=71)
    h.ready_prob = [1.0, 1.0, 0.0, 0.0]
    await h.start()
    monitor = StartMonitor(h)
    offer_traffic(h, 120)
    await steps(h, monitor, 1500)

    # the write: the ports take no new frame and the flush rises
    withdraw_pending(h)
    flush_at = h.cycle
    dut.flush.value = 1

    # As the top does, the flush holds for the table sweep and then until
    # init_done. The stream consumers return during the sweep.
    while h.cycle < flush_at + SWEEP or not val(dut.init_done):
        await steps(h, monitor, 1)
        if h.cycle == flush_at + STALL_END:
            h.ready_prob = [1.0, 1.0, 1.0, 1.0]
        if h.cycle > flush_at + 4000:
            h.errors.append("init_done still low 4000 cycles after the flush")
            break
    dut.flush.value = 0
    done_at = h.cycle
    dut._log.info("init_done back %d cycles after the flush", done_at - flush_at)

    late = [[c for c in monitor.starts[e] if c > flush_at + FLUSH_LATENCY] for e in range(NPORT)]
    for e in range(NPORT):
        if late[e]:
            h.errors.append("egress %d started %d frames during the flush, first at %+d cycles"
                            % (e, len(late[e]), late[e][0] - flush_at))
    if h.busy():
        h.errors.append("traffic still in flight when init_done rose")
    if any(monitor.open):
        h.errors.append("a frame still leaving when init_done rose: %s" % monitor.open)
    edges = monitor.init_edges
    if [level for _, level in edges] != [0, 1] or edges[0][0] > flush_at + 4:
        h.errors.append("init_done edges %s, want a fall right after the flush at %d and one rise"
                        % (edges, flush_at))
    free = val(dut.free_cells)
    if free != sm.NCELL:
        h.errors.append("%d free cells when init_done rose, want %d" % (free, sm.NCELL))

    # expected discards and counts
    admission = admission_drops(h)
    leaving = [check_discards(h, monitor, e, flush_at, "flush", h.model.flush, admission[e])
               for e in range(NPORT)]
    for e in (sm.PORT_IL, sm.PORT_HOST):
        if not leaving[e]:
            h.errors.append("egress %d had no frame leaving at the flush" % e)

    # traffic after the flush
    offer_traffic(h, 24, hold=False)
    await h.run(20000)
    h.check("mode flush")


@cocotb.test()
async def test_mode_flush_idle(dut):
    """A flush with nothing queued counts nothing, keeps init_done high and
    leaves the free count as it was."""
    h = Harness(dut, seed=72)
    await h.start()
    monitor = StartMonitor(h)
    dut.flush.value = 1
    await steps(h, monitor, 50)
    dut.flush.value = 0
    if monitor.init_edges:
        h.errors.append("init_done moved during an idle flush: %s" % monitor.init_edges)
    offer_traffic(h, 16, hold=False)
    await h.run(20000)
    if any(any(row) for row in h.tail_drops):
        h.errors.append("tail drops counted by an idle flush: %s" % h.tail_drops)
    h.check("idle flush")


@cocotb.test()
async def test_disabled_ports_discard_queued_frames(dut):
    """Frames queued in several classes at all four egresses, with the
    interlink and host consumers stalled, when ring A and the interlink are
    disabled: each of the two finishes the frame it is sending, every other
    frame owed to it is discarded unsent and counted as a tail drop of its
    egress and class, ring B and the host egress go on sending, init_done
    stays high, and every cell is back once traffic has drained. The two
    ports carry traffic again once enabled."""
    h = Harness(dut, seed=73)
    h.ready_prob = [1.0, 1.0, 0.0, 0.0]
    await h.start()
    monitor = StartMonitor(h)
    offer_traffic(h, 120)
    await steps(h, monitor, 1500)

    # No new frame enters, so that the disabled ports are never chosen as
    # destinations afterwards.
    disabled = (sm.PORT_A, sm.PORT_IL)
    withdraw_pending(h)
    off_at = h.cycle
    dut.cfg_port_enable.value = 0xF & ~sum(1 << e for e in disabled)

    # the enabled egresses send what they hold, so wait for every egress
    quiet = 0
    while quiet < 400:
        await steps(h, monitor, 1)
        if h.cycle == off_at + STALL_END:
            h.ready_prob = [1.0, 1.0, 1.0, 1.0]
        busy = h.cycle <= off_at + STALL_END or h.busy() or any(monitor.open) or val(dut.m_eg_valid)
        quiet = 0 if busy else quiet + 1
        if h.cycle > off_at + 20000:
            h.errors.append("egresses still busy 20000 cycles after the disable")
            break

    if monitor.init_edges:
        h.errors.append("init_done moved while ports were disabled: %s" % monitor.init_edges)
    if any(monitor.open):
        h.errors.append("a frame still leaving after the drain: %s" % monitor.open)
    free = val(dut.free_cells)
    if free != sm.NCELL:
        h.errors.append("%d free cells with the disabled ports drained, want %d" % (free, sm.NCELL))

    admission = admission_drops(h)
    for e in disabled:
        late = [c for c in monitor.starts[e] if c > off_at + FLUSH_LATENCY]
        if late:
            h.errors.append("disabled egress %d started %d frames, first at %+d cycles"
                            % (e, len(late), late[0] - off_at))
        leaving = check_discards(h, monitor, e, off_at, "disable", h.model.disable, admission[e])
        if e == sm.PORT_IL and not leaving:
            h.errors.append("the interlink egress had no frame leaving at the disable")
    for e in (sm.PORT_B, sm.PORT_HOST):
        if any(h.tail_drops[e][c] != admission[e][c] for c in range(8)):
            h.errors.append("enabled egress %d counted tail drops %s, want %s"
                            % (e, h.tail_drops[e], admission[e]))

    # traffic after the ports are enabled again
    dut.cfg_port_enable.value = 0xF
    await steps(h, monitor, 4)
    offer_traffic(h, 24, hold=False)
    await h.run(20000)
    h.check("port disable")
