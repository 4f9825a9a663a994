# =============================================================================
# test_switch_seq.py : sequence numbers of frames discarded at a commit
# =============================================================================

import cocotb

import switch_model as sm
from switch_tb import Harness, make_frame, val

# host frame that keeps egress B busy while ring A asks for the number
BUSY_LEN = 1514
# ring A frame of the top class queued at B behind it, so that B takes no
# number until the host frame ends
TOP_AFTER = 400
# interlink frame decided while both wait
HOLD_OFF = 480
# window after the decision in which only ring A can draw
DRAW_WINDOW = 150
# enable written back this many cycles after the disable
OFF_CYCLES = 40
# one-cell frames that walk the free list past the freed head cell
PROBE_LEN = 44
PROBES = 2100


class Trace:
    """Cycles of the seq_take pulses."""

    def __init__(self, h):
        self.h = h
        self.takes = []

    async def step(self, count=1):
        for _ in range(count):
            before = self.h.seq_taken
            await self.h.step()
            if self.h.seq_taken != before:
                self.takes.append(self.h.cycle)

    async def drain(self, limit=60000, quiet_for=60):
        quiet = 0
        stop = self.h.cycle + limit
        while quiet < quiet_for:
            await self.step()
            busy = self.h.busy() or val(self.h.dut.m_eg_valid)
            quiet = 0 if busy else quiet + 1
            if self.h.cycle > stop:
                self.h.errors.append("traffic did not drain in %d cycles" % limit)
                return


def copy_at(h, egress, frame):
    for rx in h.rx[egress]:
        if rx.get("data") == frame.data and sm.unpack_desc(rx["desc"])["INGRESS"] == frame.ingress:
            return rx
    return None


def check_discard_at_a(h, label):
    """The model's discards of class 0 at a disabled ring A against the tail drops counted there.
    Returns the model's count."""
    started = [f for f in h.model.frames if copy_at(h, sm.PORT_A, f) is not None]
    want = h.model.disable(sm.PORT_A, started)[0]
    got = h.tail_drops[sm.PORT_A][0]
    if got != want:
        h.errors.append("%s: %d tail drops at egress A, want %d" % (label, got, want))
    h.tail_drops[sm.PORT_A][0] -= want
    return want


def check_ring_copies(h, first):
    """Both ring egresses against the model, and the sequence numbers of every new-tag frame's
    ring copies. Returns the copies by frame index."""
    copies = {}
    for e in (sm.PORT_A, sm.PORT_B):
        sm.check_egress(h.model, e, h.rx[e], h.errors, "egress %d" % e)
        for rx in h.rx[e]:
            frame = rx.get("frame")
            if frame is not None and frame.fields["SEQ_NEW"]:
                copies.setdefault(frame.index, []).append((e, rx["start"], sm.unpack_desc(rx["desc"])["SEQ"]))
    sm.check_sequence(copies, first, h.seq_taken, h.errors, "ring egresses")
    return copies


async def trial(h, trace, shift, offset):
    """Egress B busy with a host frame and a top-class ring frame queued
    behind it, a new-tag frame queued at both ring egresses, ring A disabled
    `shift` cycles after that frame's number would be taken by an
    undisturbed ring A (offset None leaves it enabled)."""
    rng = h.rng
    h.queue(sm.PORT_HOST, make_frame(rng, BUSY_LEN), dest=0b0010, seq_new=False)
    h.queue(sm.PORT_A, make_frame(rng, BUSY_LEN), dest=0b0010, cls=7, idle_before=TOP_AFTER)
    frame = h.queue(sm.PORT_IL, make_frame(rng, 60), dest=0b0011, seq_new=True, idle_before=HOLD_OFF)
    off_at = None
    while not hasattr(frame, "dec_at") or h.cycle < frame.dec_at + 200:
        await trace.step()
        if offset is None or not hasattr(frame, "dec_at"):
            continue
        if h.cycle == frame.dec_at + offset + shift:
            h.dut.cfg_port_enable.value = 0xE
            off_at = h.cycle
        if off_at is not None and h.cycle == off_at + OFF_CYCLES:
            h.dut.cfg_port_enable.value = 0xF
    await trace.drain()

    copy_a = copy_at(h, sm.PORT_A, frame)
    copy_b = copy_at(h, sm.PORT_B, frame)
    assert copy_b is not None, "egress B never sent the new-tag frame"
    takes = [c for c in trace.takes if frame.dec_at <= c < min(copy_b["start"], frame.dec_at + DRAW_WINDOW)]
    return frame, copy_a, copy_b, takes


