# =============================================================================
# test_switch_withdraw.py : tm_switch start requests of withdrawn first beats
# =============================================================================

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, Timer

import switch_model as sm
from switch_tb import Harness, MAX_LEN, make_frame, val

IL = 0
HOST = 1

# precharge of one frame of MAX_LEN bytes at each of two egresses
AMOUNT = 2 * sm.cells_of(MAX_LEN - 4)

# the registered amount leaves the pool use two edges after the cancel
SETTLE = 2


class StartBench:
    """Drives the start signals of both streams at the falling edge and
    samples the switch in the same cycle, before the next rising edge."""

    def __init__(self, h):
        self.h = h
        self.dut = h.dut
        self.cycle = 0
        self.grants = []

    async def tick(self, wait=0, cancel=0, ret=0):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        dut.s_start_wait.value = wait
        dut.s_start_cancel.value = cancel
        dut.s_start_return.value = ret
        dut.s_host_class.value = 0
        dut.s_host_reach.value = 0b011
        await ReadOnly()
        grant = val(dut.s_start_grant)
        for stream in (IL, HOST):
            if grant >> stream & 1:
                self.grants.append((self.cycle, stream))
        return grant

    def precharge(self):
        return val(self.dut.u_admit.precharge_reg)

    def free(self):
        return val(self.dut.u_admit.free_reg)

    def granted(self, stream):
        return val(self.dut.g_in[2 + stream].granted_reg)

    async def configure(self):
        await Timer(1, "ns")
        self.h.apply_config()

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.tick()

    async def request(self, streams, cancel_at=None, held=False, limit=40):
        """Raises the request of `streams` until the cancel cycle `cancel_at`
        (counted from the first request cycle), where the requests fall and
        the cancel is given, with a return for a stream whose grant arrived
        before. Without a cancel the request stands until its grant. Returns
        the cycles of the grants seen, counted from the first request cycle."""
        start = self.cycle + 1
        seen = {}
        mask = sum(1 << stream for stream in streams)
        for offset in range(limit):
            if cancel_at is not None and offset == cancel_at:
                back = sum(1 << stream for stream in seen)
                grant = await self.tick(cancel=mask, ret=back if held else 0)
                for stream in streams:
                    if grant >> stream & 1:
                        seen.setdefault(stream, -offset)
                break
            waiting = mask & ~sum(1 << stream for stream in seen)
            grant = await self.tick(wait=waiting)
            for stream in streams:
                if grant >> stream & 1 and stream not in seen:
                    seen[stream] = self.cycle - start
            if cancel_at is None and len(seen) == len(streams):
                break
        return seen


async def bench(dut):
    h = Harness(dut, seed=61)
    await h.start()
    b = StartBench(h)
    await b.idle(20)
    return h, b


async def latency(b, stream):
    """Cycles from the first request cycle to the grant, with the grant then
    returned as a withdrawn first beat would."""
    seen = await b.request([stream])
    assert stream in seen, "stream %d: no grant for a request on an idle switch" % stream
    await b.tick(cancel=1 << stream, ret=1 << stream)
    await b.idle(SETTLE + 4)
    return seen[stream]


