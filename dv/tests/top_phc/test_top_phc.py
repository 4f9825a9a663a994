# =============================================================================
# test_top_phc.py : PPS output and event capture at the pins
# =============================================================================
import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

import node_model as nm
import ptp_regs_model as pr
import tm_topframes as tf
from ptp_regs_model import NOMINAL_ADDEND, PpsModel, PtpRegsModel, time_units
from tm_env import TopEnv
from tm_ring import CLOCK_STEPS
from phc_model import ADDEND_DELAY, LANE_OFFSET
from tm_scoreboard import timestamp_units

NS = 10**9
PEER = bytes.fromhex("02BB00000091")

# The fourth cycle after the response to a set is the first to show the new time, and it shows
# the set value itself (interface specification, section 4.7, PHC datasheet, section 3). Every
# check of the suite takes the set in this one reading.
SET_READING = 0
SETTLE = 8
CHANNEL_NAMES = ("event_in[0]", "event_in[1]", "pps_in")
OFFSET = {"VERSION": 0x0004, "PHC_CMD": 0x0200, "PHC_SEC_HI": 0x0204, "PHC_SEC_LO": 0x0208,
          "PHC_NS": 0x020C, "PHC_ADDEND_NS": 0x0230, "PHC_ADDEND_FRAC": 0x0234,
          "CLOCK_STATE": pr.CLOCK_STATE, "PPS_CTRL": pr.PPS_CTRL, "PPS_WIDTH": pr.PPS_WIDTH,
          "CLOCK_ID_LO": 0x0254, "IRQ_STATUS": 0x0300, "IRQ_ENABLE": pr.IRQ_ENABLE}


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------
class PhcBench:
    """Pin monitor, timed register writes and the event list of the PPS model."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.env = TopEnv(dut, seed=seed)
        self.random = random.Random(seed)
        self.log = dut._log
        self.levels = {}
        self.responses = []
        self.read_addresses = []
        self.write_addresses = []
        self.read_data = []
        self.events = {}
        self.edges = []
        self.inputs = 0
        self.first_cycle = None
        self.regs = PtpRegsModel()
        self.addend = NOMINAL_ADDEND

    async def start(self, configure=False):
        await self.env.start(configure=configure)
        self.first_cycle = self.env.now()
        cocotb.start_soon(self._monitor())
        await RisingEdge(self.dut.clk)

    async def _monitor(self):
        dut = self.dut
        in_reset = False
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle = self.env.now()
            self.levels[cycle] = int(dut.pps_out.value)
            if int(dut.s_axil_bvalid.value) and int(dut.s_axil_bready.value):
                self.responses.append(cycle)
            if int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value):
                self.write_addresses.append((cycle, int(dut.s_axil_awaddr.value)))
            if int(dut.s_axil_arvalid.value) and int(dut.s_axil_arready.value):
                self.read_addresses.append((cycle, int(dut.s_axil_araddr.value)))
            if int(dut.s_axil_rvalid.value) and int(dut.s_axil_rready.value):
                self.read_data.append(cycle)
            reset = bool(int(dut.rst.value))
            if reset != in_reset:
                # rst driven in this cycle acts from the next edge
                self.add_event(cycle + 1, ("reset", int(reset)))
                in_reset = reset
                if reset:
                    self.addend = NOMINAL_ADDEND

    def add_event(self, cycle, event):
        self.events.setdefault(cycle, []).append(event)

    # registers -------------------------------------------------------------------
    async def write(self, name, value):
        await self.env.write(name, value)
        return self.responses[-1]

    async def read(self, name):
        return await self.env.read(name)

    async def write_gate(self, ctrl=None, state=None, width=None):
        for name, kind, value in (("PPS_WIDTH", "width", width), ("CLOCK_STATE", "state", state),
                                  ("PPS_CTRL", "ctrl", ctrl)):
            if value is None:
                continue
            response = await self.write(OFFSET[name], value)
            self.add_event(response + 1, (kind, value))

    async def write_addend(self, name, value):
        """One addend register, whose response cycle plus ADDEND_DELAY is the last counted with the old addend."""
        if name == "PHC_ADDEND_NS":
            self.addend = (value & 0xFF) << 32 | self.addend & 0xFFFFFFFF
        else:
            self.addend = self.addend & ~0xFFFFFFFF | value & 0xFFFFFFFF
        response = await self.write(OFFSET[name], value)
        self.add_event(response + ADDEND_DELAY, ("addend", self.addend))
        return response

    async def set_addend(self, addend):
        await self.write_addend("PHC_ADDEND_NS", addend >> 32)
        return await self.write_addend("PHC_ADDEND_FRAC", addend & 0xFFFFFFFF)

    async def set_clock(self, seconds, nanoseconds):
        await self.write(OFFSET["PHC_SEC_HI"], seconds >> 32)
        await self.write(OFFSET["PHC_SEC_LO"], seconds & 0xFFFFFFFF)
        await self.write(OFFSET["PHC_NS"], nanoseconds)
        response = await self.write(OFFSET["PHC_CMD"], 1)
        self.add_event(response + 4, ("set", seconds, nanoseconds))
        await self.until(response + 4 + SETTLE)
        return response + 4

    async def step_clock(self, seconds, nanoseconds):
        await self.write(OFFSET["PHC_SEC_LO"], seconds & 0xFFFFFFFF)
        await self.write(OFFSET["PHC_NS"], nanoseconds)
        response = await self.write(OFFSET["PHC_CMD"], 2)
        self.add_event(response + 4, ("step", seconds, nanoseconds))
        await self.until(response + 4 + SETTLE)
        return response + 4

    async def wait_cycles(self, count):
        await self.env.cycles(count)

    async def until(self, cycle):
        while self.env.now() < cycle:
            await RisingEdge(self.dut.clk)

    # model -----------------------------------------------------------------------
    def model(self, first, stop=None):
        stop = stop if stop is not None else self.env.now()
        model = PpsModel(first=first)
        model.run(self.first_cycle, stop, self.events)
        return model

    def check_pps(self, since=None):
        """pps_out against the model over the whole run, the set taken in the suite's one reading."""
        stop = self.env.now()
        since = since if since is not None else self.first_cycle
        observed = [c for c in range(since, stop) if self.levels.get(c, 0) and not self.levels.get(c - 1, 0)]
        model = self.model(SET_READING, stop)
        wrong = [c for c in range(since + 1, stop - 1) if c in self.levels and model.levels[c] != self.levels[c]]
        if wrong:
            expected = [c for c in model.rising_edges() if c >= since]
            raise AssertionError("pps_out differs from the model in %d cycles, first %s; edges seen %s, model %s"
                                 % (len(wrong), wrong[:6], observed[:12], expected[:12]))
        self.log.info("pps_out matches the model in %d cycles, edges %s", stop - since, observed)
        return model, SET_READING

    # capture inputs --------------------------------------------------------------
    async def pulse(self, channel, high_ps, low_ps):
        """Drive one input high then low, each for a time in picoseconds, off the clock grid."""
        self._drive(channel, 1)
        self.edges.append((channel, get_sim_time("step")))
        await Timer(high_ps, unit="step")
        self._drive(channel, 0)
        await Timer(low_ps, unit="step")

    def _drive(self, channel, level):
        if level:
            self.inputs |= 1 << channel
        else:
            self.inputs &= ~(1 << channel)
        self.dut.event_in.value = self.inputs & 3
        self.dut.pps_in.value = self.inputs >> 2 & 1

    async def random_pulse(self, channel):
        await Timer(self.random_ps(), unit="step")
        await self.pulse(channel, 3 * CLOCK_STEPS + self.random_ps(), 3 * CLOCK_STEPS + self.random_ps())

    def random_ps(self, cycles=2):
        while True:
            value = self.random.randrange(1, cycles * CLOCK_STEPS)
            if value % CLOCK_STEPS:
                return value

    def capture_cycle(self, time_steps):
        """The clock edge that first samples an input that rose at time_steps."""
        return int(time_steps) // CLOCK_STEPS + 1

    async def read_entry(self, channel, order):
        """Read the head entry of an input with the fields in the given order, EVT_FRAC last."""
        fields = list(order)
        if 0 not in fields:
            fields.insert(self.random.randrange(len(fields) + 1), 0)
        values = {}
        for field in fields + [4]:
            values[field] = await self.read(pr.evt_offset(channel, field))
        if not values[0] >> 31:
            raise AssertionError("no entry in the %s FIFO (EVT_INFO %08X)" % (CHANNEL_NAMES[channel], values[0]))
        seconds = (values[1] & 0xFFFF) << 32 | values[2]
        return values[0], (seconds << 48) | (values[3] << 16) | (values[4] & 0xFFFF)


