# =============================================================================
# test_servo.py : servo unit tests against the reference of section 3.16
# =============================================================================
import cocotb
from cocotb.triggers import FallingEdge, Timer

from servo_bench import A, B, GM_ID, K, ServoBench
from servo_ref import ADDRESS, COUNTERS, HALF

STEPS = COUNTERS.index("STEPS")

NS16 = 1 << 16
KP = (0xF000 | (3 << 16))  # -4096 >> 3
KI = (0xFF00 | (6 << 16))  # -256 >> 6
ROUND_PERIOD = 8000
SETTLE = 900


async def ring_round(bench, seq, offsets, pps=None, two_step=True, vlan=False, hsr=False,
                     settle=SETTLE, drop_follow=(), corr=None):
    """One round: an optional PPS capture, then the ring samples in port order."""
    if pps is not None:
        await bench.pps(pps)
    for port, offset in sorted(offsets.items()):
        await bench.sample(port, seq, offset, two_step=two_step, vlan=vlan, hsr=hsr,
                           drop_follow=port in drop_follow, corr=corr)
    await bench.wait(settle)


async def lock(bench, first_seq, rounds=5, pps=False):
    """Small offsets until the model says LOCKED."""
    seq = first_seq
    for _ in range(rounds):
        offset = bench.rng.randrange(-40 * NS16, 40 * NS16)
        await ring_round(bench, seq, {A: offset, B: offset + 3 * NS16}, pps=offset if pps else None)
        seq += 1
    return seq


# -----------------------------------------------------------------------------
# Receivers
# -----------------------------------------------------------------------------
@cocotb.test()
async def receiver_tags_and_steps(dut):
    """Sync and Follow_Up with and without VLAN and HSR tags, one-step and two-step, on both ports."""
    bench = ServoBench(dut, seed=3)
    await bench.start()
    await bench.configure(ctrl=0x3, KP=KP, KI=KI, LOCK_COUNT=100)
    bench.set_link(A, 0x1234, -0x5678)
    seq = 10
    for vlan in (False, True):
        for hsr in (False, True):
            for two_step in (True, False):
                offset = bench.rng.randrange(-500 * NS16, 500 * NS16)
                await ring_round(bench, seq, {A: offset}, two_step=two_step, vlan=vlan, hsr=hsr)
                await bench.check("A vlan %d hsr %d two-step %d" % (vlan, hsr, two_step))
                seq += 1
    await bench.write("SERVO_CTRL", 0x5)
    bench.set_link(B, -0x40, 0x777)
    for vlan, hsr in ((True, True), (False, True)):
        await ring_round(bench, seq, {B: 77 * NS16 + 5}, vlan=vlan, hsr=hsr)
        seq += 1
    await bench.check("port B")
    # corrections of most of a second both ways: the remainder is brought back from either side
    for corr in ((-900_000_000 * NS16, 50_000_000 * NS16), (450_000_000 * NS16, 499_999_999 * NS16 + 7),
                 (-(K - 1), 0)):
        await ring_round(bench, seq, {B: 9 * NS16}, corr=corr)
        seq += 1
    await bench.check("large corrections")
    # the same sequenceId twice on one port: the round keeps the first
    await bench.write("SERVO_CTRL", 0x7)
    await bench.sample(B, seq, 30 * NS16, two_step=False)
    await bench.sample(B, seq, 260 * NS16, two_step=False)
    await bench.sample(A, seq, 40 * NS16, two_step=False)
    await bench.wait(SETTLE)
    seq += 1
    await bench.check("same sequenceId twice")
    # phase at and just below the half second
    for offset in (HALF, HALF - 1, -HALF, -HALF - 1):
        await ring_round(bench, seq, {B: offset})
        seq += 1
        await bench.check("half second %d" % offset)


@cocotb.test()
async def receiver_rejects(dut):
    """Frames that are not the grandmaster's, end bad or are short are ignored; Follow_Up counters."""
    bench = ServoBench(dut, seed=4)
    await bench.start()
    await bench.configure(ctrl=0x3)
    t2 = (1000, 5000, 7)
    origin = (1000, 0)
    # not taken: bad end, domain, identity, version, length, a cut message, other types
    await bench.frame(A, 0, 1, 0, origin, t2, status=1)
    await bench.frame(A, 0, 2, 0, origin, t2, domain=5)
    await bench.frame(A, 0, 3, 0, origin, t2, gm=GM_ID ^ 1)
    await bench.frame(A, 0, 4, 0, origin, t2, gm=GM_ID ^ (1 << 63), vlan=True)
    await bench.frame(A, 0, 5, 0, origin, t2, version=1)
    await bench.frame(A, 0, 6, 0, origin, t2, length=43)
    await bench.frame(A, 0, 7, 0, origin, t2, vlan=True, hsr=True, cut=1)
    await bench.frame(A, 0xB, 8, 0, origin, t2)
    await bench.frame(A, 0, 9, 0, origin, t2, two_step=True, status=4)
    await bench.frame(A, 8, 9, 0, origin, t2)
    # the bad Sync left nothing pending, so that Follow_Up is unmatched
    await bench.wait(SETTLE)
    await bench.check("ignored frames")
    # two-step Sync replaced by another: one missing; a Follow_Up of the older one: unmatched
    await bench.frame(A, 0, 20, 0, (0, 0), t2, two_step=True)
    await bench.frame(A, 0, 21, 0, (0, 0), t2, two_step=True, hsr=True)
    await bench.frame(A, 8, 20, 0, origin, (0, 0, 0))
    await bench.frame(A, 8, 21, 0, origin, (0, 0, 0), hsr=True)
    # a one-step Sync replacing a pending two-step one counts it missing too
    await bench.frame(A, 0, 22, 0, (0, 0), t2, two_step=True)
    await bench.frame(A, 0, 23, 0, origin, t2)
    await bench.frame(A, 8, 22, 0, origin, (0, 0, 0))
    await bench.wait(SETTLE)
    await bench.check("follow-up counters")
    # a source that is not enabled gives nothing
    await bench.frame(B, 0, 30, 0, origin, t2)
    await bench.wait(SETTLE)
    await bench.check("source B disabled")


@cocotb.test()
async def sample_range(dut):
    """Correction sums at plus or minus one second and offsets beyond 2^31 seconds are not used."""
    bench = ServoBench(dut, seed=5)
    await bench.start()
    await bench.configure(ctrl=0x3, STEP_THRESHOLD=0x3FFFFFFF)
    origin = (5_000_000_000, 999_999_999)
    t2 = (5_000_000_001, 1, 0)
    await bench.frame(A, 0, 1, K, origin, t2)
    await bench.frame(A, 0, 2, -K, origin, t2)
    await bench.frame(A, 0, 3, K - 1, origin, t2)
    await bench.wait(SETTLE)
    await bench.frame(A, 0, 4, 0, (0, 0), (1 << 31, 0, 0))
    await bench.frame(A, 0, 5, 0, ((1 << 31) + 10, 0), (0, 0, 0))
    await bench.frame(A, 0, 6, 0, (0, 3), ((1 << 31) - 1, 999_999_999, 0xFFFF))
    await bench.wait(SETTLE)
    await bench.check("range")


