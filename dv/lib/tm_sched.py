# =============================================================================
# tm_sched.py : class arbitration checks of one egress
# =============================================================================
"""Checks of the order of service at an egress (interface specification,
section 3.6, and the Switch datasheet, section 4.1), computed from the
stimulus and the pins alone. Each departure carries the earliest cycle from
which its frame was surely queued and ready to start, and the earliest cycle
at which the egress can have committed to it."""

from itertools import combinations

NEVER = float("-inf")

# cycles from a frame surely queued until its prefetch has surely landed
PREFETCH = 24

# bytes by which the charge of a frame may differ from its stored length (FCS)
CHARGE_SLACK = 4


class Departure:

    def __init__(self, order, klass, length, ready, low_commit, name):
        self.order = order
        self.klass = klass
        self.length = length
        self.ready = ready
        self.low_commit = low_commit
        self.name = name


def rank(klass, strict):
    """Strict classes rank by class above every shared class, which all rank alike."""
    return klass if klass >= 8 - strict else -1


def queued_at(departure, commit):
    return departure.ready + PREFETCH <= commit


def check_strict(departures, strict, label):
    """A frame of a higher strict class queued before the egress committed to a frame of a
    lower rank leaves ahead of that frame."""
    errors = []
    checked = 0
    for d in departures:
        if d.low_commit == NEVER:
            continue
        for f in departures:
            if f.order <= d.order or rank(f.klass, strict) <= rank(d.klass, strict):
                continue
            if queued_at(f, d.low_commit):
                errors.append("%s: class %d frame %s, queued by cycle %d, left after class %d frame %s, "
                              "committed at cycle %d or later" % (label, f.klass, f.name, f.ready + PREFETCH,
                                                                 d.klass, d.name, d.low_commit))
        checked += 1
    return errors, checked


def check_drr(departures, strict, quanta, label):
    """Byte shares of every two shared classes while both stay queued.

    A class that keeps the turn while its deficit is positive and is charged at the commit ends
    each turn with a deficit in (-M, 0], M being its longest frame. Over any run of commits at
    which both classes i and j have frames queued, each is served k or k + 1 turns, so
    |B_i / Q_i - B_j / Q_j| stays below 3 + M_i / Q_i + M_j / Q_j, with the slack of each frame's
    charge against its length at the egress added. Returns the errors and, for each pair, the
    most bytes of each class counted in one run."""
    errors = []
    shared = sorted({d.klass for d in departures if rank(d.klass, strict) < 0})
    longest = {c: max(d.length for d in departures if d.klass == c) + CHARGE_SLACK for c in shared}
    cover = {}
    for i, j in combinations(shared, 2):
        run = None
        best = (0, 0)
        for d in departures:
            if d.low_commit == NEVER or not all(_backlogged(departures, c, d) for c in (i, j)):
                run = None
                continue
            if run is None:
                run = {i: [0, 0], j: [0, 0]}
            if d.klass in run:
                run[d.klass][0] += d.length
                run[d.klass][1] += 1
            share = run[i][0] / quanta[i] - run[j][0] / quanta[j]
            bound = (3 + longest[i] / quanta[i] + longest[j] / quanta[j]
                     + CHARGE_SLACK * (run[i][1] / quanta[i] + run[j][1] / quanta[j]))
            if abs(share) > bound:
                errors.append("%s: classes %d and %d (quanta %d, %d) both queued, %d and %d bytes served up "
                              "to frame %s, %.2f turns apart, at most %.2f allowed"
                              % (label, i, j, quanta[i], quanta[j], run[i][0], run[j][0], d.name, share, bound))
                run = None
                continue
            if min(run[i][0], run[j][0]) > min(best):
                best = (run[i][0], run[j][0])
        cover[(i, j)] = best
    return errors, cover


def _backlogged(departures, klass, d):
    """A frame of klass, d itself or one leaving after it, was queued when the egress committed to d."""
    return any(f.klass == klass and f.order >= d.order and queued_at(f, d.low_commit) for f in departures)
