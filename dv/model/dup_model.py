# =============================================================================
# dup_model.py : reference model of the duplicate-discard table
# =============================================================================
"""Transaction-level model of tm_dup_table.

DupTable is the table itself, with every operation atomic. DupModel adds the
requester registers, the suppression list, the commit queue, the interlink
deferrals and the settlements, and runs operations in the order the caller
gives them.
TimedDupModel wraps DupModel for a testbench that sees only the pins: it
keeps the set of outcomes that the hidden timing (commit issue, SCRUB, the
fate of the other copy) allows and checks each observed verdict against it.
"""

import copy
import os
import re

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------
SEQ_BITS = 16
SEQ_MOD = 1 << SEQ_BITS
SEQ_HALF = SEQ_MOD // 2
WINDOW = 64
WINDOW_MASK = (1 << WINDOW) - 1

BANKS = 2
SETS = 256
WAYS = 4
STASH = 16

COARSE_CYCLES = 1 << 16
SUPPRESS_ENTRIES = 8
SUPPRESS_UNIT = 1024

PURGE_INTERVAL = 4096

GEN_BITS = 4
GEN_MOD = 1 << GEN_BITS
IL_DEFER = 4

PORT_A = 0
PORT_B = 1
PORT_IL = 2
REQUESTERS = 3

NEW = 0
DUP = 1
STALE = 2
DEFER = 3
CODE_NAMES = {NEW: "NEW", DUP: "DUP", STALE: "STALE", DEFER: "DEFER"}

PENDING = "pending"
GOOD = "good"
FAILED = "failed"


# -----------------------------------------------------------------------------
# Set indexes
# -----------------------------------------------------------------------------
# The masks are read from the generated table, which specifies the hash.
HASH_TABLE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "rtl", "include",
                          "tm_dup_hash.vh")
INDEX_BITS = 8
ADDRESS_BITS = 48


def load_hash_masks(path=HASH_TABLE):
    with open(path) as handle:
        text = re.sub(r"//[^\n]*", "", handle.read())
    banks = []
    for bank in range(BANKS):
        block = re.search(r"HASH%d_MASKS\s*=\s*\{(.*?)\};" % bank, text, re.S)
        masks = [int(word.replace("_", ""), 16) for word in re.findall(r"48'h([0-9a-fA-F_]+)", block.group(1))]
        if len(masks) != INDEX_BITS:
            raise ValueError("%s: HASH%d_MASKS holds %d masks" % (path, bank, len(masks)))
        banks.append(masks[::-1])
    return banks


HASH_MASKS = load_hash_masks()


def set_index(bank, src):
    index = 0
    for bit, mask in enumerate(HASH_MASKS[bank]):
        index |= (bin(src & mask).count("1") & 1) << bit
    return index


def _index_pair(src):
    return set_index(0, src) | set_index(1, src) << INDEX_BITS


def _index_basis():
    basis = {}
    for bit in range(ADDRESS_BITS):
        vector = _index_pair(1 << bit)
        combination = 1 << bit
        while vector:
            top = vector.bit_length() - 1
            if top not in basis:
                basis[top] = (vector, combination)
                break
            vector ^= basis[top][0]
            combination ^= basis[top][1]
    return basis


INDEX_BASIS = _index_basis()


def source_with_sets(set0, set1, src=0):
    """src with address bits flipped so that it falls into sets set0 and set1."""
    target = _index_pair(src) ^ (set0 | set1 << INDEX_BITS)
    while target:
        vector, combination = INDEX_BASIS[target.bit_length() - 1]
        target ^= vector
        src ^= combination
    return src


# -----------------------------------------------------------------------------
# Sequence arithmetic
# -----------------------------------------------------------------------------
def seq_ahead(seq, top):
    """Distance of seq ahead of top, or 0 when it is not ahead."""
    distance = (seq - top) % SEQ_MOD
    return distance if 1 <= distance < SEQ_HALF else 0


