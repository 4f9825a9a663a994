# =============================================================================
# test_dup_deferrals.py : several interlink deferrals, DANP final lookups
# =============================================================================
import cocotb

import dup_model as dm
from test_dup_interlink import DRAIN, IL, SWEEP_LIMIT, A, B, Harness

SRC = 0x02CCDD000000
ORDERS = ("A first", "B first", "same cycle")


async def fates(h, first, second, order):
    """Fates of ring A's and B's pending copies in the given order."""
    if order == "same cycle":
        h.fates[A] = first
        h.fates[B] = second
        h.model.fate(A, first, h.cycle)
        h.model.fate(B, second, h.cycle)
        await h.tick()
    elif order == "A first":
        await h.fate(A, first, drain=False)
        await h.idle(5)
        await h.fate(B, second, drain=False)
    else:
        await h.fate(B, second, drain=False)
        await h.idle(5)
        await h.fate(A, first, drain=False)
    await h.idle(DRAIN)
    h.model.drain_commits(h.cycle)


async def two_deferrals(h, src, first, second):
    """Ring A and B hold pending copies of two numbers, and the interlink defers on both."""
    await h.lookup("ring A pending", A, src, first)
    await h.lookup("ring B pending", B, src, second)
    await h.lookup("interlink on A's copy", IL, src, first)
    await h.lookup("interlink on B's copy", IL, src, second)


# -----------------------------------------------------------------------------
# Several deferrals
# -----------------------------------------------------------------------------
@cocotb.test()
async def deferrals_settled_in_every_order(dut):
    """Two interlink frames wait on ring copies at once, a third is judged while
    they wait, and the ring fates settle them in either order or together.
    Settlements, record writes and later copies follow the model."""
    for order in ORDERS:
        for a_ok in (True, False):
            for b_ok in (True, False):
                h = Harness(dut)
                await h.start()
                src = SRC + (ORDERS.index(order) << 8) + (a_ok << 4) + b_ok
                await two_deferrals(h, src, 10, 11)
                await h.lookup("interlink new while two wait", IL, src, 12)
                await h.lookup("interlink repeat of a deferred number", IL, src, 10)
                await fates(h, a_ok, b_ok, order)
                name = "%s, A %s, B %s" % (order, a_ok, b_ok)
                h.check_settlements(name)
                for seq in (10, 11, 12):
                    await h.lookup("ring A after, %d" % seq, A, src, seq)
                    await h.fate(A, True)
                    await h.lookup("interlink after, %d" % seq, IL, src, seq)
                await h.idle(DRAIN)
                h.check_settlements(name)
                h.finish()


@cocotb.test()
async def same_number_twice_from_interlink(dut):
    """A second interlink frame of a number the first one holds is a duplicate,
    while the first waits, once it is settled to be sent and not yet recorded,
    and after its record write."""
    for a_ok in (True, False):
        for gap in (0, 1, 2, 4, 8):
            h = Harness(dut)
            await h.start()
            src = SRC + 0x10000 + (gap << 4) + a_ok
            await h.lookup("ring A pending", A, src, 20)
            await h.lookup("interlink deferred", IL, src, 20)
            await h.lookup("interlink again while deferred", IL, src, 20)
            await h.fate(A, a_ok, drain=False)
            await h.idle(gap)
            await h.lookup("interlink again after the fate", IL, src, 20)
            await h.idle(DRAIN)
            h.model.drain_commits(h.cycle)
            await h.lookup("ring B after", B, src, 20)
            await h.fate(B, True)
            h.check_settlements("same number, A %s, gap %d" % (a_ok, gap))
            h.finish()


@cocotb.test()
async def ring_copies_against_held_frames(dut):
    """Ring LOOKUPs of numbers that open deferrals, or frames settled to be sent
    and not yet recorded, hold: duplicates, never forwarded."""
    for gap in (0, 1, 2, 3, 4, 6):
        h = Harness(dut)
        await h.start()
        src = SRC + 0x20000 + (gap << 4)
        await two_deferrals(h, src, 40, 41)
        await h.fate(B, True, drain=False)
        await h.idle(6)
        await h.lookup("ring B on A's deferred number", B, src, 40)
        await h.fate(B, True, drain=False)
        await h.idle(4)
        await h.fate(A, False, drain=False)
        await h.idle(gap)
        await h.lookup("ring B after the send settlement", B, src, 40)
        await h.fate(B, True)
        await h.lookup("ring A again", A, src, 40)
        await h.fate(A, True)
        h.check_settlements("held frames, gap %d" % gap)
        h.finish()


