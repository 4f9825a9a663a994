# =============================================================================
# tc_model.py : transparent-clock edits and residence tables
# =============================================================================
from dataclasses import dataclass, field

import fwd_model as fm

PORT_A = 0
PORT_B = 1

CTRL = 0x000C
TC_CTRL = 0x0400
TC_AGE = 0x0404
TC_AGE_RESET = 5000
TC_AGE_UNIT = 1 << 16
TABLE_ENTRIES = 8

PHY_RX_LAT = (0x0180, 0x0190)
PHY_TX_LAT = (0x0184, 0x0194)
ASYM = (0x0188, 0x0198)
PD_DELAY = (0x0518, 0x0558)
ORPHAN = (0x1608, 0x1618)
REPLACE = (0x1610, 0x1620)
IRQ_ORPHAN = 9

UNITS_PER_NS = 1 << 16
LANE_UNITS = 52429
PD_DELAY_SCALE = 1 << 8
TOLERANCE = int(3.2 * UNITS_PER_NS)
ADDEND_RESET = 3 << 32 | 0x33333333

CORRECTION_MAX = (1 << 63) - 1
CORRECTION_MIN = -(1 << 63)

SYNC = 0x0
FOLLOW_UP = 0x8

# a write counts for a use in cycle c when its response is at most this many cycles after c
LATENCY_LEAD = 1
ASYM_LEAD = -7
PREAMBLE_BYTES = 7
CORRECTION_OFFSET = 8


class TcMargin(Exception):
    """A stimulus whose outcome the specification leaves open within its timing window."""


def signed32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value >> 31 else value


def corrected(correction, delta):
    if correction == CORRECTION_MAX:
        return correction
    total = correction + delta
    if total > CORRECTION_MAX:
        return CORRECTION_MAX
    if total < CORRECTION_MIN:
        return CORRECTION_MIN
    return total


def free_running(cycle, addend=ADDEND_RESET):
    """Free-running time of a cycle, in 2^-16 ns, counted from an arbitrary origin."""
    return cycle * addend >> 16


def sfd_time(cycle, lane, addend=ADDEND_RESET):
    return free_running(cycle, addend) + lane * LANE_UNITS


# -----------------------------------------------------------------------------
# Register history
# -----------------------------------------------------------------------------
class RegisterHistory:
    """Values of the registers the edits use, from the log of writes (cycle, offset, value)."""

    RESET = {TC_CTRL: 0, TC_AGE: TC_AGE_RESET}

    def __init__(self, writes, resets=(), responses=None):
        self.writes = sorted((cycle, offset, value) for cycle, offset, value, *_ in writes)
        self.resets = sorted(resets)
        self.responses = None
        if responses is not None:
            self.responses = sorted((cycle, offset, value) for cycle, offset, value, *_ in responses)
        self.sweeps = self._mode_sweeps()

    def _mode_sweeps(self):
        """Cycles of the accepted CTRL writes that change the mode. Each sweeps the residence
        tables as a reset does, but leaves the counters."""
        events = [(r, 0, None) for r in self.resets] + [(c, 1, v) for c, o, v in self.writes if o == CTRL]
        ctrl = 0
        out = []
        for cycle, _, value in sorted(events, key=lambda e: (e[0], e[1])):
            if value is None:
                ctrl = 0
                continue
            if not fm.ctrl_write_accepted(ctrl, value):
                continue
            if (ctrl ^ value) >> 4 & 7:
                out.append(cycle)
            ctrl = value
        return out

    def _last_reset(self, cycle):
        last = None
        for r in self.resets:
            if r <= cycle:
                last = r
        return last

    def value(self, offset, cycle):
        start = self._last_reset(cycle)
        value = self.RESET.get(offset, 0)
        for when, where, data in self.writes:
            if when > cycle:
                break
            if where == offset and (start is None or when >= start):
                value = data
        return value

    def taken(self, offset, cycle, lead):
        """Value used in cycle, a write counting from lead cycles before its response on. Without
        the response log the write cycles stand in for the responses."""
        if self.responses is None:
            return self.value(offset, cycle)
        start = self._last_reset(cycle)
        value = self.RESET.get(offset, 0)
        for when, where, data in self.responses:
            if when > cycle + lead:
                break
            if where == offset and (start is None or when >= start):
                value = data
        return value

    def changes(self, offset, low, high):
        """Writes of offset in cycles low..high that change its value, and resets in that window."""
        out = [c for c, o, v in self.writes if o == offset and low < c <= high]
        out += [r for r in self.resets if low < r <= high]
        return sorted(out)

    def sweeps_between(self, low, high):
        return [s for s in self.sweeps if low < s <= high]

    def enabled_at(self, window):
        low, high = window
        first = self.value(TC_CTRL, low) & 1
        if any(self.value(TC_CTRL, c) & 1 != first for c in self.changes(TC_CTRL, low, high)):
            raise TcMargin("TC_CTRL changes within the commit window %d..%d" % window)
        return bool(first)

    def clears(self, low, high):
        """Cycles in low..high where the enable bit falls, or a reset or a mode change frees every entry."""
        out = []
        previous = self.value(TC_CTRL, low) & 1
        for c in self.changes(TC_CTRL, low, high):
            now = self.value(TC_CTRL, c) & 1
            if c in self.resets or (previous and not now):
                out.append(c)
            previous = now
        return sorted(out + self.sweeps_between(low, high))


