# =============================================================================
# test_servo_model.py : hand-checked cases of the servo model
# =============================================================================
import servo_model as sv
from servo_model import (HOLDOVER, LOCKED, LOCKING, FREE_RUN, SECOND, SOURCE_A, SOURCE_B, SOURCE_PPS, UNIT,
                         UNSYNCHRONIZED, PtpFrame, Sample)

NS = UNIT
GM = 0x0011_22FF_FE33_4455
NOMINAL = (3 << 32) | 0x33333333


def ring(source, offset, cycle=0, sequence=0):
    whole, phase = sv.phase_of(*sv.split_offset(offset))
    return Sample(source, offset, whole, phase, cycle, sequence)


def pps(phase, cycle=0):
    return Sample(SOURCE_PPS, phase, 0, phase, cycle)


# -----------------------------------------------------------------------------
# Samples
# -----------------------------------------------------------------------------
def test_sample_signs():
    # t2 100 s + 500 ns, T 100 s + 200 ns, cS 10 ns, cF 40 ns: 250 ns ahead
    t2 = sv.timestamp_units(100, 500)
    origin = sv.timestamp_units(100, 200)
    sample = sv.ring_sample(SOURCE_A, t2, origin, 10 * NS, 40 * NS, 0, 0)
    assert sample.offset == 250 * NS
    assert (sample.whole, sample.phase) == (0, 250 * NS)


def test_link_delay_and_asymmetry_units():
    # PD_DELAY 0x100 is 1 ns in 2^-8 ns, ASYM 0x0002_0000 is 2 ns in 16.16
    t2 = sv.timestamp_units(5, 100)
    sample = sv.ring_sample(SOURCE_B, t2, sv.timestamp_units(5, 0), 0, 0, 0x100, 0x20000)
    assert sample.offset == 97 * NS
    # negative asymmetry adds
    sample = sv.ring_sample(SOURCE_B, t2, sv.timestamp_units(5, 0), 0, 0, 0, 0xFFFE0000)
    assert sample.offset == 102 * NS


def test_negative_offset_floors_to_the_second_below():
    sample = sv.ring_sample(SOURCE_A, sv.timestamp_units(7, 0), sv.timestamp_units(7, 250), 0, 0, 0, 0)
    assert sv.split_offset(sample.offset) == (-1, SECOND - 250 * NS)
    assert (sample.whole, sample.phase) == (0, -250 * NS)


def test_phase_picks_the_nearest_second():
    assert sv.phase_of(0, 700_000_000 * NS) == (1, -300_000_000 * NS)
    assert sv.phase_of(3, 500_000_000 * NS - 1) == (3, 500_000_000 * NS - 1)
    assert sv.phase_of(3, 500_000_000 * NS) == (4, -500_000_000 * NS)