# -----------------------------------------------------------------------------
# Vote
# -----------------------------------------------------------------------------
@cocotb.test()
async def vote_outcomes(dut):
    """Every vote outcome with three, two and one sources, and the PPS on its own."""
    bench = ServoBench(dut, seed=6)
    await bench.start()
    await bench.configure(ctrl=0xF, KP=KP, KI=KI, LOCK_COUNT=100, VOTE_THRESHOLD=1000)
    far = 5000 * NS16
    cases = [
        ({A: 100 * NS16, B: 300 * NS16}, 200 * NS16),  # median
        ({A: 100 * NS16, B: 100 * NS16 + 3}, 100 * NS16 + 1000 * NS16 + 1),  # median, edges
        ({A: far, B: 100 * NS16}, 50 * NS16),  # reject A
        ({A: 100 * NS16, B: -far}, 50 * NS16),  # reject B
        ({A: 100 * NS16, B: 130 * NS16}, far),  # reject PPS
        ({A: 0, B: 2 * far}, -2 * far),  # no majority of three
        ({A: -HALF + 5 * NS16, B: HALF - 5 * NS16}, HALF - 3),  # phases across the half second
        ({A: -101 * NS16 - 1, B: -131 * NS16 + 3}, 7 * far + 1),  # reject PPS, odd pair
        ({A: 11 * NS16 + 7, B: -far}, 13 * NS16 + 5),  # reject B, odd pair
        ({A: HALF, B: HALF}, -HALF + 10 * NS16),  # the half second is the next second's phase
        ({A: HALF - 10 * NS16, B: HALF + 10 * NS16}, None),  # B's whole second one above A's
        ({A: -HALF + 10 * NS16, B: -HALF - 10 * NS16}, None),  # and one below
    ]
    seq = 100
    for offsets, pps in cases:
        await ring_round(bench, seq, offsets, pps=pps)
        await bench.check("three sources, round %d" % seq)
        seq += 1
    # two sources: the PPS sample aged out, then the PPS with one ring port
    await bench.write("PPS_AGE", 10)
    for offsets in ({A: 10 * NS16, B: 900 * NS16 + 1}, {A: -10 * NS16 + 1, B: 90 * NS16 + 1},
                    {A: 10 * NS16, B: 2000 * NS16}):
        await ring_round(bench, seq, offsets, pps=0)
        await bench.check("A and B, round %d" % seq)
        seq += 1
    await bench.write("PPS_AGE", 4000)
    for offsets, pps in (({A: 10 * NS16}, 20 * NS16), ({B: 10 * NS16}, far)):
        await ring_round(bench, seq, offsets, pps=pps)
        await bench.check("one ring port and PPS, round %d" % seq)
        seq += 1
    # one source
    await ring_round(bench, seq, {B: -7 * NS16})
    await bench.check("B alone")
    seq += 1
    # B two seconds from A: taken as 2^62 away
    await ring_round(bench, seq, {A: 20 * NS16, B: 2 * K + 20 * NS16}, pps=25 * NS16)
    await bench.check("B two seconds away")
    seq += 1
    # PPS alone closes a round of its own
    await bench.write("SERVO_CTRL", 0x9)
    for phase in (123 * NS16 + 9, -77 * NS16):
        await bench.pps(phase)
        await bench.wait(SETTLE)
        await bench.check("PPS alone")
    assert {"one", "two_agree", "two_split", "three_median", "three_reject",
            "three_split"} <= bench.seen_outcomes, bench.seen_outcomes


@cocotb.test()
async def cold_start_whole_seconds(dut):
    """Grandmaster seconds ahead with one or two ring ports and the PPS: no rejection, a step, then lock."""
    bench = ServoBench(dut, seed=7)
    await bench.start()
    await bench.configure(ctrl=0xB, KP=KP, KI=KI, LOCK_COUNT=2)
    await ring_round(bench, 1, {A: -1_700_000_000 * K + 300 * NS16}, pps=320 * NS16)
    await bench.check("A and PPS, seconds behind")
    assert bench.model.rounds[-1]["stepped"] and not bench.model.rounds[-1]["flagged"]
    await ring_round(bench, 2, {A: 40 * NS16}, pps=45 * NS16)
    await ring_round(bench, 3, {A: 30 * NS16}, pps=35 * NS16)
    await bench.check("relocked")
    await bench.write("SERVO_CTRL", 0xF)
    await ring_round(bench, 4, {A: 7 * K + 250 * NS16, B: 7 * K + 260 * NS16}, pps=255 * NS16)
    await bench.check("three sources, seconds ahead")
    assert bench.model.rounds[-1]["stepped"] and not bench.model.rounds[-1]["flagged"]


async def whole_round(bench, seq, offsets, pps, outcome, note, settle=SETTLE):
    """A round of A and B apart in whole seconds, checked against the reference, with no step."""
    steps = len(bench.model.steps)
    await ring_round(bench, seq, offsets, pps=pps, settle=settle)
    await bench.check(note)
    record = bench.model.rounds[-1]
    assert record["outcome"] == outcome, "stimulus: %s gave %s" % (note, record["outcome"])
    assert len(bench.model.steps) == steps and not record["stepped"], "%s stepped" % note
    return record


@cocotb.test()
async def whole_second_locked(dut):
    """LOCKED with A a second ahead or B a second behind: the ring within half a second of the local
    clock is kept, the other rejected, the PPS only votes on the kept one's phase; no step."""
    bench = ServoBench(dut, seed=31)
    await bench.start()
    await bench.configure(ctrl=0xF, KP=KP, KI=KI, LOCK_COUNT=3, VOTE_THRESHOLD=1000)
    seq = await lock(bench, 1, rounds=3, pps=True)
    # the round that reaches LOCKED is still in the servo when the next one is voted
    await ring_round(bench, seq, {A: 12 * NS16, B: 14 * NS16}, pps=13 * NS16, settle=40)
    seq += 1
    record = await whole_round(bench, seq, {A: K + 20 * NS16, B: 20 * NS16}, 22 * NS16, "tie_b_two_agree",
                               "A one second ahead, just after locking")
    assert record["state"] == 2 and record["rejected"] == [A]
    seq += 1
    for offsets, pps, outcome in (
            ({A: K - 30 * NS16, B: -30 * NS16}, -31 * NS16, "tie_b_two_agree"),
            ({A: 15 * NS16, B: -K + 15 * NS16}, 16 * NS16, "tie_a_two_agree"),
            ({A: 7 * NS16, B: K + 7 * NS16}, 6 * NS16, "tie_a_two_agree"),
            ({A: 5 * K + 10 * NS16, B: 11 * NS16}, 10 * NS16, "tie_b_two_agree"),
            ({A: 15 * NS16, B: -K + 15 * NS16}, 4000 * NS16, "tie_a_two_split")):
        await whole_round(bench, seq, offsets, pps, outcome, "locked, round %d" % seq)
        seq += 1
    await bench.write("PPS_AGE", 10)
    await whole_round(bench, seq, {A: K + 20 * NS16, B: 20 * NS16}, None, "tie_b_one", "locked, no PPS")
    assert bench.model.state == 2 and bench.model.counters["STEPS"] == 0
    assert bench.model.counters["REJECT_A"] == 4 and bench.model.counters["REJECT_B"] == 3


