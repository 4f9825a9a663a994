# =============================================================================
# servo_ref.py : servo reference for the unit bench
# =============================================================================
"""Receivers, rounds, vote, PI and clock state of the servo, written from the
interface specification (sections 3.16 and 4.15) with Python integers.

Time is kept in cycles as the bench reports it: a sample arrives in the cycle
its frame ends and a PPS sample in the cycle of its capture. The bench keeps
every timed rule (round wait, PPS age, round period, holdover) far from its
boundary, so the few cycles of the unit's own pipeline never decide an
outcome."""

K = 10**9 << 16
HALF = K // 2
NS = 10**9
M64 = (1 << 64) - 1

FREE_RUN, LOCKING, LOCKED, HOLDOVER, UNSYNC = range(5)
STATE_NAMES = ("FREE_RUN", "LOCKING", "LOCKED", "HOLDOVER", "UNSYNC")
GATE_CODE = {LOCKED: 1, HOLDOVER: 2, UNSYNC: 3}

A, B, P = 0, 1, 2

# A step drops the pending Syncs, the open round and the PPS sample when the
# reference closes the stepping round. The unit does so at its step request,
# some 35 cycles after the end of the frame that closed that round, and a
# sample that ends in between is counted and then dropped; the bench sends
# nothing that ends within 50 cycles of that frame. A Sync whose first beat
# comes no later than STAMP_WINDOW cycles after a step request, or that is in
# progress at it, and a PPS capture no later than PPS_WINDOW cycles after it,
# carry the time from before the step and are dropped without a count. Those
# two rules take cycles counted from simulation time, as the bench reports
# them with each frame and capture.
STAMP_WINDOW = 8
PPS_WINDOW = 4

COUNTERS = ("SAMPLES_A", "SAMPLES_B", "SAMPLES_PPS", "FU_MISSING_A", "FU_MISSING_B",
            "FU_UNMATCHED_A", "FU_UNMATCHED_B", "STEPS", "REJECT_A", "REJECT_B", "REJECT_PPS",
            "NO_MAJORITY", "MISSED_ROUNDS", "SAMPLE_RANGE")

RESET = {
    "SERVO_CTRL": 0, "GM_ID_HI": 0, "GM_ID_LO": 0, "SERVO_DOMAIN": 0, "KP": 0, "KI": 0,
    "STEP_THRESHOLD": 0x000F4240, "LOCK_THRESHOLD": 0x64, "UNLOCK_THRESHOLD": 0x3E8,
    "VOTE_THRESHOLD": 0x3E8, "LOCK_COUNT": 4, "MISS_LIMIT": 3, "ROUND_WAIT": 0x0004C4B4,
    "ROUND_PERIOD": 0x1BF08EB0, "HOLDOVER_LIMIT": 0x045D964B, "PPS_DELAY": 0, "PPS_AGE": 0x12A05F20,
}

ADDRESS = {
    "SERVO_CTRL": 0x800, "SERVO_STATE": 0x804, "SERVO_STATUS": 0x808, "GM_ID_HI": 0x810,
    "GM_ID_LO": 0x814, "SERVO_DOMAIN": 0x818, "KP": 0x820, "KI": 0x824, "STEP_THRESHOLD": 0x828,
    "LOCK_THRESHOLD": 0x82C, "UNLOCK_THRESHOLD": 0x830, "VOTE_THRESHOLD": 0x834, "LOCK_COUNT": 0x838,
    "MISS_LIMIT": 0x83C, "ROUND_WAIT": 0x840, "ROUND_PERIOD": 0x844, "HOLDOVER_LIMIT": 0x848,
    "PPS_DELAY": 0x84C, "PPS_AGE": 0x850, "SERVO_ADDEND_HI": 0x880, "SERVO_ADDEND_LO": 0x884,
    "INTEGRAL_HI": 0x888, "INTEGRAL_LO": 0x88C, "ROUND_COUNT": 0x890,
}

