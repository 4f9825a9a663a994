# =============================================================================
# dup_bench.py : cycle driver, monitor and scoreboard for tm_dup_table
# =============================================================================
"""Pin-level bench of tm_dup_table that plays tm_fwd.

The bench knows nothing of the simulator. Each cycle the caller asks drive()
for the input values, applies them, lets the design settle and hands the
outputs to sample(). Checks collect messages in errors.
"""

import collections

import dup_model as dm

VERDICT_LIMIT = 14
SETTLE_LIMIT = 64
SWEEP_MIN = 256
SWEEP_MAX = 4096
ISSUE_SPACING = 2
HANG_LIMIT = 1000


# -----------------------------------------------------------------------------
# Traffic items
# -----------------------------------------------------------------------------
class Frame:
    """One ring frame as tm_fwd sees it: a LOOKUP and a fate."""

    def __init__(self, port, src, seq, ok=True, at=0, after_init=None, fate_at=None,
                 fate_delay=1, tag=None, bogus=False, final=False):
        self.port = port
        self.src = src
        self.seq = seq % dm.SEQ_MOD
        self.ok = ok
        self.at = at
        self.after_init = after_init
        self.fate_at = fate_at
        self.fate_delay = fate_delay
        self.tag = tag
        self.bogus = bogus
        self.final = final
        self.record = None


class Mark:
    def __init__(self, src, seq, at=0, tag=None):
        self.src = src
        self.seq = seq % dm.SEQ_MOD
        self.at = at
        self.tag = tag
        self.accept = None


