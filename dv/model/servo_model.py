# =============================================================================
# servo_model.py : fixed-point model of the servo and time-source monitor
# =============================================================================
"""Times are integers in units of 2^-16 ns, addends in 2^-32 ns a cycle, and
every division by a power of two is a floor (Python's >> and //)."""

import struct
from dataclasses import dataclass, field

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------
UNIT           = 1 << 16
NS_PER_SEC     = 10**9
SECOND         = NS_PER_SEC * UNIT
HALF_SECOND    = SECOND // 2
SECONDS_LIMIT  = 1 << 31
RELATIVE_FAR   = 1 << 62
INTEGRAL_MAX   = (1 << 39) - 1
INTEGRAL_MIN   = -(1 << 39)
ADDEND_MAX     = (1 << 40) - 1
OFFSET_MAX     = (1 << 63) - 1
OFFSET_MIN     = -(1 << 63)
MISS_LIMIT_MIN = 2
# The specification bounds only the addend write, 200 cycles after a close, so a disable
# within that time may come before the servo used the round.
USE_LIMIT      = 200
# The step takes PTP time about 24 cycles after its round closes (20 to the request, 4 to
# the time bus). A bench whose sample events lag the block's sets its own figure.
STEP_DELAY     = 24
# A sample within this many cycles ahead of the stepped time may be flushed before it counts.
SAMPLE_SLACK   = 16
# A disable within this many cycles of the stepped time may reach the servo before or after its
# step request, so that step may be made or dropped.
STEP_SLACK     = 8
# Rounds are taken about once per BURST_SPACING cycles, and a port holds BURST_PLACES samples
# of new sequenceIds ahead of the servo.
BURST_SPACING  = 285
BURST_PLACES   = 9

SOURCE_A       = 0
SOURCE_B       = 1
SOURCE_PPS     = 2
SOURCE_NAMES   = ("A", "B", "PPS")
RING_SOURCES   = (SOURCE_A, SOURCE_B)

FREE_RUN       = 0
LOCKING        = 1
LOCKED         = 2
HOLDOVER       = 3
UNSYNCHRONIZED = 4
STATE_NAMES    = ("FREE_RUN", "LOCKING", "LOCKED", "HOLDOVER", "UNSYNCHRONIZED")

# CLOCK_STATE code that each servo state drives
CLOCK_STATE_OF = {FREE_RUN: 0, LOCKING: 0, LOCKED: 1, HOLDOVER: 2, UNSYNCHRONIZED: 3}
PPS_STATES     = (LOCKED, HOLDOVER)

# PTP fields
SYNC           = 0x0
FOLLOW_UP      = 0x8
TWO_STEP_FLAG  = 0x0200
MESSAGE_MIN    = 44

# -----------------------------------------------------------------------------
# Registers
# -----------------------------------------------------------------------------
SERVO_CTRL       = 0x0800
SERVO_STATE      = 0x0804
SERVO_STATUS     = 0x0808
GM_ID_HI         = 0x0810
GM_ID_LO         = 0x0814
SERVO_DOMAIN     = 0x0818
KP               = 0x0820
KI               = 0x0824
STEP_THRESHOLD   = 0x0828
LOCK_THRESHOLD   = 0x082C
UNLOCK_THRESHOLD = 0x0830
VOTE_THRESHOLD   = 0x0834
LOCK_COUNT       = 0x0838
MISS_LIMIT       = 0x083C
ROUND_WAIT       = 0x0840
ROUND_PERIOD     = 0x0844
HOLDOVER_LIMIT   = 0x0848
PPS_DELAY        = 0x084C
PPS_AGE          = 0x0850
SERVO_ADDEND_HI  = 0x0880
SERVO_ADDEND_LO  = 0x0884
INTEGRAL_HI      = 0x0888
INTEGRAL_LO      = 0x088C
ROUND_COUNT      = 0x0890
PHC_ADDEND_NS    = 0x0230
PHC_ADDEND_FRAC  = 0x0234
PD_DELAY         = (0x0518, 0x0558)
ASYM             = (0x0188, 0x0198)


def offset_hi(source):
    """OFFSET_HI of source 0 A, 1 B, 2 PPS, 3 used."""
    return 0x0860 + 8 * source


def offset_lo(source):
    return 0x0864 + 8 * source


def counter_offset(index):
    return 0x1800 + 8 * index


# servo counters k of SERVO_CNT
SAMPLES        = (0, 1, 2)
FU_MISSING     = (3, 4)
FU_UNMATCHED   = (5, 6)
STEPS          = 7
REJECT         = (8, 9, 10)
NO_MAJORITY    = 11
MISSED_ROUNDS  = 12
SAMPLE_RANGE   = 13
COUNTER_NAMES  = ("SAMPLES_A", "SAMPLES_B", "SAMPLES_PPS", "FU_MISSING_A", "FU_MISSING_B",
                  "FU_UNMATCHED_A", "FU_UNMATCHED_B", "STEPS", "REJECT_A", "REJECT_B", "REJECT_PPS",
                  "NO_MAJORITY", "MISSED_ROUNDS", "SAMPLE_RANGE")