@cocotb.test()
async def generation_skips_open_deferral(dut):
    """A deferral stays open while sixteen more interlink frames are judged.
    Their generations wrap past it without taking its generation, so its
    settlement names it alone."""
    h = Harness(dut)
    await h.start()
    src = SRC + 0x30000
    await h.lookup("ring A pending", A, src, 30)
    await h.lookup("interlink deferred", IL, src, 30)
    for index in range(20):
        await h.lookup("interlink new %d" % index, IL, src + 1, 100 + index)
    await h.fate(A, False)
    await h.lookup("interlink after the wrap", IL, src + 1, 200)
    h.check_settlements("generation wrap")
    h.finish()


# -----------------------------------------------------------------------------
# Sweep and reset with deferrals open
# -----------------------------------------------------------------------------
async def wait_sweep(h, start):
    for _ in range(SWEEP_LIMIT):
        await h.tick()
        if h.init_done and any(c > start for c in h.init_low):
            return
    h.errors.append("sweep did not end")


@cocotb.test()
async def sweep_with_deferrals_open(dut):
    """A sweep with two deferrals open: each is settled once, nothing of them
    is recorded, and the numbers are new in the swept table."""
    for a_ok in (True, False):
        h = Harness(dut)
        await h.start()
        src = SRC + 0x40000 + a_ok
        await h.lookup("ring A pending", A, src, 50)
        await h.lookup("ring B pending", B, src, 51)
        await h.lookup("interlink on A's copy", IL, src, 50)
        await h.lookup("interlink on B's copy", IL, src, 51)
        h.sweep = True
        h.model.sweep()
        start = h.cycle
        await h.tick()
        await h.idle(6)
        await h.fate(A, a_ok, drain=False)
        await h.fate(B, not a_ok, drain=False)
        await wait_sweep(h, start)
        await h.idle(DRAIN)
        h.check_settlements("sweep, A %s" % a_ok)
        for seq in (50, 51):
            await h.lookup("ring A after the sweep, %d" % seq, A, src, seq)
            await h.fate(A, True)
        await h.lookup("interlink after the sweep", IL, src, 52)
        await h.idle(DRAIN)
        h.check_settlements("sweep, A %s" % a_ok)
        h.finish()


@cocotb.test()
async def sweep_with_record_owed(dut):
    """A sweep 0 to 6 cycles after the failed fate that settles a deferral to
    be sent: before, at and after its settlement and record write. It is
    settled once, and its number is new in the swept table."""
    for gap in range(7):
        h = Harness(dut)
        await h.start()
        src = SRC + 0x48000 + gap
        await h.lookup("ring A pending", A, src, 70)
        await h.lookup("interlink deferred", IL, src, 70)
        await h.fate(A, False, drain=False)
        await h.idle(gap)
        h.sweep = True
        h.model.sweep()
        start = h.cycle
        await h.tick()
        await wait_sweep(h, start)
        await h.idle(DRAIN)
        h.check_settlements("record owed, gap %d" % gap)
        await h.lookup("ring B after the sweep", B, src, 70)
        await h.fate(B, True)
        await h.lookup("interlink after the sweep", IL, src, 70)
        h.finish()


@cocotb.test()
async def deferral_after_sweep_while_old_waits(dut):
    """A deferral from before a sweep still waits on its ring copy when the
    sweep ends, and a new interlink frame defers on another ring copy. The
    old frame keeps its slot, so both are settled, each by its own copy."""
    for a_ok in (True, False):
        h = Harness(dut)
        await h.start()
        src = SRC + 0x4C000 + a_ok
        await h.lookup("ring A pending", A, src, 80)
        await h.lookup("interlink deferred before the sweep", IL, src, 80)
        h.sweep = True
        h.model.sweep()
        start = h.cycle
        await h.tick()
        await wait_sweep(h, start)
        await h.lookup("ring B pending after the sweep", B, src + 1, 10)
        await h.lookup("interlink deferred after the sweep", IL, src + 1, 10)
        await h.fate(A, a_ok)
        await h.fate(B, not a_ok)
        h.check_settlements("old deferral through the sweep, A %s" % a_ok)
        await h.lookup("interlink after both settled", IL, src + 1, 11)
        await h.idle(DRAIN)
        h.check_settlements("old deferral through the sweep, A %s" % a_ok)
        h.finish()


@cocotb.test()
async def reset_with_deferrals_open(dut):
    """A reset with two deferrals open drops them with everything else: no
    settlement follows, and the numbers are new afterwards."""
    h = Harness(dut)
    await h.start()
    src = SRC + 0x50000
    await two_deferrals(h, src, 60, 61)
    await h.start()
    h.model = dm.DupModel(aging=0, suppress_age=4)
    h.settlements = []
    await h.idle(100)
    if h.settlements:
        h.errors.append("settlement after the reset: %s" % (h.settlements,))
    await h.lookup("ring A after the reset", A, src, 60)
    await h.fate(A, True)
    await h.lookup("interlink after the reset", IL, src, 61)
    await h.idle(DRAIN)
    h.check_settlements("reset")
    h.finish()


