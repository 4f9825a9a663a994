# =============================================================================
# bench_selfcheck.py : the bench against a behavioural stand-in and its faults
# =============================================================================
"""Run with pytest. FakeDupTable follows the behaviour contract at the pins
with a fixed pipeline, so that every scenario can run without the simulator.
Each fault in FAULTS must make at least one scenario report errors, which
shows that the checks can fail."""

import collections
import sys
import os

import pytest

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))
sys.path.insert(0, os.path.dirname(__file__))

import dup_model as dm  # noqa: E402
import dup_scenarios as sc  # noqa: E402

PIPELINE = 6
SWEEP = 300


# -----------------------------------------------------------------------------
# Stand-in
# -----------------------------------------------------------------------------
class FakeDupTable:
    def __init__(self, fault=None):
        self.fault = fault
        self.cfg_aging = 0
        self.cfg_suppress_age = 4
        self.reset_state(0)

    def reset_state(self, now):
        self.model = dm.DupModel(self.cfg_aging, self.cfg_suppress_age, epoch=now)
        self.sweep = 0
        self.init_done = 0
        self.last_issue = -10
        self.rr = 0
        self.verdicts = []
        self.settles = collections.deque()
        self.settled = set()
        self.commit_ready = []
        self.evict_next = 0

    def step(self, now, inputs):
        out = {
            "init_done": self.init_done,
            "lk_ready": [0] * dm.REQUESTERS,
            "mk_ready": 0,
            "ev_evict": self.evict_next,
            "settle_valid": 0,
            "vd_valid": [0] * dm.REQUESTERS,
            "vd_code": [0] * dm.REQUESTERS,
            "vd_forward": [0] * dm.REQUESTERS,
            "vd_gen": [0] * dm.REQUESTERS,
            "vd_wait_port": [0] * dm.REQUESTERS,
            "vd_wait_gen": [0] * dm.REQUESTERS,
        }
        self.evict_next = 0
        if inputs["rst"]:
            self.reset_state(now)
            out["init_done"] = 0
            out["ev_evict"] = 0
            return out
        if not self.init_done:
            self.sweep += 1
            if self.sweep >= SWEEP:
                self.init_done = 1
            if self.fault == "early_ready" and inputs["lk_valid"][0]:
                out["lk_ready"][0] = 1
            return out

        # settlement broadcast
        if self.settles:
            port, gen, ok = self.settles.popleft()
            out.update(settle_valid=1, settle_port=port, settle_gen=gen, settle_ok=int(ok))
            self.settled.add((port, gen))
            if self.fault == "double_settle":
                self.settles.appendleft((port, gen, ok))
                self.fault = None

        # verdicts due now
        for due, port, verdict in [v for v in self.verdicts if v[0] == now]:
            self.verdicts.remove((due, port, verdict))
            code = verdict.code
            if code == dm.DEFER and (verdict.wait_port, verdict.wait_gen) in self.settled \
                    and self.fault != "defer_after_settle":
                register = [r for r in self.history if r.port == verdict.wait_port and r.gen == verdict.wait_gen][-1]
                code = dm.DUP if register.state == dm.GOOD or register in self.model.commits else dm.NEW
            if self.fault == "no_defer" and code == dm.DEFER:
                code = dm.NEW
            out["vd_valid"][port] = 1
            out["vd_code"][port] = code
            out["vd_forward"][port] = 1 if self.fault == "forward_always" else int(verdict.forward)
            out["vd_gen"][port] = verdict.gen
            out["vd_wait_port"][port] = verdict.wait_port or 0
            out["vd_wait_gen"][port] = verdict.wait_gen or 0

        # fates, which belong to the frames issued before this cycle
        for port in range(dm.REQUESTERS):
            if inputs["fate_valid"][port]:
                settle = self.model.fate(port, inputs["fate_ok"][port], now)
                self.settles.append(settle)
                if inputs["fate_ok"][port]:
                    self.commit_ready.append(now + 1)
                    if self.fault == "lookup_writes":
                        self.commit_ready.pop()
                        self.model.commits.pop()

        # issue
        spacing = 1 if self.fault == "back_to_back" else 2
        if now - self.last_issue >= spacing:
            if self.commit_ready and self.commit_ready[0] <= now:
                self.commit_ready.pop(0)
                evicted = self.model.issue_commit(now)
                if evicted is not None and self.fault != "evict_silent":
                    self.evict_next = 1
                self.last_issue = now
            else:
                self._arbitrate(now, inputs, out)

        if self.model.aging and now % 1024 == 0:
            self.model.scrub(now)
        return out

    def _arbitrate(self, now, inputs, out):
        requests = [p for p in range(dm.REQUESTERS) if inputs["lk_valid"][p]]
        if inputs["mk_valid"]:
            requests.append(3)
        if not requests:
            return
        order = sorted(requests, key=lambda r: (r - self.rr) % 4)
        pick = order[0]
        if self.fault != "no_older_first" and inputs["lk_valid"][0] and inputs["lk_valid"][1] \
                and inputs["lk_src"][0] == inputs["lk_src"][1] and pick in (0, 1):
            if dm.seq_older(inputs["lk_seq"][1], inputs["lk_seq"][0]):
                pick = 1
            elif dm.seq_older(inputs["lk_seq"][0], inputs["lk_seq"][1]):
                pick = 0
        self.rr = (pick + 1) % 4
        self.last_issue = now
        if pick == 3:
            out["mk_ready"] = 1
            if self.model.mark(inputs["mk_src"], inputs["mk_seq"], now) is not None:
                if self.fault != "evict_silent":
                    self.evict_next = 1
            return
        out["lk_ready"][pick] = 1
        src = inputs["lk_src"][pick]
        seq = inputs["lk_seq"][pick]
        final = pick < dm.PORT_IL and bool(inputs["lk_final"][pick])
        kept = self.model.table.clone() if final and self.fault == "final_no_record" else None
        verdict = self.model.lookup(pick, src, seq, now, final=final)
        if kept is not None:
            self.model.table = kept
        self.settled.discard((pick, verdict.gen))
        if self.fault == "lookup_writes":
            self.model.table.record(src, seq, [pick], now)
        if self.model.registers[pick] is not None:
            self.history.append(self.model.registers[pick])
        latency = 16 if self.fault == "late_verdict" else PIPELINE
        self.verdicts.append((now + latency, pick, verdict))

    history = []


