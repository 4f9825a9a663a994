# =============================================================================
# test_top_withdraw_paths.py : waiting stream frames withdrawn at their grant
# =============================================================================
import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import node_model as nm
import sup_model as su
import switch_model as sm
import tm_topframes as tf
from tm_fabric import SOF, host_sideband
from tm_prp import ModeEnv, prp_frame
from tm_scoreboard import Scoreboard
from tm_traffic import GROUP

A, B, IL, HOST = nm.PORT_A, nm.PORT_B, nm.PORT_IL, nm.PORT_HOST
PEER = bytes.fromhex("02BC000000A1")
FABRIC = bytes.fromhex("02EE000000B1")
SUP_PREFIX = bytes.fromhex("01154E0001")

# Shared pool cut to 131 cells by a class-7 reservation at the interlink
POOL = 131
IL_RESERVE = sm.POOL_CELLS - 3 * sm.top_reserve() - POOL

# Probe frames of 1,000 bytes, 16 cells each, unicast to the node
PROBE_BYTES = 1000
PROBE_FRAMES = 10
WAITING_BYTES = 200

# Write responses placed from 10 cycles before to 3 after the reference first beat, and once
# far ahead of it, while the pool is still full. The mode write comes about one write after the
# write that disables every port, so its positions reach further past the first beat.
SHIFTS = [-400] + list(range(-10, 4))
MODE_SHIFTS = [-400] + list(range(-6, 10))

# Cycles from the release to an empty probe egress: eight frames of 250 beats and margin
DRAIN = 2500
SUP_PERIOD = 300


def sup_frame(frame):
    return bytes(frame.data[:5]) == SUP_PREFIX


# -----------------------------------------------------------------------------
# Stream ingress monitor
# -----------------------------------------------------------------------------
class IngressWatch:
    """tready cycles and taken frames (first and last beat) of s_il and s_host."""

    def __init__(self, env):
        self.env = env
        self.ready = {"s_il": [], "s_host": []}
        self.spans = {"s_il": [], "s_host": []}
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        inside = {"s_il": False, "s_host": False}
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle = self.env.now()
            for name in ("s_il", "s_host"):
                if not int(getattr(dut, name + "_tready").value):
                    continue
                self.ready[name].append(cycle)
                if not int(getattr(dut, name + "_tvalid").value):
                    continue
                if int(getattr(dut, name + "_tuser").value) & SOF:
                    self.spans[name].append([cycle, None])
                    inside[name] = True
                if int(getattr(dut, name + "_tlast").value) and inside[name]:
                    self.spans[name][-1][1] = cycle
                    inside[name] = False

    def first_beats(self, name, after):
        return [start for start, end in self.spans[name] if start > after]

    def stray(self, name, response, until):
        """tready cycles after a disable's response other than inside a frame begun by then."""
        allowed = [(start, end if end is not None else until) for start, end in self.spans[name]
                   if start <= response]
        return [c for c in self.ready[name] if response < c < until
                and not any(start <= c <= end for start, end in allowed)]


