# =============================================================================
# tm_pair.py : two engines joined by testbench rings and the fabric
# =============================================================================
import logging
from collections import Counter

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge

import node_model as nm
from tm_fabric import StreamPort
from tm_prp import ModeEnv
from tm_ring import CLOCK_STEPS, EgressFrame, RingNeighbour, cycle_of
from cocotb.utils import get_sim_time

ENGINE_PORTS = (
    "rst", "xgmii_a_rxd", "xgmii_a_rxc", "xgmii_a_txd", "xgmii_a_txc", "xgmii_b_rxd", "xgmii_b_rxc",
    "xgmii_b_txd", "xgmii_b_txc", "s_il_tdata", "s_il_tkeep", "s_il_tlast", "s_il_tuser", "s_il_tvalid",
    "s_il_tready", "m_il_tdata", "m_il_tkeep", "m_il_tlast", "m_il_tuser", "m_il_tvalid", "m_il_tready",
    "s_host_tdata", "s_host_tkeep", "s_host_tlast", "s_host_tuser", "s_host_tvalid", "s_host_tready",
    "m_host_tdata", "m_host_tkeep", "m_host_tlast", "m_host_tuser", "m_host_tvalid", "m_host_tready",
    "s_axil_awaddr", "s_axil_awvalid", "s_axil_awready", "s_axil_wdata", "s_axil_wstrb", "s_axil_wvalid",
    "s_axil_wready", "s_axil_bresp", "s_axil_bvalid", "s_axil_bready", "s_axil_araddr", "s_axil_arvalid",
    "s_axil_arready", "s_axil_rdata", "s_axil_rresp", "s_axil_rvalid", "s_axil_rready", "irq", "pps_in",
    "pps_out", "event_in")

LEFT_MAC = bytes.fromhex("02AA00000001")
RIGHT_MAC = bytes.fromhex("02AA00000002")

# a frame seen this often on one link is circulating, and the link stops it there
LOOP_LIMIT = 3


def now():
    return cycle_of(get_sim_time())


# -----------------------------------------------------------------------------
# One engine of the pair
# -----------------------------------------------------------------------------
class EngineView:
    """The ports of one engine of tb_pair under the names of tm_hsr_engine."""

    def __init__(self, dut, side):
        object.__setattr__(self, "_dut", dut)
        object.__setattr__(self, "_side", side)
        object.__setattr__(self, "_name", "%s_%s" % (dut._name, side))
        object.__setattr__(self, "_log", logging.getLogger("cocotb.%s_%s" % (dut._name, side)))

    def __getattr__(self, name):
        if name == "clk":
            return self._dut.clk
        if name in ENGINE_PORTS:
            return getattr(self._dut, "%s_%s" % (self._side, name))
        raise AttributeError(name)

    def __dir__(self):
        return ["clk"] + list(ENGINE_PORTS)


class EngineEnv(ModeEnv):
    """Testbench of one engine; the pair owns the clock and the link partners."""

    def __init__(self, dut, side, seed):
        super().__init__(EngineView(dut, side), seed)
        self.side = side

    def open_ports(self):
        dut = self.dut
        clock = dut.clk
        self.quiet_models()
        self.rings = {nm.PORT_A: RingNeighbour(dut, nm.PORT_A, clock),
                      nm.PORT_B: RingNeighbour(dut, nm.PORT_B, clock)}
        self.il = StreamPort(dut, "il", nm.PORT_IL, clock, self.seed)
        self.host = StreamPort(dut, "host", nm.PORT_HOST, clock, self.seed + 1)
        from cocotbext.axi import AxiLiteBus, AxiLiteMaster
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), clock)