def seq_older(first, second):
    """True when first is behind second in modulo 2^16 order."""
    return seq_ahead(second, first) != 0


def classify(top, seq):
    """('ahead', d), ('window', back) or ('stale', None) for seq against top."""
    distance = seq_ahead(seq, top)
    if distance:
        return "ahead", distance
    back = (top - seq) % SEQ_MOD
    if back < WINDOW:
        return "window", back
    return "stale", None


# -----------------------------------------------------------------------------
# Table entry
# -----------------------------------------------------------------------------
class Entry:
    """One source. rx[p] bit i stands for number top - i on ring port p."""

    __slots__ = ("src", "top", "rx", "local", "last_seen")

    def __init__(self, src, top, now):
        self.src = src
        self.top = top
        self.rx = [0, 0]
        self.local = False
        self.last_seen = now

    def clone(self):
        other = Entry(self.src, self.top, self.last_seen)
        other.rx = list(self.rx)
        other.local = self.local
        return other

    def state(self):
        return (self.top, self.rx[0], self.rx[1], self.local)

    def record(self, seq, ports, now, local=False, restart=False):
        kind, value = classify(self.top, seq)
        if restart and kind == "stale":
            # skew-time rule: the window restarts at the number with only its own bits
            self.rx = [0, 0]
            self.top = seq
            kind, value = "window", 0
        if kind == "ahead":
            shift = value
            for port in range(2):
                self.rx[port] = (self.rx[port] << shift) & WINDOW_MASK if shift < WINDOW else 0
            self.top = seq
            back = 0
        elif kind == "window":
            back = value
        else:
            back = None
        if back is None:
            # a stale number does not enter the table, so it refreshes nothing
            return
        for port in ports:
            self.rx[port] |= 1 << back
        if local:
            self.local = True
        self.last_seen = max(self.last_seen, now)

    def classify(self, seq):
        """Table part of a LOOKUP: (code, back) with back None outside the window."""
        kind, value = classify(self.top, seq)
        if kind == "ahead":
            return NEW, None
        if kind == "stale":
            return STALE, None
        if (self.rx[0] | self.rx[1]) >> value & 1:
            return DUP, value
        return NEW, value


# -----------------------------------------------------------------------------
# Table: two banks of sets, stash, allocation and eviction
# -----------------------------------------------------------------------------
class DupTable:
    def __init__(self, epoch=0):
        self.epoch = epoch
        self.banks = [[[None] * WAYS for _ in range(SETS)] for _ in range(BANKS)]
        self.stash = [None] * STASH
        self.where = {}
        self.evictions = []
        self.stash_peak = 0

    def clone(self):
        other = DupTable.__new__(DupTable)
        other.epoch = self.epoch
        other.banks = [[list(row) for row in bank] for bank in self.banks]
        other.stash = list(self.stash)
        other.where = dict(self.where)
        other.evictions = list(self.evictions)
        other.stash_peak = self.stash_peak
        return other

    def coarse(self, cycle):
        return (cycle - self.epoch) // COARSE_CYCLES

    def find(self, src):
        location = self.where.get(src)
        if location is None:
            return None
        return self._slot(location)

    def _slot(self, location):
        if location[0] == "stash":
            return self.stash[location[1]]
        _, bank, index, way = location
        return self.banks[bank][index][way]

    def _place(self, location, entry):
        if location[0] == "stash":
            self.stash[location[1]] = entry
        else:
            _, bank, index, way = location
            self.banks[bank][index][way] = entry

    def replace(self, entry):
        """Store a modified copy of an entry in its own slot."""
        self._place(self.where[entry.src], entry)

    def remove(self, src):
        location = self.where.pop(src, None)
        if location is not None:
            self._place(location, None)

    def entries(self):
        return [self._slot(location) for location in self.where.values()]

    def allocate(self, src, top, now):
        """New entry for src. Returns the evicted source, or None."""
        index = [set_index(0, src), set_index(1, src)]
        rows = [self.banks[0][index[0]], self.banks[1][index[1]]]
        free = [row.count(None) for row in rows]
        entry = Entry(src, top, now)
        evicted = None
        if free[0] or free[1]:
            bank = 0 if free[0] >= free[1] else 1
            location = ("bank", bank, index[bank], rows[bank].index(None))
        elif None in self.stash:
            location = ("stash", self.stash.index(None))
        else:
            ages = [self.coarse(item.last_seen) for item in self.stash]
            slot = ages.index(min(ages))
            evicted = self.stash[slot].src
            del self.where[evicted]
            self.evictions.append((now, evicted))
            location = ("stash", slot)
        self._place(location, entry)
        self.where[src] = location
        self.stash_peak = max(self.stash_peak, STASH - self.stash.count(None))
        return evicted

    def record(self, src, seq, ports, now, local=False, restart=False):
        """COMMIT or MARK. Returns the evicted source, or None."""
        entry = self.find(src)
        evicted = None
        if entry is None:
            evicted = self.allocate(src, seq, now)
            entry = self.find(src)
        else:
            entry = entry.clone()
            self.replace(entry)
        entry.record(seq, ports, now, local, restart)
        return evicted

    def idle_units(self, entry, now):
        """Coarse units since the entry's last refresh."""
        return self.coarse(now) - self.coarse(entry.last_seen)

    def scrub(self, now, aging):
        """Invalidate every entry more than aging coarse units old."""
        if aging == 0:
            return []
        expired = [e.src for e in self.entries() if self.coarse(now) - self.coarse(e.last_seen) > aging]
        for src in expired:
            self.remove(src)
        return expired

    def occupancy(self):
        return len(self.where)