# -----------------------------------------------------------------------------
# Testbench: a full pool behind a stopped egress and a frame waiting for its grant
# -----------------------------------------------------------------------------
class WithdrawBench:
    """The pool is filled by ring frames to the node through the stopped probe egress, the
    waiting port offers a frame that needs a precharge, and the probe egress is released. The
    first beat of the waiting frame is taken a fixed number of cycles after the release, which a
    reference run finds, and a race write is placed around that cycle."""

    def __init__(self, dut, seed, mode, probe_port, waiting_port):
        self.dut = dut
        self.seed = seed
        self.mode = mode
        self.probe_port = probe_port
        self.waiting = "s_il" if waiting_port == IL else "s_host"
        self.waiting_port = waiting_port
        self.seq = 0
        self.frames = 0
        self.taken_after = None
        self.rows = []
        self.faults = []
        self.settle = 100

    async def start(self):
        env = self.env = ModeEnv(self.dut, seed=self.seed)
        await env.start()
        if self.mode != nm.MODE_DANH:
            await env.set_mode(self.mode)
        await env.write("QUEUE%d_7" % IL, 2047 << 16 | IL_RESERVE)
        self.watch = IngressWatch(env)
        self.sink = env.il.sink if self.probe_port == IL else env.host.sink

        # issue-to-response cycles of one and of two back-to-back register writes
        ctrl = self.ctrl()
        await RisingEdge(self.dut.clk)
        issued = env.now()
        self.lead = await env.write("CTRL", ctrl) - issued
        await RisingEdge(self.dut.clk)
        issued = env.now()
        await env.write("CTRL", ctrl)
        self.lead_pair = await env.write("CTRL", ctrl) - issued

    def ctrl(self, enables=nm.CTRL_ALL):
        return self.env.mode << 4 | enables

    # pool probe ----------------------------------------------------------------------
    def probe_expected(self):
        frame = tf.hsr_frame(self.env.own_mac, PEER, 0, 0, PROBE_BYTES, 0)
        return POOL // sm.cells_of(len(frame))

    async def probe(self):
        """Ring frames to the node sent to the stopped probe egress: the number admitted before
        tail drops begin."""
        env = self.env
        self.sink.pause = True
        before = await env.read_drop(self.probe_port, 0)
        for _ in range(PROBE_FRAMES):
            self.seq += 1
            env.rings[A].send(tf.hsr_frame(env.own_mac, PEER, self.seq, 0, PROBE_BYTES, 700000 + self.seq),
                              ident=("probe", self.seq))
        while not env.rings[A].idle():
            await env.cycles(32)
        await env.cycles(300)
        return PROBE_FRAMES - (await env.read_drop(self.probe_port, 0) - before)

    async def fill(self):
        """The probe with the bench's own traffic stopped around it."""
        await self.quiet()
        admitted = await self.probe()
        await self.resume()
        return admitted

    async def quiet(self):
        pass

    async def resume(self):
        pass

    # waiting frame -------------------------------------------------------------------
    def offer(self):
        env = self.env
        self.frames += 1
        ident = 710000 + self.frames
        if self.waiting_port == IL:
            data = prp_frame(GROUP, FABRIC, 0x100 + self.frames, nm.LAN_A, WAITING_BYTES + 4, ident)
            env.il.send(data, ident=("waiting", self.frames))
        else:
            side = host_sideband(port_mask=1 << A | 1 << B | 1 << IL, klass=2)
            env.host.send(tf.plain_frame(GROUP, env.own_mac, WAITING_BYTES, ident), sideband=side,
                          ident=("waiting", self.frames))

    def offered(self):
        source = self.env.il if self.waiting_port == IL else self.env.host
        return not source.idle()

    async def rearm(self, label="setup"):
        """Every port enabled with the pool full, and a frame waiting at its first beat. A frame
        taken instead is recorded as a fault, and the sweep of the test ends there."""
        if not self.offered():
            self.offer()
        enabled = await self.env.write("CTRL", self.ctrl())
        await self.env.cycles(self.settle)
        dut = self.dut
        if int(getattr(dut, self.waiting + "_tvalid").value) and not int(getattr(dut, self.waiting + "_tready").value):
            return True
        taken = self.watch.first_beats(self.waiting, enabled)
        self.faults.append("%s: the %s frame was taken %s cycles after the port was enabled again (cycle %d) "
                           "with the pool full" % (label, self.waiting, [c - enabled for c in taken[:2]], enabled))
        if label == "setup":
            raise AssertionError("stimulus: no %s frame waits at its first beat" % self.waiting)
        return False

    async def release(self):
        # a fixed phase of the release against reset keeps the switch's slot schedule alike
        while self.env.now() % 64:
            await RisingEdge(self.dut.clk)
        self.sink.pause = False
        return self.env.now()

    async def reference(self):
        """Cycles from the release to the waiting frame's first beat with nothing written, and the
        probe count of an empty buffer."""
        env = self.env
        admitted = await self.fill()
        await self.rearm()
        released = await self.release()
        while not self.watch.first_beats(self.waiting, released):
            await RisingEdge(self.dut.clk)
            if env.now() - released > 2 * DRAIN:
                raise AssertionError("stimulus: the waiting frame was not taken after the release")
        self.taken_after = self.watch.first_beats(self.waiting, released)[0] - released
        env.log.info("reference: %d frames admitted, first beat %d cycles after the release", admitted,
                     self.taken_after)
        await env.cycles(DRAIN)
        return admitted

    async def race(self, shift, action):
        """Release the probe egress and start action so that its last response lands shift cycles
        from the reference first beat. Returns (release, aimed cycle)."""
        released = await self.release()
        aimed = released + self.taken_after + shift
        lead = self.lead_pair if action.pair else self.lead
        while self.env.now() < aimed - lead:
            await RisingEdge(self.dut.clk)
        await action.run()
        return released, aimed

    def check_probe(self, label, admitted, expected):
        if admitted != expected:
            self.faults.append("%s: %d ring frames of %d bytes admitted to the stopped %s egress before tail "
                               "drops, %d with the whole pool of %d cells" % (
                                   label, admitted, PROBE_BYTES, nm.PORT_NAMES[self.probe_port], expected, POOL))

    async def check_free(self, label):
        free = (await self.env.read("BUF_FREE")) & 0xFFF
        if free != sm.NCELL:
            self.faults.append("%s: BUF_FREE shows %d free cells with the buffer drained, %d expected"
                               % (label, free, sm.NCELL))

    def check_closed(self, label, name, write, mark, what):
        """No first beat and no tready on the stream name after the write's response."""
        late = [c for c in self.watch.first_beats(name, mark) if c > write.response]
        stray = self.watch.stray(name, write.response, self.env.now())
        if late or stray:
            self.faults.append("%s (cycle %d): %s_tready high at %s while %s was disabled"
                               % (label, write.response, name, (late + stray)[:4], what))

    def record(self, name, write, aimed, shift, mark, released, admitted):
        taken = self.watch.first_beats(name, mark)
        self.rows.append((shift_of(write, aimed, shift), write.response,
                          taken[0] - released if taken else None, admitted))

    def report(self):
        for row in self.rows:
            self.env.log.info("response %+d from the reference first beat (cycle %d): first beat %s, %d admitted",
                              *row)