@cocotb.test()
async def whole_second_holdover(dut):
    """HOLDOVER with A a second ahead: B and the PPS carry the round and the clock locks again."""
    bench = ServoBench(dut, seed=32)
    await bench.start()
    await bench.configure(ctrl=0xF, KP=KP, KI=KI, LOCK_COUNT=2, MISS_LIMIT=2, ROUND_PERIOD=ROUND_PERIOD)
    seq = await lock(bench, 1, rounds=3, pps=True)
    await bench.wait(2 * ROUND_PERIOD + ROUND_PERIOD // 2)
    await bench.check("holdover")
    assert bench.model.state == 3, "stimulus: not in HOLDOVER"
    record = await whole_round(bench, seq, {A: K + 25 * NS16, B: 25 * NS16}, 24 * NS16, "tie_b_two_agree",
                               "HOLDOVER, A one second ahead")
    assert record["state"] == 3 and bench.model.state == 2
    seq += 1
    await bench.wait(2 * ROUND_PERIOD + ROUND_PERIOD // 2)
    await whole_round(bench, seq, {A: -40 * NS16, B: -K - 40 * NS16}, None, "tie_a_one",
                      "HOLDOVER, B one second behind, no PPS")


@cocotb.test()
async def whole_second_no_majority(dut):
    """A and B apart in whole seconds outside LOCKED and HOLDOVER, or with neither W 0: no majority,
    whatever the PPS says; the same seconds on both rings still step once."""
    bench = ServoBench(dut, seed=33)
    await bench.start()
    await bench.configure(ctrl=0xF, KP=KP, KI=KI, LOCK_COUNT=3, VOTE_THRESHOLD=1000)
    seq = 1
    await whole_round(bench, seq, {A: K + 10 * NS16, B: 10 * NS16}, 10 * NS16, "whole_split",
                      "FREE_RUN, A one second ahead")
    seq += 1
    seq = await lock(bench, seq, rounds=1, pps=True)
    assert bench.model.state == 1, "stimulus: not in LOCKING"
    for offsets, pps in (({A: K + 10 * NS16, B: 10 * NS16}, 10 * NS16),
                         ({A: 10 * NS16, B: -K + 10 * NS16}, None)):
        await whole_round(bench, seq, offsets, pps, "whole_split", "LOCKING, round %d" % seq)
        seq += 1
    seq = await lock(bench, seq, rounds=3, pps=True)
    assert bench.model.state == 2, "stimulus: not LOCKED"
    for offsets, pps in (({A: K + 10 * NS16, B: 2 * K + 10 * NS16}, 10 * NS16),
                         ({A: 3 * K, B: -2 * K}, 0),
                         ({A: -K + 5 * NS16, B: K + 5 * NS16}, None)):
        await whole_round(bench, seq, offsets, pps, "whole_split", "LOCKED, neither W 0, round %d" % seq)
        seq += 1
    assert bench.model.counters["NO_MAJORITY"] == 6 and bench.model.state == 2
    assert bench.model.counters["REJECT_A"] == 0 and bench.model.counters["REJECT_B"] == 0
    # a grandmaster step seen alike on both rings steps once
    await ring_round(bench, seq, {A: 3 * K + 40 * NS16, B: 3 * K + 42 * NS16}, pps=41 * NS16)
    await bench.check("grandmaster step on both rings")
    assert bench.model.rounds[-1]["stepped"] and bench.model.counters["STEPS"] == 1
    assert bench.steps == bench.model.steps and len(bench.steps) == 1
    seq += 1
    await ring_round(bench, seq, {A: 20 * NS16, B: 22 * NS16}, pps=21 * NS16)
    await bench.check("after the step")
    assert len(bench.steps) == 1
    seq += 1
    # offsets that meet across a half second agree although W differs, and step by half a second
    await ring_round(bench, seq, {A: HALF - 5 * NS16, B: HALF + 5 * NS16}, pps=HALF - 1)
    await bench.check("W 0 and 1 across the half second")
    assert bench.model.rounds[-1]["outcome"] == "three_median" and len(bench.steps) == 2


async def lone_round(bench, seq, offsets, pps, outcome, note, drop=()):
    """A round of one ring source after the other's Follow_Up was lost, checked against the reference."""
    steps = len(bench.model.steps)
    await clear_of_timers(bench, span=SETTLE + 500)
    await ring_round(bench, seq, offsets, pps=pps, drop_follow=drop)
    await bench.check(note)
    record = bench.model.rounds[-1]
    assert outcome is None or record["outcome"] == outcome, "stimulus: %s gave %s" % (note, record["outcome"])
    return record, len(bench.model.steps) - steps


@cocotb.test()
async def lone_ring_locked(dut):
    """B's direction a second off: the tie-break keeps A, then A's Follow_Up is lost and B alone is
    rejected in LOCKED with and without the PPS, so the clock neither steps nor unlocks; a lone ring
    at W 0, with only one ring enabled and in LOCKING keeps its seconds."""
    bench = ServoBench(dut, seed=34)
    await bench.start()
    await bench.configure(ctrl=0xF, KP=KP, KI=KI, LOCK_COUNT=3, VOTE_THRESHOLD=1000)
    seq = await lock(bench, 1, rounds=4, pps=True)
    assert bench.model.state == 2, "stimulus: not LOCKED"
    await whole_round(bench, seq, {A: 20 * NS16, B: -K + 20 * NS16}, 21 * NS16, "tie_a_two_agree",
                      "B a second behind, A kept")
    seq += 1
    # A's Follow_Up lost, several rounds in a row: the PPS carries the phase, B is rejected
    for index in range(4):
        record, steps = await lone_round(bench, seq, {A: 22 * NS16, B: -K + 22 * NS16}, 21 * NS16,
                                         "lone_one", "B alone with the PPS, round %d" % index, drop=(A,))
        assert record["rejected"] == [B] and record["state"] == 2 and not steps
        assert bench.model.state == 2 and int(dut.clock_state.value) == 1, "left LOCKED"
        seq += 1
    assert bench.model.counters["REJECT_B"] == 5
    # without the PPS no source is left and the round uses no offset
    await bench.write("PPS_AGE", 10)
    record, steps = await lone_round(bench, seq, {A: 18 * NS16, B: -K + 18 * NS16}, None, "lone_none",
                                     "B alone without the PPS", drop=(A,))
    assert record["rejected"] == [B] and record["used"] is None and not steps
    seq += 1
    await whole_round(bench, seq, {A: 19 * NS16, B: -K + 19 * NS16}, None, "tie_a_one",
                      "both rings again, A kept")
    seq += 1
    record, steps = await lone_round(bench, seq, {A: K + 15 * NS16, B: 15 * NS16}, None, "lone_none",
                                     "A alone a second ahead", drop=(B,))
    assert record["rejected"] == [A] and not steps
    seq += 1
    await lone_round(bench, seq, {A: 16 * NS16, B: 16 * NS16}, None, "one", "A alone at W 0", drop=(B,))
    seq += 1
    assert bench.model.state == 2 and not bench.model.steps
    # one ring source enabled: its seconds stand
    await bench.write("SERVO_CTRL", 0xB)
    record, steps = await lone_round(bench, seq, {A: K + 15 * NS16}, None, "one", "only A enabled")
    assert record["stepped"] and steps == 1 and bench.model.state == 1
    seq += 1
    # LOCKING with both enabled: the lone ring's seconds stand
    await bench.write("SERVO_CTRL", 0xF)
    record, steps = await lone_round(bench, seq, {A: 17 * NS16, B: -K + 17 * NS16}, None, "one",
                                     "B alone in LOCKING", drop=(A,))
    assert record["state"] == 1 and record["stepped"] and steps == 1


@cocotb.test()
async def lone_ring_holdover(dut):
    """A lost on every round and B a second behind, no PPS: the rounds count as missed, LOCKED goes to
    HOLDOVER and then UNSYNCHRONIZED with B rejected throughout, and only then does B step the clock."""
    bench = ServoBench(dut, seed=35)
    await bench.start()
    await bench.configure(ctrl=0x7, KP=KP, KI=KI, LOCK_COUNT=3, MISS_LIMIT=2, ROUND_PERIOD=3000,
                          HOLDOVER_LIMIT=20)
    seq = await lock(bench, 1, rounds=4)
    assert bench.model.state == 2, "stimulus: not LOCKED"
    seen = set()
    for index in range(40):
        record, steps = await lone_round(bench, seq, {A: 0, B: -K + 30 * NS16}, None, None,
                                         "B alone, round %d" % index, drop=(A,))
        seq += 1
        seen.add(record["state"])
        if record["state"] in (2, 3):
            assert record["outcome"] == "lone_none" and record["rejected"] == [B] and not steps
        else:
            assert record["state"] == 4 and record["outcome"] == "one" and steps == 1
            assert bench.model.state == 1
            break
    else:
        raise AssertionError("stimulus: the clock never reached UNSYNCHRONIZED")
    assert {2, 3, 4} <= seen, seen
    assert ("LOCKED", "HOLDOVER") in bench.transitions and ("HOLDOVER", "UNSYNC") in bench.transitions


# -----------------------------------------------------------------------------
# Step and PI
# -----------------------------------------------------------------------------
@cocotb.test()
async def step_and_pi(dut):
    """Steps both ways with nanosecond borrow and carry, PI arithmetic, integral and addend limits."""
    bench = ServoBench(dut, seed=8)
    await bench.start()
    await bench.configure(ctrl=0x7, KP=KP, KI=KI, LOCK_COUNT=100, STEP_THRESHOLD=2000)
    seq = 1
    for offsets in ({A: 3 * K + 400_000_000 * NS16}, {A: -2 * K - 999_999_999 * NS16 - 5},
                    {A: 2_500 * NS16, B: 2_600 * NS16}, {A: -HALF + 1}, {A: 1999 * NS16 + 0xFFFF}):
        await ring_round(bench, seq, offsets)
        await bench.check("step round %d" % seq)
        seq += 1
    for _ in range(6):
        offset = bench.rng.randrange(-1999 * NS16, 1999 * NS16)
        await ring_round(bench, seq, {A: offset, B: offset + 7})
        await bench.check("PI round %d" % seq)
        seq += 1
    # integral saturates both ways, the addend clamps at 0 and 2^40 - 1
    await bench.write("KI", 0x7FFF)
    await bench.write("KP", 0x8000)
    for offset in (1999 * NS16, 1999 * NS16, -1999 * NS16, -1999 * NS16, -1999 * NS16):
        await ring_round(bench, seq, {A: offset})
        await bench.check("limits round %d" % seq)
        seq += 1
    # a vote threshold beyond a second lets A and B a second apart agree, and
    # the step's nanoseconds then start at or beyond a whole second
    await bench.write("VOTE_THRESHOLD", 0x3FFFFFFF)
    await ring_round(bench, seq, {A: -HALF, B: -HALF - K})
    await bench.check("step of more than a second of nanoseconds")
    assert bench.model.rounds[-1]["outcome"] == "two_agree" and bench.model.steps[-1] == (1, 0)
    seq += 1
    await bench.write("VOTE_THRESHOLD", 1000)
    # shift of 63 leaves only the sign
    await bench.write("KI", (63 << 16) | 0x0001)
    await bench.write("KP", (40 << 16) | 0x7FFF)
    await ring_round(bench, seq, {A: -5 * NS16})
    await bench.check("large shifts")


async def step_seen(bench):
    """Waits for the step request and returns its clock cycle."""
    while not int(bench.dut.srv_step_valid.value):
        await FallingEdge(bench.dut.clk)
    return bench.clock_cycle()


async def until_cycle(bench, cycle):
    """Returns at the falling edge of cycle, so that what is sent next starts in the cycle after."""
    while bench.clock_cycle() < cycle:
        await FallingEdge(bench.dut.clk)


async def one_step_at(bench, port, seq, offset, first):
    """A one-step Sync whose first beat is in cycle first."""
    await until_cycle(bench, first - 1)
    await bench.sample(port, seq, offset, two_step=False)


async def pps_at(bench, phase, capture):
    await until_cycle(bench, capture - 1)
    await bench.pps(phase)


async def stepping_round(bench, seq):
    await bench.sample(A, seq, 4 * K + 10 * NS16)
    await bench.sample(B, seq, 4 * K + 12 * NS16)


@cocotb.test()
async def step_stamp_window(dut):
    """Syncs with a first beat up to 8 cycles after the step request, or in progress at it, and
    PPS captures up to 4 cycles after it carry the time from before the step: dropped without a
    count. One cycle later they are used, and a Follow_Up after the step meets no pending Sync."""
    bench = ServoBench(dut, seed=14)
    await bench.start()
    await bench.configure(ctrl=0xF, LOCK_COUNT=8)
    seq = 1

    # a Sync on A in progress at the step, one on B at 8 cycles, a capture at 4
    await stepping_round(bench, seq)
    seq += 1
    origin = (bench.origin_sec + seq, 1000)
    t2 = (origin[0], origin[1] + 10, 0)
    held = cocotb.start_soon(bench.frame(A, 0, seq, 0, origin, t2, pause=lambda: step_seen(bench)))
    step = await step_seen(bench)
    late = cocotb.start_soon(one_step_at(bench, B, seq, 10 * NS16, step + 8))
    await pps_at(bench, 10 * NS16, step + 4)
    await held
    await late
    await bench.wait(SETTLE)
    await bench.check("stamps before the first step")
    counters = bench.model.counters
    assert (counters["SAMPLES_A"], counters["SAMPLES_B"], counters["SAMPLES_PPS"]) == (1, 1, 0)

    # a Sync on A at 9 cycles and a capture at 5 are used; B's two-step Sync at 8 is dropped
    seq += 1
    await stepping_round(bench, seq)
    seq += 1
    step = await step_seen(bench)
    used = cocotb.start_soon(one_step_at(bench, A, seq, 10 * NS16, step + 9))
    await pps_at(bench, 10 * NS16, step + 5)
    await until_cycle(bench, step + 7)
    dropped = cocotb.start_soon(bench.sample(B, seq, 11 * NS16))
    await used
    await dropped
    await bench.sample(B, seq, 11 * NS16)
    await bench.wait(SETTLE)
    await bench.check("stamps after the second step")
    counters = bench.model.counters
    assert (counters["SAMPLES_A"], counters["SAMPLES_B"], counters["SAMPLES_PPS"]) == (3, 3, 1)
    assert counters["FU_UNMATCHED_B"] == 1 and counters["STEPS"] == 2

    # B's two-step Sync at 9 cycles is used, A's one-step Sync at 8 is not
    seq += 1
    await stepping_round(bench, seq)
    seq += 1
    step = await step_seen(bench)
    dropped = cocotb.start_soon(one_step_at(bench, A, seq, 10 * NS16, step + 8))
    await until_cycle(bench, step + 8)
    await bench.sample(B, seq, 12 * NS16)
    await dropped
    await bench.sample(A, seq, 9 * NS16, two_step=False)
    await bench.wait(SETTLE)
    await bench.check("stamps after the third step")
    counters = bench.model.counters
    assert (counters["SAMPLES_A"], counters["SAMPLES_B"]) == (5, 5) and counters["STEPS"] == 3


BURST = 9


@cocotb.test()
async def burst_of_rounds(dut):
    """LOCKED; nine one-step Syncs on A back to back, each with a new sequenceId, close rounds
    faster than the servo takes them: nine samples and nine rounds, each voted and used in order."""
    bench = ServoBench(dut, seed=29)
    await bench.start()
    await bench.configure(ctrl=0xF, KP=KP, KI=KI, LOCK_COUNT=3)
    seq = await lock(bench, 1, rounds=4)
    await bench.check("locked")
    rounds = bench.model.round_count
    samples = bench.model.counters["SAMPLES_A"]
    for index in range(BURST):
        await bench.sample(A, seq + index, bench.rng.randrange(-40 * NS16, 40 * NS16), two_step=False)
    await bench.wait(4 * SETTLE)
    await bench.check("burst")
    assert bench.model.round_count == rounds + BURST and bench.model.counters["SAMPLES_A"] == samples + BURST


# -----------------------------------------------------------------------------
# Clock state
# -----------------------------------------------------------------------------
@cocotb.test()
async def state_transitions(dut):
    """Every transition of the clock state table, each with its interrupt event."""
    bench = ServoBench(dut, seed=9)
    await bench.start()
    await bench.configure(ctrl=0x7, KP=KP, KI=KI, LOCK_COUNT=3, MISS_LIMIT=2, ROUND_PERIOD=ROUND_PERIOD,
                          HOLDOVER_LIMIT=40)
    seq = await lock(bench, 1, rounds=4)
    await bench.check("FREE_RUN to LOCKING to LOCKED")
    await ring_round(bench, seq, {A: 5000 * NS16, B: 5000 * NS16})  # beyond unlock
    seq += 1
    seq = await lock(bench, seq, rounds=3)
    await bench.check("LOCKED to LOCKING and back")
    await bench.wait(2 * ROUND_PERIOD + ROUND_PERIOD // 2)
    await bench.check("LOCKED to HOLDOVER")
    await ring_round(bench, seq, {A: 20 * NS16, B: 22 * NS16})
    seq += 1
    await bench.check("HOLDOVER to LOCKED")
    await bench.wait(2 * ROUND_PERIOD + ROUND_PERIOD // 2)
    await ring_round(bench, seq, {A: 300 * NS16, B: 300 * NS16})  # beyond lock, within unlock
    seq += 1
    await bench.check("HOLDOVER to LOCKING")
    await bench.wait(2 * ROUND_PERIOD + ROUND_PERIOD // 2)
    await bench.check("LOCKING to FREE_RUN")
    seq = await lock(bench, seq, rounds=4)
    await bench.wait(2 * ROUND_PERIOD + ROUND_PERIOD // 2)
    await bench.wait(40 * 256)
    await bench.check("HOLDOVER to UNSYNCHRONIZED")
    await ring_round(bench, seq, {A: 30 * NS16, B: 30 * NS16})
    seq += 1
    await bench.check("UNSYNCHRONIZED to LOCKING")
    seq = await lock(bench, seq, rounds=3)
    await bench.wait(2 * ROUND_PERIOD + ROUND_PERIOD // 2 + 40 * 256)
    await ring_round(bench, seq, {A: 5 * K, B: 5 * K})
    seq += 1
    await bench.check("UNSYNCHRONIZED to LOCKING with a step")
    await ring_round(bench, seq, {A: 3 * K, B: 3 * K})
    seq += 1
    await bench.check("LOCKING to LOCKING with a step")
    seq = await lock(bench, seq, rounds=3)
    await ring_round(bench, seq, {A: -K, B: -K})
    seq += 1
    await bench.check("LOCKED to LOCKING with a step")
    seq = await lock(bench, seq, rounds=3)
    await bench.wait(2 * ROUND_PERIOD + ROUND_PERIOD // 2)
    await ring_round(bench, seq, {A: 2 * K, B: 2 * K})
    seq += 1
    await bench.check("HOLDOVER to LOCKING with a step")
    seq = await lock(bench, seq, rounds=3)
    await bench.write("SERVO_CTRL", 0)
    await bench.wait(20)
    await bench.check("any to FREE_RUN")
    # LOCK_COUNT 0 acts as 1
    await bench.write("LOCK_COUNT", 0)
    await bench.write("SERVO_CTRL", 0x7)
    await ring_round(bench, seq, {A: 2 * NS16, B: 2 * NS16})
    await ring_round(bench, seq + 1, {A: 2 * NS16, B: 2 * NS16})
    await bench.check("LOCK_COUNT 0")
    # disabled in HOLDOVER and in UNSYNCHRONIZED
    await bench.write("LOCK_COUNT", 3)
    seq = await lock(bench, seq + 2, rounds=4)
    await bench.wait(2 * ROUND_PERIOD + ROUND_PERIOD // 2)
    await bench.check("HOLDOVER before disable")
    await bench.write("SERVO_CTRL", 0)
    await bench.wait(20)
    await bench.check("HOLDOVER to FREE_RUN")
    await bench.write("SERVO_CTRL", 0x7)
    seq = await lock(bench, seq, rounds=4)
    await bench.wait(2 * ROUND_PERIOD + ROUND_PERIOD // 2 + 40 * 256)
    await bench.check("UNSYNCHRONIZED before disable")
    await bench.write("SERVO_CTRL", 0)
    await bench.wait(20)
    await bench.check("UNSYNCHRONIZED to FREE_RUN")
    assert bench.state_changes == len(bench.model.transitions), "%d state-change events, %d changes" % (
        bench.state_changes, len(bench.model.transitions))
    changes = {change for change in bench.model.transitions}
    for change in (("FREE_RUN", "LOCKING"), ("LOCKING", "LOCKED"), ("LOCKED", "LOCKING"),
                   ("LOCKED", "HOLDOVER"), ("LOCKING", "FREE_RUN"), ("HOLDOVER", "LOCKED"),
                   ("HOLDOVER", "LOCKING"), ("HOLDOVER", "UNSYNC"), ("UNSYNC", "LOCKING"),
                   ("LOCKED", "FREE_RUN"), ("HOLDOVER", "FREE_RUN"), ("UNSYNC", "FREE_RUN")):
        assert change in changes, "transition %s not made" % (change,)


@cocotb.test()
async def holdover_addend_clamps(dut):
    """N + I in holdover clamped at 0 with the integral saturated low, and at 2^40 - 1 with a large
    nominal addend and the integral saturated high."""
    bench = ServoBench(dut, seed=16)
    await bench.start()
    await bench.configure(ctrl=0x7, KP=0, KI=0x7FFF, LOCK_COUNT=1, MISS_LIMIT=2, ROUND_PERIOD=ROUND_PERIOD)
    seq = 1
    for _ in range(4):
        await ring_round(bench, seq, {A: 90 * NS16, B: 90 * NS16})
        seq += 1
    await bench.wait(2 * ROUND_PERIOD + ROUND_PERIOD // 2)
    await bench.check("holdover, integral saturated low")
    assert bench.model.state == 3 and bench.model.addend() == 0
    await bench.write("SERVO_CTRL", 0)
    nominal = 0xF0_0000_0000
    dut.cfg_nominal_addend.value = nominal
    bench.model.nominal = nominal
    await bench.write("SERVO_CTRL", 0x7)
    for _ in range(4):
        await ring_round(bench, seq, {A: -90 * NS16, B: -90 * NS16})
        seq += 1
    await bench.wait(2 * ROUND_PERIOD + ROUND_PERIOD // 2)
    await bench.check("holdover, integral saturated high")
    assert bench.model.state == 3 and bench.model.addend() == (1 << 40) - 1


@cocotb.test()
async def miss_limit_floor(dut):
    """MISS_LIMIT below 2 reads and acts as 2: one missed round never leaves LOCKED."""
    bench = ServoBench(dut, seed=10)
    await bench.start()
    await bench.configure(ctrl=0x7, LOCK_COUNT=2, ROUND_PERIOD=ROUND_PERIOD)
    for value in (0, 1):
        await bench.write("MISS_LIMIT", value)
        got = await bench.read(ADDRESS["MISS_LIMIT"])
        assert got == 2, "MISS_LIMIT written %d reads %d" % (value, got)
    seq = await lock(bench, 1, rounds=3)
    await bench.check("locked")
    # a Follow_Up lost on both ports: the round has no sample, one missed round
    await ring_round(bench, seq, {A: 0, B: 0}, drop_follow=(A, B), settle=ROUND_PERIOD + ROUND_PERIOD // 2)
    seq += 1
    await bench.check("one missed round")
    assert bench.model.state == 3 - 1, "model left LOCKED"
    await ring_round(bench, seq, {A: 4 * NS16, B: 4 * NS16})
    seq += 1
    await bench.wait(ROUND_PERIOD + ROUND_PERIOD // 2)
    await bench.check("one missed round again")
    await bench.wait(ROUND_PERIOD)
    await bench.check("second missed round: holdover")


@cocotb.test()
async def follow_up_loss_locked(dut):
    """Lost Follow_Ups while locked: single, every other on one port, once on both; never leaves LOCKED."""
    bench = ServoBench(dut, seed=11)
    await bench.start()
    await bench.configure(ctrl=0xF, KP=KP, KI=KI, LOCK_COUNT=2, ROUND_PERIOD=3 * SETTLE)
    seq = await lock(bench, 1, rounds=3, pps=True)
    await bench.check("locked")
    for index in range(8):
        offset = bench.rng.randrange(-30 * NS16, 30 * NS16)
        drop = (A,) if index in (0, 2, 4, 6) else ()
        if index == 5:
            drop = (A, B)
        await ring_round(bench, seq, {A: offset, B: offset + 2 * NS16}, pps=offset, drop_follow=drop)
        seq += 1
        await bench.check("round %d with %s lost" % (index, drop))
        assert bench.model.state == 2 and int(dut.clock_state.value) == 1, "left LOCKED"
    assert bench.transitions == bench.model.transitions


@cocotb.test()
async def disable_mid_run(dut):
    """Servo disabled while a step is due and while a PI round is worked on; enabled again."""
    bench = ServoBench(dut, seed=12)
    await bench.start()
    await bench.configure(ctrl=0x7, KP=KP, KI=KI, LOCK_COUNT=2)
    seq = await lock(bench, 1, rounds=3)
    await bench.check("locked")
    # Disable after the round that asks for a step has closed and before its
    # step is sent: the round is reported, the step is dropped.
    await bench.sample(A, seq, 3 * K)
    await bench.sample(B, seq, 3 * K)
    await bench.wait(20)
    bench.model.drop_due_step()
    await bench.write("SERVO_CTRL", 0x6)
    await bench.wait(SETTLE)
    await bench.check("disabled with a step due")
    assert int(dut.srv_active.value) == 0
    await bench.write("SERVO_CTRL", 0x7)
    seq = await lock(bench, seq + 1, rounds=3)
    await bench.check("enabled again")
    # disable 100 cycles after a PI round closed: reported with its integral
    await bench.sample(A, seq, 30 * NS16)
    await bench.sample(B, seq, 36 * NS16)
    await bench.wait(97)
    await bench.write("SERVO_CTRL", 0x6)
    await bench.wait(SETTLE)
    await bench.check("disabled during a PI round")
    assert bench.model.integral_report != 0 and bench.model.integral == 0


async def write_now(bench, name, value):
    """A register write offered in the current cycle rather than the next one."""
    dut = bench.dut
    dut.reg_wr_valid.value = 1
    dut.reg_wr_addr.value = ADDRESS[name]
    dut.reg_wr_data.value = value
    dut.reg_wr_strb.value = 0xF
    cycle = bench.cycle
    await FallingEdge(dut.clk)
    dut.reg_wr_valid.value = 0
    bench.model.write(name, value, cycle)


@cocotb.test()
async def disable_before_take(dut):
    """Servo disabled in each cycle from a stepping round's close until the servo has taken it, and
    enabled again after the round is done or in the next cycle: the round is reported, and neither its
    step nor any state change happens, before or after the enable. KI is 0, so the reported integral
    does not depend on whether the servo took the round before or after the disable cleared it."""
    bench = ServoBench(dut, seed=17)
    await bench.start()
    await bench.configure(ctrl=0x7, KP=KP, KI=0, LOCK_COUNT=2)
    vote = dut.u_vote
    pi = dut.u_pi
    seq = 1
    # vote state in the first cycle with the servo disabled (-1: the cycle it takes the
    # round), and in the first cycle enabled again, while the servo had not taken the round
    seen = {False: set(), True: set()}

    def vote_state():
        if int(pi.state_reg.value) != 0:
            return None
        state = int(vote.state_reg.value)
        return -1 if state == 0 and int(dut.round_close.value) else state

    for quick in (False, True):
        for delay in range(12):
            seq = await lock(bench, seq, rounds=3)
            assert bench.model.state == 2, "stimulus: not LOCKED"
            await bench.sample(A, seq, 3 * K)
            steps_task = cocotb.start_soon(bench.sample(B, seq, 3 * K))
            seq += 1
            for _ in range(200):
                await FallingEdge(dut.clk)
                if int(dut.u_round.close.value):
                    break
            else:
                raise AssertionError("stimulus: the round did not close")
            await steps_task
            await bench.wait(delay)
            bench.model.drop_due_step()
            await write_now(bench, "SERVO_CTRL", 0x6)
            seen[False].add(vote_state())
            if quick:
                await write_now(bench, "SERVO_CTRL", 0x7)
                seen[True].add(vote_state())
            await bench.wait(SETTLE)
            await bench.check("disabled %d cycles after the close%s" % (delay, ", enabled again at once"
                                                                       if quick else ""))
            assert bench.model.rounds[-1]["stepped"], "stimulus: the round did not ask for a step"
            if not quick:
                await bench.write("SERVO_CTRL", 0x7)
                await bench.wait(SETTLE)
                await bench.check("enabled again, delay %d" % delay)
            assert not bench.steps and bench.model.state == 0 and int(dut.state.value) == 0
    assert {-1, 1, 2, 3, 4, 5, 6, 7} <= seen[False], "disabled in vote states %s" % sorted(seen[False], key=str)
    assert {1, 2, 3, 4, 5, 6, 7} <= seen[True], "enabled again in vote states %s" % sorted(seen[True], key=str)


async def disable_after_close(bench, seq, delay, ctrl):
    """A one-step Sync of A 5 ms off closes a stepping round, and SERVO_CTRL bit 0 is cleared delay
    cycles after the close. Returns whether the step was made. The model drops the step when no step
    request was seen before the disable took effect."""
    dut = bench.dut
    steps = len(bench.steps)
    task = cocotb.start_soon(bench.sample(A, seq, 5_000_000 * NS16, two_step=False))
    for _ in range(300):
        await FallingEdge(dut.clk)
        if int(dut.u_round.close.value):
            break
    else:
        raise AssertionError("stimulus: the round did not close")
    await task
    await bench.wait(delay)
    dut.reg_wr_valid.value = 1
    dut.reg_wr_addr.value = ADDRESS["SERVO_CTRL"]
    dut.reg_wr_data.value = ctrl & ~1
    dut.reg_wr_strb.value = 0xF
    cycle = bench.cycle
    await FallingEdge(dut.clk)
    dut.reg_wr_valid.value = 0
    await bench.wait(4)
    made = len(bench.steps) > steps
    assert bench.model.rounds[-1]["stepped"], "stimulus: the round did not ask for a step"
    if not made:
        bench.model.drop_due_step()
    bench.model.write("SERVO_CTRL", ctrl & ~1, cycle)
    await bench.wait(SETTLE)
    return made


@cocotb.test()
async def disable_at_step_request(dut):
    """SERVO_CTRL bit 0 cleared in each cycle around a step request, from FREE_RUN and from LOCKED:
    STEPS counts only the steps made (srv_step_valid seen), the state is FREE_RUN, and ROUND_COUNT
    counts the round either way."""
    bench = ServoBench(dut, seed=19)
    await bench.start()
    await bench.configure(ctrl=0x3, KP=KP, KI=KI, LOCK_COUNT=2)
    seq = 1
    outcomes = {}
    for delay in range(8, 32):
        await bench.write("SERVO_CTRL", 0x3)
        rounds = bench.model.round_count
        outcomes[delay] = await disable_after_close(bench, seq, delay, 0x3)
        seq += 1
        await bench.check("FREE_RUN, disabled %d cycles after the close" % delay)
        assert bench.model.round_count == rounds + 1 and bench.model.state == 0
        assert bench.counts[STEPS] == len(bench.steps), "STEPS %d, steps made %d" % (bench.counts[STEPS], len(bench.steps))
    made = [d for d in outcomes if outcomes[d]]
    dropped = [d for d in outcomes if not outcomes[d]]
    assert made and dropped and max(dropped) < min(made), "stimulus: the sweep missed the request %s" % outcomes
    edge = max(dropped)

    # the same edge from LOCKED
    for delay in (edge - 1, edge, edge + 1):
        await bench.write("SERVO_CTRL", 0x3)
        seq = await lock(bench, seq, rounds=3)
        assert bench.model.state == 2, "stimulus: not LOCKED"
        await disable_after_close(bench, seq, delay, 0x3)
        seq += 1
        await bench.check("LOCKED, disabled %d cycles after the close" % delay)
        assert bench.counts[STEPS] == len(bench.steps)


@cocotb.test()
async def reset_mid_round_and_holdover(dut):
    """Reset between a Sync and its Follow_Up, and in holdover; a register access in the first cycle after."""
    bench = ServoBench(dut, seed=13)
    await bench.start()
    await bench.configure(ctrl=0x7, LOCK_COUNT=2, ROUND_PERIOD=ROUND_PERIOD)
    seq = await lock(bench, 1, rounds=3)
    await bench.frame(A, 0, seq, 0, (0, 0), (100, 0, 0), two_step=True)
    await bench.reset(3)
    # first cycle after reset: read, then write and read back
    dut.reg_rd_valid.value = 1
    dut.reg_rd_addr.value = ADDRESS["MISS_LIMIT"]
    await Timer(100, unit="ps")
    assert int(dut.reg_rd_hit.value) == 1 and int(dut.reg_rd_data.value) == 3, "MISS_LIMIT after reset"
    await FallingEdge(dut.clk)
    dut.reg_rd_valid.value = 0
    await bench.check("after reset mid-round")
    await bench.configure(ctrl=0x7, LOCK_COUNT=2, ROUND_PERIOD=ROUND_PERIOD)
    # the Follow_Up of the Sync before reset is unmatched
    await bench.frame(A, 8, seq, 0, (100, 0), (0, 0, 0))
    seq = await lock(bench, seq + 1, rounds=3)
    await bench.wait(2 * ROUND_PERIOD + ROUND_PERIOD // 2)
    await bench.check("holdover")
    await bench.reset(2)
    dut.reg_wr_valid.value = 1
    dut.reg_wr_addr.value = ADDRESS["SERVO_CTRL"]
    dut.reg_wr_data.value = 0x7
    dut.reg_wr_strb.value = 0xF
    cycle = bench.cycle
    await FallingEdge(dut.clk)
    dut.reg_wr_valid.value = 0
    bench.model.write("SERVO_CTRL", 0x7, cycle)
    got = await bench.read(ADDRESS["SERVO_CTRL"], wait=False)
    assert got == 0x7, "SERVO_CTRL written in the first cycle after reset reads 0x%X" % got
    await bench.check("after reset in holdover")
    assert int(dut.clock_state.value) == 0


# -----------------------------------------------------------------------------
# Random rounds
# -----------------------------------------------------------------------------
async def clear_of_timers(bench, span=700, guard=200):
    """Wait until no timed rule of the reference falls in the next span cycles,
    so that the unit's pipeline delay cannot reorder a round and a timeout."""
    model = bench.model
    while True:
        model.advance(bench.cycle)
        now = bench.cycle
        due = []
        if model.enabled:
            period = max(model.reg["ROUND_PERIOD"], 1)
            due.append(model.restart + period)
            if model.state == 3:
                due.append(model.hold_start + (model.reg["HOLDOVER_LIMIT"] << 8))
        if model.pps_sample is not None:
            due.append(model.pps_sample[1] + model.reg["PPS_AGE"])
        near = [when for when in due if now - guard <= when <= now + span + guard]
        if not near:
            return
        await bench.wait(max(near) + guard - now + 1)


@cocotb.test()
async def random_rounds(dut):
    """Random rounds: sources, tags, one-step and two-step, lost Follow_Ups, outliers, steps and
    missed rounds, checked against the reference after every round."""
    bench = ServoBench(dut, seed=21)
    rng = bench.rng
    await bench.start()
    await bench.configure(ctrl=0xF, KP=(4 << 16) | 0xFF00, KI=(9 << 16) | 0xFFC0, LOCK_COUNT=3,
                          ROUND_PERIOD=5000, PPS_AGE=1500, HOLDOVER_LIMIT=30, VOTE_THRESHOLD=400)
    bench.set_link(A, 0x3200, 0x180)
    bench.set_link(B, 0x2F00, -0x200)
    bench.bubble_rate = 0.05
    drift = 0
    seq = 1
    for index in range(150):
        await clear_of_timers(bench)
        roll = rng.random()
        if roll < 0.04:
            ctrl = rng.choice([0xF, 0xB, 0xD, 0x7, 0x9, 0x3])
            await bench.write("SERVO_CTRL", ctrl)
            await clear_of_timers(bench)
        elif roll < 0.08:
            await bench.wait(rng.choice([1, 2, 3]) * 5000 + 2500)
            continue
        drift += rng.randrange(-30, 31) * NS16
        offsets = {A: drift + rng.randrange(-NS16, NS16), B: drift + rng.randrange(-NS16, NS16)}
        pps = drift + rng.randrange(-NS16, NS16)
        kind = rng.random()
        if kind < 0.08:
            offsets[rng.choice([A, B])] += rng.choice([-1, 1]) * rng.randrange(2000, 9000) * NS16
        elif kind < 0.12:
            pps += rng.choice([-1, 1]) * rng.randrange(2000, 9000) * NS16
        elif kind < 0.15:
            jump = rng.choice([rng.randrange(-3, 4) * K, 0]) + rng.randrange(-HALF, HALF)
            offsets = {port: value + jump for port, value in offsets.items()}
            pps += jump
            drift = 0
        elif kind < 0.20:
            del offsets[rng.choice([A, B])]
        drop = tuple(port for port in (A, B) if rng.random() < 0.12)
        pps_value = None if rng.random() < 0.2 else ((pps + HALF) % K) - HALF
        two_step = rng.random() < 0.8
        await ring_round(bench, seq, offsets, pps=pps_value, two_step=two_step, vlan=rng.random() < 0.5,
                         hsr=rng.random() < 0.5, settle=SETTLE + rng.randrange(0, 400), drop_follow=drop)
        seq = (seq + 1) & 0xFFFF
        await bench.check("random round %d" % index)
    dut._log.info("random rounds: counters %s, outcomes %s, transitions %d", bench.model.counters,
                  sorted(bench.seen_outcomes), len(bench.model.transitions))
    assert len(bench.model.steps) >= 2 and bench.model.counters["MISSED_ROUNDS"] >= 2
    assert {"LOCKED", "HOLDOVER"} <= {to for _, to in bench.model.transitions}


@cocotb.test()
async def register_access(dut):
    """Reset values, read-back of every configuration register with byte strobes, MISS_LIMIT floor,
    undefined addresses of the region read 0, read-only registers ignore writes."""
    bench = ServoBench(dut, seed=15)
    await bench.start()
    resets = {"SERVO_CTRL": 0, "SERVO_STATE": 0, "SERVO_STATUS": 0, "GM_ID_HI": 0, "GM_ID_LO": 0,
              "SERVO_DOMAIN": 0, "KP": 0, "KI": 0, "STEP_THRESHOLD": 0x000F4240, "LOCK_THRESHOLD": 0x64,
              "UNLOCK_THRESHOLD": 0x3E8, "VOTE_THRESHOLD": 0x3E8, "LOCK_COUNT": 4, "MISS_LIMIT": 3,
              "ROUND_WAIT": 0x0004C4B4, "ROUND_PERIOD": 0x1BF08EB0, "HOLDOVER_LIMIT": 0x045D964B,
              "PPS_DELAY": 0, "PPS_AGE": 0x12A05F20, "SERVO_ADDEND_HI": 3, "SERVO_ADDEND_LO": 0x33333333,
              "INTEGRAL_HI": 0, "INTEGRAL_LO": 0, "ROUND_COUNT": 0}
    for name, value in resets.items():
        got = await bench.read(ADDRESS[name])
        assert got == value, "%s reset 0x%08X, expected 0x%08X" % (name, got, value)
    widths = {"GM_ID_HI": 32, "GM_ID_LO": 32, "SERVO_DOMAIN": 8, "KP": 22, "KI": 22, "STEP_THRESHOLD": 30,
              "LOCK_THRESHOLD": 30, "UNLOCK_THRESHOLD": 30, "VOTE_THRESHOLD": 30, "LOCK_COUNT": 8,
              "ROUND_WAIT": 32, "ROUND_PERIOD": 32, "HOLDOVER_LIMIT": 32, "PPS_DELAY": 32, "PPS_AGE": 32}
    rng = bench.rng
    for name, width in widths.items():
        value = rng.getrandbits(32)
        await bench.write(name, value)
        got = await bench.read(ADDRESS[name])
        assert got == value & ((1 << width) - 1), "%s reads 0x%08X after 0x%08X" % (name, got, value)
        # one byte lane only
        dut.reg_wr_valid.value = 1
        dut.reg_wr_addr.value = ADDRESS[name]
        dut.reg_wr_data.value = 0xA5A5A5A5
        dut.reg_wr_strb.value = 0x2
        await FallingEdge(dut.clk)
        dut.reg_wr_valid.value = 0
        want = ((value & ~0xFF00) | 0xA500) & ((1 << width) - 1)
        got = await bench.read(ADDRESS[name])
        assert got == want, "%s reads 0x%08X after a lane-1 write, expected 0x%08X" % (name, got, want)
    for value, want in ((0, 2), (1, 2), (2, 2), (0x1FF, 0xFF)):
        await bench.write("MISS_LIMIT", value)
        got = await bench.read(ADDRESS["MISS_LIMIT"])
        assert got == want, "MISS_LIMIT %d reads %d" % (value, got)
    for address in (0x80C, 0x854, 0x8FC, 0x898):
        got = await bench.read(address)
        assert got == 0, "undefined 0x%04X reads 0x%08X" % (address, got)
    for name in ("SERVO_STATE", "SERVO_STATUS", "INTEGRAL_LO", "ROUND_COUNT", "SERVO_ADDEND_LO"):
        before = await bench.read(ADDRESS[name])
        dut.reg_wr_valid.value = 1
        dut.reg_wr_addr.value = ADDRESS[name]
        dut.reg_wr_data.value = 0xFFFFFFFF
        dut.reg_wr_strb.value = 0xF
        await FallingEdge(dut.clk)
        dut.reg_wr_valid.value = 0
        got = await bench.read(ADDRESS[name])
        assert got == before, "read-only %s changed to 0x%08X" % (name, got)
    dut.reg_rd_valid.value = 1
    dut.reg_rd_addr.value = 0x0900
    await Timer(100, unit="ps")
    assert int(dut.reg_rd_hit.value) == 0, "an address outside 0800 to 08FF is answered"
    await FallingEdge(dut.clk)
    dut.reg_rd_valid.value = 0
