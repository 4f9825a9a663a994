# =============================================================================
# test_dup_model.py : self-tests of the duplicate-table model
# =============================================================================
import collections
import os
import random
import subprocess
import sys

import pytest

import dup_model as dm


# -----------------------------------------------------------------------------
# Set indexes
# -----------------------------------------------------------------------------
ROOT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..")

# bit offsets of two 5-bit fields
FIVE_BIT_LAYOUTS = ((0, 16), (8, 16), (16, 8), (24, 8), (24, 16), (30, 5), (30, 8), (30, 16), (42, 8), (42, 20),
                    (42, 26))


def two_fields(base, first, second, width):
    return [base | x << first | y << second for x in range(1 << width) for y in range(1 << width)]


def per_set(bank, sources):
    counts = collections.Counter(dm.set_index(bank, src) for src in sources)
    return min(counts.values()) if len(counts) == dm.SETS else 0, max(counts.values())


def test_hash_table_passes_generator_checks():
    result = subprocess.run([sys.executable, os.path.join(ROOT, "rtl", "decide", "dup_hash_gen.py"), "--check"],
                            capture_output=True, text=True)
    assert result.returncode == 0, result.stdout + result.stderr


def test_two_5_bit_fields_fill_bank0_evenly():
    layouts = [(0x020000000000, 8, 0)] + [(0, first, second) for first, second in FIVE_BIT_LAYOUTS]
    for base, first, second in layouts:
        assert per_set(0, two_fields(base, first, second, 5)) == (4, 4), (first, second)


def test_two_4_bit_fields():
    sources = two_fields(0x020000000000, 8, 0, 4)
    assert per_set(1, sources) == (1, 1)
    assert per_set(0, sources)[1] <= 2
    for first in range(0, 48, 4):
        for second in range(first + 4, 48, 4):
            assert per_set(1, two_fields(0, first, second, 4)) == (1, 1), (first, second)


def test_field_populations_never_use_the_stash():
    for sources in (two_fields(0x020000000000, 8, 0, 5), two_fields(0x020000000000, 8, 0, 4),
                    two_fields(0x123456789ABC & ~(0x1F << 42 | 0x1F << 26), 42, 26, 5)):
        table = dm.DupTable()
        for src in random.Random(len(sources)).sample(sources, len(sources)):
            assert table.record(src, 1, [0], 0) is None
        assert table.stash_peak == 0


def test_source_with_sets():
    rng = random.Random(4)
    for _ in range(200):
        set0 = rng.randrange(dm.SETS)
        set1 = rng.randrange(dm.SETS)
        src = dm.source_with_sets(set0, set1, rng.getrandbits(48))
        assert (dm.set_index(0, src), dm.set_index(1, src)) == (set0, set1)


# -----------------------------------------------------------------------------
# Sequence arithmetic
# -----------------------------------------------------------------------------
def test_seq_compare_wraps():
    assert dm.seq_ahead(5, 0xFFFE) == 7
    assert dm.seq_ahead(0xFFFE, 5) == 0
    assert dm.seq_older(0xFFF0, 3)
    assert not dm.seq_older(3, 0xFFF0)
    assert dm.classify(10, 10) == ("window", 0)
    assert dm.classify(10, 10 + 32767) == ("ahead", 32767)
    assert dm.classify(10, 10 + 32768) == ("stale", None)
    assert dm.classify(3, 0xFFFF) == ("window", 4)
    assert dm.classify(100, 37) == ("window", 63)
    assert dm.classify(100, 36) == ("stale", None)


# -----------------------------------------------------------------------------
# Window
# -----------------------------------------------------------------------------
def test_window_slide_and_clear():
    entry = dm.Entry(1, 10, 0)
    entry.record(10, [dm.PORT_A], 0)
    entry.record(8, [dm.PORT_B], 0)
    assert entry.rx == [0b1, 0b100]
    entry.record(12, [dm.PORT_B], 0)
    assert entry.top == 12
    assert entry.rx == [0b100, 0b10001]
    entry.record(12 + 63, [dm.PORT_A], 0)
    assert entry.rx[0] == 1 and entry.rx[1] == 1 << 63
    entry.record(12 + 63 + 64, [dm.PORT_A], 0)
    assert entry.rx == [1, 0]