def cycles_to_second(nanoseconds, addend=NOMINAL_ADDEND):
    return ((NS - nanoseconds) << 32) // addend


def check_captures(bench, captured, label):
    """Captured times against the model's time of the first clock edge that samples the input high.

    captured holds (channel, rise time in steps, 96-bit time read) in the order of the FIFO.
    """
    jumps = [cycle for cycle, events in bench.events.items() if any(e[0] in ("set", "step") for e in events)]
    for channel, rise, _ in captured:
        near = [cycle for cycle in jumps if 0 <= bench.capture_cycle(rise) - cycle < 4 + 2]
        assert not near, "stimulus: %s edge at %d ps within four cycles of a set or step" % (
            CHANNEL_NAMES[channel], rise)
    model = bench.model(SET_READING)
    problems = []
    for channel, rise, time in captured:
        expected = time_units(model.time_at(bench.capture_cycle(rise)))
        error = time_units(time) - expected
        if error or (time >> 16 & 0xFFFFFFFF) >= NS:
            problems.append("%s edge at %d ps read %d units from the model" % (CHANNEL_NAMES[channel], rise, error))
    if problems:
        raise AssertionError("%s: %s" % (label, "; ".join(problems[:4])))
    bench.log.info("%s: %d captures at the time of their sampling edge", label, len(captured))


