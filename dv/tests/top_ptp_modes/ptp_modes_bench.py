# =============================================================================
# ptp_modes_bench.py : PTP testbench in the release-3 operating modes
# =============================================================================
import os
import sys

import node_model as nm
import tm_prp as tprp
import tm_ptp as tp
from tm_env import build_dir
from tm_fabric import host_sideband
from tm_grandmaster import GM_MAC, Grandmaster
from tm_prp import ModeEnv
from tm_tc_env import TcEnv
from tm_traffic import GROUP, source_mac

# The servo and peer-delay benches of their own suites are shared, not copied.
HERE = os.path.dirname(os.path.abspath(__file__))
for folder in ("top_servo", "top_pdelay"):
    path = os.path.join(HERE, "..", folder)
    if path not in sys.path:
        sys.path.append(path)

from pdelay_bench import PdelayBench  # noqa: E402
from servo_bench import INTERVAL, ServoBench  # noqa: E402

A = nm.PORT_A
B = nm.PORT_B

# -----------------------------------------------------------------------------
# Modes
# -----------------------------------------------------------------------------
MODES = (nm.MODE_DANP, nm.MODE_REDBOX_SAN, nm.MODE_REDBOX_PRP, nm.MODE_QUADBOX)
MODE_NAMES = {nm.MODE_DANH: "danh", nm.MODE_DANP: "danp", nm.MODE_REDBOX_SAN: "san_redbox",
              nm.MODE_REDBOX_PRP: "prp_redbox", nm.MODE_QUADBOX: "quadbox"}
NETID = 5
PRP_CFG = {nm.MODE_REDBOX_PRP: NETID << 4 | 1 << 1}

VLAN_PTP = 4 << 13 | 1588
IL_SOURCE = bytes.fromhex("02EE000000E7")
IL_BULK_SOURCE = bytes.fromhex("02EE000000E8")


def tagged(mode):
    """PTP frames carry an HSR tag on the ring ports, and none on PRP LANs."""
    return mode != nm.MODE_DANP


# -----------------------------------------------------------------------------
# Testbench
# -----------------------------------------------------------------------------
class PtpModeEnv(ModeEnv, TcEnv):
    """Mode changes, pin watch and the transparent-clock model on one bench."""

    async def start_in(self, mode):
        await self.start()
        await self.set_mode(mode, prp_cfg=PRP_CFG.get(mode))

    async def check_ptp(self, name, timestamps=True):
        """Scoreboard with edits, host timestamps against the PHC time, trailers by tshark."""
        board = await self.check_tc(name, timestamps=False)
        problems = []
        if timestamps:
            self.host_offsets = board.check_host(self.host_stamp)
        paths = board.write_pcaps(os.path.join(build_dir(), "pcap"), name)
        tprp.decode_trailers(board, paths)
        problems += board.errors
        if problems:
            raise AssertionError("%d errors, first: %s" % (len(problems), problems[0]))
        return board


class RingMaster:
    """A PTP master elsewhere on the ring, or a doubly attached clock on both PRP LANs.

    Each message reaches both ports, one copy `skew` cycles after the other, with one HSR
    number when tagged. netid goes into the path field as an HSR-PRP RedBox sets it."""

    def __init__(self, env, tagged_frames, index, skew=270, domain=0, netid=0, dst=tp.PTP_GROUP):
        self.env = env
        self.tagged = tagged_frames
        self.netid = netid
        self.dst = dst
        self.skew = skew
        self.domain = domain
        self.source = bytes([0x02, 0xC1, 0x00, 0x00, 0x00, index])
        self.clock = 0x02C100FFFE000000 | index
        self.hsr_seq = 0x100 * index
        self.sequence_id = 0x1000 * index
        self.records = []

    def message(self, kind, sequence_id, **fields):
        return tp.PtpMessage(kind, sequence_id, domain=self.domain, clock_identity=self.clock, port_number=1,
                             **fields)

    def frame(self, message, port, number, vlan):
        hsr = (self.netid << 1 | port, number) if self.tagged else None
        return tp.ptp_frame(message, self.source, dst=self.dst, vlan=vlan, hsr=hsr)

    async def send(self, message, vlan=None, first=A, corrupt=None):
        number = self.hsr_seq
        self.hsr_seq = (self.hsr_seq + 1) & 0xFFFF
        second = B if first == A else A
        name = tp.MESSAGE_NAMES.get(message.message_type, message.message_type)
        for port in (first, second):
            if port == second:
                await self.env.cycles(self.skew)
            ident = ("master", name, message.sequence_id, nm.PORT_NAMES[port])
            record = self.env.rings[port].send(self.frame(message, port, number, vlan), ident=ident,
                                               corrupt=corrupt if port == first else None)
            self.records.append((port, message, record))

    async def one_step(self, correction=0, vlan=None, first=A):
        self.sequence_id += 1
        message = self.message(tp.SYNC, self.sequence_id, correction=correction,
                               timestamp=(2000 + self.sequence_id, 125_000_000))
        await self.send(message, vlan, first)

    async def two_step(self, correction=0, follow_correction=0, vlan=None, first=A, gap=60):
        self.sequence_id += 1
        sync = self.message(tp.SYNC, self.sequence_id, two_step=True, correction=correction,
                            timestamp=(0, 0))
        follow = self.message(tp.FOLLOW_UP, self.sequence_id, correction=follow_correction,
                              timestamp=(2000 + self.sequence_id, 125_000_321))
        await self.send(sync, vlan, first)
        await self.env.cycles(gap)
        await self.send(follow, vlan, first)


