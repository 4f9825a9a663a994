# =============================================================================
# tm_withdraw.py : host port disabled around a waiting frame's grant
# =============================================================================
import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import node_model as nm
import switch_model as sm
import tm_topframes as tf
from tm_env import report
from tm_fabric import SOF, host_sideband
from tm_prp import ModeEnv
from tm_review import queue_offset, queue_word, release_interlink, stall_interlink

# interface specification, section 4.5: shared pool at the reset values (DANH, DANP)
RESET_POOL = {2048: (1819, 1769), 512: (283, 233), 256: (131, 81)}

HOST_CLASS = 2
HOST_LIMIT = 30
HOST_FRAMES = 3
HOST_MASK = 1 << nm.PORT_A | 1 << nm.PORT_B | 1 << nm.PORT_IL
FRAME_BYTES = 1000
RING_FRAMES = 10
INTERLINK_BYTES = 60

# cycles from the first host frame's last beat to the release of m_il
HOLD = 200
# cycles allowed for an interlink frame's first beat on an idle block with an empty buffer
INTERLINK_BOUND = 100
INTERLINK_WAIT = 5000
SETTLE_LIMIT = 8000

OTHER_NODE = bytes.fromhex("02CC000000D1")
RING_NODE = bytes.fromhex("02B7000000D2")
FABRIC = bytes.fromhex("02EE000000D3")
GROUP = "01:00:5e:00:00:d4"


# -----------------------------------------------------------------------------
# Pin monitor
# -----------------------------------------------------------------------------
class StreamWatch:
    """Beats taken on s_host, and start beats offered and taken on s_il, by cycle."""

    def __init__(self, env):
        self.env = env
        self.host = []
        self.interlink = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.rst.value):
                continue
            cycle = self.env.now()
            if int(dut.s_host_tvalid.value) and int(dut.s_host_tready.value):
                self.host.append((cycle, bool(int(dut.s_host_tuser.value) & SOF), bool(int(dut.s_host_tlast.value))))
            if int(dut.s_il_tvalid.value) and int(dut.s_il_tuser.value) & SOF:
                self.interlink.append((cycle, bool(int(dut.s_il_tready.value))))


def late_beats(beats, response):
    """Host beats taken after the response that are not the rest of a frame open at it."""
    open_frame = False
    for cycle, sof, last in beats:
        if cycle > response:
            break
        open_frame = (open_frame or sof) and not last
    late = []
    for cycle, sof, last in beats:
        if cycle <= response:
            continue
        if open_frame and not sof:
            open_frame = not last
            continue
        late.append(cycle)
    return late


def clear_history(env):
    """Forget the stimulus and captures of the last placement, so that the model starts at the next reset."""
    env.collect()
    for record in (env.writes, env.responses, env.resets, env.inits, env.offered, env.sweeps, env.changes):
        record.clear()
    for ring in env.rings.values():
        ring.sent.clear()
        ring.received.clear()
    for stream in (env.il, env.host):
        stream.sent.clear()
        stream.accepted.clear()
        stream.received.clear()


class Run:
    """Stimulus and outcome of one placement of the disable."""

    def __init__(self, offset):
        self.offset = offset
        self.release = None
        self.target = None
        self.issue = None
        self.response = None
        self.take = None
        self.late = []
        self.host_rx = None
        self.host_taken = None
        self.buf_free = None
        self.admitted = None
        self.drops = None
        self.interlink_wait = None
        self.interlink_ident = None
        self.faults = []

    def label(self):
        return "reference" if self.offset is None else "response %+d" % self.offset

    def row(self):
        def show(value):
            return "-" if value is None else str(value)
        return "%-12s  %8s  %8s  %6s  %5s  %8s  %8s  %5s  %8s  %s" % (
            self.label(), show(self.response), show(self.take), show(len(self.late)), show(self.host_rx),
            "%08X" % self.buf_free if self.buf_free is not None else "-", show(self.admitted), show(self.drops),
            show(self.interlink_wait), "ok" if not self.faults else "FAIL")