# SERVO_STATUS fields
STATUS_TAKING    = 0
STATUS_FLAGGED   = 4
STATUS_NO_MAJORITY = 1 << 8
STATUS_NOT_VOTED = 1 << 9
STATUS_STEPPED   = 1 << 10

IRQ_REJECT       = 1 << 11
IRQ_STATE        = 1 << 12
IRQ_IGNORED      = 1 << 13

# offset -> (writable mask, reset value)
RESET = {
    SERVO_CTRL:       (0x0000000F, 0x00000000),
    GM_ID_HI:         (0xFFFFFFFF, 0x00000000),
    GM_ID_LO:         (0xFFFFFFFF, 0x00000000),
    SERVO_DOMAIN:     (0x000000FF, 0x00000000),
    KP:               (0x003FFFFF, 0x00000000),
    KI:               (0x003FFFFF, 0x00000000),
    STEP_THRESHOLD:   (0x3FFFFFFF, 0x000F4240),
    LOCK_THRESHOLD:   (0x3FFFFFFF, 0x00000064),
    UNLOCK_THRESHOLD: (0x3FFFFFFF, 0x000003E8),
    VOTE_THRESHOLD:   (0x3FFFFFFF, 0x000003E8),
    LOCK_COUNT:       (0x000000FF, 0x00000004),
    MISS_LIMIT:       (0x000000FF, 0x00000003),
    ROUND_WAIT:       (0xFFFFFFFF, 0x0004C4B4),
    ROUND_PERIOD:     (0xFFFFFFFF, 0x1BF08EB0),
    HOLDOVER_LIMIT:   (0xFFFFFFFF, 0x045D964B),
    PPS_DELAY:        (0xFFFFFFFF, 0x00000000),
    PPS_AGE:          (0xFFFFFFFF, 0x12A05F20),
    PHC_ADDEND_NS:    (0x000000FF, 0x00000003),
    PHC_ADDEND_FRAC:  (0xFFFFFFFF, 0x33333333),
    PD_DELAY[0]:      (0xFFFFFFFF, 0x00000000),
    PD_DELAY[1]:      (0xFFFFFFFF, 0x00000000),
    ASYM[0]:          (0xFFFFFFFF, 0x00000000),
    ASYM[1]:          (0xFFFFFFFF, 0x00000000),
}


# -----------------------------------------------------------------------------
# Arithmetic
# -----------------------------------------------------------------------------
def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def timestamp_units(seconds, nanoseconds, fraction=0):
    return ((seconds * NS_PER_SEC + nanoseconds) << 16) + fraction


def gain_product(register, value):
    """X * K: floor(M x X / 2^S) with M the signed mantissa 15:0 and S the shift 21:16."""
    mantissa = signed(register, 16)
    shift = register >> 16 & 0x3F
    return (mantissa * value) >> shift


def sat40(value):
    return max(INTEGRAL_MIN, min(INTEGRAL_MAX, value))


def clamp_addend(value):
    return max(0, min(ADDEND_MAX, value))


def sat64(value):
    return max(OFFSET_MIN, min(OFFSET_MAX, value))


def split_offset(offset):
    """O as whole seconds s and remainder 0 <= f < one second."""
    seconds = offset // SECOND
    return seconds, offset - seconds * SECOND


def phase_of(seconds, remainder):
    """(W, phi): the nearest whole second and the signed distance to it."""
    if remainder < HALF_SECOND:
        return seconds, remainder
    return seconds + 1, remainder - SECOND


def ns_threshold(register_value):
    return (register_value & 0x3FFFFFFF) * UNIT


@dataclass
class Sample:
    source: int
    offset: int
    whole: int
    phase: int
    cycle: int = 0
    sequence: int = None

    @property
    def register(self):
        """The value of OFFSET_HI and OFFSET_LO as an unsigned 64-bit pair."""
        return sat64(self.offset) & ((1 << 64) - 1)


def ring_sample(source, t2, origin, sync_correction, follow_correction, pd_delay, asymmetry, cycle=0,
                sequence=None):
    """O = t2 - T - cS - cF - D - A, or None when C or the whole seconds are out of range.
    t2 and origin in units, pd_delay the raw PD_DELAY register (2^-8 ns), asymmetry the raw ASYM."""
    correction = sync_correction + follow_correction + signed(pd_delay, 32) * (1 << 8) + signed(asymmetry, 32)
    if abs(correction) >= SECOND:
        return None
    offset = t2 - origin - correction
    seconds, remainder = split_offset(offset)
    if abs(seconds) >= SECONDS_LIMIT:
        return None
    whole, phase = phase_of(seconds, remainder)
    return Sample(source, offset, whole, phase, cycle, sequence)


