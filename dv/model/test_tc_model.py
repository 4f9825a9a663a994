# =============================================================================
# test_tc_model.py : self-tests of the transparent-clock model
# =============================================================================
import pytest

import tc_model as tc
from tc_model import FOLLOW_UP, PORT_A, PORT_B, SYNC, TcFrame, TcMargin, TcModel, RegisterHistory

ENABLE = (10, tc.TC_CTRL, 1)
KEY = (0, 5, b"\x00" * 9 + b"\x01")


def sync(key, commit, delta=1000, two_step=True, good=True, egress=PORT_B, correction=0, ident=None):
    return TcFrame(egress, SYNC, two_step, key, correction, (commit, commit + 40), delta, good, ident)


def follow(key, commit, egress=PORT_B, correction=0, ident=None):
    return TcFrame(egress, FOLLOW_UP, False, key, correction, (commit, commit + 40), None, None, ident,
                   leaves=commit + 70)


def run(frames, writes=(ENABLE,), resets=()):
    return TcModel(RegisterHistory(list(writes), resets)).run(frames)


def test_one_step_sync_edited():
    result = run([sync(KEY, 100, delta=5000, two_step=False, correction=7)])
    assert result.outcomes[0].action == "edit" and result.outcomes[0].correction == 5007


def test_follow_up_takes_sync_delta():
    result = run([sync(KEY, 100, delta=4321), follow(KEY, 200, correction=-3)])
    assert [o.action for o in result.outcomes] == ["keep", "edit"]
    assert result.outcomes[1].correction == 4318
    assert result.orphans == [0, 0]


def test_entry_used_once():
    result = run([sync(KEY, 100), follow(KEY, 200), follow(KEY, 300)])
    assert result.outcomes[2].action == "drop" and result.orphans[PORT_B] == 1


def test_orphan_without_sync_and_other_key():
    other = (0, 6, KEY[2])
    result = run([sync(other, 100), follow(KEY, 200)])
    assert result.outcomes[1].action == "drop" and result.orphans == [0, 1]


def test_bad_sync_makes_orphan():
    result = run([sync(KEY, 100, good=False), follow(KEY, 200)])
    assert result.outcomes[1].action == "drop"


def test_egresses_apart():
    result = run([sync(KEY, 100, egress=PORT_A), follow(KEY, 200, egress=PORT_B)])
    assert result.outcomes[1].action == "drop" and result.orphans == [0, 1]


def test_replacement_of_oldest():
    keys = [(0, n, KEY[2]) for n in range(9)]
    frames = [sync(k, 100 + 50 * n, delta=n) for n, k in enumerate(keys)]
    frames += [follow(keys[0], 1000), follow(keys[8], 1100, correction=0)]
    result = run(frames)
    assert result.replaced == [0, 1]
    assert result.outcomes[9].action == "drop"
    assert result.outcomes[10].correction == 8


def test_taken_entry_in_use_until_follow_up_left():
    keys = [(0, n, KEY[2]) for n in range(9)]
    table = [sync(k, 100 + 50 * n) for n, k in enumerate(keys[:8])] + [follow(keys[0], 500)]
    busy = run(table + [sync(keys[8], 520), follow(keys[1], 800)])
    assert busy.replaced == [0, 1] and busy.outcomes[-1].action == "drop"
    left = run(table + [sync(keys[8], 700), follow(keys[1], 800)])
    assert left.replaced == [0, 0] and left.outcomes[-1].action == "edit"
    with pytest.raises(TcMargin):
        run(table + [sync(keys[8], 540)])


def test_same_key_replaces_without_count():
    result = run([sync(KEY, 100, delta=1), sync(KEY, 200, delta=2), follow(KEY, 300)])
    assert result.replaced == [0, 0] and result.outcomes[2].correction == 2


def test_aging_window():
    age = 2
    writes = [ENABLE, (11, tc.TC_AGE, age)]
    alive = run([sync(KEY, 100), follow(KEY, 100 + age * tc.TC_AGE_UNIT - 50)], writes)
    assert alive.outcomes[1].action == "edit"
    gone = run([sync(KEY, 100), follow(KEY, 100 + (age + 1) * tc.TC_AGE_UNIT + 50)], writes)
    assert gone.outcomes[1].action == "drop"
    with pytest.raises(TcMargin):
        run([sync(KEY, 100), follow(KEY, 100 + age * tc.TC_AGE_UNIT + 500)], writes)


def test_age_zero_never_ages():
    result = run([sync(KEY, 100), follow(KEY, 10**7)], [ENABLE, (11, tc.TC_AGE, 0)])
    assert result.outcomes[1].action == "edit"


def test_disabled_keeps_and_clear_frees():
    off = run([sync(KEY, 100, two_step=False), follow(KEY, 200)], writes=())
    assert [o.action for o in off.outcomes] == ["keep", "keep"]
    writes = [ENABLE, (150, tc.TC_CTRL, 0), (160, tc.TC_CTRL, 1)]
    cleared = run([sync(KEY, 100), follow(KEY, 300)], writes)
    assert cleared.outcomes[1].action == "drop"