# -----------------------------------------------------------------------------
# DANP: lookups final at issue
# -----------------------------------------------------------------------------
async def both_final(h, src, seq):
    """Both LAN ports ask for one number in the same cycle."""
    h.request[A] = (src, seq, True)
    h.request[B] = (src, seq, True)
    h.accepted[A] = h.accepted[B] = None
    for _ in range(40):
        await h.tick()
        if h.accepted[A] is not None and h.accepted[B] is not None:
            break
    order = sorted((A, B), key=lambda port: h.accepted[port])
    expected = {port: h.model.lookup(port, src, seq, h.accepted[port], final=True) for port in order}
    for port in (A, B):
        await h.verdict("final %s, number %d" % ("AB"[port], seq), port, expected[port])
    if h.accepted[A] > h.accepted[B]:
        h.errors.append("number %d: B's copy taken before A's" % seq)


@cocotb.test()
async def final_lookups_both_rings(dut):
    """DANP copies of one number from both LANs in the same cycle: A's is new
    and recorded in stage 3, B's is a duplicate, no fate follows, and the
    window slides and wraps."""
    h = Harness(dut)
    await h.start()
    src = SRC + 0x60000
    for seq in (0xFFFE, 0xFFFF, 0, 1, 70, 69, 200):
        await both_final(h, src, seq)
    await h.lookup("late copy behind the window", B, src, 100, final=True)
    await h.idle(DRAIN)
    if h.settlements:
        h.errors.append("settlement without a fate: %s" % (h.settlements,))
    h.finish()


@cocotb.test()
async def final_lookups_around_sweep(dut):
    """A DANP lookup in the pipeline at a sweep is answered and its record is
    lost with the table, and one waiting at the pulse is judged afterwards
    against the empty table."""
    h = Harness(dut)
    await h.start()
    src = SRC + 0x70000
    await h.lookup("before the sweep", A, src, 5, final=True)
    await h.ask(A, src, 6, final=True)
    expected = h.model.lookup(A, src, 6, h.cycle, final=True)
    h.sweep = True
    start = h.cycle
    await h.tick()
    h.request[B] = (src, 5, True)
    h.accepted[B] = None
    await h.verdict("in the pipeline at the sweep", A, expected)
    await wait_sweep(h, start)
    for _ in range(40):
        if h.accepted[B] is not None:
            break
        await h.tick()
    h.model.sweep()
    expected = h.model.lookup(B, src, 5, h.cycle, final=True)
    await h.verdict("waited through the sweep", B, expected)
    await h.lookup("number looked up at the sweep", A, src, 6, final=True)
    await h.idle(DRAIN)
    h.finish()


# -----------------------------------------------------------------------------
# Forward flag after a dropped interlink frame
# -----------------------------------------------------------------------------
RAISE_OFFSETS = range(-4, 11)


async def ring_b_around_good_fate(h, src, seq, offset, phase):
    """Ring A's good fate in one cycle and ring B's request for the same number
    raised offset cycles later. The model runs the fate and the LOOKUP in the
    order of the fate cycle and the issue cycle, the fate first in one cycle.
    Returns the fate and issue cycles."""
    fate_cycle = h.cycle + max(0, -offset)
    raise_cycle = fate_cycle + offset
    h.accepted[B] = None
    while h.accepted[B] is None or h.cycle <= fate_cycle:
        if h.cycle == raise_cycle:
            h.request[B] = (src, seq)
        if h.cycle == fate_cycle:
            h.fates[A] = True
        await h.tick()
        if h.cycle > raise_cycle + 40:
            raise AssertionError("ring B LOOKUP not accepted")
    issue = h.accepted[B]
    if issue < fate_cycle:
        expected = h.model.lookup(B, src, seq, issue)
        h.model.fate(A, True, fate_cycle)
    else:
        h.model.fate(A, True, fate_cycle)
        expected = h.model.lookup(B, src, seq, issue)
    await h.verdict("phase %d, ring B raised %+d cycles from A's good fate" % (phase, offset), B, expected)
    return fate_cycle, issue