class CtrlWrite:
    """One CTRL write; its response cycle is kept."""
    pair = False

    def __init__(self, env, value):
        self.env = env
        self.value = value
        self.response = None

    async def run(self):
        self.response = await self.env.write("CTRL", self.value)


class ModeWrite:
    """Every port off, then the new mode, then the given enables once the sweep is over."""
    pair = True

    def __init__(self, env, mode, enables):
        self.env = env
        self.mode = mode
        self.enables = enables
        self.response = None

    async def run(self):
        env = self.env
        count = len(env.responses)
        await env.change_mode(self.mode, ctrl=self.enables)
        self.response = next(cycle for cycle, offset, value, strb in env.responses[count:]
                             if offset == nm.REG["CTRL"] and value == self.mode << 4)


def shift_of(write, aimed, shift):
    return write.response - aimed + shift


def straddled(rows):
    return {row[2] is None for row in rows} == {True, False}


# -----------------------------------------------------------------------------
# Interlink port disabled around the grant
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_interlink_disable_around_grant(dut):
    """HSR-SAN RedBox, pool cut to 131 cells, m_host held low with eight 1,000-byte ring frames to the
    node queued, a 200-byte interlink frame waiting for its 50-cell precharge. m_host is released and
    CTRL bit 2 is cleared with its response at every cycle from 10 before to 3 after the first beat of
    the reference run. Afterwards s_il_tready stays low, the drained buffer shows every cell free, the
    stopped host egress admits as many ring frames as the whole pool holds, and the frame is taken
    and sent to both ring ports once the port is enabled again, as the model gives."""
    bench = WithdrawBench(dut, 501, nm.MODE_REDBOX_SAN, HOST, IL)
    await bench.start()
    env = bench.env
    expected = bench.probe_expected()
    bench.check_probe("reference", await bench.reference(), expected)
    bench.check_probe("first fill", await bench.fill(), expected)
    await bench.rearm()

    for shift in SHIFTS:
        mark = env.now()
        write = CtrlWrite(env, bench.ctrl(nm.CTRL_ALL & ~nm.CTRL_IL))
        released, aimed = await bench.race(shift, write)
        await env.cycles(DRAIN)
        label = "response %+d" % shift_of(write, aimed, shift)
        await bench.check_free(label)
        admitted = await bench.fill()
        bench.check_probe(label, admitted, expected)
        bench.check_closed(label, "s_il", write, mark, "the interlink")
        bench.record("s_il", write, aimed, shift, mark, released, admitted)
        if not await bench.rearm(label):
            break

    # the last waiting frame goes once the host egress runs
    await bench.release()
    await env.cycles(DRAIN)
    bench.report()
    assert not bench.faults, "; ".join(bench.faults[:6])
    await env.check("interlink_disable_around_grant", tail_drop=[(HOST, 0)])
    assert straddled(bench.rows), "stimulus: the writes did not straddle the grant: %s" % bench.rows