# -----------------------------------------------------------------------------
# PPS output
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_pps_nominal_widths(dut):
    """Seconds reached by counting at the nominal addend, widths 1, 7 and 300 cycles."""
    bench = PhcBench(dut, seed=71)
    await bench.start()
    await bench.write_gate(ctrl=1, state=1)

    seconds = 0x0000_1234_5678
    for width in (7, 1, 300, 7):
        await bench.write_gate(width=width)
        lead = bench.random.randrange(300, 3000)
        effect = await bench.set_clock(seconds, NS - lead)
        await bench.until(effect + cycles_to_second(NS - lead) + width + 100)
        seconds += 3
    bench.check_pps()


@cocotb.test()
async def test_pps_follows_timestamps(dut):
    """The PPS edge takes the set cycle exactly as ingress timestamps of the same run take it."""
    bench = PhcBench(dut, seed=76)
    await bench.start(configure=True)
    await bench.write_gate(ctrl=1, state=1, width=60)

    effect = await bench.set_clock(3, NS - 1500)
    edge = effect + cycles_to_second(NS - 1500)
    for number, after in enumerate((20, edge - effect - 3, edge - effect + 40)):
        await bench.until(effect + after)
        frame = tf.hsr_ptp_frame(PEER, 300 + number, 0, 0x400 + number, ident=number)
        bench.env.rings[nm.PORT_A].send(frame, ident=("ptp", number))
    await bench.until(edge + 300)
    board = await bench.env.check("pps_follows_timestamps")

    # every ingress timestamp in the same reading of the set cycle as the PPS edges
    stamps = [(m.expected.sfd_cycle, timestamp_units(m.observed.timestamp))
              for m in board.matched(nm.PORT_HOST) if m.expected.kind == nm.KIND_PTP]
    assert len(stamps) == 3, "host got %d PTP copies of 3" % len(stamps)
    model = bench.model(SET_READING)
    errors = [stamp - (time_units(model.time_at(cycle)) + LANE_OFFSET[3]) for cycle, stamp in stamps]
    assert not any(errors), "ingress timestamps off the set time by %s units" % errors
    bench.check_pps()


@cocotb.test()
async def test_pps_trimmed_addend(dut):
    """PHC_ADDEND trimmed by tens of ppm either way moves the edges to the model's cycles."""
    bench = PhcBench(dut, seed=72)
    await bench.start()
    await bench.write_gate(ctrl=1, state=1, width=50)

    seconds = 77
    for ppm in (40, -30, 25, -60, 90):
        addend = NOMINAL_ADDEND + NOMINAL_ADDEND * ppm // 10**6
        await bench.set_addend(addend)

        # a lead where the trim moves the edge by a cycle against the nominal rate
        lead = 20000
        while cycles_to_second(NS - lead, addend) == cycles_to_second(NS - lead):
            lead += bench.random.randrange(1, 97)
        effect = await bench.set_clock(seconds, NS - lead)
        await bench.until(effect + cycles_to_second(NS - lead, addend) + 200)
        seconds += 1

    # a long count across 400 us at +40 ppm, where the trim adds five cycles
    addend = NOMINAL_ADDEND + NOMINAL_ADDEND * 40 // 10**6
    await bench.set_addend(addend)
    effect = await bench.set_clock(seconds, NS - 400_000)
    await bench.until(effect + cycles_to_second(NS - 400_000, addend) + 200)
    bench.check_pps()


# addend fractions written in turn, and per write the SFD cycles on A and on B less the write's
# fourth cycle after its response
ADDEND_TRIMS = (0xB3333333, 0x33333333, 0x73333333, 0xF3333333, 0x13333333)
ADDEND_PLACES = ((-1, 1), (0, 2), (1, -1), (2, 0), (-1, 0))


async def sync_at(bench, port, start, hsr_seq):
    """A ring Sync with its Start in lane 0 of cycle start."""
    await bench.until(start - 1)
    frame = tf.hsr_ptp_frame(PEER, hsr_seq, 0, 0x500 + hsr_seq, ident=hsr_seq)
    return bench.env.rings[port].send(frame, ident=("ptp", hsr_seq))


@cocotb.test()
async def test_addend_write_against_timestamps(dut):
    """Ring Syncs on A and B with their SFD from the third to the sixth cycle after an addend
    write's response: the host stamps count the old addend up to the fourth cycle and the new one
    after it."""
    bench = PhcBench(dut, seed=81)
    await bench.start(configure=True)
    await bench.set_clock(500, 1000)

    issued = bench.env.now()
    response = await bench.write_addend("PHC_ADDEND_FRAC", NOMINAL_ADDEND & 0xFFFFFFFF)
    latency = response - issued

    hsr_seq = 600
    placed = []
    for trim, places in zip(ADDEND_TRIMS, ADDEND_PLACES):
        target = bench.env.now() + 200
        sends = []
        for port, offset in zip((nm.PORT_A, nm.PORT_B), places):
            # Start in lane 0 puts the SFD in lane 3 of the next cycle
            start = target + ADDEND_DELAY + offset - 1
            sends.append((port, offset, cocotb.start_soon(sync_at(bench, port, start, hsr_seq))))
            hsr_seq += 1
        await bench.until(target - latency)
        response = await bench.write_addend("PHC_ADDEND_FRAC", trim)
        assert response == target, "stimulus: response in cycle %d, meant %d" % (response, target)
        await bench.until(target + 300)
        for port, offset, task in sends:
            record = await task
            placed.append((record.sfd[0] - response - ADDEND_DELAY, offset))

    assert all(seen == meant for seen, meant in placed), "stimulus: SFDs placed %s" % placed
    board = await bench.env.check("addend_write_against_timestamps")
    stamps = [m for m in board.matched(nm.PORT_HOST) if m.expected.kind == nm.KIND_PTP]
    assert len(stamps) == 2 * len(ADDEND_TRIMS), "host got %d PTP copies of %d" % (len(stamps),
                                                                                  2 * len(ADDEND_TRIMS))
    bench.check_pps()


