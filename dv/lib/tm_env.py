# =============================================================================
# tm_env.py : top-level testbench of tm_hsr_engine
# =============================================================================
import logging
import os
import warnings

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, SimTimeoutError, with_timeout
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

import node_model as nm
import phc_model as pm
from tm_clock import start_clock
from tm_fabric import StreamPort
from tm_ring import CLOCK_STEPS, RingNeighbour, cycle_of
from tm_scoreboard import Scoreboard

OWN_MAC = bytes.fromhex("02AA00000001")
INIT_LIMIT = nm.INIT_CYCLES_MAX


def build_dir():
    return os.environ.get("TM_BUILD_DIR", os.getcwd())


def report(log, name, lines):
    """Write a result table to the suite's build folder and the log."""
    with open(os.path.join(build_dir(), "%s.txt" % name), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    for line in lines:
        log.info(line)


class TopEnv:
    """Clock, reset, the four frame ports, registers and the end-of-test checks."""

    model_class = nm.NodeModel

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.log = dut._log
        self.seed = seed
        self.writes = []
        self.responses = []
        self.resets = []
        self.inits = []
        self.rings = {}
        self.il = None
        self.host = None
        self.axil = None
        self.own_mac = OWN_MAC
        self.rx_latency = [0, 0]
        # ring inputs that can start a frame in any lane (line pacing only)
        self.lane_starts = False
        # ring inputs that place each Start a chosen gap after the frame before
        self.gap_starts = False
        self.scoreboard = None
        self.model = None
        self.offered = []
        self.phc = pm.PhcTimeline()
        self.phc_watched = False

    def now(self):
        return cycle_of(get_sim_time())

    async def cycles(self, count):
        await ClockCycles(self.dut.clk, count)

    # start and reset ---------------------------------------------------------------
    async def start(self, configure=True):
        dut = self.dut
        start_clock(dut.clk, CLOCK_STEPS, "step")
        dut.rst.value = 1
        dut.pps_in.value = 0
        dut.event_in.value = 0
        await self.cycles(4)
        clock = dut.clk
        self.quiet_models()
        self.watch_phc()
        self.rings = {p: RingNeighbour(dut, p, clock, self.lane_starts, self.gap_starts) for p in (nm.PORT_A, nm.PORT_B)}
        self.il = StreamPort(dut, "il", nm.PORT_IL, clock, self.seed)
        self.host = StreamPort(dut, "host", nm.PORT_HOST, clock, self.seed + 1)
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), clock)
        self.resets.append(self.now())
        await self.cycles(8)
        await self.release_reset()
        if configure:
            await self.configure()

    def watch_phc(self):
        if not self.phc_watched:
            self.phc_watched = True
            cocotb.start_soon(self._watch_reset())

    async def _watch_reset(self):
        # rst is driven just after a clock edge, so the cycle of its fall is the first with rst low
        while True:
            await FallingEdge(self.dut.rst)
            self.phc.reset(self.now())

    async def _response_cycle(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.s_axil_bvalid.value) and int(dut.s_axil_bready.value):
                return self.now()

    def quiet_models(self):
        # per-frame logging of the bus models costs more than the simulation itself
        warnings.filterwarnings("ignore", category=DeprecationWarning)
        for name in ("xgmii_a_rxd", "xgmii_a_txd", "xgmii_b_rxd", "xgmii_b_txd", "s_il", "m_il",
                     "s_host", "m_host", "s_axil"):
            logging.getLogger("cocotb.%s.%s" % (self.dut._name, name)).setLevel(logging.WARNING)

    async def release_reset(self):
        self.dut.rst.value = 0
        await RisingEdge(self.dut.clk)
        released = self.now()
        done = await self.wait_init(released)
        return released, done

    async def wait_init(self, released):
        while True:
            status = await self.read("STATUS")
            if status & 1:
                break
            if self.now() - released > INIT_LIMIT + 64:
                raise AssertionError("STATUS bit 0 still low %d cycles after reset" % (self.now() - released))
            await self.cycles(16)
        done = self.now()
        if done - released > INIT_LIMIT + 24:
            raise AssertionError("initialization took %d cycles" % (done - released))
        self.inits.append(done)
        return done

    async def first_cycle_access(self, write_offset, write_value, read_offset):
        """Drop rst and present a write and a read in that same cycle, at the pins."""
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.rst.value = 0
        dut.s_axil_awaddr.value = write_offset
        dut.s_axil_awvalid.value = 1
        dut.s_axil_wdata.value = write_value
        dut.s_axil_wstrb.value = 0xF
        dut.s_axil_wvalid.value = 1
        dut.s_axil_araddr.value = read_offset
        dut.s_axil_arvalid.value = 1
        dut.s_axil_bready.value = 1
        dut.s_axil_rready.value = 1
        result = {"aw": None, "w": None, "ar": None, "b": None, "r": None, "rdata": None, "bresp": None,
                  "rresp": None}
        count = 0
        while count < 64 and None in (result["aw"], result["w"], result["ar"], result["b"], result["r"]):
            await RisingEdge(dut.clk)
            count += 1
            if count == 1:
                self.released = self.now() - 1
            for channel in ("aw", "w", "ar"):
                valid = getattr(dut, "s_axil_%svalid" % channel)
                ready = getattr(dut, "s_axil_%sready" % channel)
                if result[channel] is None and int(valid.value) and int(ready.value):
                    result[channel] = count
                    valid.value = 0
            if result["b"] is None and int(dut.s_axil_bvalid.value):
                result["b"] = count
                result["bresp"] = int(dut.s_axil_bresp.value)
            if result["r"] is None and int(dut.s_axil_rvalid.value):
                result["r"] = count
                result["rdata"] = int(dut.s_axil_rdata.value)
                result["rresp"] = int(dut.s_axil_rresp.value)
        dut.s_axil_awvalid.value = 0
        dut.s_axil_wvalid.value = 0
        dut.s_axil_arvalid.value = 0
        await RisingEdge(dut.clk)
        self.axil.write_if.b_channel.clear()
        self.axil.read_if.r_channel.clear()
        self.writes.append((self.released + (result["aw"] or 0), write_offset, write_value, 0xF))
        return result

    async def watch_irq(self, limit=INIT_LIMIT + 200):
        """Cycle of the next rising edge of irq."""
        try:
            await with_timeout(RisingEdge(self.dut.irq), limit * CLOCK_STEPS, "step")
        except SimTimeoutError:
            raise AssertionError("irq did not rise within %d cycles" % limit)
        return self.now()

    async def guard_quiet(self, until_event, errors):
        """Every cycle until the event: no port may accept or offer a transfer."""
        dut = self.dut
        idle_word = 0x07070707
        while not until_event.is_set():
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle = self.now()
            for name in ("s_il_tready", "s_host_tready", "m_il_tvalid", "m_host_tvalid"):
                if int(getattr(dut, name).value):
                    errors.append("%s high at cycle %d during reset or initialization" % (name, cycle))
            for ring in ("a", "b"):
                if (int(getattr(dut, "xgmii_%s_txc" % ring).value) != 0xF
                        or int(getattr(dut, "xgmii_%s_txd" % ring).value) != idle_word):
                    errors.append("ring %s transmits other than Idle at cycle %d during reset or initialization"
                                  % (ring.upper(), cycle))
            if len(errors) > 20:
                break

    async def assert_reset(self, cycles=8):
        await RisingEdge(self.dut.clk)
        self.dut.rst.value = 1
        self.resets.append(self.now())
        await self.cycles(cycles)

    async def configure(self, ctrl=nm.CTRL_ALL, own_mac=None):
        if own_mac is not None:
            self.own_mac = own_mac
        value = nm.mac_int(self.own_mac)
        await self.write("OWN_MAC_LO", value & 0xFFFFFFFF)
        await self.write("OWN_MAC_HI", value >> 32)
        await self.write("CTRL", ctrl)

    # registers -----------------------------------------------------------------------
    @staticmethod
    def offset(name):
        return nm.REG[name] if isinstance(name, str) else name

    async def write(self, name, value, strb=0xF):
        offset = self.offset(name)
        response = None
        if strb == 0xF:
            response = cocotb.start_soon(self._response_cycle())
            await self.axil.write(offset, int(value & 0xFFFFFFFF).to_bytes(4, "little"))
        else:
            for lane in range(4):
                if strb >> lane & 1:
                    response = cocotb.start_soon(self._response_cycle())
                    await self.axil.write(offset + lane, bytes([value >> (8 * lane) & 0xFF]))
        self.writes.append((self.now(), offset, value & 0xFFFFFFFF, strb))
        if response is not None:
            cycle = await response
            self.responses.append((cycle, offset, value & 0xFFFFFFFF, strb))
            self.phc.write(cycle, offset, value, strb)
            return cycle
        return None

    async def read(self, name):
        data = await self.axil.read(self.offset(name), 4)
        return int.from_bytes(data.data, "little")

    async def read_counter(self, port, index):
        lo = await self.read(nm.counter_offset(port, index))
        hi = await self.read(nm.counter_offset(port, index) + 4)
        return (hi & 0xFFFF) << 32 | lo

    async def read_buf_free(self):
        """BUF_FREE as (free cells now, fewest since the last read)."""
        value = await self.read("BUF_FREE")
        return value & 0xFFF, value >> 16 & 0xFFF

    async def read_drop(self, egress, klass):
        lo = await self.read(nm.drop_offset(egress, klass))
        hi = await self.read(nm.drop_offset(egress, klass) + 4)
        return (hi & 0xFFFF) << 32 | lo

    # traffic -------------------------------------------------------------------------
    def sources_idle(self):
        return all(r.idle() for r in self.rings.values()) and self.il.idle() and self.host.idle()

    def egress_count(self):
        return (sum(r.sink.count() + len(r.received) for r in self.rings.values())
                + self.il.sink.count() + len(self.il.received)
                + self.host.sink.count() + len(self.host.received)
                + int(self.il.sink.active) + int(self.host.sink.active))

    async def wait_sources(self, limit=100000):
        """Wait until every input has sent all it was given; a port that never accepts fails."""
        started = self.now()
        while not self.sources_idle():
            await self.cycles(32)
            if self.now() - started > limit:
                busy = [nm.PORT_NAMES[p] for p, r in self.rings.items() if not r.idle()]
                busy += [name for name, port in (("IL", self.il), ("HOST", self.host)) if not port.idle()]
                raise AssertionError("inputs still busy after %d cycles (%s stopped accepting)"
                                     % (limit, ", ".join(busy)))

    async def drain(self, quiet=600, limit=100000):
        """Wait until every input is idle and no egress frame has appeared for quiet cycles."""
        started = self.now()
        last = self.egress_count()
        still = 0
        while still < quiet:
            await self.cycles(32)
            count = self.egress_count()
            # a stream egress held off by tready may spend longer than quiet on one frame
            if count != last or not self.sources_idle() or self.il.sink.active or self.host.sink.active:
                still = 0
                last = count
            else:
                still += 32
            if self.now() - started > limit:
                raise AssertionError("traffic did not drain within %d cycles" % limit)
        self.collect()

    def collect(self):
        for ring in self.rings.values():
            ring.collect()
        self.il.collect()
        self.host.collect()

    def observed(self):
        self.collect()
        return {nm.PORT_A: self.rings[nm.PORT_A].received, nm.PORT_B: self.rings[nm.PORT_B].received,
                nm.PORT_IL: self.il.received, nm.PORT_HOST: self.host.received}

    # model and checks ----------------------------------------------------------------
    def ring_arrivals(self):
        return self.rings[nm.PORT_A].arrivals() + self.rings[nm.PORT_B].arrivals()

    def stream_arrivals(self):
        windows = list(zip(self.resets, self.inits))
        return self.il.arrivals(windows) + self.host.arrivals(windows)

    def _commits(self, observed):
        """Cycle at which a ring egress first carried each locally sourced frame."""
        probe = self.model_class()
        expected = probe.run(ring=self.ring_arrivals(), streams=self.stream_arrivals(),
                             writes=self.writes, resets=self.resets, inits=self.inits)
        wildcards = {}
        for x in expected:
            if x.local >= 0:
                wildcards.setdefault((x.egress, x.data), []).append(x.local)
        first = {}
        for egress in (nm.PORT_A, nm.PORT_B):
            used = set()
            for o in observed[egress]:
                for local in wildcards.get((egress, nm.wildcard_seq(o.data)), []):
                    if local not in used:
                        used.add(local)
                        if o.start is not None:
                            first[local] = min(first.get(local, o.start), o.start)
                        break
        return sorted((cycle, local) for local, cycle in first.items())

    def _departures(self, observed, commits):
        """First and last cycle of every copy at its egress, matched against a model that admits all."""
        probe = self.model_class()
        expected = probe.run(ring=self.ring_arrivals(), streams=self.stream_arrivals(), commits=commits,
                             writes=self.writes, resets=self.resets, inits=self.inits)
        quiet = logging.getLogger("tm.departures")
        quiet.setLevel(logging.CRITICAL + 1)
        board = Scoreboard(quiet)
        board.match(expected, observed, resets=self.resets[1:])
        departures = {}
        for egress in range(4):
            for m in board.matched(egress):
                first = m.observed.start
                last = m.observed.end if m.observed.end is not None else first
                if first is not None:
                    departures[nm.book_key(m.expected)] = (first, last)
        return departures

    def run_model(self):
        observed = self.observed()
        commits = self._commits(observed)
        departures = self._departures(observed, commits)
        self.model = self.model_class()
        expected = self.model.run(ring=self.ring_arrivals(), streams=self.stream_arrivals(),
                                  commits=commits, writes=self.writes, resets=self.resets,
                                  inits=self.inits, departures=departures, offered=self.offered)
        return expected, observed

    async def check(self, name, counters=True, tshark=True, timestamps=True, tail_drop=()):
        """Scoreboard, captures, tshark decode and counters; raises on any error.

        tail_drop lists (egress, class) queues set small enough to drop: which ring frames fit is
        the scheduler's, so their forwards become optional and the DROP counter must count the missing.
        Host timestamps are checked against the PHC time of their SFD cycle;
        timestamps=False leaves them to the test.
        """
        await self.drain()
        expected, observed = self.run_model()
        for x in expected:
            if (x.egress, x.klass) in tail_drop and x.ingress in (nm.PORT_A, nm.PORT_B):
                x.required = False
        board = Scoreboard(self.log)
        self.scoreboard = board
        board.match(expected, observed, resets=self.resets[1:])
        board.check_host(self.host_stamp if timestamps else None)
        folder = os.path.join(build_dir(), "pcap")
        paths = board.write_pcaps(folder, name)
        if tshark:
            decoded = board.decode(paths)
            self.log.info("tshark checked %d HSR tags and %d PTP messages", decoded["hsr"], decoded["ptp"])
        if counters:
            await self.check_counters(board, observed, tail_drop)
        if board.errors:
            raise AssertionError("%d scoreboard errors, first: %s" % (len(board.errors), board.errors[0]))
        return board

    def host_stamp(self, x):
        """(earliest, latest) ingress timestamp of a host copy in 2^-16 ns, or None."""
        return self.phc.stamp(x.sfd_cycle, x.sfd_lane, x.ingress)

    async def check_counters(self, board, observed, tail_drop=()):
        for port in range(4):
            for index in range(nm.NCOUNT):
                value = await self.read_counter(port, index)
                name = "%s %s" % (nm.PORT_NAMES[port], nm.COUNTER_NAMES[index])
                if index == nm.CNT_TX:
                    since = self.resets[-1] if self.resets else 0
                    sent = sum(1 for o in observed[port]
                               if (o.start if o.start is not None else o.end or 0) > since)
                    if value != sent:
                        board.error("counter %s reads %d, %d frames were seen" % (name, value, sent))
                    continue
                expected = self.model.counter_range(port, index)
                if value not in expected:
                    board.error("counter %s reads %d, model %d..%d" % (name, value, expected.low, expected.high))
        for egress in range(4):
            for klass in range(8):
                value = await self.read_drop(egress, klass)
                wanted = self.model.drops[egress][klass]
                if (egress, klass) in tail_drop:
                    count = wanted.low + board.tail_dropped(egress, klass)
                    wanted = nm.CounterRange(count, count)
                if value not in wanted:
                    board.error("tail drops at %s class %d read %d, expected %d..%d"
                                % (nm.PORT_NAMES[egress], klass, value, wanted.low, wanted.high))