@cocotb.test()
async def test_withdraw_every_stage(dut):
    """A start request of the host and of the interlink is cancelled as its
    first beat is withdrawn, with the cancel in the cycle of each stage of the
    grant: the pick, the registered pick, the grant itself, and a grant
    already delivered and returned one and six cycles later. From the cancel
    on, no grant reaches the ingress, the ingress holds none, and within two
    cycles the precharge is back to zero and the pool as free as before the
    request. A request after each case is granted as on an idle switch."""
    h, b = await bench(dut)
    failures = []
    for stream in (HOST, IL):
        free_before = b.free()
        grant_late = await latency(b, stream)
        dut._log.info("stream %d: grant %d cycles after the first request cycle", stream, grant_late)
        stages = [("pick", grant_late - 2, False), ("registered pick", grant_late - 1, False),
                  ("grant", grant_late, False), ("held one cycle", grant_late + 1, True),
                  ("held six cycles", grant_late + 6, True)]
        for name, cancel_at, held in stages:
            label = "stream %d, cancel at the %s" % (stream, name)
            seen = await b.request([stream], cancel_at=cancel_at, held=held)
            if held != (stream in seen and seen[stream] >= 0):
                failures.append("%s: grants seen %s" % (label, seen))
            after = []
            left = []
            for step in range(12):
                grant = await b.tick()
                if grant >> stream & 1:
                    after.append(step + 1)
                if step + 1 == SETTLE and (b.precharge() or b.granted(stream)):
                    left.append("precharge %d, granted %d" % (b.precharge(), b.granted(stream)))
            if after:
                failures.append("%s: grant %s cycles after the cancel" % (label, after))
            if left:
                failures.append("%s: %d cycles after the cancel %s" % (label, SETTLE, left[0]))
            if b.free() != free_before:
                failures.append("%s: pool free %d, %d before the request" % (label, b.free(), free_before))
            again = await latency(b, stream)
            if again != grant_late:
                failures.append("%s: the next request was granted after %d cycles, not %d" %
                                (label, again, grant_late))
    for line in failures:
        dut._log.error(line)
    assert not failures, "%d failures, first: %s" % (len(failures), failures[0])
    await finish_with_frames(h, b)


@cocotb.test()
async def test_withdraw_both_streams(dut):
    """Both streams ask at once. The interlink is granted first and the host
    three cycles later. Both first beats are withdrawn in the cycle of the host
    grant, so the interlink returns its grant while the host grant is masked,
    and both amounts leave the pool together. The same is done with a pool
    too small for either precharge, where both requests wait at the pick."""
    h, b = await bench(dut)
    free_before = b.free()
    seen = await b.request([IL, HOST])
    assert set(seen) == {IL, HOST} and seen[IL] < seen[HOST], "grant order %s" % seen
    await b.tick(cancel=0b11, ret=0b11)
    await b.idle(SETTLE + 4)
    assert b.precharge() == 0 and b.free() == free_before
    await b.idle(10)

    host_at = seen[HOST]
    seen = await b.request([IL, HOST], cancel_at=host_at, held=True)
    assert seen.get(IL, -1) >= 0 and HOST not in seen, "grants seen %s" % seen
    for step in range(12):
        grant = await b.tick()
        assert not grant, "grant %x %d cycles after the cancel" % (grant, step + 1)
        if step + 1 == SETTLE:
            assert b.precharge() == 0, "precharge %d two cycles after the cancel" % b.precharge()
    assert not b.granted(IL) and not b.granted(HOST)
    assert b.free() == free_before, "pool free %d, %d before" % (b.free(), free_before)

    # a reservation larger than the buffer leaves no pool, so both requests wait
    reserve = h.reserve[3][1]
    h.reserve[3][1] = sm.NCELL
    await b.configure()
    await b.idle(10)
    seen = await b.request([IL, HOST], cancel_at=30)
    assert not seen, "grant with no pool: %s" % seen
    h.reserve[3][1] = reserve
    await b.configure()
    await b.idle(20)
    assert b.precharge() == 0 and b.free() == free_before
    for stream in (IL, HOST):
        await latency(b, stream)
    await finish_with_frames(h, b)


async def finish_with_frames(h, b):
    """Frames of both streams pass after the withdrawals, and every cell and
    the whole pool come back."""
    dut = h.dut
    free_before = b.free()
    h.start_wait = [False, False, True, True]
    for _ in range(3):
        h.queue(sm.PORT_IL, make_frame(h.rng, 600), dest=0b0011, cls=0)
        h.queue(sm.PORT_HOST, make_frame(h.rng, 300), dest=0b0010, cls=0, seq_new=False)
    await h.run(6000, drain=200)
    h.check("after the withdrawals")
    assert b.precharge() == 0, "precharge %d after the frames" % b.precharge()
    assert b.free() == free_before, "pool free %d, %d before the frames" % (b.free(), free_before)
    dut._log.info("frames after the withdrawals passed, pool free %d", b.free())