# -----------------------------------------------------------------------------
# Mode write around the grant
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_mode_write_around_grant(dut):
    """The same setup, the waiting interlink frame carrying a PRP trailer. CTRL 0 and the other RedBox
    mode (HSR-SAN and HSR-PRP in turn) are written with the mode write's response at every cycle from 6
    before to 9 after the reference first beat, and the ports except the interlink are enabled after
    the sweep. The stopped host egress then admits as many ring frames as the whole pool holds, and the
    waiting frame is taken once the interlink is enabled and delivered as the model gives for the
    mode of that moment."""
    bench = WithdrawBench(dut, 502, nm.MODE_REDBOX_SAN, HOST, IL)
    await bench.start()
    env = bench.env
    expected = bench.probe_expected()
    bench.check_probe("reference", await bench.reference(), expected)
    bench.check_probe("first fill", await bench.fill(), expected)
    await bench.rearm()

    for shift in MODE_SHIFTS:
        mark = env.now()
        mode = nm.MODE_REDBOX_PRP if env.mode == nm.MODE_REDBOX_SAN else nm.MODE_REDBOX_SAN
        write = ModeWrite(env, mode, nm.CTRL_ALL & ~nm.CTRL_IL)
        released, aimed = await bench.race(shift, write)
        label = "mode %d, response %+d" % (mode, shift_of(write, aimed, shift))
        admitted = await bench.fill()
        bench.check_probe(label, admitted, expected)
        late = [c for c in bench.watch.first_beats("s_il", mark) if c > write.response]
        if late:
            bench.faults.append("%s (cycle %d): s_il first beats taken at %s before the interlink was enabled"
                                % (label, write.response, late[:4]))
        bench.record("s_il", write, aimed, shift, mark, released, admitted)
        if not await bench.rearm(label):
            break

    await bench.release()
    await env.cycles(DRAIN)
    bench.report()
    assert not bench.faults, "; ".join(bench.faults[:6])
    await env.check("mode_write_around_grant", tail_drop=[(HOST, 0)])
    assert not env.sweep_faults(), "; ".join(env.sweep_faults()[:4])
    assert straddled(bench.rows), "stimulus: the writes did not straddle the grant: %s" % bench.rows