# -----------------------------------------------------------------------------
# Suppression list
# -----------------------------------------------------------------------------
class SuppressionList:
    def __init__(self):
        self.writes = []

    def clone(self):
        other = SuppressionList()
        other.writes = list(self.writes)
        return other

    def write(self, port, src, seq, now):
        self.writes.append((port, src, seq, now))
        if len(self.writes) > 4 * SUPPRESS_ENTRIES:
            self.writes = self.writes[-SUPPRESS_ENTRIES:]

    def status(self, port, src, seq, now, age, slack=0):
        """'yes', 'no' or 'maybe' for a match at cycle now.

        Only the latest eight writes are held, because a full list replaces
        its oldest entry and every entry has the same lifetime. slack widens
        the written and expired edges for a pin-level observer.
        """
        lifetime = age * SUPPRESS_UNIT
        answer = "no"
        for w_port, w_src, w_seq, written in self.writes[-SUPPRESS_ENTRIES:]:
            if (w_port, w_src, w_seq) != (port, src, seq):
                continue
            elapsed = now - written
            if slack <= elapsed < lifetime - slack:
                return "yes"
            if -slack <= elapsed < lifetime + slack:
                answer = "maybe"
        return answer


# -----------------------------------------------------------------------------
# Requester register and verdict
# -----------------------------------------------------------------------------
class Register:
    __slots__ = ("port", "src", "seq", "gen", "state", "serial", "restart", "stale")

    def __init__(self, port, src, seq, gen, serial, restart=False, stale=False):
        self.port = port
        self.src = src
        self.seq = seq
        self.gen = gen
        self.state = PENDING
        self.serial = serial
        self.restart = restart
        self.stale = stale


class Verdict:
    __slots__ = ("code", "forward", "gen", "wait_port", "wait_gen", "wait_serial")

    def __init__(self, code, forward, gen, wait=None):
        self.code = code
        self.forward = forward
        self.gen = gen
        self.wait_port = wait.port if wait else None
        self.wait_gen = wait.gen if wait else None
        self.wait_serial = wait.serial if wait else None

    def key(self):
        return (self.code, self.forward, self.wait_port, self.wait_gen)

    def __repr__(self):
        text = "%s fwd=%d gen=%d" % (CODE_NAMES[self.code], self.forward, self.gen)
        if self.code == DEFER:
            text += " wait=(%d,%d)" % (self.wait_port, self.wait_gen)
        return text