def test_stale_commit_changes_no_bit():
    entry = dm.Entry(1, 200, 0)
    entry.record(200, [dm.PORT_A], 0)
    entry.record(100, [dm.PORT_B], 50)
    assert entry.rx == [1, 0] and entry.top == 200 and entry.last_seen == 0


def test_lookup_classes():
    model = dm.DupModel()
    src = 0x0A0B0C0D0E0F
    model.table.record(src, 1000, [dm.PORT_A], 0)
    assert model.lookup(dm.PORT_B, src, 1000, 1).key() == (dm.DUP, True, None, None)
    model.fate(dm.PORT_B, False, 2)
    assert model.lookup(dm.PORT_A, src, 1000, 3).key() == (dm.DUP, False, None, None)
    model.fate(dm.PORT_A, False, 4)
    assert model.lookup(dm.PORT_A, src, 999, 5).key() == (dm.NEW, True, None, None)
    model.fate(dm.PORT_A, False, 6)
    assert model.lookup(dm.PORT_A, src, 1001, 7).key() == (dm.NEW, True, None, None)
    model.fate(dm.PORT_A, False, 8)
    assert model.lookup(dm.PORT_A, src, 1000 - 64, 9).key() == (dm.STALE, False, None, None)
    model.fate(dm.PORT_A, False, 10)
    assert model.lookup(dm.PORT_A, 0x123, 5, 11).key() == (dm.NEW, True, None, None)


# -----------------------------------------------------------------------------
# Registers, settlement and suppression
# -----------------------------------------------------------------------------
def test_defer_and_good_register():
    model = dm.DupModel()
    src = 0x112233445566
    first = model.lookup(dm.PORT_A, src, 7, 0)
    assert first.code == dm.NEW
    second = model.lookup(dm.PORT_B, src, 7, 2)
    assert (second.code, second.wait_port, second.wait_gen) == (dm.DEFER, dm.PORT_A, first.gen)
    assert model.fate(dm.PORT_A, True, 5) == (dm.PORT_A, first.gen, True)
    model.fate(dm.PORT_B, True, 6)
    # B's own good copy, commit not issued yet: a duplicate on B, not forwarded
    third = model.lookup(dm.PORT_B, src, 7, 7)
    assert third.code == dm.DUP and not third.forward
    model.fate(dm.PORT_B, False, 8)
    model.drain_commits(9)
    assert model.lookup(dm.PORT_B, src, 7, 10).key() == (dm.DUP, False, None, None)


def test_failed_register_has_no_effect():
    model = dm.DupModel()
    src = 0x5
    model.lookup(dm.PORT_A, src, 9, 0)
    model.fate(dm.PORT_A, False, 3)
    assert model.lookup(dm.PORT_B, src, 9, 4).key() == (dm.NEW, True, None, None)
    model.fate(dm.PORT_B, True, 5)
    # the corrupted copy's second pass on A is not forwarded
    verdict = model.lookup(dm.PORT_A, src, 9, 6)
    assert verdict.code == dm.DUP and not verdict.forward


def test_generation_wraps():
    model = dm.DupModel()
    gens = []
    for index in range(20):
        gens.append(model.lookup(dm.PORT_A, 1, index, index).gen)
        model.fate(dm.PORT_A, False, index)
    assert gens == [index % dm.GEN_MOD for index in range(20)]


def test_suppression_expiry_and_replacement():
    suppression = dm.SuppressionList()
    suppression.write(0, 1, 2, 100)
    assert suppression.status(0, 1, 2, 100, 1) == "yes"
    assert suppression.status(1, 1, 2, 100, 1) == "no"
    assert suppression.status(0, 1, 2, 100 + 1023, 1) == "yes"
    assert suppression.status(0, 1, 2, 100 + 1024, 1) == "no"
    assert suppression.status(0, 1, 2, 100 + 1024, 1, slack=4) == "maybe"
    for index in range(dm.SUPPRESS_ENTRIES - 1):
        suppression.write(0, 9, index, 101)
    assert suppression.status(0, 1, 2, 102, 1) == "yes"
    suppression.write(0, 9, 99, 101)
    assert suppression.status(0, 1, 2, 102, 1) == "no"


