# =============================================================================
# test_axis_chained.py : chained start bits at the stream ingress
# =============================================================================

import itertools

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer

from axis_model import TUSER_SOF, Beat, IngressModel
from tm_clock import start_clock

CLOCK_NS = 3.2
MAX_LEN = 1528


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------
# The bench runs one loop per cycle. In the middle of cycle n it reads the
# registered outputs of cycle n and sets the inputs of cycle n.
#
# The buffer side models the switch ingress of a stream port. A request is
# made for a first beat at the adapter output or for start_wait, while no
# grant is held and no frame is open, and is granted `latency` cycles later
# unless cancelled. A first beat passes only with a grant held, and a return
# gives that grant back. Each delivered grant is a precharge, which is spent
# by the first beat it lets through or given back by a return. A return that
# finds the grant already spent would give back the precharge of a frame
# being written.
class Grant:
    def __init__(self, cycle):
        self.cycle = cycle
        self.spent = None
        self.returned = None


class Chain:
    """One run from reset: a chain of frames, each cut by the next start bit."""

    def __init__(self, dut, latency, beats, gap):
        self.dut = dut
        self.latency = latency
        self.beats = beats
        self.gap = gap
        self.taken = []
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
        dut.rst.value = 1
        await ClockCycles(dut.clk, 3)
        await Timer(CLOCK_NS / 2, "ns")
        dut.rst.value = 0
        dut.init_done.value = 1

        pointer = 0
        idle = 0
        pending = None
        held = None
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

            # withdrawals
            if cancel and pending is not None and pending >= cycle:
                pending = None
            if back and not cancel:
                self.errors.append("cycle %d: return without a cancel" % cycle)
            if back:
                if held is None:
                    spent = [grant for grant in self.grants if grant.spent is not None]
                    self.errors.append("cycle %d: return after the grant at %d was spent by the first beat at %d" %
                                       (cycle, spent[-1].cycle, spent[-1].spent) if spent else
                                       "cycle %d: return of no grant" % cycle)
                else:
                    held.returned = cycle
                    held = None

            # grants
            grant_now = pending == cycle
            if grant_now:
                pending = None
            dut.rx_start_grant.value = int(grant_now)
            asking = wait or (out_valid and out_sof)
            if asking and held is None and not switch_open and pending is None and not grant_now:
                pending = cycle + self.latency

            # ingress: a first beat passes with a grant
            out_ready = switch_open or not out_sof or held is not None
            dut.rx_ready.value = int(out_ready)

            # source, with `gap` idle cycles after each beat
            offer = cycle >= 4 and pointer < len(self.beats) and idle == 0
            if offer:
                data, last, user = self.beats[pointer]
                dut.rx_axis_tdata.value = int.from_bytes(data.ljust(4, b"\0"), "little")
                dut.rx_axis_tkeep.value = (1 << len(data)) - 1
                dut.rx_axis_tlast.value = int(last)
                dut.rx_axis_tuser.value = user
            dut.rx_axis_tvalid.value = int(offer)
            if idle:
                idle -= 1
            if offer and ready:
                self.taken.append(Beat(data, last, user))
                pointer += 1
                idle = self.gap

            # state after this cycle
            if grant_now:
                held = Grant(cycle)
                self.grants.append(held)
            if out_valid and out_ready:
                if out_sof:
                    held.spent = cycle
                    held = None
                    out_data = bytearray()
                out_data += int(dut.rx_data.value).to_bytes(4, "little")[:bin(int(dut.rx_keep.value)).count("1")]
                switch_open = not int(dut.rx_eof.value)
                if int(dut.rx_eof.value):
                    self.out_frames.append((bytes(out_data), int(dut.rx_status.value)))
        dut.rx_axis_tvalid.value = 0

    def check(self, label):
        errors = [label + ": " + text for text in self.errors]
        model = IngressModel(MAX_LEN)
        for beat in self.taken:
            model.beat(beat)
        want = [(frame.data, frame.status) for frame in model.frames]
        if self.out_frames != want:
            errors.append("%s: frames out %s, model %s" %
                          (label, [(len(data), status) for data, status in self.out_frames],
                           [(len(data), status) for data, status in want]))
        if len(self.taken) != len(self.beats):
            errors.append("%s: %d of %d beats taken" % (label, len(self.taken), len(self.beats)))
        for grant in self.grants:
            if grant.spent is None and grant.returned is None:
                errors.append("%s: grant at %d neither spent nor returned" % (label, grant.cycle))
        return errors


def chain_beats(sizes, tail_bytes):
    """Frames of sizes[i] 4-byte beats without tlast, each cut by the next
    start bit, then one frame of tail_bytes ending with tlast."""
    beats = []
    tag = 0x10
    for size in sizes:
        for index in range(size):
            data = bytes((tag + 4 * index + lane) & 0xFF for lane in range(4))
            beats.append((data, False, TUSER_SOF if index == 0 else 0))
        tag += 0x20
    for index in range((tail_bytes + 3) // 4):
        width = min(4, tail_bytes - 4 * index)
        data = bytes((tag + 4 * index + lane) & 0xFF for lane in range(width))
        beats.append((data, 4 * index + width == tail_bytes, TUSER_SOF if index == 0 else 0))
    return beats


async def start(dut):
    start_clock(dut.clk, CLOCK_NS, "ns")
    dut.init_done.value = 0
    dut.sweep_start.value = 0
    dut.cfg_enable.value = 1
    dut.cfg_max_len.value = MAX_LEN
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


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_rx_chained_start_bits(dut):
    """Chains of 3 and 4 frames of 1 to 3 beats, each cut by the next start
    bit, then a 64-byte frame, sent back to back or with one idle cycle after
    each beat, with the grant 3, 5 or 9 cycles after the request. Every
    frame leaves with a grant of its own, no return gives back a grant that
    a first beat has spent, and the frames match the ingress model."""
    await start(dut)
    failures = []
    trials = 0
    shapes = [sizes for count in (3, 4) for sizes in itertools.product((1, 2, 3), repeat=count)]
    for latency in (3, 5, 9):
        for gap in (0, 1):
            for sizes in shapes:
                if len(sizes) == 4 and (latency, gap) != (5, 0):
                    continue
                chain = Chain(dut, latency, chain_beats(sizes, 64), gap)
                await chain.run(40 + 2 * len(chain.beats) * (gap + 1) + 6 * latency)
                failures += chain.check("latency %d, gap %d, beats %s" % (latency, gap, "-".join(map(str, sizes))))
                trials += 1
    for line in failures[:40]:
        dut._log.error(line)
    assert not failures, "%d failures in %d trials, first: %s" % (len(failures), trials, failures[0])