class Bulk:
    """Lower-class IPv4 frames of one source on one ring or LAN input, with a ring tag or a PRP
    trailer. tshark finds a trailer behind an IPv4 payload only."""

    def __init__(self, env, port, mode, index):
        self.env = env
        self.port = port
        self.mode = mode
        self.source = source_mac(220 + 2 * index + port)
        self.seq = 7000 + 100 * index
        self.ident = 9100000 + 1000 * index + 100000 * port

    def send(self, size=1522):
        if tagged(self.mode):
            data = tprp.hsr_ip_frame(GROUP, self.source, self.seq, self.port, size, self.ident)
        else:
            lan = nm.LAN_A if self.port == A else nm.LAN_B
            data = tprp.prp_frame(GROUP, self.source, self.seq, lan, size, self.ident)
        record = self.env.rings[self.port].send(data, ident=("bulk", self.port, self.seq))
        self.seq += 1
        self.ident += 1
        return record


# -----------------------------------------------------------------------------
# Servo bench in a mode
# -----------------------------------------------------------------------------
class ModeGrandmaster(Grandmaster):
    """The servo bench's grandmaster, its messages untagged on PRP LANs."""

    def __init__(self, *args, tagged_frames=True, **kwargs):
        super().__init__(*args, **kwargs)
        self.tagged = tagged_frames

    def _frame(self, port, message, hsr_sequence):
        if self.tagged:
            return super()._frame(port, message, hsr_sequence)
        return tp.ptp_frame(message, GM_MAC, vlan=self.vlan[port])


class ModeServoBench(ServoBench):
    """The servo bench of the servo suite on a mode bench, with the transparent clock on."""

    def __init__(self, dut, name, mode, seed=1):
        super().__init__(dut, name, seed)
        self.mode = mode
        self.env = PtpModeEnv(dut, seed=seed)
        self.base = self.env.now()

    async def start_env(self):
        await self.env.start_in(self.mode)
        await self.env.enable_tc()

    def grandmaster(self, clock, paths, two_step):
        return ModeGrandmaster(self.env, clock, INTERVAL, paths=paths, two_step=two_step,
                               tagged_frames=tagged(self.mode))


def interlink_bulk(env, mode, number, size=1518):
    """A lower-class interlink frame that each ring egress sends whole after storing it, tagged in
    QuadBox mode, where an untagged one would be dropped."""
    ident = 9300000 + number
    if mode == nm.MODE_QUADBOX:
        data = tprp.hsr_ip_frame(GROUP, IL_BULK_SOURCE, 0x5000 + number, 1, size, ident)
    else:
        data = tprp.ip_frame(GROUP, IL_BULK_SOURCE, size - 4, ident)
    env.il.send(data, ident=("il_bulk", number))


def interlink_pdelay(env, mode, number):
    """A Pdelay_Req of a node behind the interlink, tagged as the other QuadBox half sends it."""
    clock = 0x02EE00FFFE0000E7
    request = tp.pdelay_req(number, clock_identity=clock, control=5)
    hsr = (1, 0x6000 + number) if mode == nm.MODE_QUADBOX else None
    env.il.send(tp.ptp_frame(request, IL_SOURCE, dst=tp.PDELAY_GROUP, hsr=hsr), ident=("il_pdelay", number))


def interlink_ptp(env, mode, count=2):
    """PTP frames from the interlink: tagged ones in QuadBox mode, untagged in every mode."""
    clock = 0x02EE00FFFE0000E7
    for n in range(count):
        sync = tp.sync(0x700 + n, two_step=False, clock_identity=clock, correction=(77 + n) << 16,
                       timestamp=(9, 1000 * n))
        env.il.send(tp.ptp_frame(sync, IL_SOURCE), ident=("il_ptp", n))
        if mode == nm.MODE_QUADBOX:
            follow = tp.follow_up(0x780 + n, clock_identity=clock, timestamp=(9, 5000 * n))
            env.il.send(tp.ptp_frame(follow, IL_SOURCE, hsr=(1, 0x3300 + n)), ident=("il_ptp_tagged", n))


HOST_CLOCK = 0x02AA00FFFE000001
HOST_TAG = 0x40


async def loop_back_ptp(env, source):
    """PTP frames of `source` that the node sent on one ring port come back on the other, as a ring
    brings them round. Returns how many were sent back."""
    await env.wait_sources()
    await env.cycles(600)
    env.collect()
    count = 0
    for egress in (A, B):
        for frame in env.rings[egress].received:
            view = tp.PtpView(frame.data)
            if view.is_ptp and not frame.bad and bytes(frame.data[6:12]) == source:
                env.rings[B if egress == A else A].send(frame.data, ident=("round", egress, count))
                count += 1
    await env.wait_sources()
    return count


def host_master(env, count=2):
    """A two-step master in the host, its Sync and Follow_Up sent as redundant frames, each Sync
    with a transmit timestamp request tagged by its sequenceId."""
    for n in range(count):
        sequence = HOST_TAG + n
        sync = tp.sync(sequence, two_step=True, clock_identity=HOST_CLOCK, correction=n << 16)
        follow = tp.follow_up(sequence, clock_identity=HOST_CLOCK, timestamp=(5, n))
        vlan = VLAN_PTP if n % 2 else None
        env.host.send(tp.ptp_frame(sync, env.own_mac, vlan=vlan), ident=("host_sync", n),
                      sideband=host_sideband(klass=7, redundant=True, ts_request=True, tag=sequence))
        env.host.send(tp.ptp_frame(follow, env.own_mac, vlan=vlan), ident=("host_follow_up", n),
                      sideband=host_sideband(klass=7, redundant=True))