def test_mark_local_stale_not_forwarded():
    model = dm.DupModel()
    src = 0x0000AABBCCDD
    for seq in range(100, 200):
        model.mark(src, seq, seq)
    verdict = model.lookup(dm.PORT_A, src, 150, 300)
    assert verdict.key() == (dm.DUP, False, None, None)
    model.fate(dm.PORT_A, True, 301)
    verdict = model.lookup(dm.PORT_B, src, 120, 302)
    assert verdict.key() == (dm.STALE, False, None, None)


# -----------------------------------------------------------------------------
# Interlink deferrals and final lookups
# -----------------------------------------------------------------------------
def test_interlink_deferrals_settle_in_fate_order():
    model = dm.DupModel()
    src = 0x0000AABB0001
    model.lookup(dm.PORT_A, src, 10, 0)
    model.lookup(dm.PORT_B, src, 11, 1)
    first = model.lookup(dm.PORT_IL, src, 10, 2)
    second = model.lookup(dm.PORT_IL, src, 11, 3)
    assert first.code == dm.DEFER and second.code == dm.DEFER
    assert model.lookup(dm.PORT_IL, src, 10, 4).key() == (dm.DUP, False, None, None)
    assert model.lookup(dm.PORT_IL, src, 12, 5).code == dm.NEW
    model.fate(dm.PORT_B, False, 6)
    model.fate(dm.PORT_A, True, 7)
    assert model.settlements == [(dm.PORT_IL, second.gen, False), (dm.PORT_IL, first.gen, True)]
    # the frame sent is recorded on both paths, the dropped one by its ring copy
    assert model.lookup(dm.PORT_B, src, 11, 8).key() == (dm.DUP, False, None, None)
    model.drain_commits(9)
    assert model.lookup(dm.PORT_IL, src, 10, 10).code == dm.DUP


def test_dropping_fate_frees_the_number_at_once():
    src = 0x0000AABB0005
    for fate_first in (False, True):
        model = dm.DupModel()
        model.lookup(dm.PORT_A, src, 90, 0)
        held = model.lookup(dm.PORT_IL, src, 90, 1)
        assert held.code == dm.DEFER
        if fate_first:
            # the number is A's from its good fate on, so the copy from B is
            # forwarded before the settlement goes out and before the COMMIT
            model.fate(dm.PORT_A, True, 5)
            assert model.lookup(dm.PORT_B, src, 90, 5).key() == (dm.DUP, True, None, None)
        else:
            # while the interlink frame waits, the copy from B is held with it
            assert model.lookup(dm.PORT_B, src, 90, 5).key() == (dm.DUP, False, None, None)
            model.fate(dm.PORT_A, True, 5)
        assert model.settlements == [(dm.PORT_IL, held.gen, True)]
        assert model.lookup(dm.PORT_A, src, 90, 7).key() == (dm.DUP, False, None, None)
        model.drain_commits(8)
        assert model.lookup(dm.PORT_IL, src, 90, 9).key() == (dm.DUP, False, None, None)


def test_interlink_generation_skips_open_deferral():
    model = dm.DupModel()
    src = 0x0000AABB0002
    model.lookup(dm.PORT_A, src, 30, 0)
    held = model.lookup(dm.PORT_IL, src, 30, 1)
    assert held.code == dm.DEFER
    gens = [model.lookup(dm.PORT_IL, src + 1, 100 + i, 2 + i).gen for i in range(20)]
    assert held.gen not in gens
    assert all((b - a) % dm.GEN_MOD in (1, 2) for a, b in zip(gens, gens[1:]))
    model.fate(dm.PORT_A, False, 30)
    assert model.settlements == [(dm.PORT_IL, held.gen, False)]