async def ring_b_urgent_after_good_fate(h, src, seq):
    """Ring B's request for the number waits from 4 cycles before A's good
    fate, passed over by an interlink LOOKUP, the COMMIT of B's previous frame
    and ring A's older number of the source, until its 6-cycle wait puts it
    ahead of A's COMMIT 2 cycles after the fate. Returns the fate and issue
    cycles."""
    other = src ^ 0x1000000
    await h.lookup("ring B earlier frame", B, other, 5)
    start = h.accepted[B]
    await h.idle(2 - (h.cycle - start) % 2)
    fate_cycle = h.cycle + 4
    h.request[B] = (src, seq)
    h.accepted[B] = None
    h.request[IL] = (other, 40)
    h.accepted[IL] = None
    h.fates[B] = True
    h.model.fate(B, True, h.cycle)
    await h.tick()
    issue_il = h.accepted[IL]
    if issue_il is None:
        raise AssertionError("interlink LOOKUP not taken ahead of ring B")
    il_expected = h.model.lookup(IL, other, 40, issue_il)
    while h.cycle < fate_cycle:
        await h.tick()
    h.fates[A] = True
    h.request[A] = (src, seq - 1)
    h.accepted[A] = None
    await h.tick()
    while h.accepted[B] is None:
        await h.tick()
        if h.cycle > fate_cycle + 20:
            raise AssertionError("ring B LOOKUP not accepted")
    issue = h.accepted[B]
    if h.accepted[A] != fate_cycle:
        h.errors.append("urgent ring B: ring A's older number issued at %s, fate at %d"
                        % (h.accepted[A], fate_cycle))
    h.model.drain_commits(fate_cycle)
    h.model.fate(A, True, fate_cycle)
    a_expected = h.model.lookup(A, src, seq - 1, fate_cycle)
    expected = h.model.lookup(B, src, seq, issue)
    await h.verdict("urgent ring B, interlink LOOKUP ahead of it", IL, il_expected)
    await h.verdict("urgent ring B, ring A's older number", A, a_expected)
    await h.verdict("urgent ring B, issued %+d cycles from A's good fate" % (issue - fate_cycle), B,
                    expected)
    if issue != fate_cycle + 2:
        h.errors.append("ring B issued %+d cycles from A's good fate, not ahead of A's COMMIT"
                        % (issue - fate_cycle))
    await h.fate(A, True, drain=False)
    return fate_cycle, issue


@cocotb.test()
async def ring_copy_forwarded_after_dropping_fate(dut):
    """Ring A's copy is pending and an interlink frame of its number waits on
    it. A's good fate drops the interlink frame, and ring B's copy of the
    number is raised from 4 cycles before that fate to 10 after it, with the
    fate in either phase of the issue cycle. B's copy is a duplicate of A's
    good copy from the other port, so it is forwarded once the fate has
    reached the table, however early in the few cycles before the interlink
    settlement it issues."""
    inside = []
    failures = []
    for phase in (0, 1):
        for offset in RAISE_OFFSETS:
            h = Harness(dut)
            await h.start()
            src = SRC + 0x80000 + (phase << 8) + (offset & 0xFF)
            seq = 90
            await h.lookup("ring A pending", A, src, seq)
            await h.lookup("interlink deferred on A", IL, src, seq)
            await h.idle(2 + phase)
            fate_cycle, issue = await ring_b_around_good_fate(h, src, seq, offset, phase)
            await h.fate(B, True, drain=False)
            await h.idle(DRAIN)
            h.model.drain_commits(h.cycle)
            await h.lookup("ring A repeat", A, src, seq)
            await h.fate(A, True)
            await h.lookup("interlink after the drop", IL, src, seq)
            await h.idle(DRAIN)
            name = "phase %d, offset %+d" % (phase, offset)
            h.check_settlements(name)
            settled = [cycle for port, _, _, cycle in h.settlements if port == IL]
            if settled and fate_cycle <= issue < settled[0]:
                inside.append((phase, offset, issue - fate_cycle, settled[0] - fate_cycle))
            dut._log.info("%s: fate %d, B issued %+d, interlink settled %s", name, fate_cycle,
                          issue - fate_cycle, [cycle - fate_cycle for cycle in settled])
            for line in h.errors:
                dut._log.error(line)
            failures.extend(h.errors)
    h = Harness(dut)
    await h.start()
    src = SRC + 0x90000
    seq = 90
    await h.lookup("ring A pending", A, src, seq)
    await h.lookup("interlink deferred on A", IL, src, seq)
    fate_cycle, issue = await ring_b_urgent_after_good_fate(h, src, seq)
    await h.fate(B, True, drain=False)
    await h.idle(DRAIN)
    h.model.drain_commits(h.cycle)
    await h.lookup("interlink after the drop", IL, src, seq)
    await h.idle(DRAIN)
    h.check_settlements("urgent ring B")
    settled = [cycle for port, _, _, cycle in h.settlements if port == IL]
    dut._log.info("urgent ring B: fate %d, B issued %+d, interlink settled %s", fate_cycle,
                  issue - fate_cycle, [cycle - fate_cycle for cycle in settled])
    for line in h.errors:
        dut._log.error(line)
    failures.extend(h.errors)
    if not inside:
        failures.append("no ring B LOOKUP issued between A's fate and the interlink settlement")
    assert not failures, "%d errors, first: %s" % (len(failures), failures[0])
