# =============================================================================
# test_dup_smoke.py : directed cases from the Murphi counterexamples
# =============================================================================

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from tm_clock import start_clock

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------
PERIOD_PS = 3200
NREQ = 3
PORT_A = 0
PORT_B = 1
VD_NEW = 0
VD_DUP = 1
VD_STALE = 2
VD_DEFER = 3
VERDICT_LIMIT = 14
INIT_LIMIT = 4096


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


# -----------------------------------------------------------------------------
# Cycle driver
# -----------------------------------------------------------------------------
class Driver:
    """Plays tm_fwd on the pins, one cycle per step.

    A LOOKUP is held until lk_ready. A fate is given at the earliest one cycle
    after its verdict, and a port raises its next LOOKUP no earlier than the
    cycle of the previous fate, as the contract requires.
    """

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.lookups = {p: [] for p in range(NREQ)}   # queued (src, seq, at)
        self.fates = {p: [] for p in range(NREQ)}     # queued (ok, at)
        self.marks = []                               # queued (src, seq, at)
        self.active = {p: None for p in range(NREQ)}  # request on the pins
        self.waiting = {p: None for p in range(NREQ)}
        self.fate_owed = {p: False for p in range(NREQ)}
        self.verdict_cycle = {p: None for p in range(NREQ)}
        self.mark_active = None
        self.results = []

    def lookup(self, port, src, seq, at):
        self.lookups[port].append((src, seq, at))

    def fate(self, port, ok, at):
        self.fates[port].append((ok, at))

    def mark(self, src, seq, at):
        self.marks.append((src, seq, at))

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)

        # fates: after the verdict, in order
        fate_valid = 0
        fate_ok = 0
        for p in range(NREQ):
            if self.fates[p] and self.fate_owed[p] and self.verdict_cycle[p] is not None:
                ok, at = self.fates[p][0]
                if self.cycle >= at and self.cycle > self.verdict_cycle[p]:
                    self.fates[p].pop(0)
                    fate_valid |= 1 << p
                    fate_ok |= int(ok) << p
                    self.fate_owed[p] = False

        # lookups: one outstanding per port, raised no earlier than the fate
        for p in range(NREQ):
            if self.active[p] is None and self.waiting[p] is None and not self.fate_owed[p]:
                if self.lookups[p] and self.cycle >= self.lookups[p][0][2]:
                    src, seq, _ = self.lookups[p].pop(0)
                    self.active[p] = {"port": p, "src": src, "seq": seq, "rise": self.cycle}
        if self.mark_active is None and self.marks and self.cycle >= self.marks[0][2]:
            src, seq, _ = self.marks.pop(0)
            self.mark_active = (src, seq)

        lk_valid = 0
        lk_src = 0
        lk_seq = 0
        for p in range(NREQ):
            if self.active[p] is not None:
                lk_valid |= 1 << p
                lk_src |= self.active[p]["src"] << (48 * p)
                lk_seq |= self.active[p]["seq"] << (16 * p)
        dut.lk_valid.value = lk_valid
        dut.lk_src.value = lk_src
        dut.lk_seq.value = lk_seq
        dut.lk_final.value = 1 << 2
        dut.fate_valid.value = fate_valid
        dut.fate_ok.value = fate_ok
        dut.mk_valid.value = int(self.mark_active is not None)
        dut.mk_src.value = self.mark_active[0] if self.mark_active else 0
        dut.mk_seq.value = self.mark_active[1] if self.mark_active else 0

        await ReadOnly()
        lk_ready = int(dut.lk_ready.value)
        mk_ready = int(dut.mk_ready.value)
        vd_valid = int(dut.vd_valid.value)
        vd_code = int(dut.vd_code.value)
        vd_forward = int(dut.vd_forward.value)

        for p in range(NREQ):
            if vd_valid >> p & 1:
                record = self.waiting[p]
                assert record is not None, "verdict on port %d with no LOOKUP accepted" % p
                record["code"] = field(vd_code, p, 2)
                record["forward"] = vd_forward >> p & 1
                record["latency"] = self.cycle - record["rise"]
                self.results.append(record)
                self.waiting[p] = None
                self.verdict_cycle[p] = self.cycle
                self.fate_owed[p] = True
        for p in range(NREQ):
            if self.active[p] is not None and lk_ready >> p & 1:
                self.waiting[p] = self.active[p]
                self.active[p] = None
        if self.mark_active is not None and mk_ready:
            self.mark_active = None
        self.cycle += 1

    def idle(self):
        return (all(self.active[p] is None and self.waiting[p] is None and not self.lookups[p]
                    and not self.fates[p] for p in range(NREQ))
                and self.mark_active is None and not self.marks)

    async def run(self, limit=2000):
        for _ in range(limit):
            await self.step()
            if self.idle():
                break
        assert self.idle(), "traffic did not drain within %d cycles" % limit