def test_final_lookup_records_at_once():
    model = dm.DupModel()
    src = 0x0000AABB0003
    assert model.lookup(dm.PORT_A, src, 5, 0, final=True).code == dm.NEW
    assert model.registers[dm.PORT_A] is None
    assert model.lookup(dm.PORT_B, src, 5, 1, final=True).code == dm.DUP
    assert model.lookup(dm.PORT_A, src, 5, 2, final=True).key() == (dm.DUP, False, None, None)
    assert model.lookup(dm.PORT_B, src, 5 - 64, 3, final=True).key() == (dm.STALE, False, None, None)
    with pytest.raises(AssertionError):
        model.fate(dm.PORT_A, True, 4)


def test_sweep_settles_deferrals_without_record():
    model = dm.DupModel()
    src = 0x0000AABB0004
    model.lookup(dm.PORT_A, src, 50, 0)
    held = model.lookup(dm.PORT_IL, src, 50, 1)
    model.sweep()
    assert model.lookup(dm.PORT_B, src, 50, 2).code == dm.NEW
    model.fate(dm.PORT_A, False, 3)
    assert model.settlements == [(dm.PORT_IL, held.gen, False)]
    model.fate(dm.PORT_B, False, 4)
    assert model.lookup(dm.PORT_IL, src, 50, 5).code == dm.NEW


# -----------------------------------------------------------------------------
# Allocation, stash and eviction
# -----------------------------------------------------------------------------
def sources_with_sets(set0, set1, count, seed=1):
    """Sources whose bank 0 set is set0 and bank 1 set is set1."""
    rng = random.Random(seed)
    found = []
    while len(found) < count:
        src = dm.source_with_sets(set0, set1, rng.getrandbits(48))
        if src not in found:
            found.append(src)
    return found


def test_emptier_set_and_tie_bank0():
    table = dm.DupTable()
    sources = sources_with_sets(3, 201, 9, seed=2)
    for src in sources:
        table.record(src, 1, [0], 0)
    banks = [table.where[src][1] for src in sources[:8]]
    assert banks == [0, 1, 0, 1, 0, 1, 0, 1]
    assert table.where[sources[8]][0] == "stash"


def test_stash_evicts_oldest_then_lowest_slot():
    table = dm.DupTable()
    sources = sources_with_sets(7, 7, 8 + dm.STASH + 2, seed=3)
    for index, src in enumerate(sources[:8 + dm.STASH]):
        table.record(src, 1, [0], index * dm.COARSE_CYCLES if 8 <= index < 11 else 0)
    assert table.stash_peak == dm.STASH and not table.evictions
    # stash slots 0..2 were refreshed last, so slot 3 is the oldest lowest
    assert table.record(sources[-2], 1, [0], 5) == sources[8 + 3]
    # the newcomer in slot 3 ties with the older ones and has the lowest slot
    assert table.record(sources[-1], 1, [0], 5) == sources[-2]
    assert len(table.evictions) == 2


@pytest.mark.parametrize("seed", range(8))
def test_1024_random_sources_never_evict(seed):
    rng = random.Random(seed)
    table = dm.DupTable()
    sources = set()
    while len(sources) < 1024:
        sources.add(rng.getrandbits(48))
    for src in sources:
        table.record(src, rng.getrandbits(16), [rng.randrange(2)], 0)
    assert not table.evictions


def test_churn_1024_live_never_evicts():
    rng = random.Random(11)
    table = dm.DupTable()
    live = []
    for step in range(40000):
        if len(live) == 1024:
            table.remove(live.pop(rng.randrange(len(live))))
        src = rng.getrandbits(48)
        live.append(src)
        table.record(src, 0, [0], step)
    assert not table.evictions
    assert table.occupancy() == 1024


def test_aging_scrub():
    table = dm.DupTable()
    table.record(1, 0, [0], 0)
    table.record(2, 0, [0], 3 * dm.COARSE_CYCLES)
    assert table.scrub(3 * dm.COARSE_CYCLES + 5, 2) == [1]
    assert table.find(1) is None and table.find(2) is not None


