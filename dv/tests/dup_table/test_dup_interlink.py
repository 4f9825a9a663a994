# =============================================================================
# test_dup_interlink.py : interlink requester, stale and skew-time rules, sweep
# =============================================================================
import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, Timer

import dup_model as dm
from tm_clock import start_clock

PERIOD_PS = 3200
UNIT = dm.COARSE_CYCLES
SWEEP_LIMIT = 4096
DRAIN = 20
A, B, IL = dm.PORT_A, dm.PORT_B, dm.PORT_IL


def value(handle):
    sample = handle.value
    return sample.to_unsigned() if hasattr(sample, "to_unsigned") else int(sample)


def bits(word, width, count):
    return [(word >> (index * width)) & ((1 << width) - 1) for index in range(count)]


# -----------------------------------------------------------------------------
# Harness: pins cycle by cycle, expected values from the atomic model
# -----------------------------------------------------------------------------
class Harness:
    def __init__(self, dut, skew_time=0):
        self.dut = dut
        self.skew_time = skew_time
        self.cycle = 0
        self.request = [None] * dm.REQUESTERS
        self.accepted = [None] * dm.REQUESTERS
        self.fates = {}
        self.sweep = False
        self.verdicts = [[] for _ in range(dm.REQUESTERS)]
        self.settlements = []
        self.restarts = []
        self.ready_seen = []
        self.init_low = []
        self.errors = []
        self.model = dm.DupModel(aging=0, suppress_age=4, skew_time=skew_time)

    async def start(self):
        dut = self.dut
        start_clock(dut.clk, PERIOD_PS, "ps")
        dut.cfg_aging.value = 0
        dut.cfg_suppress_age.value = 4
        dut.cfg_skew_time.value = self.skew_time
        dut.sweep_start.value = 0
        dut.mk_valid.value = 0
        dut.mk_src.value = 0
        dut.mk_seq.value = 0
        self.write()
        dut.rst.value = 1
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst.value = 0
        self.cycle = 0
        for _ in range(SWEEP_LIMIT):
            await self.tick()
            if self.init_done:
                break
        assert self.init_done, "init_done did not rise"

    def write(self):
        dut = self.dut
        valid = src = seq = 0
        final = 1 << dm.PORT_IL
        for port, req in enumerate(self.request):
            if req is not None:
                valid |= 1 << port
                src |= req[0] << (48 * port)
                seq |= req[1] << (16 * port)
                final |= int(len(req) > 2 and req[2]) << port
        dut.lk_valid.value = valid
        dut.lk_src.value = src
        dut.lk_seq.value = seq
        dut.lk_final.value = final
        fate_valid = fate_ok = 0
        for port, ok in self.fates.items():
            fate_valid |= 1 << port
            fate_ok |= int(ok) << port
        dut.fate_valid.value = fate_valid
        dut.fate_ok.value = fate_ok
        dut.sweep_start.value = int(self.sweep)

    async def tick(self):
        self.write()
        await ReadOnly()
        dut = self.dut
        self.init_done = value(dut.init_done)
        ready = bits(value(dut.lk_ready), 1, dm.REQUESTERS)
        for port in range(dm.REQUESTERS):
            if ready[port]:
                self.ready_seen.append((self.cycle, port))
                if self.request[port] is None:
                    self.errors.append("ready on %d without a request" % port)
                self.accepted[port] = self.cycle
                self.request[port] = None
        valid = bits(value(dut.vd_valid), 1, dm.REQUESTERS)
        if any(valid):
            code = bits(value(dut.vd_code), 2, dm.REQUESTERS)
            forward = bits(value(dut.vd_forward), 1, dm.REQUESTERS)
            gen = bits(value(dut.vd_gen), dm.GEN_BITS, dm.REQUESTERS)
            wport = bits(value(dut.vd_wait_port), 2, dm.REQUESTERS)
            wgen = bits(value(dut.vd_wait_gen), dm.GEN_BITS, dm.REQUESTERS)
            for port in range(dm.REQUESTERS):
                if valid[port]:
                    self.verdicts[port].append(
                        (code[port], forward[port], gen[port], wport[port], wgen[port], self.cycle))
        if value(dut.settle_valid):
            self.settlements.append(
                (value(dut.settle_port), value(dut.settle_gen), value(dut.settle_ok), self.cycle))
        restart = value(dut.ev_window_restart)
        for port in range(dm.REQUESTERS):
            if restart >> port & 1:
                self.restarts.append(port)
        if not self.init_done:
            self.init_low.append(self.cycle)
        await FallingEdge(dut.clk)
        self.fates = {}
        self.sweep = False
        self.cycle += 1

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.tick()

    async def skip_to(self, cycle):
        """Let the clock run without sampling; only for quiet stretches."""
        if cycle > self.cycle + 4:
            await self.tick()
            self.write()
            count = cycle - self.cycle
            await Timer(count * PERIOD_PS, unit="ps")
            self.cycle += count

    async def ask(self, port, src, seq, final=False):
        """Request a LOOKUP and wait for its acceptance."""
        self.request[port] = (src, seq, final)
        self.accepted[port] = None
        for _ in range(200):
            await self.tick()
            if self.accepted[port] is not None:
                return self.accepted[port]
        raise AssertionError("LOOKUP on %d not accepted" % port)

    async def lookup(self, name, port, src, seq, final=False):
        """LOOKUP at the pins and in the model; the verdicts must match."""
        await self.ask(port, src, seq, final)
        expected = self.model.lookup(port, src, seq, self.cycle, final=final)
        return await self.verdict(name, port, expected)

    async def verdict(self, name, port, expected):
        for _ in range(40):
            if self.verdicts[port]:
                break
            await self.tick()
        if not self.verdicts[port]:
            self.errors.append("%s: no verdict" % name)
            return None
        code, forward, gen, wport, wgen, _ = self.verdicts[port].pop(0)
        seen = (code, bool(forward), gen)
        want = (expected.code, bool(expected.forward), expected.gen)
        if expected.code == dm.DEFER:
            seen += (wport, wgen)
            want += (expected.wait_port, expected.wait_gen)
        if seen != want:
            self.errors.append("%s: verdict %s, model %s" % (name, seen, want))
        return code

    async def fate(self, port, ok, drain=True):
        self.fates[port] = ok
        self.model.fate(port, ok, self.cycle)
        await self.tick()
        if drain:
            await self.idle(DRAIN)
            self.model.drain_commits(self.cycle)

    def check_settlements(self, name):
        """Interlink settlements in order, against the model's."""
        seen = [(port, gen, bool(ok)) for port, gen, ok, _ in self.settlements if port == IL]
        want = [(port, gen, bool(ok)) for port, gen, ok in self.model.settlements]
        if seen != want:
            self.errors.append("%s: interlink settlements %s, model %s" % (name, seen, want))

    def check_restarts(self, name):
        if self.restarts != self.model.restarts:
            self.errors.append("%s: window restarts %s, model %s" % (name, self.restarts, self.model.restarts))

    def finish(self):
        for line in self.errors[:20]:
            self.dut._log.error(line)
        assert not self.errors, "%d errors, first: %s" % (len(self.errors), self.errors[0])