# -----------------------------------------------------------------------------
# Frames and outcomes
# -----------------------------------------------------------------------------
@dataclass
class TcFrame:
    """One PTP frame forwarded ring to ring, in the commit order of its egress.

    commit is the window (first, last cycle) in which its egress can have committed to it.
    delta is the frame's own residence plus the ingress link terms, known once it has left.
    """
    egress: int
    message_type: int
    two_step: bool
    key: tuple
    correction: int
    commit: tuple
    delta: object = None
    sent_good: object = None
    ident: object = None
    leaves: object = None


@dataclass
class TcOutcome:
    frame: TcFrame
    action: str
    correction: object = None
    entry: object = None


@dataclass
class Entry:
    key: tuple
    made: tuple
    delta: object
    good: object
    sync: TcFrame = None
    order: int = 0
    uncertain: bool = False
    taken: bool = False
    release: object = None


@dataclass
class TcResult:
    outcomes: list = field(default_factory=list)
    orphans: list = field(default_factory=lambda: [0, 0])
    replaced: list = field(default_factory=lambda: [0, 0])

    def of(self, ident):
        return [o for o in self.outcomes if o.frame.ident == ident]


class ResidenceTable:

    def __init__(self, egress):
        self.egress = egress
        self.entries = []
        self.made = 0

    def expire(self, window, age):
        """Drop entries surely aged by the window; fail on one whose fate the window leaves open."""
        if age == 0:
            return
        keep = []
        for entry in self.entries:
            if entry.taken:
                keep.append(entry)
                continue
            lower = window[0] - entry.made[1]
            upper = window[1] - entry.made[0]
            if lower >= (age + 1) * TC_AGE_UNIT:
                continue
            if upper >= age * TC_AGE_UNIT:
                entry.uncertain = True
            keep.append(entry)
        self.entries = keep

    def release(self, window):
        """Free taken entries whose Follow_Up has surely left; report whether one may still be in use."""
        open_end = False
        keep = []
        for entry in self.entries:
            if entry.taken:
                if entry.release is not None and entry.release < window[0]:
                    continue
                if entry.release is None or entry.release <= window[1]:
                    open_end = True
            keep.append(entry)
        self.entries = keep
        return open_end

    def clear(self):
        self.entries = []