@cocotb.test()
async def test_seq_grant_after_discard(dut):
    """Ring A, idle, asks for a new-tag frame's number while egress B sends a
    long host frame, and ring A is disabled in each cycle around the request
    and its grant. The frame is discarded at A and counted as a tail drop
    there, B sends it with the number drawn for it, and the one-cell frames
    that follow, enough to walk the whole free list, leave both rings with
    one number each, rising at the port that commits first."""
    h = Harness(dut, seed=91)
    h.stream_valid_prob = [1.0, 1.0, 1.0, 1.0]
    h.ready_prob = [1.0, 1.0, 1.0, 1.0]
    await h.start()
    first = h.seq_next
    trace = Trace(h)

    # undisturbed ring A: the cycle of its take after the decision
    frame, copy_a, copy_b, takes = await trial(h, trace, 0, None)
    assert copy_a is not None and copy_a["start"] < copy_b["start"], "ring A did not commit first"
    assert len(takes) == 1, "takes %s before B started" % takes
    offset = takes[0] - frame.dec_at
    dut._log.info("ring A takes the number %d cycles after the decision", offset)

    # sweep the disable across the request and the grant
    outcome = {}
    for shift in range(-3, 8):
        frame, copy_a, copy_b, takes = await trial(h, trace, shift, offset)
        want = check_discard_at_a(h, "shift %d" % shift)
        if copy_a is not None:
            kind = "sent"
        elif takes:
            kind = "drawn"
        else:
            kind = "early"
            if want != 1:
                h.errors.append("shift %d: frame %d discarded at A uncounted" % (shift, frame.index))
        if kind == "drawn" and want != 1:
            h.errors.append("shift %d: frame %d discarded at A uncounted" % (shift, frame.index))
        outcome[shift] = kind
        dut._log.info("shift %+d: %s", shift, kind)

        # reuse of the freed head cells at ring A
        if kind == "drawn":
            for _ in range(PROBES):
                h.queue(sm.PORT_IL, make_frame(h.rng, PROBE_LEN), dest=0b0011, seq_new=True)
            await trace.drain()

    drawn = [s for s, kind in outcome.items() if kind == "drawn"]
    if len(drawn) < 2:
        h.errors.append("the disable fell between request and grant only at %s" % drawn)
    if "sent" not in outcome.values() or "early" not in outcome.values():
        h.errors.append("the sweep %s does not span the request" % outcome)

    copies = check_ring_copies(h, first)
    dut._log.info("%d new-tag frames, %d numbers drawn", len(copies), h.seq_taken)
    h.check("seq after discard")



# one-cell interlink frames for ring B only, which walk the free list up to
# the freed head cell without a number request at ring A
WALK_LEN = 20
# cells held as spares by the four writers
SPARES = 8


@cocotb.test()
async def test_seq_head_cell_reused_at_ring_a(dut):
    """Ring A is disabled between its request for a new-tag frame's number
    and the grant, so the frame is discarded there. Ring A then sees no
    new-tag frame until one-cell frames for ring B only have taken the free
    cells ahead of the freed head cell, and the next new-tag frames for both
    rings follow. The walk's length is swept around the free count, so one
    of them takes the freed head cell at ring A. Both ring copies of every
    frame carry one number, rising at the port that commits first."""
    h = Harness(dut, seed=92)
    h.stream_valid_prob = [1.0, 1.0, 1.0, 1.0]
    h.ready_prob = [1.0, 1.0, 1.0, 1.0]
    await h.start()
    first = h.seq_next
    trace = Trace(h)

    for walk in range(-1, 4):
        # the take's cycle after the decision, then the disable 2 cycles after it
        frame, copy_a, copy_b, takes = await trial(h, trace, 0, None)
        if copy_a is None or len(takes) != 1:
            h.errors.append("walk %d: ring A did not take the number alone (%s)" % (walk, takes))
            break
        offset = takes[0] - frame.dec_at
        frame, copy_a, copy_b, takes = await trial(h, trace, 2, offset)
        discarded = check_discard_at_a(h, "walk %d" % walk)
        if copy_a is not None or not takes or discarded != 1:
            h.errors.append("walk %d: the disable missed the draw" % walk)

        free = val(dut.free_cells)
        ahead = free - SPARES - sm.cells_of(len(frame.data)) + walk
        for _ in range(ahead):
            h.queue(sm.PORT_IL, make_frame(h.rng, WALK_LEN), dest=0b0010, seq_new=True)
        for _ in range(3):
            h.queue(sm.PORT_IL, make_frame(h.rng, 60), dest=0b0011, seq_new=True)
        await trace.drain()
        dut._log.info("walk %+d: %d free cells, %d one-cell frames for ring B", walk, free, ahead)

    check_ring_copies(h, first)
    h.check("head cell reused")