@cocotb.test()
async def test_pps_across_step_and_set(dut):
    """A step over a second and a set across one make no edge; counting on from them does."""
    bench = PhcBench(dut, seed=73)
    await bench.start()
    await bench.write_gate(ctrl=1, state=2, width=40)

    # first counted second
    effect = await bench.set_clock(1000, NS - 640)
    first_edge = effect + cycles_to_second(NS - 640)
    await bench.until(first_edge + 80)

    # step forward by 2.999999 s over two seconds, then the next second is counted
    effect = await bench.step_clock(2, NS - 1000)
    await bench.until(effect + 800)

    # step back a second and some
    effect = await bench.step_clock(-2, 999_000_000)
    await bench.until(effect + 100)

    # set across a second while the pulse is high
    effect = await bench.set_clock(2000, NS - 200)
    await bench.until(effect + cycles_to_second(NS - 200) + 10)
    effect = await bench.set_clock(2001, 300)
    await bench.until(effect + 60)

    # a set that lands in the cycle its second would be counted, timed from the write latency
    effect = await bench.set_clock(3000, NS - 3200)
    target = effect + cycles_to_second(NS - 3200) + 1
    await bench.write(OFFSET["PHC_SEC_LO"], 4000)
    await bench.write(OFFSET["PHC_NS"], 10_000)
    issued = bench.env.now()
    response = await bench.write(OFFSET["CLOCK_ID_LO"], 0)
    latency = response - issued
    await bench.until(target - 4 - latency)
    response = await bench.write(OFFSET["PHC_CMD"], 1)
    bench.add_event(response + 4, ("set", 4000, 10_000))
    assert response + 4 == target, "stimulus: set in cycle %d, meant %d" % (response + 4, target)
    await bench.until(response + 200)

    # a step in the cycle a second would be counted
    effect = await bench.set_clock(5000, NS - 1600)
    target = effect + cycles_to_second(NS - 1600) + 1
    await bench.write(OFFSET["PHC_SEC_LO"], 0)
    await bench.write(OFFSET["PHC_NS"], 5)
    await bench.until(target - 4 - latency)
    response = await bench.write(OFFSET["PHC_CMD"], 2)
    bench.add_event(response + 4, ("step", 0, 5))
    assert response + 4 == target, "stimulus: step in cycle %d, meant %d" % (response + 4, target)
    await bench.until(response + 3000)
    bench.check_pps()


@cocotb.test()
async def test_pps_gate(dut):
    """CLOCK_STATE 0 to 3 and PPS_CTRL gate new pulses; a pulse in progress completes its width."""
    bench = PhcBench(dut, seed=74)
    await bench.start()
    await bench.write_gate(width=120)
    seconds = 500
    lead = 1000

    async def second(ctrl, state, mid_pulse=None):
        nonlocal seconds
        await bench.write_gate(ctrl=ctrl, state=state)
        effect = await bench.set_clock(seconds, NS - lead)
        edge = effect + cycles_to_second(NS - lead)
        if mid_pulse is not None:
            await bench.until(edge + 30)
            await bench.write_gate(**mid_pulse)
        await bench.until(edge + 200)
        seconds += 1

    for state in range(4):
        await second(1, state)
    await second(0, 1)
    await second(0, 2)

    # closed in mid-pulse by each control, then opened again between pulses
    await second(1, 1, mid_pulse={"ctrl": 0})
    await second(1, 1, mid_pulse={"state": 3})
    await second(1, 2, mid_pulse={"state": 0})
    await second(1, 1, mid_pulse={"state": 2})

    # opened in mid-pulse after a close: the pulse runs on, the next second pulses again
    await bench.write_gate(ctrl=1, state=1)
    effect = await bench.set_clock(seconds, NS - lead)
    edge = effect + cycles_to_second(NS - lead)
    await bench.until(edge + 10)
    await bench.write_gate(state=0)
    await bench.write_gate(state=1)
    await bench.until(edge + 400)

    # width 0 makes no pulse
    await bench.write_gate(width=0)
    effect = await bench.set_clock(seconds + 1, NS - lead)
    await bench.until(effect + cycles_to_second(NS - lead) + 100)
    bench.check_pps()