def pps_sample(nanoseconds, fraction, pps_delay, cycle=0):
    """phi_P of a pps_in capture with nanoseconds n and fraction r, less PPS_DELAY."""
    phase = (nanoseconds << 16) + fraction
    if nanoseconds >= NS_PER_SEC // 2:
        phase -= SECOND
    phase -= signed(pps_delay, 32) * UNIT
    return Sample(SOURCE_PPS, phase, 0, phase, cycle)


# -----------------------------------------------------------------------------
# Vote
# -----------------------------------------------------------------------------
@dataclass
class Vote:
    taking: tuple
    reference: int
    relative: dict
    flagged: tuple = ()
    rejected: int = None
    no_majority: bool = False
    not_voted: bool = False
    no_source: bool = False
    value: int = None

    @property
    def offset(self):
        """O_used, or None in a round without majority."""
        if self.value is None:
            return None
        return self.reference * SECOND + self.value

    @property
    def status(self):
        word = 0
        for source in self.taking:
            word |= 1 << (STATUS_TAKING + source)
        for source in self.flagged:
            word |= 1 << (STATUS_FLAGGED + source)
        if self.no_majority:
            word |= STATUS_NO_MAJORITY
        if self.not_voted:
            word |= STATUS_NOT_VOTED
        return word


def relative_values(samples, reference_source=None):
    """W_ref and the relative value r of each source taking part. The reference is ring A
    if it takes part, else ring B, unless reference_source names the ring to use."""
    if reference_source is None:
        if SOURCE_A in samples:
            reference_source = SOURCE_A
        elif SOURCE_B in samples:
            reference_source = SOURCE_B
    reference = samples[reference_source].whole if reference_source is not None else 0
    relative = {}
    for source, sample in samples.items():
        if source == SOURCE_PPS or source == reference_source:
            relative[source] = sample.phase
            continue
        difference = sample.whole - reference
        if abs(difference) > 1:
            relative[source] = RELATIVE_FAR if difference > 0 else -RELATIVE_FAR
        else:
            relative[source] = difference * SECOND + sample.phase
    return reference, relative


def disagree_on_seconds(samples, threshold):
    """Both rings take part, their W differ and B's relative value against A is beyond the threshold."""
    if SOURCE_A not in samples or SOURCE_B not in samples:
        return False
    if samples[SOURCE_A].whole == samples[SOURCE_B].whole:
        return False
    _, relative = relative_values({SOURCE_A: samples[SOURCE_A], SOURCE_B: samples[SOURCE_B]})
    return abs(relative[SOURCE_B] - relative[SOURCE_A]) > threshold


def vote_table(samples, threshold, reference_source=None):
    """2F+1 vote with F = 1 among the samples taking part; threshold in units."""
    taking = tuple(sorted(samples))
    reference, relative = relative_values(samples, reference_source)
    result = Vote(taking, reference, relative)

    def agree(first, second):
        return abs(relative[first] - relative[second]) <= threshold

    if len(taking) == 1:
        result.not_voted = True
        result.value = relative[taking[0]]
    elif len(taking) == 2:
        first, second = taking
        if agree(first, second):
            result.value = (relative[first] + relative[second]) >> 1
        else:
            result.no_majority = True
            result.flagged = taking
    elif len(taking) == 3:
        pairs = [(i, j) for n, i in enumerate(taking) for j in taking[n + 1:] if agree(i, j)]
        if not pairs:
            result.no_majority = True
            result.flagged = taking
        elif len(pairs) == 1:
            first, second = pairs[0]
            result.rejected = [s for s in taking if s not in pairs[0]][0]
            result.flagged = (result.rejected,)
            result.value = (relative[first] + relative[second]) >> 1
        else:
            result.value = sorted(relative.values())[1]
    return result


def lone_ring_vote(samples, threshold):
    """The lone ring source is rejected and the others, if any, go by the table. With none left
    the round uses no offset and is left to the round timer."""
    taking = tuple(sorted(samples))
    rejected = next(s for s in RING_SOURCES if s in samples)
    remaining = {s: v for s, v in samples.items() if s != rejected}
    if remaining:
        result = vote_table(remaining, threshold)
    else:
        result = Vote((), 0, {}, no_source=True)
    result.relative[rejected] = samples[rejected].phase
    result.taking = taking
    result.rejected = rejected
    result.flagged = (rejected,)
    return result


