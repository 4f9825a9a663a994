# =============================================================================
# test_axis_max_len.py : MAX_LEN writes at waiting stream frames
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer

from axis_model import TUSER_SOF, Beat, IngressModel
from tm_clock import start_clock

CLOCK_NS = 3.2
HIGH = 1528
LOW = 100
FRAME_BYTES = 200


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------
# The bench runs one loop per cycle. In the middle of cycle n it reads the
# registered outputs of cycle n and sets the inputs of cycle n, so a beat is
# taken in cycle n when tvalid and tready are both high then.
#
# The buffer side is a model of the switch ingress and its grants: a request
# seen in cycle n is granted in cycle n + latency, and a cancel masks a grant
# not yet delivered. The precharge of a grant delivered in cycle a is sized
# from MAX_LEN as it stood in cycles a - 4 and a - 3, the oldest values the
# buffer may use for a grant at its lowest latency.
def frame_beats(first_user, length, tag):
    beats = []
    for index in range((length + 3) // 4):
        width = min(4, length - 4 * index)
        data = bytes((tag + 4 * index + lane) & 0xFF for lane in range(width))
        last = 4 * index + width == length
        beats.append((data, last, first_user if index == 0 else 0))
    return beats


class Grant:
    def __init__(self, cycle, precharge):
        self.cycle = cycle
        self.precharge = precharge
        self.used = False
        self.returned = False


class Trial:
    """One run from reset: source beats, MAX_LEN writes and a buffer model."""

    def __init__(self, dut, latency, beats, writes, start_max_len, offer_at=4):
        self.dut = dut
        self.offer_at = offer_at
        self.latency = latency
        self.beats = beats
        self.writes = dict(writes)
        self.cfg = []
        self.value = start_max_len
        self.taken = []
        self.starts = []
        self.grants = []
        self.out_frames = []
        self.errors = []

    async def falling(self):
        await RisingEdge(self.dut.clk)
        await ReadOnly()
        await Timer(CLOCK_NS / 2, "ns")

    async def run(self, cycles):
        dut = self.dut
        dut.rx_axis_tvalid.value = 0
        dut.rx_start_grant.value = 0
        dut.rx_ready.value = 0
        dut.cfg_max_len.value = self.value
        dut.rst.value = 1
        await ClockCycles(dut.clk, 3)
        await Timer(CLOCK_NS / 2, "ns")
        dut.rst.value = 0
        dut.init_done.value = 1

        pointer = 0
        pending = None
        granted = False
        switch_open = False
        out_data = bytearray()
        for cycle in range(cycles):
            await self.falling()
            wait = int(dut.rx_start_wait.value)
            cancel = int(dut.rx_start_cancel.value)
            back = int(dut.rx_start_return.value)
            ready = int(dut.rx_axis_tready.value)
            out_valid = int(dut.rx_valid.value)
            out_sof = int(dut.rx_sof.value)

            # MAX_LEN of this cycle
            self.value = self.writes.get(cycle, self.value)
            dut.cfg_max_len.value = self.value
            self.cfg.append(self.value)

            # withdrawals of the adapter
            if cancel and pending is not None and pending >= cycle:
                pending = None
            if back and not cancel:
                self.errors.append("cycle %d: return without a cancel" % cycle)
            if back:
                kept = [grant for grant in self.grants if not grant.used and not grant.returned]
                if not kept:
                    self.errors.append("cycle %d: return of no delivered grant" % cycle)
                else:
                    kept[-1].returned = True

            # grants
            grant_now = pending == cycle
            if grant_now:
                pending = None
                precharge = (self.cfg[cycle - 4], self.cfg[cycle - 3])
                self.grants.append(Grant(cycle, precharge))
            dut.rx_start_grant.value = int(grant_now)
            asking = wait or (out_valid and out_sof)
            if asking and not granted and not switch_open and pending is None and not grant_now:
                pending = cycle + self.latency

            # switch ingress: a first beat passes with a grant
            out_ready = switch_open or not out_sof or granted
            dut.rx_ready.value = int(out_ready)

            # source
            offer = cycle >= self.offer_at and pointer < len(self.beats)
            if offer:
                data, last, user = self.beats[pointer]
                dut.rx_axis_tdata.value = int.from_bytes(data.ljust(4, b"\0"), "little")
                dut.rx_axis_tkeep.value = (1 << len(data)) - 1
                dut.rx_axis_tlast.value = int(last)
                dut.rx_axis_tuser.value = user
            dut.rx_axis_tvalid.value = int(offer)
            if offer and ready:
                self.taken.append(Beat(data, last, user))
                if user & TUSER_SOF:
                    self.starts.append((cycle, len(self.taken) - 1))
                pointer += 1

            # state after this cycle
            if grant_now:
                granted = True
            if back:
                granted = False
            if out_valid and out_ready:
                if out_sof:
                    granted = False
                    out_data = bytearray()
                out_data += int(dut.rx_data.value).to_bytes(4, "little")[:bin(int(dut.rx_keep.value)).count("1")]
                switch_open = not int(dut.rx_eof.value)
                if int(dut.rx_eof.value):
                    self.out_frames.append((bytes(out_data), int(dut.rx_status.value)))
        dut.rx_axis_tvalid.value = 0

    def check(self, label):
        """Matches each frame with its grant and checks its limit against
        the precharge and the output against the ingress model."""
        errors = [label + ": " + text for text in self.errors]
        limits = []
        spare = [grant for grant in self.grants if not grant.returned]
        owed = []
        for cycle, index in self.starts:
            ready = [grant for grant in spare if not grant.used and grant.cycle < cycle]
            if ready:
                grant = ready[0]
                grant.used = True
                value = self.cfg[cycle - 1]
                if set(grant.precharge) != {value}:
                    errors.append("%s: first beat at %d under MAX_LEN %d, precharge from %s (grant at %d)" %
                                  (label, cycle, value, grant.precharge, grant.cycle))
                limits.append((index, value))
            else:
                owed.append((cycle, index))
        for cycle, index in owed:
            later = [grant for grant in spare if not grant.used and grant.cycle >= cycle]
            if not later:
                errors.append("%s: owed frame at %d never granted" % (label, cycle))
                continue
            grant = later[0]
            grant.used = True
            value = min(self.cfg[cycle - 1:grant.cycle])
            if value > min(grant.precharge):
                errors.append("%s: owed frame at %d under MAX_LEN %d, precharge from %s (grant at %d)" %
                              (label, cycle, value, grant.precharge, grant.cycle))
            limits.append((index, value))
        for grant in self.grants:
            if not grant.used and not grant.returned:
                errors.append("%s: grant at %d neither used nor returned" % (label, grant.cycle))

        model = IngressModel(HIGH)
        by_index = dict(limits)
        for index, beat in enumerate(self.taken):
            if index in by_index:
                model.limit = max(by_index[index] - 4, 0)
            model.beat(beat)
        want = [(frame.data, frame.status) for frame in model.frames]
        if self.out_frames != want:
            errors.append("%s: frames out %s, model %s" %
                          (label, [(len(data), status) for data, status in self.out_frames],
                           [(len(data), status) for data, status in want]))
        if len(self.taken) != len(self.beats):
            errors.append("%s: %d of %d beats taken" % (label, len(self.taken), len(self.beats)))
        return errors


async def start(dut):
    start_clock(dut.clk, CLOCK_NS, "ns")
    dut.init_done.value = 0
    dut.sweep_start.value = 0
    dut.cfg_enable.value = 1
    dut.cfg_max_len.value = HIGH
    dut.rx_axis_tvalid.value = 0
    dut.rx_start_grant.value = 0
    dut.rx_ready.value = 1
    for prefix in ("htx", "itx"):
        for name in ("valid", "sof", "eof", "status", "desc", "ts"):
            getattr(dut, prefix + "_" + name).value = 0
    dut.htx_axis_tready.value = 1
    dut.itx_axis_tready.value = 1
    dut.rst.value = 1
    await ClockCycles(dut.clk, 4)


def report(dut, failures, trials):
    for line in failures:
        dut._log.error(line)
    assert not failures, "%d failures in %d trials, first: %s" % (len(failures), trials, failures[0])


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_rx_max_len_at_waiting_frame(dut):
    """MAX_LEN raised from 100 to 1,528 or lowered back, in each cycle from
    two before the offer of a 200-byte frame to past its first beat, with the
    grant 3 or 5 cycles after the request. A frame taken with a grant is
    handled under the value its precharge was sized with, and every grant is
    used or returned."""
    await start(dut)
    failures = []
    trials = 0
    trial_offer = 4
    for latency in (3, 5):
        for old, new in ((LOW, HIGH), (HIGH, LOW)):
            for offset in range(-2, latency + 6):
                trial = Trial(dut, latency, frame_beats(TUSER_SOF, FRAME_BYTES, 0x40), {trial_offer + offset: new}, old)
                await trial.run(120)
                failures += trial.check("latency %d, %d to %d at offer%+d" % (latency, old, new, offset))
                trials += 1
    report(dut, failures, trials)


@cocotb.test()
async def test_rx_max_len_at_owed_frame(dut):
    """A start bit inside a 12-byte frame opens a 200-byte frame that owes its
    grant. MAX_LEN is lowered from 1,528 to 100 or raised back in each cycle
    around that start bit and up to past the owed grant. The owed frame is
    cut under the smallest value standing from the cycle before its first beat
    to the cycle before its grant, which never exceeds its precharge."""
    await start(dut)
    failures = []
    trials = 0
    first = frame_beats(TUSER_SOF, 12, 0x10)
    first[-1] = (first[-1][0], False, first[-1][2])
    beats = first + frame_beats(TUSER_SOF, FRAME_BYTES, 0x80)
    for latency in (3, 5):
        for old, new in ((HIGH, LOW), (LOW, HIGH)):
            base = Trial(dut, latency, beats, {}, old)
            await base.run(120)
            failures += base.check("latency %d, no write" % latency)
            owed_start = base.starts[1][0]
            owed_grant = base.grants[-1].cycle
            for write in range(owed_start - 2, owed_grant + 2):
                trial = Trial(dut, latency, beats, {write: new}, old)
                await trial.run(120)
                failures += trial.check("latency %d, %d to %d at owed start%+d" % (latency, old, new, write - owed_start))
                trials += 1
    report(dut, failures, trials)