HEADING = "%-12s  %8s  %8s  %6s  %5s  %8s  %8s  %5s  %8s  %s" % (
    "placement", "response", "take", "late", "RX", "BUF_FREE", "admitted", "drops", "il wait", "result")


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------
class WithdrawBench:
    """Three raw host frames to a stalled interlink, the second waiting at its first beat, and CTRL
    written with the host port off at a chosen cycle around the waiting frame's take.

    queues lists (egress, class, reservation, limit) written after reset besides the interlink queue
    of the host class."""

    def __init__(self, dut, seed, mode=nm.MODE_DANH, queues=()):
        self.env = ModeEnv(dut, seed=seed)
        self.mode = mode
        self.queues = [(nm.PORT_IL, HOST_CLASS, 0, HOST_LIMIT)] + list(queues)
        self.watch = None
        self.latency = None
        self.take = None
        self.runs = []
        self.pool = self.shared_pool()
        self.reset_free = nm.NodeModel().read(nm.REG["BUF_FREE"])

    def shared_pool(self):
        """Pool of the spec's table for the build and mode, less the reservations raised above reset."""
        danh, danp = RESET_POOL[sm.NCELL]
        assert danh == sm.POOL_CELLS - 4 * sm.top_reserve(), "model and spec disagree on the pool"
        pool = danp if self.mode == nm.MODE_DANP else danh
        for egress, klass, reserve, limit in self.queues:
            pool -= reserve - sm.reset_queues()[egress][klass][0]
        return pool

    def now(self):
        return self.env.now()

    async def until(self, cycle):
        while self.now() < cycle:
            await RisingEdge(self.env.dut.clk)

    async def start(self):
        await self.env.start(configure=False)
        self.watch = StreamWatch(self.env)
        await self.setup()

    async def restart(self):
        clear_history(self.env)
        await self.env.assert_reset()
        await self.env.release_reset()
        await self.setup()

    async def setup(self):
        """OWN_MAC, the queues and the mode, each write issued after a clock edge to learn its latency."""
        env = self.env
        await env.configure(ctrl=0)
        for egress, klass, reserve, limit in self.queues:
            await RisingEdge(env.dut.clk)
            issued = self.now()
            response = await env.write(queue_offset(egress, klass), queue_word(reserve, limit))
            if self.latency is not None and response - issued != self.latency:
                raise AssertionError("stimulus: write latency %d cycles, before %d" % (response - issued, self.latency))
            self.latency = response - issued
        if self.mode == nm.MODE_DANH:
            await env.write("CTRL", nm.CTRL_ALL)
        else:
            await env.set_mode(self.mode)

    def ctrl(self, ports):
        return self.mode << 4 | ports

    # the race --------------------------------------------------------------------------
    async def race(self, offset, name):
        """One placement, offset cycles of the write's response after the take of the reference
        run, or the reference itself with offset None. Returns the Run with its faults."""
        env, watch = self.env, self.watch
        if self.runs:
            await self.restart()
        run = Run(offset)
        self.runs.append(run)
        if offset is not None and self.take is None:
            raise AssertionError("stimulus: no reference take")
        first = len(watch.host)

        stall_interlink(env)
        side = host_sideband(port_mask=HOST_MASK, klass=HOST_CLASS)
        base = 1000 * len(self.runs)
        for n in range(HOST_FRAMES):
            env.host.send(tf.plain_frame(OTHER_NODE, env.own_mac, FRAME_BYTES, base + n), sideband=side,
                          ident=(name, "host", n))
        first_end = await self.first_frame_end(first)
        run.release = first_end + HOLD
        if offset is not None:
            run.target = run.release + self.take + offset
            run.issue = run.target - self.latency
            if run.issue <= self.now():
                raise AssertionError("stimulus: the write would be issued in the past")
            cocotb.start_soon(self.placed_write(run))

        await self.until(run.release)
        starts = [c for c, sof, _ in watch.host[first:] if sof]
        if len(starts) != 1 or not int(env.dut.s_host_tvalid.value) or int(env.dut.s_host_tready.value):
            raise AssertionError("stimulus: the second host frame is not waiting at its first beat")
        release_interlink(env)

        reference_take = None if self.take is None else run.release + self.take
        horizon = max(run.target or 0, reference_take or 0, run.release + 2 * FRAME_BYTES // 4) + 64
        await self.until(horizon)
        if offset is None:
            await env.wait_sources()
        await self.settle(run, "after the race")
        beats = watch.host[first:]
        starts = [c for c, sof, _ in beats if sof]
        run.take = starts[1] if len(starts) > 1 else None
        if offset is None:
            if run.take is None:
                raise AssertionError("stimulus: the waiting frame was not taken with the host port enabled")
            self.take = run.take - run.release
        else:
            if run.response != run.target:
                run.faults.append("stimulus: response in cycle %s, wanted %d" % (run.response, run.target))
            run.late = late_beats(beats, run.response)
            if run.late:
                run.faults.append("%d host beats taken after the write's response (cycle %d), first in cycle %d"
                                  % (len(run.late), run.response, run.late[0]))
            if run.take is not None and run.take <= run.response and run.take != reference_take:
                run.faults.append("stimulus: the waiting frame was taken in cycle %d, the reference takes it in %d"
                                  % (run.take, reference_take))

        run.host_taken = len([b for b in beats if b[2]])
        run.host_rx = await env.read_counter(nm.PORT_HOST, nm.CNT_RX)
        if run.host_rx != run.host_taken:
            run.faults.append("host RX reads %d, %d frames were taken" % (run.host_rx, run.host_taken))
        return run

    async def first_frame_end(self, first, limit=4000):
        started = self.now()
        while not any(last for _, _, last in self.watch.host[first:]):
            if self.now() - started > limit:
                raise AssertionError("stimulus: the first host frame was not taken")
            await RisingEdge(self.env.dut.clk)
        return next(c for c, _, last in self.watch.host[first:] if last)

    async def placed_write(self, run):
        await self.until(run.issue)
        run.response = await self.env.write("CTRL", self.ctrl(nm.CTRL_ALL & ~nm.CTRL_HOST))

    async def settle(self, run, when):
        """Wait until BUF_FREE shows the empty buffer, then read its reset value once more."""
        env = self.env
        started = self.now()
        value = await env.read("BUF_FREE")
        while value & 0xFFF != self.reset_free & 0xFFF:
            if self.now() - started > SETTLE_LIMIT:
                run.faults.append("BUF_FREE reads %08X %d cycles %s, empty buffer %08X"
                                  % (value, SETTLE_LIMIT, when, self.reset_free))
                return
            await env.cycles(64)
            value = await env.read("BUF_FREE")
        run.buf_free = await env.read("BUF_FREE")
        if run.buf_free != self.reset_free:
            run.faults.append("BUF_FREE reads %08X %s, reset value %08X" % (run.buf_free, when, self.reset_free))

    # after the race ----------------------------------------------------------------------
    async def pool_check(self, run, name):
        """With m_il stopped, 1,000-byte ring frames to OWN_MAC on ring A until the pool is full: the
        spec's pool takes floor(pool / charge) of them, and TAIL_DROP of the interlink counts the rest."""
        env = self.env
        stall_interlink(env)
        env.collect()
        seen = len(env.il.received)
        dropped = await env.read_drop(nm.PORT_IL, 0)
        base = 1000 * len(self.runs) + 100
        idents = [base + n for n in range(RING_FRAMES)]
        for n, ident in enumerate(idents):
            frame = tf.hsr_frame(env.own_mac, RING_NODE, base + n, 0, FRAME_BYTES, ident)
            env.rings[nm.PORT_A].send(frame, ident=(name, "ring", n))
        charge = sm.cells_of(len(frame))
        wanted = min(self.pool // charge, RING_FRAMES)
        while not env.rings[nm.PORT_A].idle():
            await env.cycles(32)
        await env.cycles(nm.ADMIT_LATEST + 64)
        run.drops = await env.read_drop(nm.PORT_IL, 0) - dropped
        release_interlink(env)
        await self.settle(run, "after the ring frames")
        env.collect()
        delivered = [tf.ident_of(f.data) for f in env.il.received[seen:]]
        run.admitted = len([i for i in delivered if i in idents])
        if run.admitted != wanted:
            run.faults.append("%d of %d ring frames of %d cells admitted with m_il stopped, a pool of %d cells "
                              "takes %d" % (run.admitted, RING_FRAMES, charge, self.pool, wanted))
        if delivered != idents[:run.admitted]:
            run.faults.append("interlink frames after the race %s, not the first ring frames in order" % delivered)
        if run.drops != RING_FRAMES - run.admitted:
            run.faults.append("TAIL_DROP of interlink class 0 counts %d, %d ring frames were not delivered"
                              % (run.drops, RING_FRAMES - run.admitted))
        reference = self.runs[0].admitted
        if run is not self.runs[0] and reference is not None and run.admitted != reference:
            run.faults.append("%d ring frames admitted, %d without the disable" % (run.admitted, reference))

    async def interlink_check(self, run, name):
        """A 60-byte frame on s_il with the host port still off: its first beat is taken within the
        bound. The model checks its copies on both ring ports at the end."""
        env, watch = self.env, self.watch
        first = len(watch.interlink)
        run.interlink_ident = 1000 * len(self.runs) + 200
        env.il.send(tf.plain_frame(GROUP, FABRIC, INTERLINK_BYTES, run.interlink_ident), ident=(name, "interlink"))
        started = self.now()
        while not any(ready for _, ready in watch.interlink[first:]):
            if self.now() - started > INTERLINK_WAIT:
                break
            await RisingEdge(env.dut.clk)
        offers = watch.interlink[first:]
        taken = [c for c, ready in offers if ready]
        if not offers:
            run.faults.append("stimulus: no interlink frame offered")
            return
        if not taken:
            run.faults.append("s_il_tready did not rise in %d cycles after the first beat was offered (cycle %d)"
                              % (INTERLINK_WAIT, offers[0][0]))
            return
        run.interlink_wait = taken[0] - offers[0][0]
        if run.interlink_wait > INTERLINK_BOUND:
            run.faults.append("interlink first beat taken %d cycles after it was offered, bound %d"
                              % (run.interlink_wait, INTERLINK_BOUND))

    async def finish(self, run, name):
        """Host port on again so that the waiting frames go, then the model check of the whole placement."""
        env = self.env
        if run.offset is not None:
            await env.write("CTRL", self.ctrl(nm.CTRL_ALL))
        await env.wait_sources(limit=20000)
        try:
            await env.check(name, tshark=False)
        except AssertionError as error:
            run.faults.append("model check: %s" % error)
        if run.interlink_ident is not None:
            for egress in (nm.PORT_A, nm.PORT_B):
                copies = [m for m in env.scoreboard.matched(egress) if tf.ident_of(m.observed.data) == run.interlink_ident]
                if len(copies) != 1:
                    run.faults.append("the interlink frame matches the model %d times on %s"
                                      % (len(copies), nm.PORT_NAMES[egress]))


# -----------------------------------------------------------------------------
# Sweep
# -----------------------------------------------------------------------------
async def sweep(bench, offsets, name, check):
    """The reference run, then one run for each offset of the write's response from the reference
    take, each followed by check (pool_check or interlink_check) and the model check."""
    for offset in [None] + list(offsets):
        label = "%s_%s" % (name, "reference" if offset is None else "m%d" % -offset if offset < 0 else "p%d" % offset)
        run = await bench.race(offset, label)
        await check(run, label)
        await bench.finish(run, label)

    lines = ["pool %d cells, write latency %d cycles, waiting frame taken %d cycles after the release"
             % (bench.pool, bench.latency, bench.take), HEADING]
    lines += [run.row() for run in bench.runs]
    for run in bench.runs:
        lines += ["%s: %s" % (run.label(), fault) for fault in run.faults]
    report(bench.env.log, name, lines)
    failed = [run for run in bench.runs if run.faults]
    assert not failed, "%d of %d placements fail, first %s: %s" % (
        len(failed), len(bench.runs), failed[0].label(), failed[0].faults[0])