def run_fake(bench, fault=None, max_cycles=400000):
    fake = FakeDupTable(fault)
    fake.history = []
    fake.cfg_aging = bench.aging
    fake.cfg_suppress_age = bench.suppress_age
    quiet = 0
    cycle = 0
    while cycle < max_cycles:
        inputs = bench.drive(cycle, fake.init_done if bench.reset_release is not None else 0)
        bench.sample(cycle, fake.step(cycle, inputs))
        if len(bench.errors) > 20 or bench.abort:
            break
        if bench.finished():
            quiet += 1
            if quiet > 80:
                break
        else:
            quiet = 0
        cycle += 1
    return bench.finish()


# -----------------------------------------------------------------------------
# Scenarios against the stand-in
# -----------------------------------------------------------------------------
SCENARIOS = {
    "many_sources": lambda: sc.many_sources(1, count=256),
    "churn": lambda: sc.churn(1),
    "random": lambda: sc.random_traffic(1),
    "same_cycle": sc.same_cycle,
    "skew_63_A": lambda: sc.skew_boundary(63, dm.PORT_A),
    "skew_64_B": lambda: sc.skew_boundary(64, dm.PORT_B),
    "skew_65_A": lambda: sc.skew_beyond(dm.PORT_A),
    "wrap": lambda: sc.wrap(1),
    "corrupt_sequence": sc.corrupt_sequence,
    "suppression": sc.suppression,
    "mark_late": sc.mark_late,
    "fate_race_64": lambda: sc.fate_race(64),
    "fate_race_1522": lambda: sc.fate_race(1522),
    "reset": lambda: sc.reset_in_traffic(1),
    "aging": lambda: sc.aging(1),
    "aging_churn": lambda: sc.aging_churn(1),
    "danp": lambda: sc.danp_line_rate(1, frames=300),
}


@pytest.mark.parametrize("name", sorted(SCENARIOS))
def test_scenario_passes_on_stand_in(name):
    bench = SCENARIOS[name]()
    errors = run_fake(bench)
    assert not errors, "\n".join(errors[:10])
    assert bench.records or bench.epochs


FAULTS = {
    "late_verdict": "random",
    "no_defer": "fate_race_64",
    "defer_after_settle": "fate_race_1522",
    "forward_always": "suppression",
    "no_older_first": "same_cycle",
    "double_settle": "random",
    "early_ready": "reset",
    "back_to_back": "random",
    "lookup_writes": "fate_race_64",
    "evict_silent": "churn",
    "final_no_record": "danp",
}


@pytest.mark.parametrize("fault", sorted(FAULTS))
def test_fault_is_caught(fault):
    errors = run_fake(SCENARIOS[FAULTS[fault]](), fault=fault)
    assert errors, "fault %s went unnoticed" % fault


def test_no_aging_is_caught():
    bench = sc.aging(1)
    bench.aging = 0
    errors = run_fake(bench)
    assert errors