def vote(samples, threshold, state=FREE_RUN, both_rings=False):
    """The vote of one round in clock state `state`, with the whole-second rules of the rings.
    both_rings tells that both ring sources are enabled."""
    rings = [s for s in RING_SOURCES if s in samples]
    if both_rings and state in PPS_STATES and len(rings) == 1 and samples[rings[0]].whole != 0:
        return lone_ring_vote(samples, threshold)
    if not disagree_on_seconds(samples, threshold):
        return vote_table(samples, threshold)
    taking = tuple(sorted(samples))
    near_zero = [s for s in RING_SOURCES if samples[s].whole == 0]
    if state not in PPS_STATES or len(near_zero) != 1:
        reference, relative = relative_values(samples)
        return Vote(taking, reference, relative, flagged=taking, no_majority=True)

    # the ring within half a second of the local clock is the reference
    chosen = near_zero[0]
    rejected = SOURCE_B if chosen == SOURCE_A else SOURCE_A
    result = vote_table({s: v for s, v in samples.items() if s != rejected}, threshold, chosen)
    result.relative = relative_values(samples, chosen)[1]
    result.taking = taking
    result.rejected = rejected
    result.flagged = taking if result.no_majority else (rejected,)
    return result


def step_amount(reference, value):
    """The step of -O_used cut to whole nanoseconds: (seconds, 0 <= nanoseconds < 10^9)."""
    nanoseconds = value >> 16
    total = -reference * NS_PER_SEC - nanoseconds
    seconds = total // NS_PER_SEC
    return seconds, total - seconds * NS_PER_SEC


# -----------------------------------------------------------------------------
# Configuration
# -----------------------------------------------------------------------------
class Registers:
    """The registers the servo reads, as the host last wrote them."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.values = {offset: value for offset, (_, value) in RESET.items()}

    def write(self, offset, value, strb=0xF):
        if offset not in RESET:
            return
        mask = RESET[offset][0]
        byte_mask = 0
        for lane in range(4):
            if strb >> lane & 1:
                byte_mask |= 0xFF << (8 * lane)
        old = self.values[offset]
        self.values[offset] = (old & ~(mask & byte_mask)) | (value & mask & byte_mask)

    def __getitem__(self, offset):
        return self.values[offset]

    @property
    def enabled(self):
        return bool(self.values[SERVO_CTRL] & 1)

    def source_enabled(self, source):
        return bool(self.values[SERVO_CTRL] >> (1 + source) & 1)

    @property
    def nominal(self):
        return (self.values[PHC_ADDEND_NS] & 0xFF) << 32 | self.values[PHC_ADDEND_FRAC]

    @property
    def gm_id(self):
        return self.values[GM_ID_HI] << 32 | self.values[GM_ID_LO]

    @property
    def miss_limit(self):
        return max(MISS_LIMIT_MIN, self.values[MISS_LIMIT] & 0xFF)

    @property
    def lock_count(self):
        return max(1, self.values[LOCK_COUNT] & 0xFF)

    @property
    def holdover_cycles(self):
        return self.values[HOLDOVER_LIMIT] * 256


# -----------------------------------------------------------------------------
# PTP frames seen by a receiver
# -----------------------------------------------------------------------------
@dataclass
class PtpFrame:
    """The fields of a good PTP frame the receiver reads, with its ingress time t2 in units."""
    message_type: int
    two_step: bool
    sequence: int
    domain: int
    clock_identity: int
    correction: int
    origin: int
    t2: int = 0
    version: int = 2
    length: int = 44
    # cycle of the SFD on the pins and the lane of the Start, where a bench knows them
    stamped: int = None
    lane: int = 0


def parse_ptp(frame, t2=0):
    """PtpFrame of a frame without FCS (VLAN and HSR tags allowed), or None."""
    position = 12
    ether_type = struct.unpack(">H", frame[position:position + 2])[0]
    if ether_type == 0x8100:
        position += 4
        ether_type = struct.unpack(">H", frame[position:position + 2])[0]
    if ether_type == 0x892F:
        position += 6
        ether_type = struct.unpack(">H", frame[position:position + 2])[0]
    if ether_type != 0x88F7:
        return None
    message = frame[position + 2:]
    if len(message) < 34:
        return None
    flags = struct.unpack(">H", message[6:8])[0]
    correction = struct.unpack(">q", message[8:16])[0]
    clock_identity = struct.unpack(">Q", message[20:28])[0]
    sequence = struct.unpack(">H", message[30:32])[0]
    origin = 0
    if len(message) >= 44:
        high, low, nanoseconds = struct.unpack(">HIL", message[34:44])
        origin = timestamp_units(high << 32 | low, nanoseconds)
    return PtpFrame(message[0] & 0xF, bool(flags & TWO_STEP_FLAG), sequence, message[4], clock_identity,
                    correction, origin, t2, message[1] & 0xF, len(message))


class Receiver:
    """One ring port's receiver: the pending two-step Sync and Follow_Up matching."""

    def __init__(self, source):
        self.source = source
        self.pending = None
        self.missing = 0
        self.unmatched = 0
        self.out_of_range = 0

    def clear(self):
        self.pending = None

    def take(self, frame, registers, cycle):
        """A Sample, or None; counts as section 3.16.1 gives."""
        if (frame.version != 2 or frame.length < MESSAGE_MIN or frame.domain != registers[SERVO_DOMAIN] & 0xFF
                or frame.clock_identity != registers.gm_id):
            return None
        if frame.message_type == SYNC:
            if self.pending is not None:
                self.missing += 1
                self.pending = None
            if frame.two_step:
                self.pending = frame
                return None
            return self._sample(frame.t2, frame.origin, frame.correction, 0, registers, cycle, frame.sequence)
        if frame.message_type == FOLLOW_UP:
            if self.pending is None or self.pending.sequence != frame.sequence:
                self.unmatched += 1
                return None
            sync = self.pending
            self.pending = None
            return self._sample(sync.t2, frame.origin, sync.correction, frame.correction, registers, cycle,
                                frame.sequence)
        return None

    def _sample(self, t2, origin, sync_correction, follow_correction, registers, cycle, sequence):
        sample = ring_sample(self.source, t2, origin, sync_correction, follow_correction,
                             registers[PD_DELAY[self.source]], registers[ASYM[self.source]], cycle, sequence)
        if sample is None:
            self.out_of_range += 1
        return sample