def test_enabled_between_sync_and_follow_up():
    writes = [(150, tc.TC_CTRL, 1)]
    result = run([sync(KEY, 100), follow(KEY, 300)], writes)
    assert [o.action for o in result.outcomes] == ["keep", "drop"]


def test_write_inside_window_is_margin():
    with pytest.raises(TcMargin):
        run([sync(KEY, 100)], [(120, tc.TC_CTRL, 1)])


def test_reset_frees_entries_and_counters():
    other = (0, 9, KEY[2])
    frames = [follow(other, 50), sync(KEY, 100), follow(KEY, 400)]
    result = run(frames, [ENABLE, (300, tc.TC_CTRL, 1)], resets=[250])
    assert [o.action for o in result.outcomes] == ["drop", "keep", "drop"]
    assert result.orphans == [0, 1]


@pytest.mark.parametrize("start, delta, out", [
    (tc.CORRECTION_MAX - 10, 11, tc.CORRECTION_MAX),
    (tc.CORRECTION_MAX, -(1 << 40), tc.CORRECTION_MAX),
    (tc.CORRECTION_MIN + 5, -6, tc.CORRECTION_MIN),
    (tc.CORRECTION_MIN + 5, -5, tc.CORRECTION_MIN),
    (-100, 300, 200),
])
def test_saturation(start, delta, out):
    assert tc.corrected(start, delta) == out


def test_delta_from_pins():
    history = RegisterHistory([(0, tc.PHY_RX_LAT[PORT_A], 10 << 16), (0, tc.PHY_TX_LAT[PORT_B], 20 << 16),
                               (0, tc.ASYM[PORT_A], (-7 << 16) & 0xFFFFFFFF), (0, tc.ASYM[PORT_B], 99 << 16)])
    delta = tc.residence_delta(history, PORT_A, (100, 3), (150, 3), pd_delay=5 << 8)
    expected = (50 * 3.2 + 10 + 20 - 7 + 5) * 65536
    assert abs(delta - expected) < 2
    lane = tc.residence_delta(history, PORT_A, (100, 1), (150, 3), pd_delay=5 << 8) - delta
    assert abs(lane - 1.6 * 65536) < 2


def test_mode_change_frees_every_entry():
    """A CTRL write that changes the mode with every port off sweeps the tables, counters kept."""
    writes = [ENABLE, (150, tc.CTRL, 0x0F), (300, tc.CTRL, 0x00), (310, tc.CTRL, 0x20), (900, tc.CTRL, 0x2F)]
    other = (0, 6, KEY[2])
    result = run([follow(other, 120), sync(KEY, 200), follow(KEY, 1000)], writes=writes)
    assert [o.action for o in result.outcomes] == ["drop", "keep", "drop"]
    assert result.orphans[PORT_B] == 2


def test_ignored_or_same_mode_write_keeps_entries():
    """A mode write while a port is on is ignored, and a write of the same mode sweeps nothing."""
    writes = [ENABLE, (150, tc.CTRL, 0x0F), (300, tc.CTRL, 0x2F), (400, tc.CTRL, 0x03), (410, tc.CTRL, 0x0F)]
    result = run([sync(KEY, 200), follow(KEY, 1000)], writes=writes)
    assert [o.action for o in result.outcomes] == ["keep", "edit"]
    assert RegisterHistory(writes).sweeps == []


def test_asymmetry_from_the_seventh_cycle_after_the_response():
    writes = [(0, tc.ASYM[PORT_A], 0), (500, tc.ASYM[PORT_A], 1000 << 16)]
    history = RegisterHistory(writes, responses=writes)
    base = tc.residence_delta(history, PORT_A, (100, 3), (300, 3), correction_cycle=306)
    for after, asym in ((6, 0), (7, 1000 << 16), (8, 1000 << 16)):
        delta = tc.residence_delta(history, PORT_A, (400, 3), (600, 3), correction_cycle=500 + after)
        assert delta - base == asym, after


def test_latency_from_the_start_before_the_response():
    writes = [(500, tc.PHY_RX_LAT[PORT_A], 10 << 16), (700, tc.PHY_TX_LAT[PORT_B], 20 << 16)]
    history = RegisterHistory(writes, responses=writes)
    base = tc.residence_delta(history, PORT_A, (300, 3), (400, 3))

    # Start in lane 0 of cycle s puts the SFD in lane 3 of cycle s + 1
    for start, latency in ((498, 0), (499, 10 << 16), (500, 10 << 16)):
        delta = tc.residence_delta(history, PORT_A, (start + 1, 3), (start + 101, 3))
        assert delta - base == latency, start
    for start, latency in ((698, 0), (699, 20 << 16), (700, 20 << 16)):
        delta = tc.residence_delta(history, PORT_A, (start - 99, 3), (start + 1, 3))
        assert delta - base - (10 << 16) == latency, start


def test_frame_positions():
    assert tc.start_cycle((101, 3)) == 100
    assert tc.start_cycle((102, 0)) == 100
    assert tc.byte_cycle((101, 3), 0) == 102
    assert tc.byte_cycle((101, 3), 4) == 103
    assert tc.byte_cycle((101, 2), 1) == 102
