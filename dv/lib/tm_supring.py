# =============================================================================
# tm_supring.py : testbench ring of supervising nodes
# =============================================================================
import os
import struct
import subprocess

import cocotb
from cocotb.triggers import ClockCycles
from scapy.all import Raw, wrpcap

import node_model as nm
import sup_model as su

POLL_CYCLES = 16
HSR_SEQ_START = 0x100

# fields of tshark's HSR, PRP and supervision dissectors
TSHARK_FIELDS = ("hsr.path", "hsr.sequence_nr", "hsr_prp_supervision.path", "hsr_prp_supervision.version",
                 "hsr_prp_supervision.supervision_seqno", "hsr_prp_supervision.tlv.type",
                 "hsr_prp_supervision.tlv.length", "hsr_prp_supervision.source_mac_address",
                 "hsr_prp_supervision.red_box_mac_address", "prp.trailer.prp_sequence_nr",
                 "prp.trailer.prp_lan", "prp.trailer.prp_size", "eth.dst", "eth.src", "_ws.malformed",
                 "_ws.expert.message")


class TestNode:
    """A node of the testbench ring at a position 1 to K counted from ring port A."""

    def __init__(self, mac, position=1, mode=su.MODE_DANH):
        self.mac = su.mac_int(mac)
        self.position = position
        self.mode = mode
        self.seq = HSR_SEQ_START
        self.sup_seq = 0

    def copy(self, port, version=su.SUP_VERSION, tlv=None, length=None):
        """The supervision frame this node sends toward ring port A or B, with fields to spoil."""
        frame = bytearray(su.supervision_frame(self.mac, 0, self.sup_seq, self.mode))
        frame[14:16] = struct.pack("!H", version)
        if tlv is not None:
            frame[18] = tlv
        if length is not None:
            frame[19] = length
        return su.ring_copy(bytes(frame), self.mode, port, self.seq)

    def advance(self):
        self.seq = (self.seq + 1) % su.SEQ_MOD
        self.sup_seq = (self.sup_seq + 1) % su.SEQ_MOD


class SupRing:
    """Ring around the node: its own frames come back on the other port, testbench nodes supervise.

    A cut is one direction of one segment: the direction arriving at ring port A or B, and the segment
    after node j (segment 0 joins the node's ring port A to node 1). Frames whose path crosses it are lost.
    """

    def __init__(self, env, mode=su.MODE_DANH, loop=True):
        self.env = env
        self.mode = mode
        self.loop = loop
        self.nodes = []
        self.cuts = set()
        self.inputs = []
        self.egress = {nm.PORT_A: [], nm.PORT_B: []}
        self._taken = {nm.PORT_A: 0, nm.PORT_B: 0}
        self.returned = 0
        self.running = True
        cocotb.start_soon(self._forward())

    # -- topology ------------------------------------------------------------
    def add_nodes(self, macs):
        start = len(self.nodes) + 1
        for number, mac in enumerate(macs):
            self.nodes.append(TestNode(mac, start + number, self.mode))
        return self.nodes[-len(macs):]

    def cut(self, port, segment):
        self.cuts.add((port, segment))

    def repair(self):
        self.cuts.clear()

    def reaches(self, node, port):
        """Whether the copy of node (None for the node under test) toward port crosses no cut."""
        count = len(self.nodes)
        for cut_port, segment in self.cuts:
            if cut_port != port:
                continue
            if node is None:
                return False
            if port == nm.PORT_B and node.position <= segment <= count:
                return False
            if port == nm.PORT_A and segment < node.position:
                return False
        return True

    # -- sending -------------------------------------------------------------
    def send(self, port, data, ident=None, corrupt=None):
        record = self.env.rings[port].send(data, ident=ident, corrupt=corrupt)
        self.inputs.append((port, record))
        return record

    def supervise(self, nodes=None, ports=(nm.PORT_A, nm.PORT_B), repeat=False, **fields):
        """One supervision frame from each node, on every port its copy reaches; repeat sends the last one again."""
        for node in nodes if nodes is not None else self.nodes:
            if repeat:
                node.seq = (node.seq - 1) % su.SEQ_MOD
                node.sup_seq = (node.sup_seq - 1) % su.SEQ_MOD
            for port in ports:
                if self.reaches(node, port):
                    self.send(port, node.copy(port, **fields), ident=("sup", node.mac))
            node.advance()

    # -- the node's own frames -----------------------------------------------
    async def _forward(self):
        rings = self.env.rings
        own = bytes(self.env.own_mac)
        while self.running:
            await ClockCycles(self.env.dut.clk, POLL_CYCLES)
            for port in (nm.PORT_A, nm.PORT_B):
                received = rings[port].collect()
                while self._taken[port] < len(received):
                    frame = received[self._taken[port]]
                    self._taken[port] += 1
                    self.egress[port].append(frame)
                    other = nm.PORT_B if port == nm.PORT_A else nm.PORT_A
                    if (self.loop and frame.data[6:12] == own and frame.fcs_good and not frame.bad
                            and self.reaches(None, other)):
                        self.send(other, frame.data, ident=("own", port))
                        self.returned += 1

    def stop(self):
        self.running = False

    def sent_supervision(self, port):
        """Supervision frames the node sent on a ring port, in order, FCS good."""
        return [f for f in self.egress[port] if f.data[6:12] == bytes(self.env.own_mac)
                and su.parse_supervision(f.data) is not None]

    def received_by_node(self, after=-1):
        """(end cycle, port, frame without FCS, good) of every frame that entered the node after a cycle."""
        out = []
        for port, record in self.inputs:
            if record.sent and record.start > after:
                wire = record.wire
                out.append((record.end, port, wire[:-4], nm.fcs_bytes(wire[:-4]) == wire[-4:]))
        out.sort(key=lambda item: item[0])
        return out


# -----------------------------------------------------------------------------
# tshark
# -----------------------------------------------------------------------------
def decode(frames, folder, name):
    """tshark fields of every frame, written to a pcap first; occurrences joined by commas.

    Ethernet padding is switched off so that the PRP trailer behind the padding of a short frame is
    found, as IEC 62439-3 places it.
    """
    os.makedirs(folder, exist_ok=True)
    path = os.path.join(folder, name + ".pcap")
    wrpcap(path, [Raw(bytes(f)) for f in frames], linktype=1)
    args = ["tshark", "-n", "-r", path, "-o", "eth.padding:Never", "-T", "fields", "-E", "separator=|",
            "-E", "occurrence=a", "-E", "aggregator=,"]
    for field in TSHARK_FIELDS:
        args += ["-e", field]
    result = subprocess.run(args, capture_output=True, text=True)
    if result.returncode != 0:
        raise AssertionError("tshark failed on %s: %s" % (path, result.stderr.strip()[:300]))
    rows = [dict(zip(TSHARK_FIELDS, line.split("|"))) for line in result.stdout.splitlines()]
    if len(rows) != len(frames):
        raise AssertionError("tshark decoded %d of %d frames in %s" % (len(rows), len(frames), path))
    return rows