SRC = 0x02AABBCC0000


# -----------------------------------------------------------------------------
# Interlink verdicts
# -----------------------------------------------------------------------------
@cocotb.test()
async def interlink_new_then_ring_copies(dut):
    """A new interlink frame records both paths, so neither ring copy is delivered or forwarded."""
    h = Harness(dut)
    await h.start()
    await h.lookup("interlink new", IL, SRC + 1, 100)
    await h.idle(4)
    await h.lookup("ring A after injection", A, SRC + 1, 100)
    await h.fate(A, True)
    await h.lookup("ring B after injection", B, SRC + 1, 100)
    await h.fate(B, True)
    await h.idle(DRAIN)
    h.check_settlements("new")
    h.finish()


@cocotb.test()
async def interlink_duplicate_of_committed_copy(dut):
    h = Harness(dut)
    await h.start()
    await h.lookup("ring A new", A, SRC + 2, 5)
    await h.fate(A, True)
    await h.lookup("interlink duplicate", IL, SRC + 2, 5)
    # a good ring copy whose COMMIT is still queued also makes it a duplicate
    await h.lookup("ring B new", B, SRC + 2, 6)
    await h.fate(B, True, drain=False)
    await h.lookup("interlink behind a queued COMMIT", IL, SRC + 2, 6)
    await h.idle(DRAIN)
    h.model.drain_commits(h.cycle)
    h.check_settlements("duplicate")
    h.finish()


