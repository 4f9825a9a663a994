# =============================================================================
# test_switch_withdraw_mix.py : withdrawn first beats among stream traffic
# =============================================================================

import cocotb

import switch_model as sm
from switch_tb import Harness, make_frame, val

STREAMS = (sm.PORT_IL, sm.PORT_HOST)
HELD = ("s_in_valid", "s_start_wait")


class HeldValue:
    def __init__(self, store, name):
        self.store = store
        self.name = name

    @property
    def value(self):
        return self.store[self.name]

    @value.setter
    def value(self, new):
        self.store[self.name] = int(new)


class HeldInputs:
    """The bench's handle with the stream valid and start request kept back,
    so that a withdrawal can change them before they are driven."""

    def __init__(self, dut):
        self.dut = dut
        self.store = {}

    def __getattr__(self, name):
        if name in HELD:
            return HeldValue(self.store, name)
        return getattr(self.dut, name)


class WithdrawHarness(Harness):
    """Stream sources that hold their first beat outside and withdraw it, as
    the ingress adapter does at a port disable: the beat leaves in cycle w,
    the cancel follows in cycle w + 1 with a return when a grant had arrived
    by cycle w, and the beat is offered again from cycle w + 2 on. A first
    beat offered is withdrawn with probability withdraw_prob, 0 to 10 cycles
    after it is offered."""

    def __init__(self, dut, seed, withdraw_prob, regap_max):
        super().__init__(dut, seed=seed)
        self.start_wait = [False, False, True, True]
        self.withdraw_prob = withdraw_prob
        self.regap_max = regap_max
        self.phase = {p: None for p in STREAMS}
        self.gap = {p: 0 for p in STREAMS}
        self.armed = {p: None for p in STREAMS}
        self.withdrawals = {p: 0 for p in STREAMS}
        self.returns = {p: 0 for p in STREAMS}
        self.late_grants = 0

    def drive(self):
        dut = self.dut
        grants = val(dut.s_start_grant)
        held = HeldInputs(dut)
        self.dut = held
        try:
            super().drive()
        finally:
            self.dut = dut
        valid = held.store["s_in_valid"]
        wait = held.store["s_start_wait"]
        cancel = 0
        back = 0
        for p in STREAMS:
            bit = p - 2
            phase = self.phase[p]
            if phase in ("cancel", "gap") and grants >> bit & 1:
                # the grant of cycle w + 1 and later must be masked or never made
                self.errors.append("port %d: start grant %s after a withdrawal, cycle %d" % (p, phase, self.cycle))
                self.late_grants += 1
            if phase == "leave":
                self.phase[p] = "cancel"
                cancel |= 1 << bit
                if self.start_token[p]:
                    back |= 1 << bit
                    self.returns[p] += 1
                self.start_token[p] = False
                valid &= ~(1 << p)
                wait &= ~(1 << bit)
                continue
            if phase in ("cancel", "gap"):
                if self.gap[p] > 0:
                    self.gap[p] -= 1
                    self.phase[p] = "gap"
                    valid &= ~(1 << p)
                    wait &= ~(1 << bit)
                    continue
                self.phase[p] = None
                self.start_token[p] = False
            cur = self.sending[p]
            if cur is None or cur[1] != 0:
                self.armed[p] = None
                continue
            if self.armed[p] is None:
                chosen = self.rng.random() < self.withdraw_prob
                self.armed[p] = self.rng.randrange(11) if chosen else -1
            if self.armed[p] > 0:
                self.armed[p] -= 1
            elif self.armed[p] == 0:
                self.armed[p] = None
                # the first beat leaves in this cycle: its start_wait of this
                # cycle stands, and the switch must not take it
                self.phase[p] = "leave"
                self.gap[p] = self.rng.randrange(self.regap_max + 1)
                self.withdrawals[p] += 1
                valid &= ~(1 << p)
        dut.s_in_valid.value = valid
        dut.s_start_wait.value = wait
        dut.s_start_cancel.value = cancel
        dut.s_start_return.value = back