@cocotb.test()
async def test_pps_restart_while_high(dut):
    """A second reached while the pulse is high restarts its width; sets during the pulse do not."""
    bench = PhcBench(dut, seed=75)
    await bench.start()
    await bench.write_gate(ctrl=1, state=1, width=3000)

    effect = await bench.set_clock(10, NS - 960)
    edge = effect + cycles_to_second(NS - 960)
    for seconds in (11, 12):
        await bench.until(edge + bench.random.randrange(400, 1500))
        effect = await bench.set_clock(seconds, NS - 640)
        edge = effect + cycles_to_second(NS - 640)
    await bench.until(edge + 3200)
    bench.check_pps()


@cocotb.test()
async def test_pps_random_operations(dut):
    """Random sets, steps, widths and gate writes over many seconds against the model."""
    bench = PhcBench(dut, seed=77)
    await bench.start()
    await bench.write_gate(ctrl=1, state=1, width=25)
    seconds = 900
    margin = 40

    async def clear_of_seconds():
        # gate and width writes keep away from any second, whose cycle they may or may not reach
        while True:
            now = bench.env.now()
            model = bench.model(0, now + 1)
            nanoseconds = model.time_at(now) >> 16 & 0xFFFFFFFF
            high = any(model.levels.get(cycle, 0) for cycle in range(now - 2, now + 1))
            if cycles_to_second(nanoseconds) > margin + 10 and not high:
                return
            await bench.wait_cycles(margin)

    for _ in range(30):
        choice = bench.random.random()
        if choice < 0.5:
            lead = bench.random.randrange(150, 2500)
            seconds += bench.random.randrange(-3, 4)
            await bench.set_clock(seconds, NS - lead)
        elif choice < 0.65:
            await bench.step_clock(bench.random.randrange(-2, 3), bench.random.randrange(0, NS))
        elif choice < 0.77:
            await clear_of_seconds()
            await bench.write_gate(width=bench.random.choice((0, 1, 2, 25, 25, 400)))
        elif choice < 0.9:
            await clear_of_seconds()
            await bench.write_gate(state=bench.random.choice((0, 1, 1, 2, 2, 3)))
        else:
            await clear_of_seconds()
            await bench.write_gate(ctrl=bench.random.choice((0, 1, 1)))
        await bench.wait_cycles(bench.random.randrange(20, 900))
    bench.check_pps()
    edges = bench.model(0).rising_edges()
    assert len(edges) >= 4, "stimulus: only %d pulses in the random run" % len(edges)


# -----------------------------------------------------------------------------
# Event capture
# -----------------------------------------------------------------------------
async def drain_entries(bench, pending, captured):
    """Pop every queued entry, the fields of the inputs' head entries read interleaved in random order."""
    while any(pending.values()):
        streams = []
        for channel in range(3):
            if pending[channel]:
                fields = [0, 1, 2, 3]
                bench.random.shuffle(fields)
                if bench.random.random() < 0.5:
                    fields.insert(bench.random.randrange(len(fields) + 1), bench.random.choice(fields))
                streams.append([(channel, field) for field in fields + [4]])
        values = {channel: {} for channel in range(3)}
        while streams:
            stream = bench.random.choice(streams)
            channel, field = stream.pop(0)
            if not stream:
                streams.remove(stream)
            value = await bench.read(pr.evt_offset(channel, field))
            if field in values[channel] and values[channel][field] != value:
                raise AssertionError("head entry of %s changed before its EVT_FRAC read: field %d %08X then %08X"
                                     % (CHANNEL_NAMES[channel], field, values[channel][field], value))
            values[channel][field] = value
            if field != 4:
                continue
            entry = values[channel]
            expected_info = (1 << 31) | len(pending[channel])
            if entry[0] != expected_info:
                raise AssertionError("EVT_INFO of %s reads %08X, expected %08X"
                                     % (CHANNEL_NAMES[channel], entry[0], expected_info))
            seconds = (entry[1] & 0xFFFF) << 32 | entry[2]
            time = (seconds << 48) | (entry[3] << 16) | (entry[4] & 0xFFFF)
            captured.append((channel, pending[channel].pop(0), time))


@cocotb.test()
async def test_capture_random_phases(dut):
    """Edges on all three inputs at random picoseconds, read back in interleaved orders."""
    bench = PhcBench(dut, seed=81)
    await bench.start()
    # six rounds take about 3.5 us, so the second is crossed in the third or fourth
    await bench.set_clock(0x0000_0042_0000_0001, NS - 1500)
    await bench.wait_cycles(20)

    captured = []
    for round_number in range(6):
        pending = {0: [], 1: [], 2: []}
        channels = [bench.random.randrange(3) for _ in range(bench.random.randrange(2, 7))]
        tasks = []
        for channel in range(3):
            count = min(4, channels.count(channel))

            async def run(channel=channel, count=count):
                for _ in range(count):
                    await bench.random_pulse(channel)
            tasks.append(cocotb.start_soon(run()))
        for task in tasks:
            await task
        for channel, rise in bench.edges:
            pending[channel].append(rise)
        bench.edges = []
        await bench.wait_cycles(4)
        for channel in range(3):
            info = await bench.read(pr.evt_offset(channel, 0))
            assert info == (len(pending[channel]) | (int(bool(pending[channel])) << 31)), \
                "round %d: EVT_INFO of %s reads %08X with %d edges" % (round_number, CHANNEL_NAMES[channel], info,
                                                                       len(pending[channel]))
        await drain_entries(bench, pending, captured)
    for channel in range(3):
        assert await bench.read(pr.evt_offset(channel, 0)) == 0
        assert await bench.read(pr.evt_offset(channel, 4)) == 0, "EVT_FRAC of an empty FIFO not 0"
    check_captures(bench, captured, "random phases")

    # the clock crossed its second during the rounds
    seconds = {time >> 48 for _, _, time in captured}
    bench.log.info("captured seconds %s", sorted(seconds))
    assert len(seconds) > 1, "stimulus: every capture fell in second %s" % sorted(seconds)