def test_correction_range():
    t2 = sv.timestamp_units(10, 0)
    assert sv.ring_sample(SOURCE_A, t2, t2, SECOND - 1, 0, 0, 0) is not None
    assert sv.ring_sample(SOURCE_A, t2, t2, SECOND, 0, 0, 0) is None
    assert sv.ring_sample(SOURCE_A, t2, t2, 0, -SECOND, 0, 0) is None
    assert sv.ring_sample(SOURCE_A, t2, t2, -SECOND // 2, -SECOND // 2 + 1, 0, 0) is not None


def test_seconds_range():
    origin = sv.timestamp_units(10, 0)
    assert sv.ring_sample(SOURCE_A, origin + (2**31 - 1) * SECOND, origin, 0, 0, 0, 0) is not None
    assert sv.ring_sample(SOURCE_A, origin + 2**31 * SECOND, origin, 0, 0, 0, 0) is None
    # -(2^31 - 1) s is the last whole second below; one unit more floors to -2^31
    assert sv.ring_sample(SOURCE_A, origin, origin + (2**31 - 1) * SECOND, 0, 0, 0, 0) is not None
    assert sv.ring_sample(SOURCE_A, origin, origin + (2**31 - 1) * SECOND + 1, 0, 0, 0, 0) is None


def test_pps_phase_and_delay():
    assert sv.pps_sample(499_999_999, 0xFFFF, 0).phase == 500_000_000 * NS - 1
    assert sv.pps_sample(500_000_000, 0, 0).phase == -500_000_000 * NS
    assert sv.pps_sample(999_999_990, 0x8000, 0).phase == -10 * NS + 0x8000
    # PPS_DELAY is signed: -100 ns raises the phase
    assert sv.pps_sample(20, 0, 0xFFFFFF9C).phase == 120 * NS
    assert sv.pps_sample(20, 0, 30).phase == -10 * NS


# -----------------------------------------------------------------------------
# Fixed point
# -----------------------------------------------------------------------------
def test_gain_rounds_toward_minus_infinity():
    assert sv.gain_product(3 | 2 << 16, 5) == 3
    assert sv.gain_product((-3 & 0xFFFF) | 2 << 16, 5) == -4
    assert sv.gain_product(0xFFFF, 7) == -7
    assert sv.gain_product(1 | 1 << 16, -1) == -1
    assert sv.gain_product(0x7FFF | 63 << 16, 1 << 70) == 0x7FFF << 7


def test_integral_saturates_and_addend_clamps():
    assert sv.sat40(2**39) == 2**39 - 1
    assert sv.sat40(-2**39 - 5) == -2**39
    assert sv.clamp_addend(-1) == 0
    assert sv.clamp_addend(2**40) == 2**40 - 1


def test_integral_saturation_in_a_round():
    model = configured(ki=0x7FFF, kp=0, step_ns=0x3FFFFFFF)
    model.servo.integral = sv.INTEGRAL_MIN + 5
    result = model.servo.close_round(100, {SOURCE_A: ring(SOURCE_A, 1000 * NS, sequence=1)})
    assert result.integral == sv.INTEGRAL_MIN
    # N + I is below zero, so the addend clamps at 0
    assert result.addend == 0


def test_offset_register_saturates():
    assert ring(SOURCE_A, 200_000 * SECOND).register == 0x7FFF_FFFF_FFFF_FFFF
    assert ring(SOURCE_A, -200_000 * SECOND).register == 0x8000_0000_0000_0000
    assert ring(SOURCE_A, -1).register == 0xFFFF_FFFF_FFFF_FFFF


# -----------------------------------------------------------------------------
# Vote
# -----------------------------------------------------------------------------
THRESHOLD = 1000 * NS


def test_three_agree_take_the_median():
    result = sv.vote({SOURCE_A: ring(SOURCE_A, 100 * NS), SOURCE_B: ring(SOURCE_B, 300 * NS),
                      SOURCE_PPS: pps(200 * NS)}, THRESHOLD)
    assert result.value == 200 * NS and result.flagged == () and result.rejected is None
    assert result.status == 0b111


def test_chain_of_two_pairs_takes_the_median():
    # A-PPS 900 ns, PPS-B 900 ns, A-B 1,800 ns: two pairs agree, nobody is far from both
    result = sv.vote({SOURCE_A: ring(SOURCE_A, 0), SOURCE_B: ring(SOURCE_B, 1800 * NS),
                      SOURCE_PPS: pps(900 * NS)}, THRESHOLD)
    assert result.value == 900 * NS and result.rejected is None


def test_one_pair_rejects_the_third_and_floors_the_mean():
    result = sv.vote({SOURCE_A: ring(SOURCE_A, 5_000 * NS), SOURCE_B: ring(SOURCE_B, -1),
                      SOURCE_PPS: pps(-2)}, THRESHOLD)
    assert result.rejected == SOURCE_A and result.flagged == (SOURCE_A,)
    assert result.value == -2
    assert result.status == 0b111 | 1 << 4
    # the reference second stays A's although A is rejected
    assert result.reference == 0


def test_no_pair_agrees():
    result = sv.vote({SOURCE_A: ring(SOURCE_A, 0), SOURCE_B: ring(SOURCE_B, 3000 * NS),
                      SOURCE_PPS: pps(-3000 * NS)}, THRESHOLD)
    assert result.no_majority and result.offset is None
    assert result.status == 0b111 | 0b111 << 4 | 1 << 8


def test_threshold_is_inclusive():
    result = sv.vote({SOURCE_B: ring(SOURCE_B, 0), SOURCE_PPS: pps(THRESHOLD)}, THRESHOLD)
    assert result.value == THRESHOLD // 2
    result = sv.vote({SOURCE_B: ring(SOURCE_B, 0), SOURCE_PPS: pps(THRESHOLD + 1)}, THRESHOLD)
    assert result.no_majority and result.flagged == (SOURCE_B, SOURCE_PPS)


def test_single_source_is_not_voted():
    result = sv.vote({SOURCE_B: ring(SOURCE_B, 7 * SECOND + 3)}, THRESHOLD)
    assert result.not_voted and result.reference == 7 and result.value == 3
    assert result.offset == 7 * SECOND + 3
    assert result.status == 0b010 | 1 << 9


def test_ring_b_relative_to_ring_a():
    # A 4.9999999 s, B 5.0000001 s: the reference is A's 5, both phases near it
    a = ring(SOURCE_A, 5 * SECOND - 100 * NS)
    b = ring(SOURCE_B, 5 * SECOND + 100 * NS)
    reference, relative = sv.relative_values({SOURCE_A: a, SOURCE_B: b})
    assert reference == 5 and relative == {SOURCE_A: -100 * NS, SOURCE_B: 100 * NS}
    # one second apart is kept exactly, two seconds is taken as far away
    b = ring(SOURCE_B, 6 * SECOND + 100 * NS)
    assert sv.relative_values({SOURCE_A: a, SOURCE_B: b})[1][SOURCE_B] == SECOND + 100 * NS
    b = ring(SOURCE_B, 7 * SECOND)
    assert sv.relative_values({SOURCE_A: a, SOURCE_B: b})[1][SOURCE_B] == 1 << 62
    b = ring(SOURCE_B, 2 * SECOND)
    assert sv.relative_values({SOURCE_A: a, SOURCE_B: b})[1][SOURCE_B] == -(1 << 62)


def test_pps_votes_on_phase_only():
    # cold start with the grandmaster 1.7e9 s away, ring A and the PPS (design review T3)
    a = ring(SOURCE_A, -1_700_000_000 * SECOND + 300 * NS)
    result = sv.vote({SOURCE_A: a, SOURCE_PPS: pps(310 * NS)}, THRESHOLD)
    assert result.flagged == () and result.value == 305 * NS
    assert result.offset == -1_700_000_000 * SECOND + 305 * NS
    assert sv.step_amount(result.reference, result.value) == (1_699_999_999, 999_999_695)


# -----------------------------------------------------------------------------
# Rings that disagree on whole seconds
# -----------------------------------------------------------------------------
def test_locked_takes_the_ring_within_half_a_second():
    # A 1 s + 10 ns, B 30 ns, PPS 20 ns: B and the PPS agree, their mean is 25 ns
    samples = {SOURCE_A: ring(SOURCE_A, SECOND + 10 * NS), SOURCE_B: ring(SOURCE_B, 30 * NS),
               SOURCE_PPS: pps(20 * NS)}
    for state in (LOCKED, HOLDOVER):
        result = sv.vote(samples, THRESHOLD, state)
        assert result.rejected == SOURCE_A and result.flagged == (SOURCE_A,)
        assert result.reference == 0 and result.value == 25 * NS and result.offset == 25 * NS
        assert result.status == 0x017


def test_ring_b_a_second_behind_is_rejected():
    # B -1 s + 30 ns has W = -1, A 10 ns is the reference, mean with the PPS 15 ns
    samples = {SOURCE_A: ring(SOURCE_A, 10 * NS), SOURCE_B: ring(SOURCE_B, -SECOND + 30 * NS),
               SOURCE_PPS: pps(20 * NS)}
    result = sv.vote(samples, THRESHOLD, LOCKED)
    assert result.rejected == SOURCE_B and result.flagged == (SOURCE_B,)
    assert result.offset == 15 * NS and result.status == 0x027


def test_chosen_ring_alone_is_not_voted():
    samples = {SOURCE_A: ring(SOURCE_A, SECOND + 10 * NS), SOURCE_B: ring(SOURCE_B, -30 * NS)}
    result = sv.vote(samples, THRESHOLD, LOCKED)
    assert result.rejected == SOURCE_A and result.not_voted
    assert result.offset == -30 * NS
    assert result.status == 0b011 | 1 << 4 | 1 << 9


def test_chosen_ring_and_pps_without_majority():
    # B and the PPS 4,970 ns apart: A is still rejected, and the round has no majority
    samples = {SOURCE_A: ring(SOURCE_A, SECOND), SOURCE_B: ring(SOURCE_B, 30 * NS),
               SOURCE_PPS: pps(5000 * NS)}
    result = sv.vote(samples, THRESHOLD, LOCKED)
    assert result.rejected == SOURCE_A and result.no_majority and result.offset is None
    assert result.status == 0x177


def test_other_states_have_no_majority():
    samples = {SOURCE_A: ring(SOURCE_A, SECOND + 10 * NS), SOURCE_B: ring(SOURCE_B, 30 * NS),
               SOURCE_PPS: pps(20 * NS)}
    for state in (FREE_RUN, LOCKING, UNSYNCHRONIZED):
        result = sv.vote(samples, THRESHOLD, state)
        assert result.no_majority and result.rejected is None and result.offset is None
        assert result.status == 0x177


def test_neither_ring_near_zero_has_no_majority():
    # W 2 and 1 in LOCKED: the local clock is far from both
    samples = {SOURCE_A: ring(SOURCE_A, 2 * SECOND + 10 * NS), SOURCE_B: ring(SOURCE_B, SECOND + 10 * NS),
               SOURCE_PPS: pps(10 * NS)}
    result = sv.vote(samples, THRESHOLD, LOCKED)
    assert result.no_majority and result.rejected is None and result.status == 0x177


def test_far_ring_is_rejected_when_the_other_is_near_zero():
    # A 5 s away is beyond the one-second relative range, B at W = 0 is used
    samples = {SOURCE_A: ring(SOURCE_A, 5 * SECOND), SOURCE_B: ring(SOURCE_B, 40 * NS),
               SOURCE_PPS: pps(50 * NS)}
    result = sv.vote(samples, THRESHOLD, HOLDOVER)
    assert result.rejected == SOURCE_A and result.offset == 45 * NS


def test_rings_agreeing_across_half_a_second_vote_as_before():
    # A 0.5 s - 10 ns has W = 0, B 0.5 s + 10 ns has W = 1, yet their relative values are 20 ns apart
    half = 500_000_000 * NS
    samples = {SOURCE_A: ring(SOURCE_A, half - 10 * NS), SOURCE_B: ring(SOURCE_B, half + 10 * NS)}
    assert (samples[SOURCE_A].whole, samples[SOURCE_B].whole) == (0, 1)
    for state in (LOCKING, LOCKED):
        result = sv.vote(samples, THRESHOLD, state)
        assert result.flagged == () and not result.no_majority
        assert result.reference == 0 and result.offset == half


def test_whole_second_disagreement_threshold_is_inclusive():
    # A 0.5 s - 500 ns and B 0.5 s + 500 ns are 1,000 ns apart and agree
    half = 500_000_000 * NS
    a = ring(SOURCE_A, half - 500 * NS)
    result = sv.vote({SOURCE_A: a, SOURCE_B: ring(SOURCE_B, half + 500 * NS)}, THRESHOLD, LOCKED)
    assert result.flagged == () and result.offset == half
    # one unit more disagrees: A is at W = 0, so B is rejected and A alone is used
    result = sv.vote({SOURCE_A: a, SOURCE_B: ring(SOURCE_B, half + 500 * NS + 1)}, THRESHOLD, LOCKED)
    assert result.rejected == SOURCE_B and result.not_voted
    assert result.offset == half - 500 * NS and result.status == 0x223


def test_alike_step_on_both_rings_still_steps():
    samples = {SOURCE_A: ring(SOURCE_A, SECOND + 10 * NS), SOURCE_B: ring(SOURCE_B, SECOND + 30 * NS),
               SOURCE_PPS: pps(20 * NS)}
    result = sv.vote(samples, THRESHOLD, LOCKED)
    assert result.flagged == () and result.reference == 1 and result.offset == SECOND + 20 * NS


def test_one_ring_keeps_its_seconds_in_locked():
    result = sv.vote({SOURCE_A: ring(SOURCE_A, SECOND + 10 * NS), SOURCE_PPS: pps(20 * NS)}, THRESHOLD, LOCKED)
    assert result.flagged == () and result.offset == SECOND + 15 * NS


# -----------------------------------------------------------------------------
# One ring source taking part
# -----------------------------------------------------------------------------
def test_lone_ring_off_in_locked_leaves_the_pps_alone():
    # B -1 s + 20 ns is rejected, the PPS alone is not voted and keeps the seconds
    samples = {SOURCE_B: ring(SOURCE_B, -SECOND + 20 * NS), SOURCE_PPS: pps(30 * NS)}
    for state in (LOCKED, HOLDOVER):
        result = sv.vote(samples, THRESHOLD, state, both_rings=True)
        assert result.rejected == SOURCE_B and result.flagged == (SOURCE_B,) and result.not_voted
        assert result.reference == 0 and result.offset == 30 * NS and not result.no_source
        assert result.status == 0x226


def test_lone_ring_off_in_locked_without_pps_leaves_no_source():
    for source, offset, status in ((SOURCE_A, SECOND + 10 * NS, 0x011), (SOURCE_B, -SECOND + 20 * NS, 0x022)):
        for state in (LOCKED, HOLDOVER):
            result = sv.vote({source: ring(source, offset)}, THRESHOLD, state, both_rings=True)
            assert result.rejected == source and result.no_source and result.offset is None
            assert not result.no_majority and not result.not_voted and result.status == status


def test_lone_ring_far_off_is_rejected_alike():
    result = sv.vote({SOURCE_A: ring(SOURCE_A, 5 * SECOND), SOURCE_PPS: pps(-7 * NS)}, THRESHOLD, LOCKED,
                     both_rings=True)
    assert result.rejected == SOURCE_A and result.offset == -7 * NS


def test_lone_ring_at_zero_seconds_is_used_as_before():
    # A 40 ns and the PPS 30 ns agree; B alone at -0.4 s has W = 0 and stands
    result = sv.vote({SOURCE_A: ring(SOURCE_A, 40 * NS), SOURCE_PPS: pps(30 * NS)}, THRESHOLD, LOCKED,
                     both_rings=True)
    assert result.flagged == () and result.offset == 35 * NS and result.status == 0x005
    result = sv.vote({SOURCE_B: ring(SOURCE_B, -400_000_000 * NS)}, THRESHOLD, HOLDOVER, both_rings=True)
    assert result.flagged == () and result.not_voted and result.offset == -400_000_000 * NS
    assert result.status == 0x202


def test_one_ring_enabled_keeps_its_seconds():
    for state in (LOCKED, HOLDOVER):
        result = sv.vote({SOURCE_B: ring(SOURCE_B, -SECOND + 20 * NS)}, THRESHOLD, state, both_rings=False)
        assert result.flagged == () and result.reference == -1 and result.offset == -SECOND + 20 * NS


def test_lone_ring_keeps_its_seconds_outside_locked_and_holdover():
    samples = {SOURCE_B: ring(SOURCE_B, -SECOND + 20 * NS), SOURCE_PPS: pps(30 * NS)}
    for state in (FREE_RUN, LOCKING, UNSYNCHRONIZED):
        result = sv.vote(samples, THRESHOLD, state, both_rings=True)
        assert result.flagged == () and result.reference == -1 and result.offset == -SECOND + 25 * NS


def test_step_amount_normalizes():
    assert sv.step_amount(0, -163840) == (0, 3)
    assert sv.step_amount(0, 163840) == (-1, 999_999_998)
    assert sv.step_amount(-3, 0) == (3, 0)
    assert sv.step_amount(2, -5 * NS) == (-2, 5)


# -----------------------------------------------------------------------------
# Servo and state
# -----------------------------------------------------------------------------
def configured(kp=8, ki=2, step_ns=1000, lock_ns=10, unlock_ns=100, lock_count=3, miss_limit=3,
               period=1000, holdover=4, sources=0b0111, vote_ns=1000):
    model = sv.ServoModel()
    for offset, value in ((sv.KP, kp), (sv.KI, ki), (sv.STEP_THRESHOLD, step_ns), (sv.LOCK_THRESHOLD, lock_ns),
                          (sv.UNLOCK_THRESHOLD, unlock_ns), (sv.LOCK_COUNT, lock_count),
                          (sv.MISS_LIMIT, miss_limit), (sv.ROUND_PERIOD, period), (sv.HOLDOVER_LIMIT, holdover),
                          (sv.VOTE_THRESHOLD, vote_ns), (sv.GM_ID_HI, GM >> 32), (sv.GM_ID_LO, GM & 0xFFFFFFFF),
                          (sv.ROUND_WAIT, 100), (sv.PPS_AGE, 500)):
        model.write(0, offset, value)
    model.write(0, sv.SERVO_CTRL, sources << 1 | 1)
    return model


def offset_round(model, cycle, offset):
    return model.servo.close_round(cycle, {SOURCE_A: ring(SOURCE_A, offset)})


def test_pi_update():
    model = configured(kp=8 | 1 << 16, ki=-3 & 0xFFFF)
    result = offset_round(model, 10, 5 * NS + 1)
    # I = 0 - floor(-3 x 327,681) = 983,043; addend = N + I - floor(8 x 327,681 / 2)
    assert result.integral == 983_043
    assert result.addend == NOMINAL + 983_043 - 1_310_724
    assert result.state == LOCKING and not result.stepped


def test_first_offset_locks_after_lock_count_more():
    model = configured(lock_count=3)
    states = [offset_round(model, 10 * n, 2 * NS).state for n in range(1, 6)]
    assert states == [LOCKING, LOCKING, LOCKING, LOCKED, LOCKED]


def test_lock_count_zero_acts_as_one():
    model = configured(lock_count=0)
    assert [offset_round(model, 10 * n, 0).state for n in (1, 2)] == [LOCKING, LOCKED]


def test_lock_counter_needs_consecutive_offsets():
    model = configured(lock_count=2)
    offsets = [0, 5 * NS, 50 * NS, 5 * NS, 5 * NS]
    assert [offset_round(model, 10 * (n + 1), o).state for n, o in enumerate(offsets)] == [
        LOCKING, LOCKING, LOCKING, LOCKING, LOCKED]


def test_unlock_above_threshold_only():
    model = configured(lock_count=1)
    for n in range(2):
        offset_round(model, 10 + n, 0)
    assert model.state() == LOCKED
    assert offset_round(model, 20, 100 * NS).state == LOCKED
    assert offset_round(model, 30, 100 * NS + 1).state == LOCKING


def test_step_enters_locking_and_keeps_the_integral():
    model = configured(lock_count=1, ki=0x100)
    offset_round(model, 10, 0)
    offset_round(model, 20, 4 * NS)
    integral = model.servo.integral
    assert model.state() == LOCKED and integral == -4 * NS * 0x100
    result = offset_round(model, 30, 1000 * NS + 1)
    assert result.stepped and result.state == LOCKING and result.integral == integral
    assert result.addend == NOMINAL + integral
    assert result.status & sv.STATUS_STEPPED
    assert result.step == (-1, 999_999_000)
    assert model.counters()[sv.STEPS] == 1


def test_step_at_exact_threshold_does_not_step():
    model = configured()
    assert not offset_round(model, 10, 1000 * NS).stepped


def test_far_reference_second_always_steps():
    model = configured(step_ns=0x3FFFFFFF)
    assert offset_round(model, 10, 2 * SECOND).stepped
    assert not offset_round(model, 20, SECOND).stepped


def test_holdover_after_missed_rounds_and_its_addend():
    model = configured(lock_count=1, kp=0x40, ki=0x10, miss_limit=3, period=1000, holdover=4)
    offset_round(model, 10, 0)
    result = offset_round(model, 20, 3 * NS)
    assert result.state == LOCKED
    integral = result.integral
    assert result.addend != NOMINAL + integral
    model.finish(20 + 2999)
    assert model.state() == LOCKED and model.counters()[sv.MISSED_ROUNDS] == 2
    model.finish(20 + 3000)
    assert model.state() == HOLDOVER
    assert model.servo.addend_in_use() == NOMINAL + integral
    # HOLDOVER_LIMIT 4 x 256 cycles
    model.finish(3020 + 1023)
    assert model.state() == HOLDOVER
    model.finish(3020 + 1024)
    assert model.state() == UNSYNCHRONIZED
    assert model.servo.addend_in_use() == NOMINAL + integral
    assert [c.after for c in model.changes] == [LOCKING, LOCKED, HOLDOVER, UNSYNCHRONIZED]


def test_unsynchronized_relocks_through_a_step():
    model = configured(lock_count=1, miss_limit=2, period=100, holdover=1)
    offset_round(model, 10, 0)
    offset_round(model, 20, 0)
    model.finish(500)
    assert model.state() == UNSYNCHRONIZED
    result = offset_round(model, 600, 5 * SECOND)
    assert result.stepped and result.state == LOCKING and result.step == (-5, 0)


def test_holdover_back_to_locked_or_locking():
    for offset, state in ((10 * NS, LOCKED), (10 * NS + 1, LOCKING)):
        model = configured(lock_count=1, miss_limit=2, period=100, holdover=100)
        offset_round(model, 10, 0)
        offset_round(model, 20, 0)
        model.finish(230)
        assert model.state() == HOLDOVER
        assert offset_round(model, 240, offset).state == state


def test_miss_limit_floor_of_two():
    for limit in (0, 1, 2):
        model = configured(lock_count=1, miss_limit=limit, period=100)
        offset_round(model, 10, 0)
        offset_round(model, 20, 0)
        model.finish(20 + 199)
        assert model.state() == LOCKED
        model.finish(20 + 200)
        assert model.state() == HOLDOVER


def test_locking_falls_back_to_free_run():
    model = configured(lock_count=5, miss_limit=2, period=100, ki=0x100)
    offset_round(model, 10, 3 * NS)
    assert model.servo.integral != 0
    model.finish(210)
    assert model.state() == FREE_RUN
    assert model.servo.integral == 0 and model.servo.addend_in_use() == NOMINAL


def test_no_majority_round_leaves_the_timer_running():
    model = configured(lock_count=1, miss_limit=2, period=100)
    offset_round(model, 10, 0)
    offset_round(model, 20, 0)
    samples = {SOURCE_A: ring(SOURCE_A, 0), SOURCE_B: ring(SOURCE_B, 5000 * NS)}
    for cycle in (60, 110, 160, 210):
        result = model.servo.close_round(cycle, samples)
        assert result.vote.no_majority
    assert model.state() == LOCKED
    model.finish(220)
    assert model.state() == HOLDOVER
    assert model.counters()[sv.NO_MAJORITY] == 4


def rings_a_second_apart(cycle):
    return {SOURCE_A: ring(SOURCE_A, SECOND + 4 * NS, cycle), SOURCE_B: ring(SOURCE_B, 2 * NS, cycle),
            SOURCE_PPS: pps(4 * NS, cycle)}


def test_locked_round_with_a_ring_a_second_off_keeps_locked():
    model = configured(lock_count=1, kp=0x40, ki=0x10)
    offset_round(model, 10, 0)
    offset_round(model, 20, 0)
    result = model.servo.close_round(30, rings_a_second_apart(30))
    # B 2 ns and the PPS 4 ns: 3 ns enters the PI
    assert not result.stepped and result.state == LOCKED and result.offsets[3] == 3 * NS
    assert result.integral == -0x10 * 3 * NS and result.addend == NOMINAL - 0x50 * 3 * NS
    counters = model.counters()
    assert counters[sv.REJECT[SOURCE_A]] == 1 and counters[sv.NO_MAJORITY] == 0 and counters[sv.STEPS] == 0


def test_holdover_round_with_a_ring_a_second_off_relocks():
    model = configured(lock_count=1, miss_limit=2, period=100, holdover=100)
    offset_round(model, 10, 0)
    offset_round(model, 20, 0)
    model.finish(230)
    assert model.state() == HOLDOVER
    result = model.servo.close_round(240, rings_a_second_apart(240))
    assert result.vote.rejected == SOURCE_A and not result.stepped and result.state == LOCKED


def test_locking_round_with_rings_a_second_apart_has_no_majority():
    model = configured(lock_count=5, ki=0x10)
    offset_round(model, 10, 3 * NS)
    integral = model.servo.integral
    result = model.servo.close_round(20, rings_a_second_apart(20))
    assert result.vote.no_majority and not result.stepped and result.state == LOCKING
    # the used offset register keeps the 3 ns of the round before
    assert result.integral == integral and result.offsets[3] == 3 * NS
    counters = model.counters()
    assert counters[sv.NO_MAJORITY] == 1 and [counters[k] for k in sv.REJECT] == [0, 0, 0]


def locked_model(**settings):
    model = configured(lock_count=1, **settings)
    offset_round(model, 10, 0)
    offset_round(model, 20, 0)
    assert model.state() == LOCKED
    return model


def test_locked_lone_ring_off_with_pps_disciplines_phase_only():
    model = locked_model(kp=0x40, ki=0x10)
    result = model.servo.close_round(30, {SOURCE_B: ring(SOURCE_B, -SECOND + 20 * NS), SOURCE_PPS: pps(4 * NS)})
    assert not result.stepped and result.state == LOCKED and result.offsets[3] == 4 * NS
    assert result.integral == -0x10 * 4 * NS and result.addend == NOMINAL - 0x50 * 4 * NS
    assert result.status == 0x226
    counters = model.counters()
    assert counters[sv.REJECT[SOURCE_B]] == 1 and counters[sv.STEPS] == 0 and counters[sv.MISSED_ROUNDS] == 0


def test_locked_lone_ring_off_without_pps_is_left_to_the_timer():
    model = locked_model(kp=0x40, ki=0x10, miss_limit=2, period=1000)
    integral, addend = model.servo.integral, model.servo.addend
    result = model.servo.close_round(520, {SOURCE_B: ring(SOURCE_B, -SECOND + 20 * NS)})
    assert not result.stepped and result.state == LOCKED and result.status == 0x022
    # the used offset register keeps the 0 of the round before
    assert (result.integral, result.addend) == (integral, addend) and result.offsets[3] == 0
    assert model.counters()[sv.MISSED_ROUNDS] == 0 and model.servo.missed_cycles == []
    # the timer keeps running from the offset used at 20
    model.finish(1019)
    assert model.counters()[sv.MISSED_ROUNDS] == 0
    model.finish(1020)
    assert model.state() == LOCKED and model.servo.missed_cycles == [1020]
    model.finish(2019)
    assert model.state() == LOCKED
    model.finish(2020)
    assert model.state() == HOLDOVER and model.changes[-1].cycle == 2020
    assert model.servo.missed_cycles == [1020, 2020]
    counters = model.counters()
    assert counters[sv.REJECT[SOURCE_B]] == 1 and counters[sv.NO_MAJORITY] == 0 and counters[sv.STEPS] == 0


def test_lone_ring_rounds_alone_reach_holdover_by_the_timer():
    model = locked_model(miss_limit=2, period=1000)
    for cycle in (300, 600, 900, 1200, 1500, 1800):
        result = model.servo.close_round(cycle, {SOURCE_A: ring(SOURCE_A, SECOND)})
        assert result.vote.rejected == SOURCE_A and result.vote.no_source
    # timer from the offset used at 20, whatever the rounds between
    assert model.servo.missed_cycles == [1020] and model.state() == LOCKED
    model.finish(2020)
    assert model.state() == HOLDOVER
    assert model.changes[-1].cycle == 2020 and model.changes[-1].cause == "missed rounds"
    assert model.counters()[sv.REJECT[SOURCE_A]] == 6


def test_lone_rounds_neither_clear_nor_restart_the_timer():
    model = locked_model(miss_limit=2, period=1000)
    model.finish(1020)
    assert model.servo.missed_cycles == [1020]
    model.servo.close_round(1500, {SOURCE_B: ring(SOURCE_B, -SECOND)})
    assert model.servo.missed == 1
    offset_round(model, 1800, 2 * NS)
    assert model.servo.missed == 0
    model.servo.close_round(2500, {SOURCE_B: ring(SOURCE_B, -SECOND)})
    model.finish(2799)
    assert model.servo.missed_cycles == [1020]
    model.finish(2800)
    assert model.servo.missed_cycles == [1020, 2800] and model.state() == LOCKED
    model.finish(3800)
    assert model.state() == HOLDOVER and model.counters()[sv.MISSED_ROUNDS] == 3


def test_holdover_lone_ring_off_with_pps_relocks_on_phase():
    model = configured(lock_count=1, miss_limit=2, period=100, holdover=100)
    offset_round(model, 10, 0)
    offset_round(model, 20, 0)
    model.finish(230)
    assert model.state() == HOLDOVER
    result = model.servo.close_round(240, {SOURCE_A: ring(SOURCE_A, SECOND + 4 * NS), SOURCE_PPS: pps(4 * NS)})
    assert result.vote.rejected == SOURCE_A and not result.stepped and result.state == LOCKED
    assert result.offsets[3] == 4 * NS and result.status == 0x215


def test_holdover_lone_ring_off_without_pps_then_steps_once_unsynchronized():
    # a grandmaster step of 1 s seen on ring A alone
    model = configured(lock_count=1, miss_limit=2, period=100, holdover=1)
    offset_round(model, 10, 0)
    offset_round(model, 20, 0)
    model.finish(230)
    assert model.state() == HOLDOVER and model.counters()[sv.MISSED_ROUNDS] == 2
    result = model.servo.close_round(240, {SOURCE_A: ring(SOURCE_A, -SECOND + 3 * NS)})
    assert result.vote.no_source and result.state == HOLDOVER and not result.stepped
    assert model.counters()[sv.MISSED_ROUNDS] == 2
    # HOLDOVER_LIMIT 1 is 256 cycles from 220, the timer still running from 220
    model.finish(475)
    assert model.state() == HOLDOVER and model.servo.missed_cycles == [120, 220, 320, 420]
    model.finish(476)
    assert model.state() == UNSYNCHRONIZED
    result = model.servo.close_round(480, {SOURCE_A: ring(SOURCE_A, -SECOND + 3 * NS)})
    assert result.stepped and result.state == LOCKING and result.step == (0, 999_999_997)
    assert result.status == 0x601 and model.counters()[sv.REJECT[SOURCE_A]] == 1


def test_locking_lone_ring_keeps_its_seconds():
    model = configured(lock_count=5)
    offset_round(model, 10, 3 * NS)
    result = model.servo.close_round(20, {SOURCE_B: ring(SOURCE_B, -SECOND + 20 * NS)})
    assert result.stepped and result.step == (0, 999_999_980) and result.state == LOCKING
    assert all(model.counters()[k] == 0 for k in sv.REJECT)


def test_one_ring_enabled_keeps_its_seconds_in_locked():
    for sources, source in ((0b101, SOURCE_A), (0b110, SOURCE_B)):
        model = configured(lock_count=1, sources=sources)
        offset_round(model, 10, 0)
        offset_round(model, 20, 0)
        result = model.servo.close_round(30, {source: ring(source, SECOND + 10 * NS)})
        assert result.stepped and result.step == (-2, 999_999_990) and result.vote.flagged == ()


def test_lone_ring_at_zero_seconds_steps_as_before():
    model = locked_model()
    result = model.servo.close_round(30, {SOURCE_B: ring(SOURCE_B, -400_000_000 * NS)})
    assert result.stepped and result.step == (0, 400_000_000) and result.vote.flagged == ()


def test_lone_ring_round_closed_by_its_wait_leaves_the_timer():
    model = configured(sources=0b011, lock_count=1, miss_limit=2, period=1000)
    for number, cycle in ((1, 10), (2, 310)):
        model.frame(cycle, SOURCE_A, sync(number, BASE + 5 * NS, two_step=False, origin=BASE))
        model.frame(cycle + 20, SOURCE_B, sync(number, BASE + 5 * NS, two_step=False, origin=BASE))
    assert model.state() == LOCKED
    model.frame(610, SOURCE_B, sync(3, BASE + SECOND + 5 * NS, two_step=False, origin=BASE))
    model.finish(800)
    assert model.rounds[-1].cycle == 710 and model.rounds[-1].status == 0x022
    assert model.servo.missed_cycles == [] and model.state() == LOCKED
    # the offset used at 330 started the timer
    model.finish(1329)
    assert model.servo.missed_cycles == []
    model.finish(1330)
    assert model.servo.missed_cycles == [1330] and model.state() == LOCKED


def test_disable_goes_to_free_run():
    model = configured(lock_count=1)
    offset_round(model, 10, 0)
    offset_round(model, 20, 0)
    model.write(30, sv.SERVO_CTRL, 0)
    assert model.state() == FREE_RUN and model.changes[-1].cause == "disabled"
    assert model.servo.addend_in_use() == NOMINAL


def test_disable_behind_a_busy_servo_may_drop_a_step():
    # the round before closed 5 cycles earlier, so the step may come up to USE_LIMIT after its close
    for gap, settled, made in ((0, False, None), (sv.USE_LIMIT - 1, False, None), (sv.USE_LIMIT, False, True),
                               (sv.USE_LIMIT + 1, True, True)):
        model = locked_model(ki=0x100)
        offset_round(model, 25, 4 * NS)
        integral = model.servo.integral
        assert integral == -4 * NS * 0x100
        result = offset_round(model, 30, 1000 * NS + 1)
        assert result.stepped and result.state == LOCKING
        model.write(30 + gap, sv.SERVO_CTRL, 0b0111 << 1)
        assert result.settled == settled and result.step_made == made and model.state() == FREE_RUN
        assert result.changes[0].after == LOCKING and result.changes[0].optional == (not settled)
        assert model.counters()[sv.STEPS] == 1
        assert model.counters(least=True)[sv.STEPS] == (1 if made else 0)
        assert result.integrals == ((integral,) if settled else (integral, 0))


STEP_JUMP = 5_000_000 * NS


def stepping_on_a(state, close=1000):
    """A alone enabled, in `state`, then a one-step Sync 5 ms off at close, whose round steps."""
    model = configured(sources=0b001, lock_count=1 if state == LOCKED else 3)
    cycles = {FREE_RUN: (), LOCKING: (10,), LOCKED: (10, 400)}[state]
    for number, cycle in enumerate(cycles, 1):
        model.frame(cycle, SOURCE_A, sync(number, BASE + 5 * NS, two_step=False, origin=BASE))
    assert model.state() == state
    model.frame(close, SOURCE_A, sync(9, BASE + STEP_JUMP, two_step=False, origin=BASE))
    result = model.rounds[-1]
    assert result.stepped and result.cycle == close and result.step_due == close + sv.STEP_DELAY
    return model, result


def test_disable_while_a_step_is_due_drops_it_uncounted():
    for state in (FREE_RUN, LOCKING, LOCKED):
        model, result = stepping_on_a(state)
        rounds = len(model.rounds)
        model.write(result.step_due - sv.STEP_SLACK - 1, sv.SERVO_CTRL, 0b0001 << 1)
        model.finish(result.step_due + 500)
        assert result.step_made is False and model.last_step is None
        assert model.counters()[sv.STEPS] == 0 and model.counters(least=True)[sv.STEPS] == 0
        assert model.state() == FREE_RUN and model.changes[-1].cause == "disabled"
        # the round is still reported, with its step flagged
        assert len(model.rounds) == rounds and result.status & sv.STATUS_STEPPED


def test_disable_near_the_stepped_time_leaves_either_outcome():
    for gap in (-sv.STEP_SLACK, 0, sv.STEP_SLACK - 1):
        model, result = stepping_on_a(LOCKED)
        model.write(result.step_due + gap, sv.SERVO_CTRL, 0b0001 << 1)
        assert result.step_made is None and model.state() == FREE_RUN
        assert model.counters()[sv.STEPS] == 1 and model.counters(least=True)[sv.STEPS] == 0


def test_disable_after_the_step_keeps_its_count():
    for gap in (sv.STEP_SLACK, sv.USE_LIMIT, sv.USE_LIMIT + 100):
        model, result = stepping_on_a(LOCKED)
        model.write(result.step_due + gap, sv.SERVO_CTRL, 0b0001 << 1)
        assert result.step_made is True and model.last_step == result.step_due
        assert model.counters()[sv.STEPS] == 1 and model.counters(least=True)[sv.STEPS] == 1
        assert [c.after for c in model.changes if c.cycle >= result.cycle] == [LOCKING, FREE_RUN]


def test_bench_step_delay_sets_the_due_cycle():
    model = configured(sources=0b001)
    model.step_delay = 40
    model.frame(1000, SOURCE_A, sync(1, BASE + STEP_JUMP, two_step=False, origin=BASE))
    result = model.rounds[-1]
    assert result.step_due == 1040
    model.write(1040 - sv.STEP_SLACK - 1, sv.SERVO_CTRL, 0b0001 << 1)
    assert result.step_made is False and model.counters()[sv.STEPS] == 0


def test_disable_within_the_use_limit_may_drop_an_offset():
    model = locked_model(kp=0x40, ki=0x10, unlock_ns=10)
    offset_round(model, 25, 4 * NS)
    result = offset_round(model, 30, 20 * NS)
    assert result.state == LOCKING and result.integrals == (-0x10 * 24 * NS,)
    model.write(130, sv.SERVO_CTRL, 0b0111 << 1)
    # taken after the disable, the round starts from a cleared integral
    assert result.integrals == (-0x10 * 24 * NS, -0x10 * 20 * NS)
    assert [c.optional for c in model.changes[-2:]] == [True, False]
    assert model.changes[-1].after == FREE_RUN


def test_enable_again_before_the_use_applies_nothing_of_the_round():
    model = locked_model(ki=0x100)
    result = offset_round(model, 30, 4 * NS)
    model.write(40, sv.SERVO_CTRL, 0b0111 << 1)
    model.write(50, sv.SERVO_CTRL, 0b0111 << 1 | 1)
    assert not result.settled and model.state() == FREE_RUN
    assert model.servo.integral == 0 and model.servo.addend_in_use() == NOMINAL
    assert offset_round(model, 60, 0).state == LOCKING


# -----------------------------------------------------------------------------
# Receivers and rounds
# -----------------------------------------------------------------------------
def sync(sequence, t2, correction=0, two_step=True, origin=0, identity=GM, domain=0, stamped=None, lane=0):
    return PtpFrame(sv.SYNC, two_step, sequence, domain, identity, correction, origin, t2, stamped=stamped,
                    lane=lane)


def follow_up(sequence, origin, correction=0, identity=GM):
    return PtpFrame(sv.FOLLOW_UP, False, sequence, 0, identity, correction, origin)


BASE = sv.timestamp_units(1000, 0)


def test_follow_up_matching_and_counters():
    model = configured(sources=0b001)
    model.frame(10, SOURCE_A, sync(1, BASE + 50 * NS, correction=3 * NS))
    assert model.frame(20, SOURCE_A, follow_up(2, BASE)) is None
    sample = model.frame(30, SOURCE_A, follow_up(1, BASE, correction=7 * NS))
    assert sample.offset == 40 * NS
    model.frame(40, SOURCE_A, sync(2, BASE))
    model.frame(50, SOURCE_A, sync(3, BASE))
    model.frame(60, SOURCE_A, sync(4, BASE + 9 * NS, two_step=False, origin=BASE))
    counters = model.counters()
    assert counters[sv.FU_UNMATCHED[0]] == 1
    assert counters[sv.FU_MISSING[0]] == 2
    assert counters[sv.SAMPLES[0]] == 2


def test_receiver_ignores_other_masters_and_domains():
    model = configured(sources=0b001)
    model.frame(10, SOURCE_A, sync(1, BASE, two_step=False, identity=GM + 1))
    model.frame(20, SOURCE_A, sync(1, BASE, two_step=False, domain=4))
    assert model.counters()[sv.SAMPLES[0]] == 0


def test_round_closes_on_the_second_ring_sample():
    model = configured(sources=0b011)
    model.frame(10, SOURCE_A, sync(7, BASE + 20 * NS, two_step=False, origin=BASE))
    assert model.rounds == []
    model.frame(60, SOURCE_B, sync(7, BASE + 40 * NS, two_step=False, origin=BASE))
    assert len(model.rounds) == 1 and model.rounds[0].cycle == 60
    assert model.rounds[0].vote.value == 30 * NS


def test_round_closes_at_its_wait():
    model = configured(sources=0b011)
    model.frame(10, SOURCE_A, sync(7, BASE + 20 * NS, two_step=False, origin=BASE))
    model.finish(110)
    assert model.rounds == []
    model.finish(111)
    assert len(model.rounds) == 1 and model.rounds[0].cycle == 110
    assert model.rounds[0].vote.not_voted


def test_one_enabled_ring_source_closes_at_its_sample():
    for source, sources in ((SOURCE_A, 0b101), (SOURCE_B, 0b110)):
        model = configured(sources=sources)
        model.pps_capture(5, 25, 0)
        model.frame(10, source, sync(7, BASE + 20 * NS, two_step=False, origin=BASE))
        assert len(model.rounds) == 1 and model.rounds[0].cycle == 10
        assert model.rounds[0].samples.keys() == {source, SOURCE_PPS}
        assert model.rounds[0].vote.value == 22 * NS + NS // 2
        assert model.open_round is None


def test_disabled_ring_source_neither_opens_nor_closes_a_round():
    model = configured(sources=0b101)
    assert model.frame(10, SOURCE_B, sync(7, BASE + 20 * NS, two_step=False, origin=BASE)) is None
    assert model.rounds == [] and model.open_round is None
    model.frame(40, SOURCE_A, sync(7, BASE + 20 * NS, two_step=False, origin=BASE))
    model.frame(310, SOURCE_B, sync(7, BASE + 20 * NS, two_step=False, origin=BASE))
    model.finish(1000)
    assert [r.cycle for r in model.rounds] == [40]
    assert model.rounds[0].samples.keys() == {SOURCE_A}
    assert model.counters()[sv.SAMPLES[SOURCE_B]] == 0


def test_one_ring_source_two_step_rounds_close_at_each_follow_up():
    model = configured(sources=0b001, lock_count=1)
    for number in range(1, 4):
        cycle = 1000 * number
        model.frame(cycle, SOURCE_A, sync(number, BASE + 10 * NS))
        assert len(model.rounds) == number - 1
        model.frame(cycle + 100, SOURCE_A, follow_up(number, BASE))
        assert len(model.rounds) == number and model.rounds[-1].cycle == cycle + 100
    assert [c.after for c in model.changes] == [LOCKING, LOCKED]


def test_new_sequence_closes_the_open_round():
    model = configured(sources=0b011)
    model.frame(10, SOURCE_A, sync(7, BASE + 20 * NS, two_step=False, origin=BASE))
    model.frame(50, SOURCE_B, sync(8, BASE + 20 * NS, two_step=False, origin=BASE))
    assert len(model.rounds) == 1 and model.rounds[0].samples.keys() == {SOURCE_A}
    model.frame(60, SOURCE_A, sync(8, BASE + 20 * NS, two_step=False, origin=BASE))
    assert len(model.rounds) == 2 and model.rounds[1].samples.keys() == {SOURCE_A, SOURCE_B}


def test_pps_takes_part_within_its_age():
    model = configured(sources=0b111)
    model.pps_capture(100, 30, 0)
    model.frame(550, SOURCE_A, sync(1, BASE + 30 * NS, two_step=False, origin=BASE))
    model.frame(600, SOURCE_B, sync(1, BASE + 30 * NS, two_step=False, origin=BASE))
    assert model.rounds[0].samples.keys() == {SOURCE_A, SOURCE_B, SOURCE_PPS}
    model.frame(700, SOURCE_A, sync(2, BASE + 30 * NS, two_step=False, origin=BASE))
    model.frame(701, SOURCE_B, sync(2, BASE + 30 * NS, two_step=False, origin=BASE))
    assert model.rounds[1].samples.keys() == {SOURCE_A, SOURCE_B}


def test_pps_only_rounds_close_at_once():
    model = configured(sources=0b100)
    model.pps_capture(100, 999_999_990, 0)
    assert len(model.rounds) == 1 and model.rounds[0].vote.offset == -10 * NS


def test_pps_closes_no_round_while_a_silent_ring_source_is_enabled():
    model = configured(sources=0b101, lock_count=1, miss_limit=2, period=1000)
    model.frame(10, SOURCE_A, sync(1, BASE + 5 * NS, two_step=False, origin=BASE))
    model.frame(20, SOURCE_A, sync(2, BASE + 5 * NS, two_step=False, origin=BASE))
    assert model.state() == LOCKED
    for cycle in range(500, 3000, 500):
        model.pps_capture(cycle, 5, 0)
    model.finish(3000)
    assert len(model.rounds) == 2 and model.state() == HOLDOVER
    assert model.counters()[sv.SAMPLES[SOURCE_PPS]] == 5


def test_step_drops_the_pps_sample_and_the_new_round():
    model = configured(sources=0b111)
    model.pps_capture(100, 20, 0)
    model.frame(200, SOURCE_A, sync(1, BASE + 3 * SECOND + 20 * NS, two_step=False, origin=BASE))
    model.frame(210, SOURCE_B, sync(2, BASE + 3 * SECOND + 20 * NS, two_step=False, origin=BASE))
    assert model.rounds[0].stepped and model.rounds[0].samples.keys() == {SOURCE_A, SOURCE_PPS}
    assert model.open_round is not None and model.pps is not None
    model.finish(210 + sv.STEP_DELAY)
    assert model.open_round is None and model.pps is None
    assert [(c, sorted(s)) for c, s in model.dropped_rounds] == [(210 + sv.STEP_DELAY, [SOURCE_B])]
    model.frame(300, SOURCE_A, sync(3, BASE + 20 * NS, two_step=False, origin=BASE))
    model.frame(310, SOURCE_B, sync(3, BASE + 20 * NS, two_step=False, origin=BASE))
    assert model.rounds[1].samples.keys() == {SOURCE_A, SOURCE_B}


def test_sync_after_a_step_is_the_new_pending_sync():
    # A's round closes at its wait and steps 2 ms; B's Sync 60 cycles later carries the new time
    model = configured(sources=0b011)
    model.frame(10, SOURCE_A, sync(4, BASE - 2_000_000 * NS, two_step=False, origin=BASE))
    model.finish(111)
    assert model.rounds[0].stepped
    model.frame(170, SOURCE_B, sync(4, BASE + 3 * NS, stamped=150))
    model.frame(270, SOURCE_B, follow_up(4, BASE))
    model.finish(400)
    assert len(model.rounds) == 2 and model.rounds[1].samples.keys() == {SOURCE_B}
    assert model.rounds[1].vote.offset == 3 * NS
    counters = model.counters()
    assert counters[sv.FU_UNMATCHED[SOURCE_B]] == 0 and counters[sv.SAMPLES[SOURCE_B]] == 1


def test_burst_of_sequences_makes_a_round_each():
    model = configured(sources=0b011)
    for index in range(6):
        model.frame(10 + 30 * index, SOURCE_A, sync(0x4000 + index, BASE + 4 * NS, two_step=False, origin=BASE))
    assert [r.cycle for r in model.rounds] == [40, 70, 100, 130, 160]
    model.finish(400)
    assert len(model.rounds) == 6 and model.rounds[-1].cycle == 260
    assert all(r.samples.keys() == {SOURCE_A} and r.vote.offset == 4 * NS for r in model.rounds)
    assert model.counters()[sv.SAMPLES[SOURCE_A]] == 6

# -----------------------------------------------------------------------------
# Steps against Syncs and rounds in flight
# -----------------------------------------------------------------------------
JUMP = 2_000_000 * NS


def stepped_on_a(sources=0b011):
    """LOCKED, then A's Sync 2 ms off alone, closed by its wait at 110: the step is taken at 134."""
    model = configured(sources=sources, lock_count=1)
    for number, cycle in ((1, -400), (2, -200)):
        model.frame(cycle, SOURCE_A, sync(number, BASE + 5 * NS, two_step=False, origin=BASE))
        model.frame(cycle + 10, SOURCE_B, sync(number, BASE + 5 * NS, two_step=False, origin=BASE))
    assert model.state() == LOCKED
    model.frame(10, SOURCE_A, sync(3, BASE + JUMP, two_step=False, origin=BASE))
    model.finish(111)
    assert model.rounds[-1].stepped and model.rounds[-1].cycle == 110
    return model, 110 + sv.STEP_DELAY


def test_syncs_stamped_before_the_step_are_dropped_without_a_count():
    model, taken = stepped_on_a()
    before = model.counters()
    model.frame(taken + 20, SOURCE_A, sync(4, BASE + JUMP, two_step=False, origin=BASE, stamped=taken - 4))
    model.frame(taken + 20, SOURCE_B, sync(4, BASE + JUMP, stamped=taken - 4))
    assert model.receivers[SOURCE_B].pending is None
    model.frame(taken + 120, SOURCE_B, follow_up(4, BASE))
    model.finish(taken + 2000)
    after = model.counters()
    assert [r for r in model.rounds if r.cycle > 110] == []
    assert after[sv.SAMPLES[SOURCE_A]] == before[sv.SAMPLES[SOURCE_A]]
    assert after[sv.SAMPLES[SOURCE_B]] == before[sv.SAMPLES[SOURCE_B]]
    assert after[sv.FU_UNMATCHED[SOURCE_B]] == before[sv.FU_UNMATCHED[SOURCE_B]] + 1
    assert after[sv.FU_MISSING[SOURCE_B]] == before[sv.FU_MISSING[SOURCE_B]]
    assert after[sv.STEPS] == 1
    assert [(c, s) for c, s, _ in model.stale_syncs] == [(taken + 20, SOURCE_A), (taken + 20, SOURCE_B)]


def test_start_in_a_later_lane_in_the_first_stepped_cycle_is_dropped():
    model, taken = stepped_on_a()
    model.frame(taken + 30, SOURCE_A, sync(4, BASE + 7 * NS, two_step=False, origin=BASE, stamped=taken, lane=1))
    model.frame(taken + 30, SOURCE_B, sync(4, BASE + 7 * NS, two_step=False, origin=BASE, stamped=taken, lane=3))
    assert len(model.stale_syncs) == 2
    model.frame(taken + 400, SOURCE_A, sync(5, BASE + 7 * NS, two_step=False, origin=BASE, stamped=taken, lane=0))
    model.finish(taken + 2000)
    assert len(model.stale_syncs) == 2
    assert [r.samples.keys() for r in model.rounds if r.cycle > 110] == [{SOURCE_A}]


def test_sync_stamped_after_the_step_is_a_good_sample():
    model, taken = stepped_on_a()
    model.frame(taken + 30, SOURCE_A, sync(4, BASE + 6 * NS, two_step=False, origin=BASE, stamped=taken + 6))
    model.finish(taken + 2000)
    later = [r for r in model.rounds if r.cycle > 110]
    assert len(later) == 1 and later[0].vote.offset == 6 * NS and not later[0].stepped
    assert model.stale_syncs == [] and model.counters()[sv.STEPS] == 1


def test_a_sync_that_ends_before_the_step_waits_with_it():
    # stamped before the step and ending before it: the step drops it as the open round
    model, taken = stepped_on_a()
    before = model.counters()[sv.SAMPLES[SOURCE_A]]
    model.frame(taken - 20, SOURCE_A, sync(4, BASE + JUMP, two_step=False, origin=BASE, stamped=taken - 44))
    model.finish(taken + 2000)
    assert model.counters()[sv.SAMPLES[SOURCE_A]] == before + 1
    assert model.counters(least=True)[sv.SAMPLES[SOURCE_A]] == before + 1
    assert [r for r in model.rounds if r.cycle > 110] == [] and model.stale_syncs == []
    assert [c for c, _ in model.dropped_rounds] == [taken]


def test_rounds_closed_behind_a_stepping_round_are_dropped():
    model, taken = stepped_on_a(sources=0b111)
    model.pps_capture(112, 30, 0)
    model.frame(114, SOURCE_A, sync(4, BASE + JUMP, two_step=False, origin=BASE, stamped=90))
    model.frame(116, SOURCE_B, sync(4, BASE + JUMP, two_step=False, origin=BASE, stamped=92))
    model.frame(118, SOURCE_A, sync(5, BASE + JUMP, two_step=False, origin=BASE, stamped=94))
    assert len(model.queued) == 1 and model.open_round is not None
    closed = model.servo.closed
    model.finish(taken)
    assert [sorted(s) for _, s in model.dropped_rounds] == [[SOURCE_A, SOURCE_B, SOURCE_PPS], [SOURCE_A]]
    assert model.servo.closed == closed and model.queued == [] and model.pps is None
    counters = model.counters()
    assert counters[sv.SAMPLES[SOURCE_A]] == 5 and counters[sv.SAMPLES[SOURCE_B]] == 3
    assert counters[sv.SAMPLES[SOURCE_PPS]] == 1 and counters[sv.STEPS] == 1
    # only the last sample comes within SAMPLE_SLACK of the step
    least = model.counters(least=True)
    assert least[sv.SAMPLES[SOURCE_A]] == 4 and least[sv.SAMPLES[SOURCE_B]] == 3
    model.frame(400, SOURCE_A, sync(6, BASE + 3 * NS, two_step=False, origin=BASE, stamped=370))
    model.frame(410, SOURCE_B, sync(6, BASE + 3 * NS, two_step=False, origin=BASE, stamped=380))
    assert model.rounds[-1].number == closed + 1 and model.rounds[-1].samples.keys() == {SOURCE_A, SOURCE_B}


def test_samples_just_ahead_of_the_step_may_go_uncounted():
    model, taken = stepped_on_a()
    model.frame(taken - sv.SAMPLE_SLACK - 1, SOURCE_A, sync(4, BASE, two_step=False, origin=BASE, stamped=100))
    model.frame(taken - sv.SAMPLE_SLACK, SOURCE_B, sync(4, BASE, two_step=False, origin=BASE, stamped=100))
    model.finish(taken)
    most, least = model.counters(), model.counters(least=True)
    assert most[sv.SAMPLES[SOURCE_A]] == least[sv.SAMPLES[SOURCE_A]]
    assert most[sv.SAMPLES[SOURCE_B]] == least[sv.SAMPLES[SOURCE_B]] + 1


def burst(model, count, gap, first=0x4000, start=1000):
    for index in range(count):
        model.frame(start + gap * index, SOURCE_A, sync(first + index, BASE + 4 * NS, two_step=False, origin=BASE))
    model.finish(start + gap * count + 2000)


def test_burst_of_nine_keeps_every_sample():
    model = configured(sources=0b011)
    burst(model, 9, 30)
    assert [r.samples[SOURCE_A].sequence for r in model.rounds] == [0x4000 + n for n in range(9)]
    assert model.lost == [] and model.counters()[sv.SAMPLES[SOURCE_A]] == 9


def test_tenth_of_a_burst_replaces_the_ninth():
    model = configured(sources=0b011)
    burst(model, 10, 30)
    assert [s.sequence for s in model.lost] == [0x4008]
    assert [r.samples[SOURCE_A].sequence for r in model.rounds] == [0x4000 + n for n in (0, 1, 2, 3, 4, 5, 6, 7, 9)]
    assert model.counters()[sv.SAMPLES[SOURCE_A]] == 9
    assert model.rounds[-1].cycle == 1000 + 9 * 30 + 100


def test_longer_burst_loses_every_sample_past_the_eighth_but_the_last():
    model = configured(sources=0b011)
    burst(model, 12, 30)
    assert [s.sequence for s in model.lost] == [0x4008, 0x4009, 0x400A]
    assert model.counters()[sv.SAMPLES[SOURCE_A]] == 9


def test_syncs_at_the_round_rate_lose_nothing():
    model = configured(sources=0b011)
    burst(model, 12, sv.BURST_SPACING)
    assert model.lost == [] and len(model.rounds) == 12


def test_repeated_sequence_is_no_new_place_in_a_burst():
    model = configured(sources=0b011)
    for index in range(10):
        model.frame(1000 + 30 * index, SOURCE_A, sync(0x4000 + min(index, 8), BASE, two_step=False, origin=BASE))
    model.finish(4000)
    assert model.lost == [] and len(model.rounds) == 9


# -----------------------------------------------------------------------------
# Closed loop
# -----------------------------------------------------------------------------
def test_loop_pulls_in_a_rate_error():
    """A clock 50 ppm slow against the grandmaster, sampled every 3,000 cycles of 3.2 ns:
    a positive offset must lower the addend, and the integral must settle at the rate error."""
    interval = 3000
    model = configured(kp=11, ki=13 | 2 << 16, lock_ns=1, unlock_ns=50, step_ns=100_000, period=10 * interval)
    rate_error = 50 * NOMINAL // 1_000_000
    phase = 300 * NS
    for number in range(1, 41):
        result = offset_round(model, number * interval, phase)
        phase += (result.addend - NOMINAL - rate_error) * interval >> 16
    assert model.state() == LOCKED
    assert abs(phase) < NS
    assert abs(result.integral - rate_error) < rate_error // 100