@cocotb.test()
async def interlink_deferred_then_dropped(dut):
    """Ring copy pending: the interlink frame waits and is dropped when the copy is good."""
    h = Harness(dut)
    await h.start()
    await h.lookup("ring A pending", A, SRC + 3, 7)
    await h.lookup("interlink deferred", IL, SRC + 3, 7)
    await h.idle(5)
    await h.fate(A, True)
    await h.lookup("ring B after", B, SRC + 3, 7)
    await h.fate(B, True)
    h.check_settlements("dropped")
    h.finish()


@cocotb.test()
async def interlink_deferred_then_sent(dut):
    """Ring copy pending and then corrupted: the interlink frame is sent and recorded."""
    h = Harness(dut)
    await h.start()
    await h.lookup("ring A pending", A, SRC + 4, 9)
    await h.lookup("interlink deferred", IL, SRC + 4, 9)
    await h.idle(3)
    await h.fate(A, False, drain=False)
    # B's copy right after the failed fate, before the record write issues
    await h.lookup("ring B before the record", B, SRC + 4, 9)
    await h.fate(B, True)
    await h.lookup("ring A again", A, SRC + 4, 9)
    await h.fate(A, True)
    await h.lookup("next interlink frame", IL, SRC + 4, 10)
    await h.idle(DRAIN)
    h.check_settlements("sent")
    h.finish()


@cocotb.test()
async def interlink_and_ring_stale(dut):
    """A number behind the window is stale on every requester and never forwarded."""
    h = Harness(dut)
    await h.start()
    await h.lookup("ring A top", A, SRC + 5, 1000)
    await h.fate(A, True)
    await h.lookup("interlink stale", IL, SRC + 5, 900)
    await h.lookup("ring B stale", B, SRC + 5, 900)
    await h.fate(B, True)
    # the stale copy refreshed nothing and is not committed: its number stays out
    await h.lookup("ring B window edge", B, SRC + 5, 1000 - 63)
    await h.fate(B, False)
    h.check_settlements("stale")
    h.finish()


# -----------------------------------------------------------------------------
# Model counterexamples
# -----------------------------------------------------------------------------
@cocotb.test()
async def interlink_waits_for_both_ring_copies(dut):
    """Murphi: with B's copy new and A's deferred on it, an interlink frame that
    waited only for A was sent when A failed, and B's good copy was delivered
    as well. It must wait for both and is sent only when both fail."""
    for b_ok in (True, False):
        h = Harness(dut)
        await h.start()
        src = SRC + 6 + (b_ok << 8)
        await h.lookup("ring B new", B, src, 3)
        await h.lookup("ring A deferred on B", A, src, 3)
        await h.lookup("interlink deferred on both", IL, src, 3)
        await h.idle(3)
        await h.fate(A, False, drain=False)
        await h.idle(6)
        await h.fate(B, b_ok)
        await h.idle(DRAIN)
        h.check_settlements("both copies, B %s" % ("good" if b_ok else "failed"))
        h.finish()


@cocotb.test()
async def ring_copy_behind_deferred_interlink(dut):
    """Murphi: a ring copy looked up while the interlink frame is deferred, or
    settled and not yet recorded, took the number a second time. It is a
    duplicate and is not forwarded."""
    for gap in (0, 2, 4, 8):
        h = Harness(dut)
        await h.start()
        src = SRC + 7 + (gap << 8)
        await h.lookup("ring A pending", A, src, 4)
        await h.lookup("interlink deferred", IL, src, 4)
        await h.lookup("ring B while deferred", B, src, 4)
        await h.fate(B, True, drain=False)
        await h.idle(gap)
        await h.fate(A, False, drain=False)
        await h.idle(gap)
        await h.lookup("ring B again", B, src, 4)
        await h.fate(B, True)
        h.check_settlements("behind deferred, gap %d" % gap)
        h.finish()


@cocotb.test()
async def stale_copy_never_waited_on(dut):
    """Murphi: a sparse source's copy judged stale in the unit where either
    verdict is allowed was committed and answered later compares, so the other
    copy, judged after the skew time, was a duplicate and the number was lost."""
    # B's request meets A's good fate, in either issue phase, so that it is
    # compared while A's COMMIT would still be queued
    for offset in (0, 1, 2, 3):
        h = Harness(dut, skew_time=1)
        await h.start()
        src = SRC + 8 + (offset << 8)
        await h.lookup("ring A first", A, src, 500)
        await h.fate(A, True)
        jump = (500 + 40000) % dm.SEQ_MOD
        # age 2 units before the boundary (stale), 3 after it (restart); units
        # count from the COMMIT's coarse time, which is 0
        boundary = 3 * UNIT
        await h.skip_to(boundary - 40)
        await h.lookup("ring A judged stale", A, src, jump)
        await h.skip_to(boundary + 40 + offset)
        h.fates[A] = True
        h.model.fate(A, True, h.cycle)
        await h.ask(B, src, jump)
        expected = h.model.lookup(B, src, jump, h.cycle)
        await h.verdict("ring B after the skew time, offset %d" % offset, B, expected)
        await h.fate(B, True)
        h.model.drain_commits(h.cycle)
        h.check_restarts("stale copy, offset %d" % offset)
        h.finish()