async def start(dut):
    start_clock(dut.clk, PERIOD_PS, "ps")
    dut.cfg_aging.value = 0
    dut.cfg_suppress_age.value = 4
    dut.cfg_skew_time.value = 0
    dut.sweep_start.value = 0
    dut.lk_valid.value = 0
    dut.lk_src.value = 0
    dut.lk_seq.value = 0
    dut.lk_final.value = 1 << 2
    dut.fate_valid.value = 0
    dut.fate_ok.value = 0
    dut.mk_valid.value = 0
    dut.mk_src.value = 0
    dut.mk_seq.value = 0
    dut.rst.value = 1
    for _ in range(4):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst.value = 0
    for _ in range(INIT_LIMIT + 16):
        await RisingEdge(dut.clk)
        if int(dut.init_done.value):
            break
    assert int(dut.init_done.value), "init_done did not rise"
    driver = Driver(dut)
    return driver


async def repeat_after_fate(driver, port, src, seq, intact, delay, gap):
    """Give the first pass its fate after delay cycles and look the pair up
    again gap cycles later on the same port. Returns the repeat's result once
    the repeat has had its own fate and the pipeline has drained."""
    driver.fate(port, intact, at=driver.cycle + delay - 1)
    driver.lookup(port, src, seq, at=driver.cycle + delay - 1 + gap)
    await driver.run()
    repeat = driver.results[-1]
    driver.fate(port, intact, at=driver.cycle)
    await driver.run()
    for _ in range(8):
        await driver.step()
    return repeat


# -----------------------------------------------------------------------------
# Own-port repeat before its COMMIT
# -----------------------------------------------------------------------------
@cocotb.test()
async def own_port_repeat_before_commit(dut):
    """A copy seen again on the same port right after its good fate.

    The repeat must not be delivered or forwarded a second time, so its
    verdict is DUP with forward 0, whether or not the COMMIT of the first
    pass has issued yet. The fate comes 1 to 4 cycles after the verdict and
    the repeat 0 to 6 cycles after the fate, on ring A and on ring B.
    """
    driver = await start(dut)
    failures = []
    trial = 0
    for port in (PORT_A, PORT_B):
        for delay in range(1, 5):
            for gap in range(7):
                trial += 1
                src = 0x02AA00000000 + trial
                seq = 40 + trial
                driver.lookup(port, src, seq, at=driver.cycle)
                await driver.run()
                first = driver.results[-1]
                if (first["code"], first["forward"]) != (VD_NEW, 1):
                    failures.append("port %d: first pass got code %d forward %d"
                                    % (port, first["code"], first["forward"]))
                repeat = await repeat_after_fate(driver, port, src, seq, True, delay, gap)
                if (repeat["code"], repeat["forward"]) != (VD_DUP, 0):
                    failures.append("port %d fate delay %d gap %d: repeat got code %d forward %d,"
                                    " wanted DUP and 0"
                                    % (port, delay, gap, repeat["code"], repeat["forward"]))
    assert not failures, "%d of %d timings wrong, first: %s" % (len(failures), trial, failures[0])


# -----------------------------------------------------------------------------
# Verdict bound with the older number first and a stream of MARKs
# -----------------------------------------------------------------------------
@cocotb.test()
async def verdict_bound_older_first_with_marks(dut):
    """Ring A asks for a younger number of a source that ring B also asks for.

    Both ports give a good fate in the same few cycles, so two COMMITs are
    queued, and MARK requests never stop. Every verdict must still come within
    14 cycles of lk_valid. The relative timing is swept.
    """
    driver = await start(dut)
    failures = []
    trial = 0
    for b_fate in range(0, 4):
        for b_rise in range(0, 4):
            for mark_lead in range(0, 3):
                trial += 1
                src = 0x02BB00000000 + trial
                prev_a = 0x02CC00000000 + trial
                prev_b = 0x02DD00000000 + trial

                # previous frames, verdicts received, fates held back
                driver.lookup(PORT_A, prev_a, 1, at=driver.cycle)
                driver.lookup(PORT_B, prev_b, 1, at=driver.cycle)
                await driver.run()
                base = driver.cycle + 2

                # MARK stream from before the race until after it
                for k in range(12):
                    driver.mark(0x02EE00000000 + trial * 64 + k, k, at=base - mark_lead)

                driver.fate(PORT_A, True, at=base)
                driver.lookup(PORT_A, src, 101, at=base)
                driver.fate(PORT_B, True, at=base + b_fate)
                driver.lookup(PORT_B, src, 100, at=base + b_fate + b_rise)
                start_index = len(driver.results)
                await driver.run()
                for record in driver.results[start_index:]:
                    if record["latency"] > VERDICT_LIMIT:
                        failures.append("b_fate %d b_rise %d mark_lead %d: port %d verdict after %d cycles"
                                        % (b_fate, b_rise, mark_lead, record["port"], record["latency"]))
                driver.fate(PORT_A, True, at=driver.cycle)
                driver.fate(PORT_B, True, at=driver.cycle)
                await driver.run()
                for _ in range(8):
                    await driver.step()
    assert not failures, "%d of %d timings late, first: %s" % (len(failures), trial, failures[0])