def table_outcome(entry, port, seq, idle_units=None, skew_time=0):
    """(code, forward, restart) from the table alone, before registers and suppression.

    A stale frame is never forwarded. With skew_time set, a number outside the window
    restarts it (NEW) once the entry is idle for more than skew_time + 1 coarse units."""
    if entry is None:
        return NEW, True, False
    code, back = entry.classify(seq)
    forward = True
    if back is not None and port < 2 and entry.rx[port] >> back & 1:
        forward = False
    if code == STALE:
        if skew_time and idle_units is not None and idle_units > skew_time + 1:
            return NEW, True, True
        forward = False
    return code, forward, False


# -----------------------------------------------------------------------------
# Atomic model of the whole unit
# -----------------------------------------------------------------------------
class DupModel:
    """Operations run atomically in the order they are called.

    lookup() and fate() follow the behaviour contract. A fate that is ok puts
    a COMMIT in the queue, which issue_commit() runs. settle() returns the
    settlement of a fate. A final LOOKUP (DANP's) gets no fate, and a NEW one
    records its port's path at once. The interlink's generation skips those
    of its deferrals still open, which the table settles 3 to 5 cycles after
    the deciding fate, so a caller keeps interlink LOOKUPs clear of that gap.
    """

    def __init__(self, aging=0, suppress_age=4, epoch=0, skew_time=0):
        self.aging = aging
        self.suppress_age = suppress_age
        self.skew_time = skew_time
        self.table = DupTable(epoch)
        self.suppression = SuppressionList()
        self.registers = [None] * REQUESTERS
        self.next_gen = [0] * REQUESTERS
        self.commits = []
        self.serial = 0
        self.deferred = {}
        self.settlements = []
        self.restarts = []

    def _held(self, src, seq):
        """An interlink frame waiting for ring copies of the number, or sent and not yet recorded."""
        deferred = self.deferred.get((src, seq))
        return deferred is not None and not deferred["norec"]

    def sweep(self):
        """Sweep restart: the table, the COMMITs and the suppression list are gone.

        Frames in flight still get their settlements, but nothing looked up
        before is waited on or recorded.
        """
        self.table = DupTable(self.table.epoch)
        self.suppression = SuppressionList()
        self.commits = []
        for register in self.registers:
            if register is not None:
                register.stale = True
        for deferred in self.deferred.values():
            deferred["norec"] = True

    def _matching(self, port, src, seq):
        """Registers of other requesters holding (src, seq), newest first."""
        found = []
        for other in range(REQUESTERS):
            if other == port:
                continue
            register = self.registers[other]
            if (register and register.state == PENDING and not register.stale
                    and (register.src, register.seq) == (src, seq)):
                found.append(register)
        for register in self.commits:
            if register.port != port and (register.src, register.seq) == (src, seq):
                found.append(register)
        return found

    def _outcome(self, port, src, seq, now):
        entry = self.table.find(src)
        idle = self.table.idle_units(entry, now) if entry is not None else None
        return table_outcome(entry, port, seq, idle, self.skew_time)

    def _next_il_gen(self, gen):
        """The generation after gen that no open deferral holds."""
        held = {deferred["gen"] for deferred in self.deferred.values()}
        for step in range(1, IL_DEFER + 1):
            candidate = (gen + step) % GEN_MOD
            if candidate not in held:
                return candidate
        raise AssertionError("no free interlink generation")

    def lookup(self, port, src, seq, now, final=False):
        if port == PORT_IL:
            return self._interlink_lookup(src, seq, now)
        if final:
            return self._final_lookup(port, src, seq, now)
        self.serial += 1
        code, forward, restart = self._outcome(port, src, seq, now)
        if self.suppression.status(port, src, seq, now, self.suppress_age) == "yes":
            forward = False
        if self._held(src, seq):
            # the number is taken by the pending ring copy or by the deferred interlink frame
            code, forward, restart = DUP, False, False
        wait = None
        own_good = any(r.port == port and (r.src, r.seq) == (src, seq) for r in self.commits)
        if code == NEW and own_good:
            # a good copy on this port whose COMMIT is still queued
            code, forward = DUP, False
        if code == NEW:
            matches = self._matching(port, src, seq)
            if any(r.state == GOOD for r in matches):
                code = DUP
            elif matches:
                code = DEFER
                wait = min(matches, key=lambda r: r.port)
        gen = self.next_gen[port]
        self.next_gen[port] = (gen + 1) % GEN_MOD
        self.registers[port] = Register(port, src, seq, gen, self.serial, restart and code == NEW,
                                        stale=code == STALE)
        return Verdict(code, forward, gen, wait)

    def _final_lookup(self, port, src, seq, now):
        """Ring LOOKUP final at issue: NEW records the port's path at once, as its COMMIT would."""
        self.serial += 1
        code, forward, restart = self._outcome(port, src, seq, now)
        if self.suppression.status(port, src, seq, now, self.suppress_age) == "yes":
            forward = False
        if self._held(src, seq):
            code, forward, restart = DUP, False, False
        wait = None
        own_good = any(r.port == port and (r.src, r.seq) == (src, seq) for r in self.commits)
        if code == NEW and own_good:
            code, forward = DUP, False
        if code == NEW:
            matches = self._matching(port, src, seq)
            if any(r.state == GOOD for r in matches):
                code = DUP
            elif matches:
                code = DEFER
                wait = min(matches, key=lambda r: r.port)
        gen = self.next_gen[port]
        self.next_gen[port] = (gen + 1) % GEN_MOD
        self.registers[port] = None
        if code == NEW:
            if restart:
                self.restarts.append(port)
            self.table.record(src, seq, [port], now, restart=restart)
        return Verdict(code, forward, gen, wait)

    def _interlink_lookup(self, src, seq, now):
        """Interlink LOOKUP: its frame is final, so NEW records both paths at once (as MARK)."""
        self.serial += 1
        code, _, restart = self._outcome(PORT_IL, src, seq, now)
        gen = self.next_gen[PORT_IL]
        self.next_gen[PORT_IL] = self._next_il_gen(gen)
        register = Register(PORT_IL, src, seq, gen, self.serial)
        register.state = GOOD
        wait = None
        if code == NEW and self._held(src, seq):
            code = DUP
        if code == NEW:
            good = any(r.port != PORT_IL and (r.src, r.seq) == (src, seq) for r in self.commits)
            pending = [r for r in self.registers[:PORT_IL]
                       if r is not None and r.state == PENDING and not r.stale
                       and (r.src, r.seq) == (src, seq)]
            if good:
                code = DUP
            elif pending:
                code = DEFER
                wait = register
                self.deferred[(src, seq)] = {"gen": gen, "waiting": {r.port for r in pending},
                                             "restart": restart, "norec": False}
        if code == NEW:
            if restart:
                self.restarts.append(PORT_IL)
            self.table.record(src, seq, [PORT_A, PORT_B], now, local=True, restart=restart)
        self.registers[PORT_IL] = register
        return Verdict(code, code == NEW, gen, wait)

    def fate(self, port, ok, now):
        register = self.registers[port]
        assert register is not None and register.state == PENDING, "fate without a pending lookup"
        if ok:
            register.state = GOOD
            # a frame judged stale is neither committed nor waited on
            if not register.stale:
                self.commits.append(register)
        else:
            register.state = FAILED
            self.suppression.write(port, register.src, register.seq, now)
        self._settle_interlink(register, ok, now)
        return (port, register.gen, bool(ok))

    def _settle_interlink(self, register, ok, now):
        """A deferred interlink frame: dropped at the first good fate, sent when every copy failed."""
        key = (register.src, register.seq)
        deferred = self.deferred.get(key)
        if deferred is None or register.port not in deferred["waiting"]:
            return
        if ok:
            del self.deferred[key]
            self.settlements.append((PORT_IL, deferred["gen"], True))
            return
        deferred["waiting"].discard(register.port)
        if not deferred["waiting"]:
            del self.deferred[key]
            self.settlements.append((PORT_IL, deferred["gen"], False))
            if deferred["norec"]:
                return
            if deferred["restart"]:
                self.restarts.append(PORT_IL)
            self.table.record(register.src, register.seq, [PORT_A, PORT_B], now, local=True,
                              restart=deferred["restart"])

    def issue_commit(self, now):
        if not self.commits:
            return None
        register = self.commits.pop(0)
        if register.restart:
            self.restarts.append(register.port)
        return self.table.record(register.src, register.seq, [register.port], now, restart=register.restart)

    def drain_commits(self, now):
        evicted = []
        while self.commits:
            source = self.issue_commit(now)
            if source is not None:
                evicted.append(source)
        return evicted

    def mark(self, src, seq, now):
        return self.table.record(src, seq, [PORT_A, PORT_B], now, local=True)

    def scrub(self, now):
        return self.table.scrub(now, self.aging)