# -----------------------------------------------------------------------------
# Servo
# -----------------------------------------------------------------------------
@dataclass
class RoundResult:
    number: int
    cycle: int
    samples: dict
    vote: Vote
    stepped: bool = False
    step: tuple = None
    integral: int = 0
    addend: int = 0
    state_before: int = FREE_RUN
    state: int = FREE_RUN
    offsets: dict = field(default_factory=dict)
    epoch: int = 0
    changes: list = field(default_factory=list)
    settled: bool = True
    cleared_integral: int = 0
    # step_made is None where a disable near the step leaves either outcome
    step_due: int = None
    step_made: bool = True

    @property
    def status(self):
        return self.vote.status | (STATUS_STEPPED if self.stepped else 0)

    @property
    def integrals(self):
        """INTEGRAL values the round may report. An unsettled round may have been taken after
        the disable cleared the integral."""
        if self.settled:
            return (self.integral,)
        return (self.integral, self.cleared_integral)


@dataclass
class StateChange:
    cycle: int
    before: int
    after: int
    cause: str
    optional: bool = False


class Servo:
    """PI servo, clock state, round timer and holdover timer of sections 3.16.3 and 3.16.4."""

    def __init__(self, registers, rounds=None, changes=None, missed=None):
        self.registers = registers
        self.counters = [0] * len(COUNTER_NAMES)
        self.rounds = rounds if rounds is not None else []
        self.changes = changes if changes is not None else []
        self.missed_cycles = missed if missed is not None else []
        self.closed = 0
        self.offsets = {}
        self.optional_steps = 0
        self.enabled_at = 0
        self.reset_state(0)
        self.enabled = False

    def reset_state(self, cycle):
        self.state = FREE_RUN
        self.integral = 0
        self.addend = self.registers.nominal
        self.lock_counter = 0
        self.missed = 0
        self.timer_start = cycle
        self.holdover_start = None
        self.last_status = 0

    # state ------------------------------------------------------------------
    def _move(self, cycle, state, cause):
        if state == self.state and cause != "step":
            return
        if state != self.state:
            self.changes.append(StateChange(cycle, self.state, state, cause))
        if state in (LOCKING,):
            self.lock_counter = 0
        if state == HOLDOVER and self.state != HOLDOVER:
            self.holdover_start = cycle
        if state == FREE_RUN:
            self.integral = 0
        self.state = state
        if state in (HOLDOVER, UNSYNCHRONIZED, FREE_RUN):
            self.addend = clamp_addend(self.registers.nominal + self.integral)

    def enable(self, cycle):
        self.reset_state(cycle)
        self.enabled = True
        self.enabled_at = cycle

    def unsettle(self, cycle, epoch):
        """Rounds closed up to USE_LIMIT cycles before a disable at cycle may not have been used:
        their state changes become optional. A step still due at the disable is dropped and not
        counted."""
        for result in reversed(self.rounds):
            if result.epoch != epoch or result.cycle < max(cycle - USE_LIMIT, self.enabled_at):
                break
            result.settled = False
            for change in result.changes:
                change.optional = True
            if result.stepped:
                self._drop_step(cycle, result)

    def _drop_step(self, cycle, result):
        due = result.step_due if result.step_due is not None else result.cycle + STEP_DELAY
        latest = due + STEP_SLACK
        # behind a round the servo may still be working on, the step comes later than its delay
        busy = [r for r in self.rounds if r.epoch == result.epoch and result.cycle - BURST_SPACING < r.cycle
                < result.cycle]
        if busy:
            latest = max(latest, result.cycle + USE_LIMIT)
        if cycle >= latest:
            return
        if cycle < due - STEP_SLACK and not busy:
            result.step_made = False
            self.counters[STEPS] -= 1
        else:
            result.step_made = None
            self.optional_steps += 1

    def disable(self, cycle):
        if self.state != FREE_RUN:
            self.changes.append(StateChange(cycle, self.state, FREE_RUN, "disabled"))
        self.enabled = False
        self.reset_state(cycle)

    def addend_in_use(self):
        if not self.enabled:
            return self.registers.nominal
        return self.addend

    # timers -----------------------------------------------------------------
    def next_timer(self):
        """Cycle of the next missed round or holdover limit, or None."""
        if not self.enabled:
            return None
        due = self.timer_start + self.registers[ROUND_PERIOD]
        if self.state == HOLDOVER:
            due = min(due, self.holdover_start + self.registers.holdover_cycles)
        return due

    def advance(self, cycle):
        """Runs the timers up to and including cycle."""
        while self.enabled:
            due = self.next_timer()
            if due is None or due > cycle:
                return
            if self.state == HOLDOVER and due == self.holdover_start + self.registers.holdover_cycles:
                self._move(due, UNSYNCHRONIZED, "holdover limit")
                continue
            self._miss(due)

    def _miss(self, cycle):
        self.missed += 1
        self.counters[MISSED_ROUNDS] += 1
        self.missed_cycles.append(cycle)
        self.timer_start = cycle
        if self.missed >= self.registers.miss_limit:
            if self.state == LOCKED:
                self._move(cycle, HOLDOVER, "missed rounds")
            elif self.state == LOCKING:
                self._move(cycle, FREE_RUN, "missed rounds")

    # rounds -----------------------------------------------------------------
    def close_round(self, cycle, samples, epoch=0, step_delay=STEP_DELAY):
        """Votes and applies one round; returns its RoundResult."""
        registers = self.registers
        self.advance(cycle)
        before = self.state
        first_change = len(self.changes)
        both_rings = all(registers.source_enabled(s) for s in RING_SOURCES)
        result_vote = vote(samples, ns_threshold(registers[VOTE_THRESHOLD]), before, both_rings)
        self.closed += 1
        result = RoundResult(self.closed, cycle, dict(samples), result_vote, state_before=before, epoch=epoch)
        for source, sample in samples.items():
            self.offsets[source] = sample.offset
        if result_vote.rejected is not None:
            self.counters[REJECT[result_vote.rejected]] += 1
        if result_vote.no_majority:
            self.counters[NO_MAJORITY] += 1
        used = result_vote.offset
        if used is not None:
            self.offsets[3] = used
            self.missed = 0
            self.timer_start = cycle
            reference = result_vote.reference
            if reference not in (-1, 0, 1) or abs(used) > ns_threshold(registers[STEP_THRESHOLD]):
                result.stepped = True
                result.step_due = cycle + step_delay
                result.step = step_amount(reference, result_vote.value)
                self.counters[STEPS] += 1
                self.addend = clamp_addend(registers.nominal + self.integral)
                self._move(cycle, LOCKING, "step")
            else:
                result.cleared_integral = sat40(-gain_product(registers[KI], used))
                self.integral = sat40(self.integral - gain_product(registers[KI], used))
                self.addend = clamp_addend(registers.nominal + self.integral - gain_product(registers[KP], used))
                self._offset_state(cycle, used)
        result.integral = self.integral
        result.addend = self.addend
        result.state = self.state
        result.offsets = dict(self.offsets)
        result.changes = self.changes[first_change:]
        self.rounds.append(result)
        return result

    def _offset_state(self, cycle, used):
        registers = self.registers
        within_lock = abs(used) <= ns_threshold(registers[LOCK_THRESHOLD])
        if self.state in (FREE_RUN, UNSYNCHRONIZED):
            self._move(cycle, LOCKING, "offset")
        elif self.state == LOCKING:
            self.lock_counter = self.lock_counter + 1 if within_lock else 0
            if self.lock_counter >= registers.lock_count:
                self._move(cycle, LOCKED, "lock count")
        elif self.state == LOCKED:
            if abs(used) > ns_threshold(registers[UNLOCK_THRESHOLD]):
                self._move(cycle, LOCKING, "unlock")
        elif self.state == HOLDOVER:
            self._move(cycle, LOCKED if within_lock else LOCKING, "offset")