class Requester:
    def __init__(self, port):
        self.port = port
        self.queue = collections.deque()
        self.state = "idle"
        self.frame = None
        self.record = None
        self.rise = None
        self.last_fate = -1
        self.fate_cycle = None
        self.late_flagged = False

    def clear(self):
        self.queue.clear()
        self.state = "idle"
        self.frame = None
        self.record = None
        self.fate_cycle = None
        self.late_flagged = False


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------
class DupBench:
    def __init__(self, name, aging=0, suppress_age=4, e2e=True, keep_low=None, gone_high=None):
        self.name = name
        self.aging = aging
        self.suppress_age = suppress_age
        self.e2e = e2e
        self.exclude_tags = set()
        self.model = dm.TimedDupModel(aging=aging, suppress_age=suppress_age,
                                      keep_low=keep_low, gone_high=gone_high)
        self.requesters = [Requester(port) for port in range(dm.REQUESTERS)]
        self.marks = collections.deque()
        self.mark_current = None
        self.resets = [(0, 8)]
        self.errors = []
        self.log = []
        self.cycle = -1
        self.in_reset = False
        self.reset_start = 0
        self.reset_release = None
        self.init_cycle = None
        self.last_issue = None
        self.evict_pulses = 0
        self.epochs = []
        self.records = []
        self.mark_log = []
        self.fates_now = []
        self.unsettled = []
        self.stats = collections.Counter()
        self.drive_state = None
        self.directed = []
        self.expect_no_eviction = False
        self.abort = False

    # traffic
    def lookup(self, port, src, seq, **options):
        frame = Frame(port, src, seq, **options)
        self.requesters[port].queue.append(frame)
        return frame

    def mark(self, src, seq, at=0, tag=None):
        item = Mark(src, seq, at, tag)
        self.marks.append(item)
        return item

    def reset(self, at, length=4):
        self.resets.append((at, at + length))

    def error(self, text):
        if len(self.errors) < 200:
            self.errors.append("cycle %d: %s" % (self.cycle, text))

    # idle detection for fast-forward
    def busy(self):
        if any(r.state != "idle" for r in self.requesters) or self.mark_current or self.unsettled:
            return True
        return self.in_reset or self.init_cycle is None

    def next_event(self):
        """Earliest cycle at which the bench will drive anything, or None."""
        times = []
        for requester in self.requesters:
            if requester.queue:
                frame = requester.queue[0]
                if frame.after_init is not None:
                    return self.cycle + 1
                times.append(frame.at)
        if self.marks:
            times.append(self.marks[0].at)
        for start, _ in self.resets:
            if start > self.cycle:
                times.append(start)
        return min(times) if times else None

    def finished(self):
        pending = any(r.queue or r.state != "idle" for r in self.requesters)
        future_reset = any(start > self.cycle for start, _ in self.resets)
        return not (pending or self.marks or self.mark_current or self.unsettled or future_reset)

    # -------------------------------------------------------------------------
    # Drive one cycle
    # -------------------------------------------------------------------------
    def drive(self, cycle, init_done):
        self.cycle = cycle
        values = {
            "rst": 0,
            "lk_valid": [0] * dm.REQUESTERS,
            "lk_src": [0] * dm.REQUESTERS,
            "lk_seq": [0] * dm.REQUESTERS,
            "lk_final": [0, 0, 1],
            "fate_valid": [0] * dm.REQUESTERS,
            "fate_ok": [0] * dm.REQUESTERS,
            "mk_valid": 0,
            "mk_src": 0,
            "mk_seq": 0,
        }
        self.fates_now = []
        for start, end in self.resets:
            if start <= cycle < end:
                values["rst"] = 1
                if not self.in_reset:
                    self._enter_reset(cycle)
                self.drive_state = values
                return values
        if self.in_reset:
            self.in_reset = False
            self.reset_release = cycle
            self.init_cycle = None
            self.model.reset(cycle)
        if self.init_cycle is None and self.reset_release is not None and not init_done \
                and cycle - self.reset_release > SWEEP_MAX:
            self.error("init_done still low %d cycles after reset" % (cycle - self.reset_release))
            self.abort = True
        if init_done and self.init_cycle is None and self.reset_release is not None:
            self.init_cycle = cycle
            sweep = cycle - self.reset_release
            if sweep < SWEEP_MIN or sweep > SWEEP_MAX:
                self.error("init_done %d cycles after reset, expected %d to %d" % (sweep, SWEEP_MIN, SWEEP_MAX))

        for requester in self.requesters:
            port = requester.port
            if requester.state == "fate" and requester.fate_cycle == cycle:
                values["fate_valid"][port] = 1
                values["fate_ok"][port] = int(requester.frame.ok)
                self.fates_now.append(requester.record)
                requester.last_fate = cycle
                requester.state = "idle"
                requester.frame = None
            if requester.state == "idle" and requester.queue and cycle >= requester.last_fate:
                frame = requester.queue[0]
                if frame.after_init is not None:
                    ready = self.init_cycle is not None and cycle >= self.init_cycle + frame.after_init
                else:
                    ready = cycle >= frame.at
                if ready:
                    requester.queue.popleft()
                    requester.frame = frame
                    requester.state = "request"
                    requester.rise = cycle
                    requester.late_flagged = False
            if requester.state == "request":
                values["lk_valid"][port] = 1
                values["lk_src"][port] = requester.frame.src
                values["lk_seq"][port] = requester.frame.seq
                values["lk_final"][port] = int(port == dm.PORT_IL or requester.frame.final)

        if self.mark_current is None and self.marks and cycle >= self.marks[0].at:
            self.mark_current = self.marks.popleft()
        if self.mark_current is not None:
            values["mk_valid"] = 1
            values["mk_src"] = self.mark_current.src
            values["mk_seq"] = self.mark_current.seq
        self.drive_state = values
        return values

    def _enter_reset(self, cycle):
        self.in_reset = True
        self.reset_start = cycle
        if self.records or self.mark_log:
            self.epochs.append((self.records, self.mark_log, False))
        self.records = []
        self.mark_log = []
        for requester in self.requesters:
            requester.state = "idle"
            requester.frame = None
            requester.record = None
            requester.fate_cycle = None
            requester.last_fate = -1
        self.mark_current = None
        self.unsettled = []
        self.last_issue = None

    # -------------------------------------------------------------------------
    # Sample one cycle
    # -------------------------------------------------------------------------
    def sample(self, cycle, out):
        drive = self.drive_state
        if drive["rst"] or self.reset_release is None:
            # outputs are registered, so the first reset cycle still shows old state
            if drive["rst"] and cycle > self.reset_start:
                self._check_quiet(out, "in reset", init=True)
            return
        if out["ev_evict"]:
            self.evict_pulses += 1
        if not out["init_done"]:
            if self.init_cycle is not None:
                self.error("init_done fell without a reset")
            self._check_quiet(out, "before init_done", init=False)
            return

        self._verdicts(cycle, out)
        self._acceptances(cycle, out)
        for record in self.fates_now:
            self.model.on_fate(record, record.frame.ok, cycle)
            self.unsettled.append(record)
        self._settlements(cycle, out)
        self._overdue(cycle)

    def _check_quiet(self, out, when, init):
        if any(out["lk_ready"][p] and self.drive_state["lk_valid"][p] for p in range(dm.REQUESTERS)):
            self.error("LOOKUP accepted %s" % when)
        if out["mk_ready"] and self.drive_state["mk_valid"]:
            self.error("MARK accepted %s" % when)
        if any(out["vd_valid"]):
            self.error("vd_valid %s" % when)
        if out["settle_valid"]:
            self.error("settle_valid %s" % when)
        if init and out["init_done"]:
            self.error("init_done high %s" % when)

    # verdicts
    def _verdicts(self, cycle, out):
        for port in range(dm.REQUESTERS):
            if not out["vd_valid"][port]:
                continue
            requester = self.requesters[port]
            if requester.state != "verdict":
                self.error("vd_valid[%d] with no accepted LOOKUP" % port)
                continue
            record = requester.record
            record.verdict_cycle = cycle
            observed = (out["vd_code"][port], bool(out["vd_forward"][port]),
                        out["vd_wait_port"][port], out["vd_wait_gen"][port])
            record.observed = observed
            record.gen = out["vd_gen"][port]
            self.stats[dm.CODE_NAMES[observed[0]]] += 1
            start = max(record.rise, self.init_cycle)
            if cycle - start > VERDICT_LIMIT:
                self.error("%r verdict %d cycles after request" % (record, cycle - start))
            self._check_gen(record)
            self._check_verdict(record, cycle)
            frame = requester.frame
            if frame.final:
                # no fate follows, and the next request comes in the next cycle at the earliest
                record.ok = True
                record.fate_cycle = cycle
                requester.state = "idle"
                requester.frame = None
                requester.last_fate = cycle + 1
                continue
            requester.state = "fate"
            fate = cycle + max(1, frame.fate_delay)
            if frame.fate_at is not None:
                fate = max(cycle + 1, frame.fate_at)
            requester.fate_cycle = fate

    def _check_gen(self, record):
        for other in self.unsettled:
            if other.port == record.port and other.gen == record.gen:
                self.error("%r generation %d reused while that generation is unsettled" % (record, record.gen))
        for other in self.records[-40:]:
            if other is record or other.port == record.port or other.deferred_on is None:
                continue
            waited = other.deferred_on
            if waited.port == record.port and waited.gen == record.gen and waited.settle_cycle is None:
                self.error("%r generation %d reused while a DEFER waits on it" % (record, record.gen))
        for waiter in record.waits:
            expected = waiter.defer_gen_check
            if expected is not None and expected != record.gen:
                self.error("%r DEFER names generation %d, the frame it waits on has %d"
                           % (waiter, expected, record.gen))

    def _check_verdict(self, record, cycle):
        code, forward, wait_port, wait_gen = record.observed
        allowed = self.model.allowed(record, cycle)
        for a_code, a_forward, a_wait in allowed:
            if (a_code, a_forward) != (code, forward):
                continue
            if a_code == dm.DEFER:
                if wait_port != a_wait.port:
                    continue
                if a_wait.gen is not None and wait_gen != a_wait.gen:
                    continue
                record.deferred_on = a_wait
                a_wait.waits.append(record)
                if a_wait.gen is None:
                    record.defer_gen_check = wait_gen
                if a_wait.settle_cycle is not None:
                    self.error("%r DEFER on %r issued after its settlement" % (record, a_wait))
            return
        text = ", ".join(self._describe(*item) for item in sorted(allowed, key=lambda i: (i[0], i[1])))
        observed = self._describe(code, forward, (wait_port, wait_gen) if code == dm.DEFER else None)
        self.error("%r issued %d verdict %s, allowed %s" % (record, record.accept, observed, text))

    @staticmethod
    def _describe(code, forward, wait):
        text = "%s/fwd%d" % (dm.CODE_NAMES[code], int(forward))
        if code == dm.DEFER and wait is not None:
            if isinstance(wait, tuple):
                text += "(%d,%d)" % wait
            else:
                text += "(%d,%s)" % (wait.port, wait.gen)
        return text

    # acceptances
    def _acceptances(self, cycle, out):
        drive = self.drive_state
        accepted = [p for p in range(dm.REQUESTERS) if drive["lk_valid"][p] and out["lk_ready"][p]]
        mark = drive["mk_valid"] and out["mk_ready"]
        count = len(accepted) + (1 if mark else 0)
        if count == 0:
            return
        if count > 1:
            self.error("%d operations accepted in one cycle" % count)
        if self.last_issue is not None and cycle - self.last_issue < ISSUE_SPACING:
            self.error("issue %d cycles after the previous one" % (cycle - self.last_issue))
        self.last_issue = cycle

        for port in accepted:
            requester = self.requesters[port]
            frame = requester.frame
            for other in (dm.PORT_A, dm.PORT_B):
                if other == port or not drive["lk_valid"][other] or other in accepted:
                    continue
                if drive["lk_src"][other] == frame.src and dm.seq_older(drive["lk_seq"][other], frame.seq):
                    self.error("port %d served seq %d before port %d's older seq %d of the same source"
                               % (port, frame.seq, other, drive["lk_seq"][other]))
            record = dm.LookupRecord(port, frame.src, frame.seq, requester.rise, cycle)
            record.frame = frame
            record.tag = frame.tag
            record.final = frame.final
            frame.record = record
            requester.record = record
            requester.state = "verdict"
            self.model.on_lookup(record)
            self.records.append(record)
        if mark:
            item = self.mark_current
            item.accept = cycle
            self.model.on_mark(item.src, item.seq, cycle)
            self.mark_log.append(item)
            self.mark_current = None

    # settlements
    def _settlements(self, cycle, out):
        if not out["settle_valid"]:
            return
        port = out["settle_port"]
        gen = out["settle_gen"]
        match = None
        for record in self.unsettled:
            if record.port == port and record.gen == gen:
                match = record
                break
        if match is None:
            self.error("settlement (%d,%d) matches no fate" % (port, gen))
            return
        self.unsettled.remove(match)
        match.settle_cycle = cycle
        match.settle_ok = bool(out["settle_ok"])
        if match.settle_ok != match.ok:
            self.error("%r settled ok=%d, its fate was ok=%d" % (match, match.settle_ok, match.ok))
        for waiter in match.waits:
            if waiter.verdict_cycle is None or waiter.verdict_cycle >= cycle:
                self.error("%r DEFER not strictly before the settlement of %r" % (waiter, match))

    def _overdue(self, cycle):
        for requester in self.requesters:
            if requester.state in ("request", "verdict") and not requester.late_flagged:
                start = max(requester.rise, self.init_cycle)
                if cycle - start > VERDICT_LIMIT:
                    requester.late_flagged = True
                    self.error("port %d: no verdict %d cycles after the request (%s)"
                               % (requester.port, cycle - start, requester.state))
            if requester.state in ("request", "verdict") and cycle - max(requester.rise, self.init_cycle) > HANG_LIMIT:
                self.error("port %d: no verdict after %d cycles, run stopped" % (requester.port, HANG_LIMIT))
                self.abort = True
        for record in self.unsettled:
            if cycle - record.fate_cycle > SETTLE_LIMIT and not getattr(record, "settle_late", False):
                record.settle_late = True
                self.error("%r: no settlement %d cycles after its fate" % (record, cycle - record.fate_cycle))
            if cycle - record.fate_cycle > HANG_LIMIT:
                self.error("no settlement after %d cycles, run stopped" % HANG_LIMIT)
                self.abort = True

    # -------------------------------------------------------------------------
    # End of test
    # -------------------------------------------------------------------------
    def finish(self):
        self.model.flush()
        if self.evict_pulses != self.model.evictions:
            self.error("ev_evict pulsed %d times, the model evicted %d" % (self.evict_pulses, self.model.evictions))
        for record in self.unsettled:
            self.error("%r never settled" % record)
        if self.expect_no_eviction and self.evict_pulses:
            self.error("ev_evict pulsed %d times with no more than 1,024 sources" % self.evict_pulses)
        for name, frame, predicate in self.directed:
            record = frame.record
            if record is None or record.observed is None:
                self.error("directed check '%s': frame %012x/%d got no verdict" % (name, frame.src, frame.seq))
            elif not predicate(record):
                self.error("directed check '%s': %r got %s" % (name, record, self._describe(
                    record.observed[0], record.observed[1], record.observed[2:])))
        epochs = self.epochs + [(self.records, self.mark_log, True)]
        for records, marks, last in epochs:
            self._scoreboard(records, marks, exact=last and self.e2e)
        return self.errors

    def delivered(self, record):
        if record.observed is None or not record.ok:
            return 0
        code = record.observed[0]
        if code == dm.NEW:
            return 1
        if code == dm.DEFER and record.deferred_on is not None:
            return 0 if record.deferred_on.settle_ok in (True, None) else 1
        return 0

    def _scoreboard(self, records, marks, exact):
        pairs = collections.defaultdict(list)
        by_source = collections.defaultdict(list)
        for record in records:
            if record.frame.bogus or record.tag in self.exclude_tags:
                continue
            pairs[(record.src, record.seq)].append(record)
            by_source[record.src].append(record)
        marked = {}
        for item in marks:
            key = (item.src, item.seq)
            marked[key] = min(marked.get(key, item.accept), item.accept)
        self.stats["pairs"] += len(pairs)
        for key, copies in pairs.items():
            count = sum(self.delivered(record) for record in copies)
            self.stats["delivered"] += count
            if key in marked:
                late = [r for r in copies if r.accept > marked[key] and self.delivered(r)]
                if late:
                    self.error("pair %012x/%d sent by the node was delivered back" % key)
                continue
            if count > 1:
                self.error("pair %012x/%d delivered %d times" % (key[0], key[1], count))
            if not exact or count == 1:
                continue
            window = [r for r in copies if r.ok and self._in_window(r, by_source[r.src])]
            if window:
                self.error("pair %012x/%d intact within the window on %s but not delivered"
                           % (key[0], key[1], "".join("AB"[r.port] for r in window)))

    @staticmethod
    def _in_window(record, source_records):
        for other in source_records:
            if 64 <= (other.seq - record.seq) % dm.SEQ_MOD < dm.SEQ_HALF and other.rise < record.rise:
                return False
        return True