# -----------------------------------------------------------------------------
# End-to-end property over random traffic
# -----------------------------------------------------------------------------
def ring_arrivals(rng, sources, numbers, max_skew):
    """Arrivals (port, src, seq, bogus) with the late copy of s no later than the early s + 64."""
    per_source = []
    for src in sources:
        base = rng.getrandbits(16)
        skew = rng.randint(-max_skew, max_skew)
        steps = []
        for step in range(numbers + abs(skew)):
            here = []
            if step < numbers:
                here.append((dm.PORT_A if skew >= 0 else dm.PORT_B, src, (base + step) % dm.SEQ_MOD))
            if 0 <= step - abs(skew) < numbers:
                here.append((dm.PORT_B if skew >= 0 else dm.PORT_A, src, (base + step - abs(skew)) % dm.SEQ_MOD))
            here.sort(key=lambda item: (item[2] - base) % dm.SEQ_MOD)
            steps.append(here)
        per_source.append(steps)
    arrivals = []
    cursors = [0] * len(per_source)
    while True:
        open_sources = [i for i, steps in enumerate(per_source) if cursors[i] < len(steps)]
        if not open_sources:
            break
        pick = rng.choice(open_sources)
        arrivals.extend(per_source[pick][cursors[pick]])
        cursors[pick] += 1
    return arrivals


def run_atomic_traffic(seed, sources=6, numbers=150, max_skew=64, corrupt=0.2):
    rng = random.Random(seed)
    model = dm.DupModel(suppress_age=64)
    source_list = [rng.getrandbits(48) for _ in range(sources)]
    arrivals = ring_arrivals(rng, source_list, numbers, max_skew)
    now = 0
    outstanding = {}
    results = []
    settlements = {}
    index = 0
    while index < len(arrivals) or outstanding or model.commits:
        now += 1
        choices = []
        if index < len(arrivals) and arrivals[index][0] not in outstanding:
            choices.append("lookup")
        if outstanding:
            choices.append("fate")
        if model.commits:
            choices.append("commit")
        action = rng.choice(choices)
        if action == "lookup":
            port, src, seq = arrivals[index]
            index += 1
            verdict = model.lookup(port, src, seq, now)
            record = {"port": port, "src": src, "seq": seq, "verdict": verdict, "ok": None}
            outstanding[port] = record
            results.append(record)
        elif action == "fate":
            port = rng.choice(sorted(outstanding))
            record = outstanding.pop(port)
            record["ok"] = rng.random() >= corrupt
            settle = model.fate(port, record["ok"], now)
            settlements[(port, record["verdict"].gen, id(record))] = settle
            record["settle_ok"] = settle[2]
        else:
            model.issue_commit(now)

    delivered = {}
    intact = {}
    for position, record in enumerate(results):
        key = (record["src"], record["seq"])
        intact[key] = intact.get(key, False) or record["ok"]
        verdict = record["verdict"]
        count = 0
        if record["ok"] and verdict.code == dm.NEW:
            count = 1
        elif record["ok"] and verdict.code == dm.DEFER:
            waited = [r for r in results[:position]
                      if r["port"] == verdict.wait_port and r["verdict"].gen == verdict.wait_gen]
            count = 0 if waited[-1]["settle_ok"] else 1
        delivered[key] = delivered.get(key, 0) + count
    return delivered, intact, results


@pytest.mark.parametrize("seed", range(40))
def test_at_most_once_exactly_once(seed):
    delivered, intact, results = run_atomic_traffic(seed)
    codes = {r["verdict"].code for r in results}
    for key, count in delivered.items():
        assert count <= 1, "pair %x/%d delivered %d times" % (key[0], key[1], count)
        if intact[key]:
            assert count == 1, "pair %x/%d intact but not delivered" % key
    assert dm.NEW in codes and dm.DUP in codes


def test_traffic_reaches_every_verdict():
    seen = set()
    for seed in range(40):
        _, _, results = run_atomic_traffic(seed)
        seen |= {r["verdict"].code for r in results}
    assert seen == {dm.NEW, dm.DUP, dm.DEFER}


def test_skew_beyond_bound_can_lose_a_pair():
    lost = 0
    for seed in range(30):
        delivered, intact, _ = run_atomic_traffic(seed, max_skew=80, corrupt=0.3)
        lost += sum(1 for key, count in delivered.items() if intact[key] and count == 0)
    assert lost > 0