def pool_state(dut):
    stream = dut.u_admit.u_stream
    pointers = [(val(stream.pc_wp[z]), val(stream.pc_rp[z])) for z in range(2)]
    granted = [val(dut.g_in[p].granted_reg) for p in STREAMS]
    return val(dut.u_admit.precharge_reg), val(dut.u_admit.free_reg), pointers, granted


async def mix(dut, seed, withdraw_prob, regap_max, ring_frames, stream_frames, dec_delays, drops=False):
    h = WithdrawHarness(dut, seed, withdraw_prob, regap_max)
    h.stream_valid_prob = [1.0, 1.0, 0.6, 0.6]
    await h.start()
    for _ in range(30):
        await h.step()
    _, free_before, _, _ = pool_state(dut)
    rng = h.rng
    for _ in range(ring_frames):
        ring = rng.choice((sm.PORT_A, sm.PORT_B))
        h.queue(ring, make_frame(rng, rng.choice((64, 300, 1514))), cls=rng.randrange(2))
    for _ in range(stream_frames):
        port = rng.choice(STREAMS)
        size = rng.choice((60, 128, 600, 1514))
        if port == sm.PORT_IL:
            frame = h.queue(port, make_frame(rng, size), dest=0b0011, cls=0)
        else:
            frame = h.queue(port, make_frame(rng, size), dest=rng.choice((0b0001, 0b0010, 0b0011)),
                            cls=rng.randrange(2), seq_new=False)
        frame.stream_dec_delay = rng.choice(dec_delays)
    await h.run(60000, drain=300)
    precharge, free, pointers, granted = pool_state(dut)
    dut._log.info("withdrawals %s, returns %s, late grants %d, precharge %d, free %d (%d before), "
                  "pointers %s, held grants %s", h.withdrawals, h.returns, h.late_grants, precharge, free,
                  free_before, pointers, granted)
    if precharge:
        h.errors.append("precharge %d after the traffic drained" % precharge)
    if free != free_before:
        h.errors.append("pool free %d after the traffic drained, %d before" % (free, free_before))
    for z, (wp, rp) in enumerate(pointers):
        if wp != rp:
            h.errors.append("stream %d: %d granted amounts left after the traffic drained" % (z, (wp - rp) % 8))
    if any(granted):
        h.errors.append("ingress grants held after the traffic drained: %s" % granted)
    if not all(h.withdrawals.values()) or not all(h.returns.values()):
        h.errors.append("the mix made too few withdrawals %s or returns %s" % (h.withdrawals, h.returns))
    h.check("withdrawal mix", expect_no_drops=not drops)


@cocotb.test()
async def test_withdraw_mix_offered_again(dut):
    """Interlink and host frames whose first beats are withdrawn 0 to 10
    cycles after they are offered, while they wait or hold a grant, half of
    them each time they are offered, and offered again after 0 to 3 cycles,
    among ring traffic. The decisions of the stream frames come 2 to 90
    cycles after their ends, so up to four granted amounts wait for them and
    returns meet decisions of the same stream. No grant reaches a source
    after its withdrawal, every frame is delivered once, and the precharge,
    the granted amounts, the ingress grants and the pool come back."""
    await mix(dut, seed=3801, withdraw_prob=0.5, regap_max=3, ring_frames=40, stream_frames=60,
              dec_delays=(2, 2, 10, 40, 90))


@cocotb.test()
async def test_withdraw_mix_busy_pool(dut):
    """The same with ring frames at line rate on both rings, so that stream
    requests wait at the pool test and the stage-2 hold-off, and with 70 %
    of the first beats withdrawn each time they are offered."""
    await mix(dut, seed=3802, withdraw_prob=0.7, regap_max=1, ring_frames=120, stream_frames=50,
              dec_delays=(2, 30, 120), drops=True)