# -----------------------------------------------------------------------------
# Skew-time rule
# -----------------------------------------------------------------------------
@cocotb.test()
async def sparse_source_every_40000(dut):
    """A source seen every 40,000 numbers after more than the skew time restarts
    its window each time; a true late copy within the skew time stays stale."""
    h = Harness(dut, skew_time=1)
    await h.start()
    seq = 100
    await h.lookup("first frame", A, SRC + 9, seq)
    await h.fate(A, True)
    for round_index in range(3):
        seq = (seq + 40000) % dm.SEQ_MOD
        await h.skip_to(h.cycle + 4 * UNIT)
        await h.lookup("sparse %d on A" % round_index, A, SRC + 9, seq)
        await h.fate(A, True)
        await h.lookup("sparse %d on B" % round_index, B, SRC + 9, seq)
        await h.fate(B, True)
        late = (seq - 100) % dm.SEQ_MOD
        await h.lookup("late copy %d" % round_index, B, SRC + 9, late)
        await h.fate(B, True)
    # the interlink restarts a window too
    seq = (seq + 40000) % dm.SEQ_MOD
    await h.skip_to(h.cycle + 4 * UNIT)
    await h.lookup("sparse on the interlink", IL, SRC + 9, seq)
    await h.idle(DRAIN)
    await h.lookup("ring A after the interlink", A, SRC + 9, seq)
    await h.fate(A, True)
    h.check_restarts("sparse")
    h.finish()


@cocotb.test()
async def skew_time_zero_disables_restart(dut):
    h = Harness(dut, skew_time=0)
    await h.start()
    await h.lookup("first frame", A, SRC + 10, 100)
    await h.fate(A, True)
    await h.skip_to(h.cycle + 4 * UNIT)
    await h.lookup("sparse frame stale", A, SRC + 10, 40100)
    await h.fate(A, True)
    h.check_restarts("disabled")
    h.finish()


# -----------------------------------------------------------------------------
# Sweep after a mode change
# -----------------------------------------------------------------------------
@cocotb.test()
async def sweep_start_in_traffic(dut):
    """A sweep started with a LOOKUP in the pipeline and another waiting: the
    first still gets its verdict, the second waits for init_done, and neither
    the old entries nor a COMMIT of a frame looked up before the sweep survive."""
    h = Harness(dut)
    await h.start()
    await h.lookup("before the sweep", A, SRC + 11, 1)
    await h.fate(A, True)
    await h.ask(A, SRC + 11, 2)
    expected = h.model.lookup(A, SRC + 11, 2, h.cycle)
    h.sweep = True
    start = h.cycle
    await h.tick()
    h.request[B] = (SRC + 12, 1)
    h.accepted[B] = None
    await h.verdict("in the pipeline at the sweep", A, expected)
    await h.fate(A, True, drain=False)
    for _ in range(SWEEP_LIMIT):
        if h.accepted[B] is not None and h.accepted[B] > start:
            break
        await h.tick()
    low = [c for c in h.init_low if c > start]
    if not low or max(low) - start >= SWEEP_LIMIT:
        h.errors.append("init_done low for %s cycles" % (max(low) - start if low else 0))
    early = [c for c, port in h.ready_seen if c > start and c <= max(low or [start])]
    if early:
        h.errors.append("LOOKUP accepted during the sweep at cycle %d" % early[0])

    # everything learned before the sweep is gone
    h.model = dm.DupModel(aging=0, suppress_age=4)
    h.model.next_gen[A] = 2
    h.model.next_gen[B] = 0
    expected = h.model.lookup(B, SRC + 12, 1, h.cycle)
    await h.verdict("waited through the sweep", B, expected)
    await h.fate(B, True)
    await h.lookup("entry from before the sweep", A, SRC + 11, 1)
    await h.fate(A, True)
    await h.lookup("COMMIT dropped by the sweep", B, SRC + 11, 2)
    await h.fate(B, True)
    h.finish()