# -----------------------------------------------------------------------------
# Pin-level model with timing ambiguity
# -----------------------------------------------------------------------------
class LookupRecord:
    """One accepted LOOKUP as the testbench sees it."""

    def __init__(self, port, src, seq, rise, accept):
        self.port = port
        self.src = src
        self.seq = seq
        self.rise = rise
        self.accept = accept
        self.verdict_cycle = None
        self.observed = None
        self.gen = None
        self.fate_cycle = None
        self.ok = None
        self.settle_cycle = None
        self.settle_ok = None
        self.options = None
        self.waits = []
        self.deferred_on = None
        self.defer_gen_check = None
        self.tag = None
        self.restart = False

    def __repr__(self):
        return "%s src=%012x seq=%d" % ("ABI"[self.port], self.src, self.seq)


class PendingCommit:
    __slots__ = ("record", "fate_cycle", "deadline")

    def __init__(self, record, fate_cycle, deadline):
        self.record = record
        self.fate_cycle = fate_cycle
        self.deadline = deadline


class TimedEntry:
    """Entry whose contents may have several values after an uncertain SCRUB."""

    __slots__ = ("src", "states", "last_seen")

    def __init__(self, src, last_seen):
        self.src = src
        self.states = []
        self.last_seen = last_seen


class TimedDupModel:
    """Model driven by what a testbench sees at the pins.

    The hidden events are the issue of each COMMIT, the SCRUB walk and the
    latencies between a fate and its effects. The model applies a COMMIT for
    certain once commit_latency + 2 x (commits queued ahead) cycles have passed
    after its fate and evaluates a LOOKUP against every prefix of the COMMITs
    still in doubt. Aging is in doubt between the contract's two bounds.
    """

    def __init__(self, aging=0, suppress_age=4, epoch=0, commit_latency=8,
                 fate_slack=4, keep_low=None, gone_high=None, skew_time=0):
        self.skew_time = skew_time
        self.aging = aging
        self.suppress_age = suppress_age
        self.commit_latency = commit_latency
        self.fate_slack = fate_slack
        self.keep_low = keep_low
        self.gone_high = gone_high
        self.reset(epoch)

    # reset and bounds
    def reset(self, epoch):
        self.table = DupTable(epoch)
        self.contents = {}
        self.suppression = SuppressionList()
        self.registers = [None] * REQUESTERS
        self.good = []
        self.pending = []
        self.evictions = 0
        self.last_purge = epoch

    def keep_cycles(self):
        """An entry refreshed fewer cycles ago than this is never aged out."""
        if self.keep_low is not None:
            return self.keep_low
        return max(self.aging - 1, 0) * COARSE_CYCLES

    def gone_cycles(self):
        """An entry not refreshed for this many cycles must be gone."""
        if self.gone_high is not None:
            return self.gone_high
        return (self.aging + 2) * COARSE_CYCLES

    def age_status(self, last_seen, now):
        if self.aging == 0:
            return "present"
        age = now - last_seen
        if age < self.keep_cycles() - self.commit_latency:
            return "present"
        if age > self.gone_cycles() + self.commit_latency:
            return "absent"
        return "either"

    # commits
    def _apply(self, table, contents, register, fate_cycle, ports=None, local=False):
        src = register.src
        seq = register.seq
        restart = bool(getattr(register, "restart", False))
        ports = [register.port] if ports is None else ports
        timed = contents.get(src)
        status = self.age_status(timed.last_seen, fate_cycle) if timed else "absent"
        if timed is not None and status == "absent":
            table.remove(src)
            del contents[src]
            timed = None
        evicted = None
        if timed is None:
            evicted = table.record(src, seq, ports, fate_cycle, local, restart)
            if evicted is not None:
                contents.pop(evicted, None)
            timed = TimedEntry(src, fate_cycle)
            fresh = Entry(src, seq, fate_cycle)
            fresh.record(seq, ports, fate_cycle, local)
            timed.states = [fresh]
            contents[src] = timed
            return evicted
        table.record(src, seq, ports, fate_cycle, local, restart)
        states = []
        for state in timed.states:
            updated = state.clone()
            updated.record(seq, ports, fate_cycle, local, restart)
            states.append(updated)
        if status == "either":
            fresh = Entry(src, seq, fate_cycle)
            fresh.record(seq, ports, fate_cycle, local)
            states.append(fresh)
        unique = {}
        for state in states:
            unique.setdefault(state.state(), state)
        replacement = TimedEntry(src, max(timed.last_seen, fate_cycle))
        replacement.states = list(unique.values())
        contents[src] = replacement
        return evicted

    def purge(self, now):
        """Free the slots of entries that aging must have removed by now."""
        self.last_purge = now
        if self.aging == 0:
            return
        for src, timed in list(self.contents.items()):
            if self.age_status(timed.last_seen, now) == "absent":
                self.table.remove(src)
                del self.contents[src]

    def settle_commits(self, now):
        """Apply every COMMIT that must have issued before cycle now."""
        if now - self.last_purge >= PURGE_INTERVAL:
            self.purge(now)
        while self.pending and self.pending[0].deadline < now:
            commit = self.pending.pop(0)
            if self._apply(self.table, self.contents, commit.record, commit.fate_cycle) is not None:
                self.evictions += 1
            self.good = [r for r in self.good if r is not commit.record]

    def flush(self):
        self.settle_commits(float("inf"))

    # operations seen at the pins
    def on_mark(self, src, seq, now):
        self.settle_commits(now)
        marker = LookupRecord(None, src, seq, now, now)
        if self._apply(self.table, self.contents, marker, now, ports=[PORT_A, PORT_B], local=True) is not None:
            self.evictions += 1

    def on_fate(self, record, ok, now):
        record.fate_cycle = now
        record.ok = bool(ok)
        if ok:
            self.good.append(record)
            deadline = now + self.commit_latency + 2 * len(self.pending)
            self.pending.append(PendingCommit(record, now, deadline))
        else:
            self.suppression.write(record.port, record.src, record.seq, now)

    def on_lookup(self, record):
        """Table, suppression and register options for a LOOKUP accepted now."""
        now = record.accept
        self.settle_commits(now)
        doubtful = [c for c in self.pending if c.fate_cycle < now]
        table_options = set()
        for count in range(len(doubtful) + 1):
            if count == 0:
                contents = self.contents
            else:
                table = self.table.clone()
                contents = dict(self.contents)
                for commit in doubtful[:count]:
                    self._apply(table, contents, commit.record, commit.fate_cycle)
            committed = {id(c.record) for c in doubtful[:count]}
            timed = contents.get(record.src)
            entries = []
            if timed is None:
                entries = [None]
            else:
                status = self.age_status(timed.last_seen, now)
                if status != "absent":
                    entries.extend(timed.states)
                if status != "present":
                    entries.append(None)
            good_here = [r for r in self.good if id(r) not in committed]
            for entry in entries:
                idle = None
                if entry is not None:
                    idle = self.table.coarse(now) - self.table.coarse(entry.last_seen)
                code, forward, restart = table_outcome(entry, record.port, record.seq, idle, self.skew_time)
                if restart:
                    record.restart = True
                table_options.add((code, forward, self._register_effect(record, code, good_here)))

        suppressed = self.suppression.status(record.port, record.src, record.seq, now,
                                             self.suppress_age, self.fate_slack)
        options = set()
        for code, forward, effect in table_options:
            forwards = [forward]
            if suppressed == "yes":
                forwards = [False]
            elif suppressed == "maybe":
                forwards = [forward, False]
            for value in forwards:
                options.add((code, value, effect))
        record.options = options
        if getattr(record, "final", False):
            # a final LOOKUP holds no register and records its own path when new
            self.registers[record.port] = None
            self._apply_final(record, now)
        else:
            self.registers[record.port] = record

    def _apply_final(self, record, now):
        """Record a final LOOKUP's number on its port in every entry state where it is new."""
        src = record.src
        timed = self.contents.get(src)
        status = self.age_status(timed.last_seen, now) if timed else "absent"
        states = []
        if timed is not None and status != "absent":
            states.extend(timed.states)
        if status != "present":
            states.append(None)
        updated = []
        wrote = False
        for state in states:
            idle = None
            if state is not None:
                idle = self.table.coarse(now) - self.table.coarse(state.last_seen)
            code, _, restart = table_outcome(state, record.port, record.seq, idle, self.skew_time)
            if code != NEW:
                if state is not None:
                    updated.append(state)
                continue
            wrote = True
            fresh = state.clone() if state is not None else Entry(src, record.seq, now)
            fresh.record(record.seq, [record.port], now, restart=restart)
            updated.append(fresh)
        if not wrote:
            return
        if timed is not None and status == "absent":
            self.table.remove(src)
            del self.contents[src]
            timed = None
        evicted = self.table.record(src, record.seq, [record.port], now)
        if evicted is not None:
            self.evictions += 1
            self.contents.pop(evicted, None)
        unique = {}
        for state in updated:
            unique.setdefault(state.state(), state)
        replacement = TimedEntry(src, now if timed is None else max(timed.last_seen, now))
        replacement.states = list(unique.values())
        self.contents[src] = replacement

    def _register_effect(self, record, code, good_here):
        """None, 'dup' or the record a DEFER would wait on."""
        if code != NEW:
            return None
        key = (record.src, record.seq)
        for other in good_here:
            if other.port == record.port and (other.src, other.seq) == key and other.accept < record.accept:
                return "own"
        for other in good_here:
            if other.port != record.port and (other.src, other.seq) == key and other.accept < record.accept:
                return "dup"
        waiting = None
        for port in range(REQUESTERS):
            if port == record.port:
                continue
            other = self.registers[port]
            if other is None or (other.src, other.seq) != key:
                continue
            if other.fate_cycle is None or other.fate_cycle >= record.accept:
                waiting = other if waiting is None else waiting
        return waiting

    def allowed(self, record, now):
        """Set of (code, forward, wait record) that a verdict at cycle now may carry."""
        allowed = set()
        for code, forward, effect in record.options:
            if effect is None:
                allowed.add((code, forward, None))
            elif effect == "dup":
                allowed.add((DUP, forward, None))
            elif effect == "own":
                allowed.add((DUP, False, None))
            else:
                other = effect
                if other.fate_cycle is None or other.fate_cycle >= now:
                    allowed.add((DEFER, forward, other))
                else:
                    allowed.add((DEFER, forward, other))
                    allowed.add((DUP if other.ok else NEW, forward, None))
        return allowed
