# =============================================================================
# tm_seqfault.py : ring pairs with a corrupted HSR sequence number
# =============================================================================
from collections import Counter

import node_model as nm
from tm_traffic import FILL_SOURCE, PairPlan, source_mac

FLIPPED_NUMBER = 1001
HISTORY = 64
FRAME_SIZE = 64
FLIPPED_SIZE = 128
TRAILING = 8
SEQ_OFFSET = 16

# port whose copies lead, skew in frames, cycles by which the other port starts later
OFFSETS = (
    (nm.PORT_B, 64, 0),
    (nm.PORT_B, 8, 0),
    (nm.PORT_B, 1, 0),
    (nm.PORT_B, 0, 5),
    (nm.PORT_A, 0, 0),
    (nm.PORT_A, 0, 5),
    (nm.PORT_A, 1, 0),
    (nm.PORT_A, 8, 0),
    (nm.PORT_A, 64, 0),
)


def flip_sequence_bit(bit):
    """Wire corruption of an untagged HSR frame: one bit of its sequence number inverted after the FCS."""
    index = SEQ_OFFSET + (1 - bit // 8)

    def corrupt(wire):
        out = bytearray(wire)
        out[index] ^= 1 << (bit % 8)
        return bytes(out)
    return corrupt


class FlipCase:
    """Numbers up to 1000 of one source on both rings, then 1001 with ring A's copy corrupted, then on.

    The lead port's copies come first by the skew in frames, and the other port starts the given
    number of cycles later, so a skew of 0 with no delay puts both copies of every number in one cycle.
    """

    def __init__(self, number, bit, lead, skew, delay, ident_base):
        self.bit = bit
        self.lead = lead
        self.skew = skew
        self.delay = delay
        self.source = source_mac(220 + number)
        self.flipped_seq = FLIPPED_NUMBER ^ (1 << bit)
        count = HISTORY + 1 + skew + TRAILING
        self.first = FLIPPED_NUMBER - HISTORY
        self.numbers = {(self.source, self.first + j) for j in range(count)}
        self.plan = PairPlan([self.source], count, self.size, skew, early=lead, first_seq=self.first,
                             ident_base=ident_base)
        self.flipped = None
        self.intact = None

    @staticmethod
    def size(position):
        # both copies of 1001 are long, every other frame and filler is a minimum frame
        return FLIPPED_SIZE if position == HISTORY else FRAME_SIZE

    @property
    def name(self):
        where = "B leads" if self.lead == nm.PORT_B else "A leads"
        return "bit %d, %s by %d frames, other port %d cycles late" % (self.bit, where, self.skew, self.delay)

    async def send(self, env):
        plan = self.plan
        records = {nm.PORT_A: [], nm.PORT_B: []}
        for port, items in ((plan.early, plan.early_list), (plan.late, plan.late_list)):
            if port == plan.late and self.delay:
                await env.cycles(self.delay)
            for frame, ident, _, key in items:
                flipped = port == nm.PORT_A and key == (0, HISTORY)
                corrupt = flip_sequence_bit(self.bit) if flipped else None
                record = env.rings[port].send(frame, ident=ident, corrupt=corrupt)
                if flipped:
                    self.flipped = record
                elif port == nm.PORT_B and key == (0, HISTORY):
                    self.intact = record
                records[port].append((record, key))
        plan.records = records
        await env.wait_sources()

    def stimulus_errors(self):
        errors = []
        measured = self.plan.measured_skew()
        if measured != self.skew:
            errors.append("%s: stimulus skew %d frames" % (self.name, measured))
        wire = self.flipped.wire
        h = nm.parse(wire[:-4])
        if h.seq != self.flipped_seq or nm.fcs_ok(wire):
            errors.append("%s: ring A's copy reads number %d, FCS %s" % (
                self.name, h.seq, "good" if nm.fcs_ok(wire) else "bad"))
        return errors

    def offset(self):
        """Cycles from the Start of ring A's corrupted copy to the Start of ring B's intact one."""
        return self.intact.start - self.flipped.start


def delivered_counts(board):
    """(source, number) of every good ring frame delivered on the interlink, with the times delivered."""
    counts = Counter()
    for m in board.matched(nm.PORT_IL):
        x = m.expected
        if (x.ingress in (nm.PORT_A, nm.PORT_B) and not m.observed.bad and x.key and x.key[0] == "deliver"
                and x.key[1] != FILL_SOURCE):
            counts[x.key[1:]] += 1
    return counts


def flipped_outcome(board, case):
    """Copies of the corrupted frame seen at each egress, as (egress, bad)."""
    out = []
    for egress in range(4):
        for m in board.matched(egress):
            if m.expected.ident == case.flipped.ident and m.expected.ingress == nm.PORT_A:
                out.append((nm.PORT_NAMES[egress], m.observed.bad))
    return out


def check_cases(env, board, cases):
    """Each number once at the interlink, no good frame judged stale, one FCS error per corrupted copy."""
    model = env.model
    errors = []
    counts = delivered_counts(board)
    for case in cases:
        twice = sorted(seq for (source, seq), times in counts.items() if source == case.source and times > 1)
        missing = sorted(seq for source, seq in case.numbers if counts[(source, seq)] == 0)
        if twice or missing:
            errors.append("%s: numbers delivered twice %s, never %s" % (case.name, twice[:4], missing[:4]))
        env.log.info("%s: B's copy of %d starts %+d cycles from A's, corrupted copy left as %s", case.name,
                     FLIPPED_NUMBER, case.offset(), flipped_outcome(board, case) or "nothing")
    fcs = model.counter_range(nm.PORT_A, nm.CNT_FCS_ERROR)
    if fcs.low != len(cases):
        errors.append("stimulus: the model counts %d..%d FCS errors on A for %d corrupted copies" % (
            fcs.low, fcs.high, len(cases)))
    for port in (nm.PORT_A, nm.PORT_B):
        if model.counter_range(port, nm.CNT_STALE).low:
            errors.append("stimulus: the model judges a good frame of %s stale" % nm.PORT_NAMES[port])
    return errors
