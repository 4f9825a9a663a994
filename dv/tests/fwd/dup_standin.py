# =============================================================================
# dup_standin.py : transaction-level duplicate table for the tm_fwd testbench
# =============================================================================
"""Verdicts, commits, marks and settlements of the duplicate table, computed
from its behaviour contract (the duplicate-table datasheet, sections 4 and 6).
Operations take effect in issue order. A final ring LOOKUP (DANP) records a
new number at once and holds no pending register. Up to four interlink
deferrals are open at once, and each is settled by the fates of the ring
copies it waits for, in whatever order they come."""

import random

import fwd_model as fm

WINDOW = 64
GEN_MOD = 16
SUPPRESS_ENTRIES = 8
IL_DEFER = 4


class Entry:
    def __init__(self, top):
        self.top = top
        self.rx = [0, 0]  # bit i stands for number top - i
        self.local = False


class InFlight:
    def __init__(self, src, seq, gen):
        self.src = src
        self.seq = seq
        self.gen = gen
        self.state = "pending"


class DupStandIn:
    def __init__(self, seed=0):
        self.rng = random.Random(seed)
        self.table = {}
        self.inflight = [None, None, None]
        self.gen = [0, 0, 0]
        self.suppress = []
        self.settle_queue = []
        self.settled = {}  # (port, gen) -> ok, once broadcast
        self.log = []
        # open interlink deferrals: key, generation and the ring ports still pending
        self.il_defers = []
        # a directed test may defer this share of interlink LOOKUPs without ring
        # copies and settle them itself (forced_settle)
        self.force_defer = 0.0
        self.swept = False

    def il_open(self):
        return len(self.il_defers)

    def held_by_interlink(self, src, seq):
        return any(d["key"] == (src, seq) for d in self.il_defers)

    def sweep(self):
        """Mode-change sweep: entries and suppression cleared, frames in flight keep their
        registers, so they are still settled but never recorded."""
        self.table = {}
        self.suppress = []
        self.swept = True
        for reg in self.inflight:
            if reg is not None:
                reg.swept = True
        for defer in self.il_defers:
            defer["swept"] = True

    # -------------------------------------------------------------------------
    # sequence arithmetic
    # -------------------------------------------------------------------------
    @staticmethod
    def position(entry, seq):
        ahead = (seq - entry.top) & 0xFFFF
        if 1 <= ahead <= 32767:
            return "ahead", ahead
        back = (entry.top - seq) & 0xFFFF
        if back < WINDOW:
            return "window", back
        return "stale", None

    # -------------------------------------------------------------------------
    # operations
    # -------------------------------------------------------------------------
    def lookup(self, port, src, seq, final=False):
        if port == 2:
            return self.il_lookup(src, seq)
        if final:
            return self.final_lookup(port, src, seq)
        entry = self.table.get(src)
        forward = True
        if entry is None:
            code = fm.VD_NEW
        else:
            where, back = self.position(entry, seq)
            if where == "ahead":
                code = fm.VD_NEW
            elif where == "window":
                bits = (entry.rx[0] | entry.rx[1]) >> back & 1
                code = fm.VD_DUP if bits else fm.VD_NEW
                if port < 2 and (entry.rx[port] >> back) & 1:
                    forward = False
            else:
                code = fm.VD_STALE
                forward = False
        wait = (0, 0)
        if code == fm.VD_NEW:
            for other in range(3):
                reg = self.inflight[other]
                if other == port or reg is None or (reg.src, reg.seq) != (src, seq):
                    continue
                if reg.state == "pending":
                    code = fm.VD_DEFER
                    wait = (other, reg.gen)
                elif reg.state == "good":
                    code = fm.VD_DUP
        if (port, src, seq) in self.suppress:
            forward = False
        # a number held by an open interlink deferral is taken either way
        if self.held_by_interlink(src, seq):
            code, forward, wait = fm.VD_DUP, False, (0, 0)
        gen = self.gen[port]
        self.gen[port] = (gen + 1) % GEN_MOD
        self.settled.pop((port, gen), None)
        self.inflight[port] = InFlight(src, seq, gen)
        verdict = {"code": code, "forward": int(forward), "gen": gen, "wait_port": wait[0], "wait_gen": wait[1]}
        self.log.append(("lookup", port, src, seq, dict(verdict)))
        return verdict

    def final_lookup(self, port, src, seq):
        """A LOOKUP final at issue: judged as a ring LOOKUP, a new number recorded on the port's path."""
        entry = self.table.get(src)
        code = fm.VD_NEW
        forward = True
        if entry is not None:
            where, back = self.position(entry, seq)
            if where == "window":
                code = fm.VD_DUP if ((entry.rx[0] | entry.rx[1]) >> back) & 1 else fm.VD_NEW
                if (entry.rx[port] >> back) & 1:
                    forward = False
            elif where == "stale":
                code, forward = fm.VD_STALE, False
        if code == fm.VD_NEW:
            for other in range(2):
                reg = self.inflight[other]
                if other != port and reg is not None and reg.state == "good" and (reg.src, reg.seq) == (src, seq):
                    code = fm.VD_DUP
        if self.held_by_interlink(src, seq):
            code, forward = fm.VD_DUP, False
        if code == fm.VD_NEW:
            self.commit(port, src, seq)
        gen = self.gen[port]
        self.gen[port] = (gen + 1) % GEN_MOD
        verdict = {"code": code, "forward": int(forward), "gen": gen, "wait_port": 0, "wait_gen": 0}
        self.log.append(("final", port, src, seq, dict(verdict)))
        return verdict

    def commit(self, port, src, seq, both=False):
        entry = self.table.get(src)
        if entry is None:
            entry = Entry(seq)
            self.table[src] = entry
            where, back = "window", 0
        else:
            where, back = self.position(entry, seq)
        if where == "ahead":
            shift = back
            for lane in (0, 1):
                entry.rx[lane] = (entry.rx[lane] << shift) & ((1 << WINDOW) - 1) if shift < WINDOW else 0
            entry.top = seq
            back = 0
        if where != "stale":
            lanes = (0, 1) if both else (port,)
            for lane in lanes:
                entry.rx[lane] |= 1 << back
        if both:
            entry.local = True

    def mark(self, src, seq):
        self.log.append(("mark", src, seq))
        self.commit(None, src, seq, both=True)

    def il_lookup(self, src, seq):
        """Interlink LOOKUP: final at issue, NEW records the number on both paths."""
        entry = self.table.get(src)
        code = fm.VD_NEW
        if entry is not None:
            where, back = self.position(entry, seq)
            if where == "window":
                code = fm.VD_DUP if ((entry.rx[0] | entry.rx[1]) >> back) & 1 else fm.VD_NEW
            elif where == "stale":
                code = fm.VD_STALE
        gen = self.gen[2]
        self.gen[2] = (gen + 1) % GEN_MOD
        wait = (0, 0)
        if code == fm.VD_NEW and self.held_by_interlink(src, seq):
            code = fm.VD_DUP
        if code == fm.VD_NEW and len(self.il_defers) < IL_DEFER and self.rng.random() < self.force_defer:
            code = fm.VD_DEFER
            wait = (2, gen)
            self.il_defers.append({"key": (src, seq), "gen": gen, "ports": set(), "forced": True})
        elif code == fm.VD_NEW:
            pending = [p for p in (0, 1) if self.inflight[p] is not None and self.inflight[p].state == "pending"
                       and (self.inflight[p].src, self.inflight[p].seq) == (src, seq)]
            good = [p for p in (0, 1) if self.inflight[p] is not None and self.inflight[p].state == "good"
                    and (self.inflight[p].src, self.inflight[p].seq) == (src, seq)]
            if good:
                code = fm.VD_DUP
            elif pending:
                code = fm.VD_DEFER
                wait = (2, gen)
                self.il_defers.append({"key": (src, seq), "gen": gen, "ports": set(pending)})
            else:
                self.commit(None, src, seq, both=True)
        verdict = {"code": code, "forward": int(code == fm.VD_NEW), "gen": gen, "wait_port": wait[0],
                   "wait_gen": wait[1]}
        self.log.append(("lookup", 2, src, seq, dict(verdict)))
        return verdict

    def fate(self, port, ok, cycle=0):
        reg = self.inflight[port]
        assert reg is not None and reg.state == "pending", "fate for port %d without a pending lookup" % port
        self.log.append(("fate", port, reg.src, reg.seq, ok))
        if ok:
            # the commit becomes visible to every later-issued operation at once
            if not getattr(reg, "swept", False):
                self.commit(port, reg.src, reg.seq)
            reg.state = "good"
        else:
            reg.state = "failed"
            self.suppress.append((port, reg.src, reg.seq))
            if len(self.suppress) > SUPPRESS_ENTRIES:
                self.suppress.pop(0)
        self.settle_queue.append((port, reg.gen, int(ok), cycle))
        # an interlink frame deferred on this copy is settled by the first good
        # fate, or sent once every copy it waited for has failed
        for defer in list(self.il_defers):
            if port not in defer["ports"] or defer["key"] != (reg.src, reg.seq):
                continue
            defer["ports"].discard(port)
            if ok or not defer["ports"]:
                self.settle_il(defer, ok, cycle + 2)

    def settle_il(self, defer, ok, due):
        """Settlement of an interlink deferral; a failed one records the number on both paths."""
        if not ok and not defer.get("swept"):
            self.commit(None, defer["key"][0], defer["key"][1], both=True)
        self.il_defers.remove(defer)
        self.settle_queue.append((2, defer["gen"], int(ok), due))

    def forced_settle(self, gen, ok, cycle):
        """Settle a forced deferral by its generation (directed tests)."""
        defer = next(d for d in self.il_defers if d["gen"] == gen and d.get("forced"))
        self.settle_il(defer, ok, cycle)

    def resolve(self, verdict):
        """A deferred ring verdict whose settlement has already gone out is returned resolved."""
        if verdict["code"] != fm.VD_DEFER or verdict["wait_port"] == 2:
            return verdict
        key = (verdict["wait_port"], verdict["wait_gen"])
        if key in self.settled:
            verdict = dict(verdict)
            verdict["code"] = fm.VD_DUP if self.settled[key] else fm.VD_NEW
            verdict["wait_port"] = verdict["wait_gen"] = 0
        return verdict