class TcModel:

    def __init__(self, history):
        self.history = history
        self.tables = {PORT_A: ResidenceTable(PORT_A), PORT_B: ResidenceTable(PORT_B)}

    def _age(self, window):
        low, high = window
        age = self.history.value(TC_AGE, low) & 0xFFFF
        if self.history.changes(TC_AGE, low, high):
            raise TcMargin("TC_AGE written within the commit window %d..%d" % window)
        return age

    def _clear_between(self, table, last, window, result):
        if any(last < r <= window[0] for r in self.history.resets):
            result.orphans[table.egress] = 0
            result.replaced[table.egress] = 0
        if self.history.clears(last, window[1]):
            if any(c > window[0] for c in self.history.clears(last, window[1])):
                raise TcMargin("residence table cleared within the commit window %d..%d" % window)
            table.clear()

    def run(self, frames):
        """frames: every forwarded ring-to-ring PTP frame of both egresses, each list in commit order."""
        result = TcResult()
        for egress in (PORT_A, PORT_B):
            table = self.tables[egress]
            last = -1
            for frame in [f for f in frames if f.egress == egress]:
                self._clear_between(table, last, frame.commit, result)
                last = frame.commit[0]
                result.outcomes.append(self._one(table, frame, result))
        return result

    def _one(self, table, frame, result):
        enabled = self.history.enabled_at(frame.commit)
        age = self._age(frame.commit)
        table.expire(frame.commit, age)

        if frame.message_type == SYNC and not frame.two_step:
            if not enabled:
                return TcOutcome(frame, "keep", frame.correction)
            delta = frame.delta
            return TcOutcome(frame, "edit", None if delta is None else corrected(frame.correction, delta))

        if frame.message_type == SYNC:
            if not enabled:
                return TcOutcome(frame, "keep", frame.correction)
            open_end = table.release(frame.commit)
            same = [e for e in table.entries if e.key == frame.key]
            if same:
                table.entries.remove(same[0])
            elif len(table.entries) >= TABLE_ENTRIES:
                if open_end or any(e.uncertain for e in table.entries):
                    raise TcMargin("an entry may be freed as a Sync needs its place")
                candidates = [e for e in table.entries if not e.taken]
                if not candidates:
                    raise TcMargin("every entry is taken by a Follow_Up still leaving")
                oldest = min(candidates, key=lambda e: e.order)
                table.entries.remove(oldest)
                result.replaced[table.egress] += 1
            table.made += 1
            entry = Entry(frame.key, frame.commit, frame.delta, frame.sent_good, frame, table.made)
            table.entries.append(entry)
            return TcOutcome(frame, "keep", frame.correction, entry)

        if frame.message_type == FOLLOW_UP:
            if not enabled:
                return TcOutcome(frame, "keep", frame.correction)
            mine = [e for e in table.entries if e.key == frame.key and not e.taken]
            if mine and mine[0].uncertain:
                raise TcMargin("the entry of Follow_Up %s may have aged out" % (frame.ident,))
            if mine and mine[0].good:
                entry = mine[0]
                entry.taken = True
                entry.release = frame.leaves
                value = None if entry.delta is None else corrected(frame.correction, entry.delta)
                return TcOutcome(frame, "edit", value, entry)
            result.orphans[table.egress] += 1
            return TcOutcome(frame, "drop")

        return TcOutcome(frame, "keep", frame.correction)


# -----------------------------------------------------------------------------
# Delta from the pins
# -----------------------------------------------------------------------------
def start_cycle(sfd):
    cycle, lane = sfd
    return (4 * cycle + lane - PREAMBLE_BYTES) // 4


def byte_cycle(sfd, index):
    """Cycle in which byte index of the frame after the SFD is on the pins."""
    cycle, lane = sfd
    return (4 * cycle + lane + 1 + index) // 4


def residence_delta(history, ingress, ingress_sfd, egress_sfd, addend=ADDEND_RESET, pd_delay=0,
                    correction_cycle=None):
    """Delta of a frame from the (cycle, lane) of its SFD on the ingress and egress pins.

    pd_delay is the ingress port's PD_DELAY register, in 2^-8 ns. correction_cycle is the cycle in
    which the first correctionField byte is on the egress pins, the egress SFD cycle if not given."""
    egress = 1 - ingress
    cycle_in, lane_in = ingress_sfd
    cycle_out, lane_out = egress_sfd
    if correction_cycle is None:
        correction_cycle = cycle_out
    rx_latency = history.taken(PHY_RX_LAT[ingress], start_cycle(ingress_sfd), LATENCY_LEAD)
    tx_latency = history.taken(PHY_TX_LAT[egress], start_cycle(egress_sfd), LATENCY_LEAD)
    asym = history.taken(ASYM[ingress], correction_cycle, ASYM_LEAD)
    time_in = sfd_time(cycle_in, lane_in, addend) - rx_latency
    time_out = sfd_time(cycle_out, lane_out, addend) + tx_latency
    link = pd_delay * PD_DELAY_SCALE + signed32(asym)
    return time_out - time_in + link