# -----------------------------------------------------------------------------
# Host port disabled around the grant with supervision frames pending
# -----------------------------------------------------------------------------
class SupervisedBench(WithdrawBench):
    """Supervision frames stop while the pool is probed, because their precharges would compete
    with the probe, and run again before the release, one of them pending behind the host frame."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed, nm.MODE_DANH, IL, HOST)
        self.settle = 2 * SUP_PERIOD
        self.supervise = True

    async def quiet(self):
        await self.env.write(su.SUP_CTRL, 0)
        await self.env.cycles(SUP_PERIOD)

    async def resume(self):
        if self.supervise:
            await self.env.write(su.SUP_CTRL, su.CTRL_TRANSMIT)


# Every position with a supervision frame pending behind the host frame, then a few without one
SUPERVISED_TRIALS = [(shift, True) for shift in SHIFTS] + [(shift, False) for shift in range(-6, 1)]


@cocotb.test()
async def test_host_disable_around_grant_with_supervision(dut):
    """DANH, pool cut to 131 cells, m_il held low with eight 1,000-byte ring frames to the node queued,
    a 200-byte raw host frame (port_mask 0x7, class 2) waiting for its 75-cell precharge, and the node
    sending supervision frames every 300 cycles. m_il is released and CTRL bit 3 is cleared with its
    response at every cycle from 10 before to 3 after the reference first beat, and from 6 before to the
    first beat with supervision stopped. Supervision frames keep leaving both ring ports while the
    host port is off, s_host_tready stays low, the drained buffer shows every cell free and the stopped
    interlink admits as many ring frames as the whole pool holds. The host frame is taken once the port
    is enabled again, as the model gives."""
    bench = SupervisedBench(dut, 503)
    await bench.start()
    env = bench.env
    await env.write(su.SUP_INTERVAL, SUP_PERIOD)
    expected = bench.probe_expected()
    bench.check_probe("reference", await bench.reference(), expected)
    bench.check_probe("first fill", await bench.fill(), expected)
    await bench.rearm()

    def sup_starts(port, first, last):
        env.rings[port].collect()
        return [f.start for f in env.rings[port].received if sup_frame(f) and first < f.start <= last]

    for index, (shift, pending) in enumerate(SUPERVISED_TRIALS):
        mark = env.now()
        write = CtrlWrite(env, bench.ctrl(nm.CTRL_ALL & ~nm.CTRL_HOST))
        released, aimed = await bench.race(shift, write)
        await env.cycles(DRAIN)
        label = "response %+d, %s" % (shift_of(write, aimed, shift),
                                      "supervision pending" if pending else "no supervision")
        window = env.now() - write.response
        for port in (A, B) if pending else ():
            passed = sup_starts(port, write.response, env.now())
            if len(passed) < window // SUP_PERIOD - 1:
                bench.faults.append("%s: %d supervision frames left ring %s in the %d cycles after the host port "
                                    "was disabled, every %d cycles expected" % (
                                        label, len(passed), nm.PORT_NAMES[port], window, SUP_PERIOD))
        await bench.quiet()
        await bench.check_free(label)
        bench.supervise = SUPERVISED_TRIALS[min(index + 1, len(SUPERVISED_TRIALS) - 1)][1]
        admitted = await bench.probe()
        await bench.resume()
        bench.check_probe(label, admitted, expected)
        bench.check_closed(label, "s_host", write, mark, "the host port")
        bench.record("s_host", write, aimed, shift, mark, released, admitted)
        if not await bench.rearm(label):
            break

    await bench.release()
    await env.cycles(DRAIN)
    await bench.quiet()
    bench.report()
    assert not bench.faults, "; ".join(bench.faults[:6])

    # The node's own supervision frames are outside the node model. They are left out of the match
    # and added to RX of the host port, which counts them.
    await env.drain()
    expected_frames, observed = env.run_model()
    own = [f for f in observed[A] if sup_frame(f)]
    env.model.counters[HOST][nm.CNT_RX].add(len(own), len(own))
    others = {port: [f for f in frames if not sup_frame(f)] for port, frames in observed.items()}
    for x in expected_frames:
        if (x.egress, x.klass) == (IL, 0) and x.ingress in (A, B):
            x.required = False
    board = Scoreboard(env.log)
    board.match(expected_frames, others, resets=env.resets[1:])
    board.check_host(env.host_stamp)
    await env.check_counters(board, observed, tail_drop=[(IL, 0)])
    assert not board.errors, "%d scoreboard errors, first: %s" % (len(board.errors), board.errors[0])
    assert straddled(bench.rows), "stimulus: the writes did not straddle the grant: %s" % bench.rows