# -----------------------------------------------------------------------------
# Own-port repeat after a failed fate
# -----------------------------------------------------------------------------
@cocotb.test()
async def own_port_repeat_after_failed_fate(dut):
    """A corrupted copy seen again on the same port right after its fate.

    The failed fate writes the suppression list, so the repeat is not
    forwarded. The number never entered the table, so the verdict is NEW.
    The fate comes 1 to 4 cycles after the verdict and the repeat 0 to 6
    cycles after the fate, on ring A and on ring B.
    """
    driver = await start(dut)
    failures = []
    trial = 0
    for port in (PORT_A, PORT_B):
        for delay in range(1, 5):
            for gap in range(7):
                trial += 1
                src = 0x02AB00000000 + trial
                seq = 300 + trial
                driver.lookup(port, src, seq, at=driver.cycle)
                await driver.run()
                repeat = await repeat_after_fate(driver, port, src, seq, False, delay, gap)
                if (repeat["code"], repeat["forward"]) != (VD_NEW, 0):
                    failures.append("port %d fate delay %d gap %d: repeat got code %d forward %d,"
                                    " wanted NEW and 0"
                                    % (port, delay, gap, repeat["code"], repeat["forward"]))
    assert not failures, "%d of %d timings wrong, first: %s" % (len(failures), trial, failures[0])


# -----------------------------------------------------------------------------
# Verdict bound with fates right after their verdicts
# -----------------------------------------------------------------------------
@cocotb.test()
async def verdict_bound_fast_fates(dut):
    """Ring A waits while ring B is served, gives a fate one cycle after its
    verdict and comes back with an older number of A's source, and MARKs
    keep the interlink side busy.

    Without a limit on A's wait it lost its own COMMIT, B's LOOKUP, two
    COMMITs of B, a MARK and B's older number, and its verdict came after 17
    cycles. Every verdict must come within 14 cycles, over the relative
    timings swept here.
    """
    driver = await start(dut)
    failures = []
    trial = 0
    for b_offset in range(0, 5):
        for shift in range(0, 2):
            for mark_lead in range(0, 4):
                trial += 1
                src = 0x02C100000000 + trial
                other = 0x02C200000000 + trial

                # previous frames of both ports, fates held back
                driver.lookup(PORT_B, 0x02C300000000 + trial, 1, at=driver.cycle)
                await driver.run()
                driver.lookup(PORT_A, 0x02C400000000 + trial, 1, at=driver.cycle)
                await driver.run()
                base = driver.cycle + 2 + shift

                for k in range(6):
                    driver.mark(0x02C500000000 + trial * 64 + k, k, at=base + mark_lead)
                driver.fate(PORT_A, True, at=base)
                driver.lookup(PORT_A, src, 101, at=base)
                driver.fate(PORT_B, True, at=base + b_offset)
                driver.lookup(PORT_B, other, 5, at=base + b_offset)
                driver.fate(PORT_B, True, at=base + b_offset)
                driver.lookup(PORT_B, src, 100, at=base + b_offset)
                start_index = len(driver.results)
                await driver.run()
                for record in driver.results[start_index:]:
                    if record["latency"] > VERDICT_LIMIT:
                        failures.append("b_offset %d shift %d mark_lead %d: port %d verdict after %d cycles"
                                        % (b_offset, shift, mark_lead, record["port"], record["latency"]))
                driver.fate(PORT_A, True, at=driver.cycle)
                driver.fate(PORT_B, True, at=driver.cycle)
                await driver.run()
                for _ in range(8):
                    await driver.step()
    assert not failures, "%d of %d timings late, first: %s" % (len(failures), trial, failures[0])