@cocotb.test()
async def test_capture_overflow(dut):
    """A fifth edge finds the FIFO full: lost, counted in EVT_OVF, IRQ bit 6 set and cleared by W1C."""
    bench = PhcBench(dut, seed=82)
    await bench.start()
    await bench.set_clock(300, 0)
    await bench.write(OFFSET["IRQ_ENABLE"], pr.IRQ_CAPTURE_OVERFLOW)
    await bench.wait_cycles(8)

    for _ in range(7):
        await bench.random_pulse(1)
    rises = [rise for _, rise in bench.edges]
    bench.edges = []
    await bench.random_pulse(2)
    pps_rise = bench.edges.pop()[1]
    await bench.wait_cycles(4)

    for _ in rises:
        bench.regs.capture(1, 0)
    bench.regs.capture(2, 0)
    for channel in range(3):
        assert await bench.read(pr.evt_offset(channel, 0)) == bench.regs.read(pr.evt_offset(channel, 0)), \
            "EVT_INFO of %s" % CHANNEL_NAMES[channel]
        low = await bench.read(pr.evt_ovf_offset(channel))
        high = await bench.read(pr.evt_ovf_offset(channel) + 4)
        assert (high, low) == (0, bench.regs.read(pr.evt_ovf_offset(channel))), \
            "EVT_OVF of %s reads %d:%d" % (CHANNEL_NAMES[channel], high, low)
    status = await bench.read(OFFSET["IRQ_STATUS"])
    assert status & 0x60 == 0x60, "IRQ_STATUS %03X after an overflow" % status
    assert int(dut.irq.value), "irq low with bit 6 set and enabled"

    await bench.write(OFFSET["IRQ_STATUS"], pr.IRQ_CAPTURE_OVERFLOW)
    status = await bench.read(OFFSET["IRQ_STATUS"])
    assert not status & pr.IRQ_CAPTURE_OVERFLOW, "bit 6 not cleared by W1C"
    assert status & pr.IRQ_CAPTURE_READY
    assert not int(dut.irq.value)

    # the first four edges were kept, and the FIFO takes edges again once read
    captured = []
    for rise in rises[:4]:
        _, time = await bench.read_entry(1, [3, 1, 2])
        captured.append((1, rise, time))
    _, time = await bench.read_entry(2, [0, 1, 2, 3])
    captured.append((2, pps_rise, time))
    await bench.random_pulse(1)
    await bench.wait_cycles(4)
    _, time = await bench.read_entry(1, [2, 3, 1])
    captured.append((1, bench.edges.pop()[1], time))
    assert await bench.read(pr.evt_ovf_offset(1)) == 3
    check_captures(bench, captured, "overflow")


@cocotb.test()
async def test_capture_irq_level(dut):
    """IRQ bit 5 stays set while any capture FIFO holds an entry and clears once all are empty."""
    bench = PhcBench(dut, seed=83)
    await bench.start()
    await bench.write(OFFSET["IRQ_ENABLE"], pr.IRQ_CAPTURE_READY)
    assert not int(dut.irq.value)
    assert not await bench.read(OFFSET["IRQ_STATUS"]) & pr.IRQ_CAPTURE_READY

    await bench.random_pulse(0)
    await bench.random_pulse(2)
    await bench.wait_cycles(4)
    assert int(dut.irq.value), "irq low with capture entries and bit 5 enabled"

    # clearing fails while any FIFO holds an entry
    for channel in (0, 2):
        await bench.write(OFFSET["IRQ_STATUS"], pr.IRQ_CAPTURE_READY)
        assert await bench.read(OFFSET["IRQ_STATUS"]) & pr.IRQ_CAPTURE_READY, \
            "bit 5 cleared with an entry queued"
        assert int(dut.irq.value)
        await bench.read(pr.evt_offset(channel, 4))

    # empty now, so the write clears it
    assert await bench.read(OFFSET["IRQ_STATUS"]) & pr.IRQ_CAPTURE_READY, "bit 5 is not held until cleared"
    await bench.write(OFFSET["IRQ_STATUS"], pr.IRQ_CAPTURE_READY)
    assert not await bench.read(OFFSET["IRQ_STATUS"]) & pr.IRQ_CAPTURE_READY
    await RisingEdge(dut.clk)
    assert not int(dut.irq.value)