# -----------------------------------------------------------------------------
# Receivers, rounds and servo from timed events
# -----------------------------------------------------------------------------
class ServoModel:
    """Events, each at a cycle, in order:
        frame(cycle, source, PtpFrame)      a good PTP frame seen by a ring receiver
        pps(cycle, nanoseconds, fraction)   a pps_in capture
        write(cycle, offset, value, strb)   a host register write
        reset(cycle)                        rst asserted
        finish(cycle)                       runs the timers up to cycle
    Rounds close in the event that closes them, or at their ROUND_WAIT when the next
    event comes later. A stepping round is applied at its close and PTP time takes the
    step step_delay cycles later. Samples and rounds that come in between wait behind
    it and are dropped when the step is taken."""

    def __init__(self, step_delay=STEP_DELAY):
        self.registers = Registers()
        self.all_rounds = []
        self.all_changes = []
        self.all_missed = []
        self.servo = Servo(self.registers, self.all_rounds, self.all_changes, self.all_missed)
        self.step_delay = step_delay
        # substitute(epoch, number, samples) may return the samples a block used in that round
        self.substitute = None
        self.own_samples = {}
        self.dropped_rounds = []
        self.stale_syncs = []
        self.lost = []
        self.resets = []
        self._clear_inputs()

    def _clear_inputs(self):
        self.receivers = [Receiver(SOURCE_A), Receiver(SOURCE_B)]
        self.open_round = None
        self.pps = None
        self.last_step = None
        self.samples = [0, 0, 0]
        self.uncertain = [0, 0, 0]
        self.range_count = 0
        self._clear_step()

    def _clear_step(self):
        self.step_due = None
        self.step_taken = None
        self.queued = []
        self.window_samples = []
        self.held = None
        self.burst = [None, None]

    # public -----------------------------------------------------------------
    @property
    def rounds(self):
        return self.all_rounds

    @property
    def changes(self):
        return self.all_changes

    def counters(self, least=False):
        """The servo counters; least leaves out the steps a disable may have dropped and the
        samples a step may have flushed before they counted."""
        values = list(self.servo.counters)
        if least:
            values[STEPS] -= self.servo.optional_steps
        for source in RING_SOURCES:
            values[FU_MISSING[source]] = self.receivers[source].missing
            values[FU_UNMATCHED[source]] = self.receivers[source].unmatched
        values[SAMPLE_RANGE] = self.range_count
        for source in range(3):
            values[SAMPLES[source]] = self.samples[source] - (self.uncertain[source] if least else 0)
        return values

    def state(self):
        return self.servo.state

    def write(self, cycle, offset, value, strb=0xF):
        self._until(cycle)
        was = self.registers.enabled
        if was and offset in (PHC_ADDEND_NS, PHC_ADDEND_FRAC):
            return
        self.registers.write(offset, value, strb)
        if not was and self.registers.enabled:
            self._drop_all()
            self.servo.enable(cycle)
        elif was and not self.registers.enabled:
            self._drop_all()
            self.servo.unsettle(cycle, len(self.resets))
            self.servo.disable(cycle)

    def reset(self, cycle):
        self._until(cycle)
        if self.servo.enabled and self.servo.state != FREE_RUN:
            self.servo.changes.append(StateChange(cycle, self.servo.state, FREE_RUN, "reset"))
        self.resets.append(cycle)
        self.registers.reset()
        self.servo = Servo(self.registers, self.all_rounds, self.all_changes, self.all_missed)
        self._clear_inputs()

    def frame(self, cycle, source, frame):
        held = self.held
        self._until(cycle, keep_held=held is not None and held.source == source)
        registers = self.registers
        if not registers.enabled or not registers.source_enabled(source):
            return None
        if frame.message_type == SYNC and self._stamped_before_step(cycle, frame):
            self.stale_syncs.append((cycle, source, frame.sequence))
            return None
        receiver = self.receivers[source]
        before = receiver.out_of_range
        sample = receiver.take(frame, registers, cycle)
        if receiver.out_of_range != before:
            self.range_count += 1
        if sample is None:
            return None

        # the ninth sample of a burst waits in the receiver, where a tenth replaces it
        if self._burst_place(cycle, sample) >= BURST_PLACES:
            if self.held is not None:
                self.lost.append(self.held)
            self.held = sample
            return sample
        self._release()
        self._take_sample(cycle, sample)
        return sample

    def pps_capture(self, cycle, nanoseconds, fraction):
        self._until(cycle, keep_held=True)
        registers = self.registers
        if not registers.enabled or not registers.source_enabled(SOURCE_PPS):
            return None
        sample = pps_sample(nanoseconds, fraction, registers[PPS_DELAY], cycle)
        self.samples[SOURCE_PPS] += 1
        if self.step_due is not None:
            self.window_samples.append((cycle, SOURCE_PPS))
        self.pps = sample
        if not registers.source_enabled(SOURCE_A) and not registers.source_enabled(SOURCE_B):
            self._close(cycle, {SOURCE_PPS: sample})
        return sample

    def finish(self, cycle):
        self._until(cycle)

    # samples ----------------------------------------------------------------
    def _stamped_before_step(self, cycle, frame):
        """A Sync seen once the step is taken but stamped with the time from before it."""
        taken = self.step_taken
        if taken is None or frame.stamped is None or cycle < taken:
            return False
        return frame.stamped < taken or (frame.stamped == taken and frame.lane != 0)

    def _burst_place(self, cycle, sample):
        """The place of a sample in its port's burst of new sequenceIds."""
        last = self.burst[sample.source]
        if last is not None and last[2] == sample.sequence:
            return 0
        run = last[1] + 1 if last is not None and cycle - last[0] < BURST_SPACING else 1
        self.burst[sample.source] = (cycle, run, sample.sequence)
        return run

    def _release(self):
        held = self.held
        if held is not None:
            self.held = None
            self._take_sample(held.cycle, held)

    def _take_sample(self, cycle, sample):
        self.samples[sample.source] += 1
        if self.step_due is not None:
            self.window_samples.append((cycle, sample.source))
        self._ring_sample(cycle, sample)

    # rounds -----------------------------------------------------------------
    def _drop_all(self):
        for receiver in self.receivers:
            receiver.clear()
        self.open_round = None
        self.pps = None
        self._clear_step()

    def _until(self, cycle, keep_held=False):
        """Closes rounds whose wait ran out and takes a step that fell due before cycle, then
        runs the timers."""
        if self.held is not None and (not keep_held or cycle - self.held.cycle >= BURST_SPACING):
            self._release()
        while True:
            wait = self.open_round["opened"] + self.registers[ROUND_WAIT] if self.open_round else None
            if wait is not None and wait < cycle and (self.step_due is None or wait < self.step_due):
                self._close_open(wait)
            elif self.step_due is not None and self.step_due <= cycle:
                self._take_step()
            else:
                break
        self.servo.advance(cycle)

    def _take_step(self):
        taken = self.step_due
        for receiver in self.receivers:
            receiver.clear()
        if self.open_round is not None:
            self.queued.append((taken, dict(self.open_round["samples"])))
        self.dropped_rounds += self.queued
        for cycle, source in self.window_samples:
            if cycle >= taken - SAMPLE_SLACK:
                self.uncertain[source] += 1
        self.open_round = None
        self.pps = None
        self._clear_step()
        self.step_taken = taken
        self.last_step = taken

    def _ring_sample(self, cycle, sample):
        registers = self.registers
        if self.open_round is not None and self.open_round["sequence"] != sample.sequence:
            self._close_open(cycle)
        if self.open_round is None:
            self.open_round = {"opened": cycle, "sequence": sample.sequence, "samples": {sample.source: sample}}
        else:
            self.open_round["samples"].setdefault(sample.source, sample)
        enabled = [s for s in RING_SOURCES if registers.source_enabled(s)]
        if all(s in self.open_round["samples"] for s in enabled):
            self._close_open(cycle)

    def _close_open(self, cycle):
        samples = dict(self.open_round["samples"])
        self.open_round = None
        pps = self.pps
        registers = self.registers
        if (pps is not None and registers.source_enabled(SOURCE_PPS) and cycle - pps.cycle <= registers[PPS_AGE]
                and (self.last_step is None or self.last_step < pps.cycle)):
            samples[SOURCE_PPS] = pps
        return self._close(cycle, samples)

    def _close(self, cycle, samples):
        # a round closed behind a stepping round waits for the step, which drops it
        if self.step_due is not None:
            self.queued.append((cycle, dict(samples)))
            return False
        key = (len(self.resets), self.servo.closed + 1)
        self.own_samples[key] = dict(samples)
        if self.substitute is not None:
            used = self.substitute(*key, samples)
            if used is not None:
                samples = used
        result = self.servo.close_round(cycle, samples, key[0], self.step_delay)
        if result.stepped:
            self.step_due = result.step_due
        return result.stepped


# -----------------------------------------------------------------------------
# Rounds fed with the samples a block used
# -----------------------------------------------------------------------------
def samples_from_registers(status, offsets):
    """Samples of the sources a round's SERVO_STATUS names, from its OFFSET registers
    (signed 64-bit values). A saturated ring offset cannot be split and gives None."""
    samples = {}
    for source in range(3):
        if not status >> (STATUS_TAKING + source) & 1:
            continue
        value = offsets[source]
        if source == SOURCE_PPS:
            samples[source] = Sample(source, value, 0, value)
            continue
        if value in (OFFSET_MAX, OFFSET_MIN):
            return None
        whole, phase = phase_of(*split_offset(value))
        samples[source] = Sample(source, value, whole, phase)
    return samples