WIDTH = {"SERVO_CTRL": 4, "GM_ID_HI": 32, "GM_ID_LO": 32, "SERVO_DOMAIN": 8, "KP": 22, "KI": 22,
         "STEP_THRESHOLD": 30, "LOCK_THRESHOLD": 30, "UNLOCK_THRESHOLD": 30, "VOTE_THRESHOLD": 30,
         "LOCK_COUNT": 8, "MISS_LIMIT": 8, "ROUND_WAIT": 32, "ROUND_PERIOD": 32, "HOLDOVER_LIMIT": 32,
         "PPS_DELAY": 32, "PPS_AGE": 32}


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def sat(value, bits):
    low, high = -(1 << (bits - 1)), (1 << (bits - 1)) - 1
    return min(max(value, low), high)


def clamp40(value):
    return min(max(value, 0), (1 << 40) - 1)


def gain(register, offset):
    """X * K = floor(M x X / 2^S)."""
    mantissa = signed(register & 0xFFFF, 16)
    shift = (register >> 16) & 0x3F
    return (mantissa * offset) >> shift


def time_units(sec, ns, frac=0):
    return ((sec * NS + ns) << 16) + frac


class ServoRef:
    def __init__(self, nominal=(3 << 32) | 0x33333333):
        self.nominal = nominal
        self.reset(0)

    # -- configuration -------------------------------------------------------
    def reset(self, cycle):
        self.reg = dict(RESET)
        self.counters = {name: 0 for name in COUNTERS}
        self.state = FREE_RUN
        self.transitions = []
        self.integral = 0
        self.integral_report = 0
        self.pi_addend = 0
        self.steps = []
        self.status = 0
        self.offsets = [0, 0, 0, 0]
        self.round_count = 0
        self.pending = [None, None]
        self.round = None
        self.pps_sample = None
        self.pps_due = False
        self.pd_delay = [0, 0]
        self.asym = [0, 0]
        self.restart = cycle
        self.missed = 0
        self.lock_count = 0
        self.hold_start = None
        self.rounds = []
        self.step_requests = []

    def write(self, name, value, cycle):
        self.advance(cycle)
        value &= (1 << WIDTH[name]) - 1
        if name == "MISS_LIMIT":
            value = max(value, 2)
        was_enabled = self.enabled
        self.reg[name] = value
        if name == "SERVO_CTRL":
            if was_enabled and not self.enabled:
                self.set_state(FREE_RUN)
                self.integral = 0
            if not was_enabled and self.enabled:
                self.restart = cycle
                self.missed = 0
                self.integral = 0
            if not self.enabled:
                self.flush()
            for port in (A, B):
                if not self.source_enabled(port):
                    self.pending[port] = None
            if not self.source_enabled(P):
                self.pps_sample = None

    @property
    def enabled(self):
        return bool(self.reg["SERVO_CTRL"] & 1)

    def source_enabled(self, source):
        return self.enabled and bool(self.reg["SERVO_CTRL"] >> (source + 1) & 1)

    def drop_due_step(self):
        """SERVO_CTRL bit 0 cleared while the last round's step is due: the
        round stays reported, the step is neither made nor counted."""
        state, changes, addend = self.step_undo
        self.steps.pop()
        self.counters["STEPS"] -= 1
        self.state = state
        del self.transitions[changes:]
        self.pi_addend = addend

    def step_request(self, cycle):
        """srv_step_valid seen in cycle (simulation-time count)."""
        self.step_requests.append(cycle)

    def stamp_before_step(self, first, last):
        """A frame with its first beat in cycle first and its last in cycle last."""
        return any(first - STAMP_WINDOW <= step <= last for step in self.step_requests)

    def pps_before_step(self, capture):
        return any(step <= capture <= step + PPS_WINDOW for step in self.step_requests)

    def flush(self):
        self.pending = [None, None]
        self.round = None
        self.pps_sample = None
        self.pps_due = False

    def set_state(self, new):
        if new != self.state:
            self.transitions.append((STATE_NAMES[self.state], STATE_NAMES[new]))
            self.state = new

    def addend(self):
        """srv_addend while the servo is enabled."""
        if self.state == FREE_RUN:
            return self.nominal
        if self.state in (LOCKING, LOCKED):
            return self.pi_addend
        return clamp40(self.nominal + self.integral)

    def gate_code(self):
        return GATE_CODE.get(self.state, 0)

    # -- receivers ------------------------------------------------------------
    def frame(self, port, fields, cycle, span=None):
        """A frame that ended on port in cycle; fields as the bench built it,
        span its first and last beat in cycles from simulation time."""
        self.advance(cycle)
        if not self.source_enabled(port):
            return
        if not fields["good"] or not fields["ptp"] or fields["version"] != 2:
            return
        if fields["length"] < 44 or fields["bytes"] < 44:
            return
        if fields["domain"] != self.reg["SERVO_DOMAIN"]:
            return
        if fields["gm"] != (self.reg["GM_ID_HI"] << 32 | self.reg["GM_ID_LO"]):
            return
        kind = fields["type"]
        name = "AB"[port]
        if kind == 0 and span is not None and self.stamp_before_step(*span):
            return
        if kind == 0 and fields["two_step"]:
            if self.pending[port] is not None:
                self.counters["FU_MISSING_" + name] += 1
            self.pending[port] = (fields["seq"], fields["corr"], fields["t2"])
        elif kind == 0:
            if self.pending[port] is not None:
                self.counters["FU_MISSING_" + name] += 1
                self.pending[port] = None
            self.sample(port, fields["seq"], fields["t2"], fields["origin"], fields["corr"], 0, cycle)
        elif kind == 8:
            pending = self.pending[port]
            if pending is not None and pending[0] == fields["seq"]:
                self.pending[port] = None
                self.sample(port, fields["seq"], pending[2], fields["origin"], pending[1], fields["corr"],
                            cycle)
            else:
                self.counters["FU_UNMATCHED_" + name] += 1

    def sample(self, port, seq, t2, origin, corr_sync, corr_follow, cycle):
        total = corr_sync + corr_follow + (self.pd_delay[port] << 8) + self.asym[port]
        if abs(total) >= K:
            self.counters["SAMPLE_RANGE"] += 1
            return
        offset = time_units(*t2) - time_units(origin[0], origin[1]) - total
        whole, rest = divmod(offset, K)
        if not -(1 << 31) <= whole < (1 << 31):
            self.counters["SAMPLE_RANGE"] += 1
            return
        if rest < HALF:
            phase, whole_near = rest, whole
        else:
            phase, whole_near = rest - K, whole + 1
        self.counters["SAMPLES_" + "AB"[port]] += 1
        self.ring_sample(port, seq, whole_near, phase, offset, cycle)

    def pps(self, time_value, cycle, capture=None):
        """A capture in cycle; capture is that cycle from simulation time."""
        self.advance(cycle)
        if not self.source_enabled(P):
            return
        if capture is not None and self.pps_before_step(capture):
            return
        ns = (time_value >> 16) & 0xFFFFFFFF
        frac = time_value & 0xFFFF
        phase = (ns << 16) + frac
        if ns >= NS // 2:
            phase -= K
        phase -= signed(self.reg["PPS_DELAY"], 32) << 16
        self.counters["SAMPLES_PPS"] += 1
        self.pps_sample = (phase, cycle)
        if not self.source_enabled(A) and not self.source_enabled(B):
            self.close(cycle, pps_only=True)

    # -- rounds ---------------------------------------------------------------
    def ring_sample(self, port, seq, whole, phase, offset, cycle):
        """A round closes once every enabled ring port has given its sample of
        the sequenceId; a port's first sample of the round is the one kept."""
        entry = (whole, phase, offset)
        if self.round is not None and self.round["seq"] != seq:
            self.close(cycle)
        if self.round is None:
            self.round = {"seq": seq, "opened": cycle, "members": {}}
        self.round["members"].setdefault(port, entry)
        if all(p in self.round["members"] for p in (A, B) if self.source_enabled(p)):
            self.close(cycle)

    def pps_part(self, cycle):
        if self.pps_sample is None or not self.source_enabled(P):
            return None
        phase, captured = self.pps_sample
        if cycle - captured > self.reg["PPS_AGE"]:
            return None
        return phase

    def close(self, cycle, pps_only=False):
        members = {} if pps_only else dict(self.round["members"])
        if not pps_only:
            self.round = None
        values = {}
        for port, (whole, phase, offset) in members.items():
            values[port] = (whole, phase, offset)
        pps_phase = self.pps_part(cycle)
        self.vote(values, pps_phase, cycle)

    def vote(self, ring, pps_phase, cycle):
        state = self.state
        part = sorted(ring) + ([P] if pps_phase is not None else [])
        whole_ref = ring[A][0] if A in ring else (ring[B][0] if B in ring else 0)
        rel = {}
        for port, (whole, phase, _) in ring.items():
            if port == A or A not in ring:
                rel[port] = phase
            else:
                delta = whole - whole_ref
                rel[port] = delta * K + phase if abs(delta) <= 1 else (1 << 62) * (1 if delta > 0 else -1)
        if pps_phase is not None:
            rel[P] = pps_phase
        limit = self.reg["VOTE_THRESHOLD"] << 16

        def agree(x, y):
            return abs(rel[x] - rel[y]) <= limit

        flagged = []
        rejected = []
        no_majority = False
        used = None
        voters = list(part)
        whole_split = False
        prefix = ""
        # A and B apart in whole seconds and not agreeing: only the local clock settles it
        if A in ring and B in ring and ring[A][0] != ring[B][0] and not agree(A, B):
            zero = [port for port in (A, B) if ring[port][0] == 0]
            if state in (LOCKED, HOLDOVER) and len(zero) == 1:
                keep = zero[0]
                rejected = [B if keep == A else A]
                self.counters["REJECT_" + "AB"[rejected[0]]] += 1
                whole_ref = 0
                rel[keep] = ring[keep][1]
                voters = [keep] + ([P] if pps_phase is not None else [])
                prefix = "tie_" + "ab"[keep] + "_"
            else:
                whole_split = True
        # a lone ring source off the local second is rejected in LOCKED and HOLDOVER
        # while both ring sources are enabled; the PPS alone, if any, carries the round
        elif len(ring) == 1 and state in (LOCKED, HOLDOVER) and self.source_enabled(A) and \
                self.source_enabled(B):
            lone = next(iter(ring))
            if ring[lone][0] != 0:
                rejected = [lone]
                self.counters["REJECT_" + "AB"[lone]] += 1
                whole_ref = 0
                voters = [P] if pps_phase is not None else []
                prefix = "lone_"
        outcome = "one"
        if whole_split:
            no_majority, flagged, outcome = True, list(part), "whole_split"
        elif not voters:
            outcome = "none"
        elif len(voters) == 1:
            used = rel[voters[0]]
        elif len(voters) == 2:
            if agree(*voters):
                used = (rel[voters[0]] + rel[voters[1]]) // 2
                outcome = "two_agree"
            else:
                no_majority, flagged, outcome = True, list(part), "two_split"
        elif len(voters) == 3:
            pairs = [(x, y) for x, y in ((A, B), (A, P), (B, P)) if agree(x, y)]
            if not pairs:
                no_majority, flagged, outcome = True, list(part), "three_split"
            elif len(pairs) == 1:
                x, y = pairs[0]
                third = ({A, B, P} - {x, y}).pop()
                flagged = [third]
                used = (rel[x] + rel[y]) // 2
                outcome = "three_reject"
                self.counters["REJECT_" + ("A", "B", "PPS")[third]] += 1
            else:
                used = sorted(rel.values())[1]
                outcome = "three_median"
        outcome = prefix + outcome
        flagged = sorted(set(flagged) | set(rejected))
        if no_majority:
            self.counters["NO_MAJORITY"] += 1
        stepped = False
        offset_used = None
        if used is not None:
            offset_used = whole_ref * K + used
            stepped = self.servo(whole_ref, used, offset_used, cycle)
        # report
        status = sum(1 << s for s in part) | sum(1 << (4 + s) for s in flagged)
        status |= (no_majority << 8) | ((len(voters) == 1) << 9) | (stepped << 10)
        self.status = status
        for port, (_, _, offset) in ring.items():
            self.offsets[port] = sat(offset, 64)
        if pps_phase is not None:
            self.offsets[P] = pps_phase
        if offset_used is not None:
            self.offsets[3] = sat(offset_used, 64)
        self.integral_report = self.integral
        self.round_count += 1
        self.rounds.append({"part": part, "outcome": outcome, "stepped": stepped, "flagged": flagged,
                            "rejected": rejected, "used": offset_used, "state": state})

    # -- servo and state --------------------------------------------------------
    def servo(self, whole_ref, used, offset, cycle):
        self.restart = cycle
        self.missed = 0
        if whole_ref not in (-1, 0, 1) or abs(offset) > self.reg["STEP_THRESHOLD"] << 16:
            ns_total = -(used >> 16)
            sec = -whole_ref
            while ns_total < 0:
                ns_total += NS
                sec -= 1
            while ns_total >= NS:
                ns_total -= NS
                sec += 1
            self.step_undo = (self.state, len(self.transitions), self.pi_addend)
            self.steps.append((sec & 0xFFFFFFFF, ns_total))
            self.pi_addend = clamp40(self.nominal + self.integral)
            self.counters["STEPS"] += 1
            self.flush()
            self.lock_count = 0
            self.set_state(LOCKING)
            return True
        self.integral = sat(self.integral - gain(self.reg["KI"], offset), 40)
        self.pi_addend = clamp40(self.nominal + self.integral - gain(self.reg["KP"], offset))
        magnitude = abs(offset)
        lock = magnitude <= self.reg["LOCK_THRESHOLD"] << 16
        unlock = magnitude > self.reg["UNLOCK_THRESHOLD"] << 16
        if self.state == LOCKING:
            if lock:
                self.lock_count += 1
                if self.lock_count >= max(self.reg["LOCK_COUNT"], 1):
                    self.set_state(LOCKED)
            else:
                self.lock_count = 0
        elif self.state == LOCKED:
            if unlock:
                self.lock_count = 0
                self.set_state(LOCKING)
        elif self.state == HOLDOVER:
            if lock:
                self.set_state(LOCKED)
            else:
                self.lock_count = 0
                self.set_state(LOCKING)
        else:
            self.lock_count = 0
            self.set_state(LOCKING)
        return False

    def advance(self, cycle):
        """Timed rules up to cycle: round wait, missed rounds, holdover limit."""
        while True:
            due = []
            if self.round is not None:
                due.append((self.round["opened"] + self.reg["ROUND_WAIT"], "wait"))
            if self.enabled:
                due.append((self.restart + max(self.reg["ROUND_PERIOD"], 1), "missed"))
            if self.enabled and self.state == HOLDOVER:
                due.append((self.hold_start + (self.reg["HOLDOVER_LIMIT"] << 8), "holdover"))
            due = [item for item in due if item[0] <= cycle]
            if not due:
                return
            when, kind = min(due)
            if kind == "wait":
                self.close(when)
            elif kind == "missed":
                self.restart = when
                self.missed += 1
                self.counters["MISSED_ROUNDS"] += 1
                if self.missed >= max(self.reg["MISS_LIMIT"], 2):
                    if self.state == LOCKED:
                        self.set_state(HOLDOVER)
                        self.hold_start = when
                    elif self.state == LOCKING:
                        self.integral = 0
                        self.set_state(FREE_RUN)
            else:
                self.set_state(UNSYNC)