@cocotb.test()
async def test_capture_same_cycle(dut):
    """Two and three inputs rising within one clock period take the same time."""
    bench = PhcBench(dut, seed=84)
    await bench.start()
    await bench.set_clock(9, NS - 2000)
    captured = []
    for group in ((0, 1), (1, 2), (0, 2), (0, 1, 2)):
        await RisingEdge(dut.clk)
        offsets = sorted(bench.random.randrange(600, 2600) for _ in group)
        await Timer(offsets[0], unit="step")
        tasks = []
        for channel, offset in zip(group, offsets):
            delay = offset - offsets[0]

            async def run(channel=channel, delay=delay):
                if delay:
                    await Timer(delay, unit="step")
                await bench.pulse(channel, 4 * CLOCK_STEPS, 4 * CLOCK_STEPS)
            tasks.append(cocotb.start_soon(run()))
        for task in tasks:
            await task
        rises = dict(bench.edges)
        bench.edges = []
        times = {}
        for channel in group:
            _, times[channel] = await bench.read_entry(channel, [1, 2, 3])
            captured.append((channel, rises[channel], times[channel]))
        assert len(set(times.values())) == 1, "inputs %s rising in one period took %s" % (
            group, {CHANNEL_NAMES[c]: "%x" % t for c, t in times.items()})
    check_captures(bench, captured, "same cycle")


@cocotb.test()
async def test_capture_with_frac_reads(dut):
    """Edges sampled around EVT_FRAC reads of the same input: both served, the capture behind the head."""
    bench = PhcBench(dut, seed=85)
    await bench.start()
    await bench.set_clock(40, 0)
    captured = []
    for shift in range(-12, 13, 2):
        await bench.pulse(0, 3 * CLOCK_STEPS + 700, 3 * CLOCK_STEPS)
        head_rise = bench.edges.pop()[1]
        await bench.wait_cycles(4)

        # the next edge rises a few cycles around the pop
        async def late_edge(shift=shift):
            await Timer(max(1, (8 + shift) * CLOCK_STEPS + 1300), unit="step")
            await bench.pulse(0, 3 * CLOCK_STEPS, 3 * CLOCK_STEPS)
        task = cocotb.start_soon(late_edge())
        _, time = await bench.read_entry(0, [3, 2, 1])
        captured.append((0, head_rise, time))
        await task
        await bench.wait_cycles(4)
        info = await bench.read(pr.evt_offset(0, 0))
        assert info == (1 << 31) | 1, "shift %d: EVT_INFO %08X after a pop and a capture" % (shift, info)
        _, time = await bench.read_entry(0, [1, 2, 3])
        captured.append((0, bench.edges.pop()[1], time))
    check_captures(bench, captured, "capture around pops")


@cocotb.test()
async def test_capture_full_fifo_and_pop(dut):
    """An edge around the EVT_FRAC pop of a full FIFO is lost before the pop and taken from it on."""
    bench = PhcBench(dut, seed=86)
    await bench.start()
    await bench.set_clock(41, 0)
    frac = pr.evt_offset(1, 4)
    lost = 0
    outcomes = []
    for shift in range(-10, 11):
        for _ in range(4):
            await bench.pulse(1, 3 * CLOCK_STEPS + 1100, 3 * CLOCK_STEPS)
        kept = [rise for _, rise in bench.edges]
        bench.edges = []
        await bench.wait_cycles(4)

        async def late_edge():
            await Timer(12 * CLOCK_STEPS + 1700, unit="step")
            await bench.pulse(1, 3 * CLOCK_STEPS, 3 * CLOCK_STEPS)
        task = cocotb.start_soon(late_edge())
        await bench.wait_cycles(12 + shift)
        await bench.read(frac)
        address, response = bench.read_addresses[-1], bench.read_data[-1]
        assert address[1] & 0xFFFC == frac
        await task
        await bench.wait_cycles(6)
        rise = bench.edges.pop()[1]
        sampled = bench.capture_cycle(rise)

        # either the edge was lost against the full FIFO or it went in behind the three left
        info = await bench.read(pr.evt_offset(1, 0))
        overflow = await bench.read(pr.evt_ovf_offset(1))
        captured = []
        taken = info == (1 << 31) | 4
        if taken:
            assert overflow == lost, "shift %d: edge kept and EVT_OVF moved to %d" % (shift, overflow)
        else:
            lost += 1
            assert info == (1 << 31) | 3 and overflow == lost, \
                "shift %d: EVT_INFO %08X, EVT_OVF %d after a pop of a full FIFO and one edge" % (shift, info, overflow)
        for kept_rise in kept[1:] + ([rise] if taken else []):
            _, time = await bench.read_entry(1, [3, 2, 1])
            captured.append((1, kept_rise, time))
        check_captures(bench, captured, "shift %d" % shift)
        if sampled >= response + 2:
            assert taken, "shift %d: edge sampled in cycle %d lost, the pop's read data came in cycle %d" % (
                shift, sampled, response)
        outcomes.append((sampled - address[0], taken))
    outcomes.sort()
    bench.log.info("edge cycle against the pop's address cycle, and whether it was taken: %s", outcomes)
    taken = [outcome for _, outcome in outcomes]
    assert all(later or not earlier for earlier, later in zip(taken, taken[1:])), \
        "a later edge was lost where an earlier one was taken: %s" % outcomes
    assert not taken[0] and taken[-1], "stimulus: the sweep did not span the pop (%s)" % outcomes