def test_older_first_rule_matters():
    # B's late s and A's s + 64 arrive together; A's s failed
    model = dm.DupModel()
    src = 0x42
    for seq in range(0, 64):
        model.lookup(dm.PORT_A, src, seq, seq)
        model.fate(dm.PORT_A, seq != 0, seq)
        model.drain_commits(seq)
    late = model.lookup(dm.PORT_B, src, 0, 100)
    assert late.code == dm.NEW
    model.fate(dm.PORT_B, True, 101)
    model.lookup(dm.PORT_A, src, 64, 102)
    model.fate(dm.PORT_A, True, 103)
    model.drain_commits(104)
    assert model.lookup(dm.PORT_B, src, 0, 105).code == dm.STALE


# -----------------------------------------------------------------------------
# Pin-level model
# -----------------------------------------------------------------------------
def timed_lookup(model, port, src, seq, accept):
    record = dm.LookupRecord(port, src, seq, accept, accept)
    model.on_lookup(record)
    return record


def codes(allowed):
    return {(code, forward, wait is not None) for code, forward, wait in allowed}


def test_timed_defer_window():
    model = dm.TimedDupModel()
    first = timed_lookup(model, dm.PORT_A, 1, 5, 10)
    second = timed_lookup(model, dm.PORT_B, 1, 5, 12)
    # A's fate after B's verdict: only DEFER
    assert codes(model.allowed(second, 20)) == {(dm.DEFER, True, True)}
    # A fails between B's issue and verdict: DEFER or resolved NEW
    model.on_fate(first, False, 15)
    assert codes(model.allowed(second, 20)) == {(dm.DEFER, True, True), (dm.NEW, True, False)}
    model.on_fate(second, True, 25)
    # second pass of A's corrupted copy: B's copy is good and A's is suppressed
    third = timed_lookup(model, dm.PORT_A, 1, 5, 30)
    assert codes(model.allowed(third, 40)) == {(dm.DUP, False, False)}


def test_timed_commit_doubt():
    model = dm.TimedDupModel(commit_latency=8)
    first = timed_lookup(model, dm.PORT_A, 1, 100, 0)
    model.on_fate(first, True, 10)
    # same port, same number, right after the fate: the good register or the COMMIT answers
    again = timed_lookup(model, dm.PORT_A, 1, 100, 12)
    assert codes(model.allowed(again, 20)) == {(dm.DUP, False, False)}
    model.on_fate(again, False, 21)
    late = timed_lookup(model, dm.PORT_A, 1, 100, 40)
    assert codes(model.allowed(late, 50)) == {(dm.DUP, False, False)}


def test_timed_aging_bounds():
    unit = dm.COARSE_CYCLES
    model = dm.TimedDupModel(aging=2)
    first = timed_lookup(model, dm.PORT_A, 1, 100, 0)
    model.on_fate(first, True, 1)
    probe = timed_lookup(model, dm.PORT_B, 1, 100, unit - 100)
    assert codes(model.allowed(probe, unit - 90)) == {(dm.DUP, True, False)}
    model.on_fate(probe, False, unit - 80)
    probe = timed_lookup(model, dm.PORT_B, 1, 100, 2 * unit)
    assert codes(model.allowed(probe, 2 * unit + 10)) == {(dm.DUP, True, False), (dm.NEW, True, False)}
    model.on_fate(probe, False, 2 * unit + 11)
    probe = timed_lookup(model, dm.PORT_A, 1, 100, 4 * unit + 100)
    assert codes(model.allowed(probe, 4 * unit + 110)) == {(dm.NEW, True, False)}


def test_timed_commit_on_doubtful_entry_keeps_both_histories():
    unit = dm.COARSE_CYCLES
    model = dm.TimedDupModel(aging=2)
    first = timed_lookup(model, dm.PORT_A, 1, 100, 0)
    model.on_fate(first, True, 1)
    refresh = timed_lookup(model, dm.PORT_A, 1, 101, 3 * unit)
    model.on_fate(refresh, True, 3 * unit + 5)
    probe = timed_lookup(model, dm.PORT_B, 1, 100, 3 * unit + 100)
    assert codes(model.allowed(probe, 3 * unit + 110)) == {(dm.DUP, True, False), (dm.NEW, True, False)}