class PairEnv:
    """Two engines on one clock, each with its own reset."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.log = dut._log
        self.left = EngineEnv(dut, "left", seed)
        self.right = EngineEnv(dut, "right", seed + 7)
        self.engines = (self.left, self.right)
        self.rings = []
        self.fabrics = []

    def now(self):
        return now()

    async def cycles(self, count):
        await ClockCycles(self.dut.clk, count)

    async def start(self):
        dut = self.dut
        Clock(dut.clk, CLOCK_STEPS, unit="step").start()
        for env in self.engines:
            env.dut.rst.value = 1
            env.dut.pps_in.value = 0
            env.dut.event_in.value = 0
        await self.cycles(4)
        for env in self.engines:
            env.open_ports()
            for name in ENGINE_PORTS:
                logging.getLogger("cocotb.%s.%s_%s" % (dut._name, env.side, name)).setLevel(logging.WARNING)
            for name in ("s_il", "m_il", "s_host", "m_host", "s_axil"):
                logging.getLogger("cocotb.%s.%s_%s" % (dut._name, env.side, name)).setLevel(logging.WARNING)
            env.resets.append(self.now())
        await self.cycles(8)
        for env in self.engines:
            env.mode = nm.MODE_DANH
            env.dut.rst.value = 0
        await RisingEdge(dut.clk)
        released = self.now()
        for env in self.engines:
            await env.wait_init(released)
        await self.left.configure(ctrl=0, own_mac=LEFT_MAC)
        await self.right.configure(ctrl=0, own_mac=RIGHT_MAC)

    async def set_modes(self, mode, prp_left=None, prp_right=None, skew_time=None, ctrl=nm.CTRL_ALL):
        await self.left.set_mode(mode, ctrl=ctrl, prp_cfg=prp_left, skew_time=skew_time)
        await self.right.set_mode(mode, ctrl=ctrl, prp_cfg=prp_right, skew_time=skew_time)

    # drain ------------------------------------------------------------------------
    def busy(self):
        # an open sink frame is not waited for: a reset can cut a frame short and leave it open for good
        if any(not env.sources_idle() for env in self.engines):
            return True
        return any(link.pending for ring in self.rings for link in ring.links) or any(
            f.pending() for f in self.fabrics)

    def moved(self):
        return (sum(env.egress_count() for env in self.engines)
                + sum(link.carried for ring in self.rings for link in ring.links))

    async def drain(self, quiet=800, limit=80000):
        started = self.now()
        last = self.moved()
        still = 0
        while still < quiet:
            await self.cycles(32)
            count = self.moved()
            if count != last or self.busy():
                still = 0
                last = count
            else:
                still += 32
            if self.now() - started > limit:
                raise AssertionError("the pair did not drain within %d cycles" % limit)


# -----------------------------------------------------------------------------
# Testbench ring
# -----------------------------------------------------------------------------
class RingNode:
    """Testbench HSR node: removes its own frames, forwards every other tagged frame and keeps a copy."""

    def __init__(self, mac, name):
        self.mac = bytes(mac)
        self.name = name
        self.copies = Counter()
        self.frames = {}
        self.own_back = Counter()
        self.sent = []
        self.links = []
        self.seq = 0

    def receive(self, data, direction):
        h = nm.parse(data)
        if h is None or not h.hsr:
            return False
        if h.sa == self.mac:
            self.own_back[(h.seq, direction)] += 1
            return False
        self.copies[(h.sa, h.seq, direction)] += 1
        self.frames.setdefault((h.sa, h.seq), bytes(data))
        return True

    def send(self, build, seq=None, directions=(0, 1)):
        """Send one frame both ways, or the ways given; build(seq, path) gives it without FCS."""
        seq = self.seq if seq is None else seq
        self.seq = (seq + 1) % nm.SEQ_MOD
        for link, index in self.links:
            if link.direction in directions:
                link.inject(build(seq, link.path), index)
        self.sent.append(seq)
        return seq

    def copies_of(self, source, seq):
        return tuple(self.copies[(source, seq, d)] for d in (0, 1))


class RingLink:
    """One direction of a ring segment: the ring port of one engine to the ring input of the next."""

    def __init__(self, name, upstream, downstream, nodes, delay, direction):
        self.name = name
        self.upstream = upstream
        self.downstream = downstream
        self.nodes = list(nodes)
        self.delay = delay
        self.direction = direction
        # the path field a node puts on its frames, as it would leave a port of that side
        self.path = 0 if direction == 0 else 1
        self.passes = Counter()
        self.loops = []
        self.carried = 0
        self.pending = 0
        self.count = 0
        self.up = True
        for index, node in enumerate(self.nodes):
            node.links.append((self, index + 1))

    def _pass(self, data, first):
        for node in self.nodes[first:]:
            if not node.receive(data, self.direction):
                return False
        h = nm.parse(data)
        if h is not None and h.hsr:
            key = (h.sa, h.seq)
            self.passes[key] += 1
            if self.passes[key] >= LOOP_LIMIT:
                self.loops.append(key)
                return False
        return True

    def _send(self, wire):
        self.count += 1
        self.downstream.send(None, ident=(self.name, self.count), wire=wire)

    def inject(self, data, index):
        if self._pass(data, index):
            self._send(bytes(data) + nm.fcs_bytes(bytes(data)))

    async def run(self, clock):
        sink = self.upstream.sink
        while True:
            xgmii = await sink.recv(compact=False)
            frame = EgressFrame(self.upstream.port, xgmii)
            self.upstream.received.append(frame)
            self.pending += 1
            release = (frame.end if frame.end is not None else now()) + self.delay
            if release > now():
                await ClockCycles(clock, release - now())
            self.pending -= 1
            self.carried += 1
            if not self.up or frame.truncated or not frame.preamble_ok or frame.error_char:
                continue
            if self._pass(frame.data, 0):
                self._send(frame.wire)


class TestRing:
    """Engines in ring order; segment i joins ring port B of engine i to ring port A of engine i + 1."""

    def __init__(self, name, engines, segments, delays):
        self.name = name
        self.engines = list(engines)
        self.links = []
        count = len(self.engines)
        for i in range(count):
            here = self.engines[i]
            there = self.engines[(i + 1) % count]
            nodes = segments[i]
            self.links.append(RingLink("%s%d+" % (name, i), here.rings[nm.PORT_B], there.rings[nm.PORT_A], nodes,
                                       delays[i], 0))
            self.links.append(RingLink("%s%d-" % (name, i), there.rings[nm.PORT_A], here.rings[nm.PORT_B],
                                       list(reversed(nodes)), delays[i], 1))

    def start(self, clock):
        for link in self.links:
            cocotb.start_soon(link.run(clock))

    def loops(self):
        return [(link.name, key) for link in self.links for key in link.loops]

    def most_passes(self):
        """Largest number of times one frame passed one link, and where."""
        worst = (0, None, None)
        for link in self.links:
            for key, count in link.passes.items():
                if count > worst[0]:
                    worst = (count, link.name, key)
        return worst


# -----------------------------------------------------------------------------
# Fabric between the interlinks
# -----------------------------------------------------------------------------
class Crossover:
    """Interlink to interlink: every good frame leaving one engine enters the other."""

    def __init__(self, here, there):
        self.here = here
        self.there = there
        self.index = 0
        self.forwarded = []
        self.dropped = []
        self.up = True

    def pending(self):
        return not self.there.il.idle()

    async def run(self, clock):
        while True:
            await ClockCycles(clock, 8)
            frames = self.here.il.collect()
            while self.index < len(frames):
                frame = frames[self.index]
                self.index += 1
                # a piece cut by a reset is followed by the next frame's start and is dropped
                if not frame.closed or frame.bad or not frame.sof or not self.up:
                    self.dropped.append(frame)
                    continue
                self.forwarded.append(frame.data)
                self.there.il.send(frame.data)


# -----------------------------------------------------------------------------
# Testbench DANP on the PRP side of two HSR-PRP RedBoxes
# -----------------------------------------------------------------------------
class DanpStation:
    """Sends each frame on both LANs with one number and a trailer; discards duplicates by the trailer."""

    def __init__(self, lan_a, lan_b, mac):
        self.lans = {nm.LAN_A: lan_a, nm.LAN_B: lan_b}
        self.mac = bytes(mac)
        self.sent = {}

    def send(self, lan, frame, key):
        self.lans[lan].il.send(frame)
        self.sent.setdefault(key, []).append(lan)

    def received(self, lan):
        """Frames delivered on one LAN as (source, trailer sequence, trailer LAN, frame)."""
        out = []
        for frame in self.lans[lan].il.collect():
            if not frame.closed or frame.bad:
                continue
            h = nm.parse(frame.data)
            trailer = nm.trailer_of(frame.data)
            out.append((h.sa if h else None, trailer.seq if trailer else None,
                        trailer.lan if trailer else None, frame.data))
        return out


# -----------------------------------------------------------------------------
# Own supervision frames on the ring, against the frame rule and tshark
# -----------------------------------------------------------------------------
SUP_FIELDS = ("hsr.path", "hsr.sequence_nr", "hsr_prp_supervision.path", "hsr_prp_supervision.version",
              "hsr_prp_supervision.supervision_seqno", "hsr_prp_supervision.tlv.type",
              "hsr_prp_supervision.tlv.length", "hsr_prp_supervision.source_mac_address", "_ws.malformed")


def check_supervision(env, dest_byte, folder):
    """Every own supervision frame an engine sent on its ring ports: bytes as built from the frame rule,
    one HSR number for both ports, and the fields as tshark decodes them. Returns (errors, frames)."""
    import hsr_frames as hf
    import sup_model as su

    errors = []
    sent = {nm.PORT_A: [], nm.PORT_B: []}
    for port in sent:
        for frame in env.rings[port].received:
            h = nm.parse(frame.data)
            if h is not None and h.sup and h.sa == env.own_mac and not frame.bad:
                sent[port].append(frame.data)
    if len(sent[nm.PORT_A]) != len(sent[nm.PORT_B]):
        errors.append("%s: %d own supervision frames on A, %d on B" % (env.side, len(sent[nm.PORT_A]),
                                                                       len(sent[nm.PORT_B])))
    frames = []
    for port, items in sent.items():
        for k, data in enumerate(items):
            h = nm.parse(data)
            wanted = su.ring_copy(su.supervision_frame(su.mac_int(env.own_mac), dest_byte, k, su.MODE_DANH),
                                  su.MODE_DANH, port, h.seq)
            if data != wanted:
                errors.append("%s: supervision frame %d on %s is %s, the rule gives %s"
                              % (env.side, k, nm.PORT_NAMES[port], data.hex(), wanted.hex()))
            frames.append((port, k, h.seq, data))
    for k in range(min(len(sent[nm.PORT_A]), len(sent[nm.PORT_B]))):
        if nm.parse(sent[nm.PORT_A][k]).seq != nm.parse(sent[nm.PORT_B][k]).seq:
            errors.append("%s: supervision frame %d carries different numbers on A and B" % (env.side, k))
    if not frames:
        return errors + ["%s: no own supervision frame on the ring" % env.side], 0
    rows = hf.tshark_fields([f[3] for f in frames], SUP_FIELDS, folder)
    for (port, k, seq, _), row in zip(frames, rows):
        values = {name: row.get(name, "") for name in SUP_FIELDS}
        seen = (hf.tshark_int(values["hsr.path"]), hf.tshark_int(values["hsr.sequence_nr"]),
                hf.tshark_int(values["hsr_prp_supervision.supervision_seqno"]),
                hf.tshark_int(values["hsr_prp_supervision.tlv.type"]),
                hf.tshark_int(values["hsr_prp_supervision.tlv.length"]),
                values["hsr_prp_supervision.source_mac_address"].replace(":", "").lower())
        wanted = (port, seq, k, su.TLV_HSR, su.TLV_MAC_LENGTH, env.own_mac.hex())
        if seen != wanted or values["_ws.malformed"]:
            errors.append("%s: tshark decodes supervision frame %d on %s as %s, expected %s"
                          % (env.side, k, nm.PORT_NAMES[port], seen, wanted))
    return errors, len(frames)


# -----------------------------------------------------------------------------
# Latency of marked frames through one engine
# -----------------------------------------------------------------------------
def ring_latencies(env, ingress, egress, idents):
    """Start in on a ring input to Start out on a ring output, for frames carrying the identifiers given."""
    import tm_topframes as tf

    starts = {}
    for record in env.rings[ingress].sent:
        if record.sent:
            ident = tf.ident_of(record.wire)
            if ident in idents:
                starts.setdefault(ident, record.start)
    out = {}
    for frame in env.rings[egress].received:
        ident = tf.ident_of(frame.data)
        if ident in starts and ident not in out:
            out[ident] = frame.start - starts[ident]
    return starts, out