@cocotb.test()
async def test_overflow_bit_against_clear(dut):
    """A lost edge around the W1C write of IRQ bit 6 leaves the bit set unless it came before the write."""
    bench = PhcBench(dut, seed=87)
    await bench.start()
    for _ in range(4):
        await bench.pulse(0, 3 * CLOCK_STEPS + 900, 3 * CLOCK_STEPS)
    outcomes = []
    for shift in range(-10, 11):
        async def late_edge():
            await Timer(12 * CLOCK_STEPS + 2300, unit="step")
            await bench.pulse(0, 3 * CLOCK_STEPS, 3 * CLOCK_STEPS)
        task = cocotb.start_soon(late_edge())
        await bench.wait_cycles(12 + shift)
        response = await bench.write(OFFSET["IRQ_STATUS"], pr.IRQ_CAPTURE_OVERFLOW)
        address = bench.write_addresses[-1]
        assert address[1] & 0xFFFC == OFFSET["IRQ_STATUS"]
        await task
        await bench.wait_cycles(6)
        sampled = bench.capture_cycle(bench.edges.pop()[1])
        status = await bench.read(OFFSET["IRQ_STATUS"])
        overflow = await bench.read(pr.evt_ovf_offset(0))
        assert overflow == shift + 11, "shift %d: EVT_OVF %d after %d lost edges" % (shift, overflow, shift + 11)
        held = bool(status & pr.IRQ_CAPTURE_OVERFLOW)
        if sampled >= response + 2:
            assert held, "shift %d: edge sampled in cycle %d after the clear's response in %d, bit 6 clear" % (
                shift, sampled, response)
        outcomes.append((sampled - address[0], held))
        await bench.write(OFFSET["IRQ_STATUS"], pr.IRQ_CAPTURE_OVERFLOW)
    outcomes.sort()
    bench.log.info("edge cycle against the clear's address cycle, and whether bit 6 stayed set: %s", outcomes)
    held = [outcome for _, outcome in outcomes]
    assert all(later or not earlier for earlier, later in zip(held, held[1:])), \
        "bit 6 cleared by a write before a later edge but kept for an earlier one: %s" % outcomes
    assert not held[0] and held[-1], "stimulus: the sweep did not span the clear (%s)" % outcomes


# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_reset_mid_pulse_with_events(dut):
    """Reset ends the pulse and empties the capture FIFOs; the slave serves the first cycle after it."""
    bench = PhcBench(dut, seed=91)
    await bench.start()
    await bench.write_gate(ctrl=1, state=1, width=500)
    effect = await bench.set_clock(60, NS - 800)
    edge = effect + cycles_to_second(NS - 800)
    for channel in (0, 1, 2, 1):
        await bench.random_pulse(channel)
    await bench.write(OFFSET["IRQ_ENABLE"], pr.IRQ_CAPTURE_READY | pr.IRQ_CAPTURE_OVERFLOW)
    await bench.until(edge + 100)
    assert bench.model(0).levels[bench.env.now() - 1], "stimulus: the model has no pulse before the reset"

    await bench.env.assert_reset(cycles=6)
    result = await bench.env.first_cycle_access(pr.PPS_WIDTH, 0x0000ABCD, pr.PPS_WIDTH)
    assert result["bresp"] == 0 and result["rresp"] == 0
    assert result["aw"] == 1 and result["w"] == 1 and result["ar"] == 1, \
        "transfer not accepted in the first cycle after reset: %s" % result
    assert result["rdata"] == 0x0000ABCD, "read with the write in the first cycle returned %08X" % result["rdata"]

    # nothing survives the reset
    for channel in range(3):
        assert await bench.read(pr.evt_offset(channel, 0)) == 0, "%s FIFO survived reset" % CHANNEL_NAMES[channel]
        assert await bench.read(pr.evt_offset(channel, 4)) == 0
    assert await bench.read(OFFSET["IRQ_STATUS"]) & 0x60 == 0
    assert await bench.read(pr.PPS_CTRL) == 0
    assert await bench.read(pr.CLOCK_STATE) == 0
    assert await bench.read(OFFSET["VERSION"]) == pr.VERSION_VALUE
    assert not int(dut.irq.value)
    await bench.env.wait_init(bench.env.now())
    await bench.wait_cycles(100)
    bench.check_pps()

    # captures work again after the reset
    await bench.set_clock(61, 0)
    await bench.random_pulse(2)
    await bench.wait_cycles(4)
    _, time = await bench.read_entry(2, [1, 2, 3])
    check_captures(bench, [(2, bench.edges.pop()[1], time)], "after reset")
