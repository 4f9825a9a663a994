# =============================================================================
# test_peer_loop.py : two link partners against each other
# =============================================================================
import cocotb
from cocotb.utils import get_sim_time

import node_model as nm
from tm_ptp_peer import PdelayPeer, PeerClock
from tm_ring import CLOCK_STEPS, RingNeighbour, cycle_of
from tm_clock import start_clock

REGISTER_NS = 3.2
CABLE = {nm.PORT_A: (120.0, 90.5), nm.PORT_B: (310.25, 402.0)}
PHY = {nm.PORT_A: (11.0, 7.5), nm.PORT_B: (0.0, 24.0)}
TOLERANCE_NS = 0.1


class LoopEnv:

    def __init__(self, dut):
        self.dut = dut
        self.log = dut._log
        self.rings = {}

    def now(self):
        return cycle_of(get_sim_time())

    async def start(self):
        start_clock(self.dut.clk, CLOCK_STEPS, "step")
        self.rings = {port: RingNeighbour(self.dut, port, self.dut.clk) for port in (nm.PORT_A, nm.PORT_B)}
        await self.cycles(8)

    async def cycles(self, count):
        for _ in range(count):
            await cocotb.triggers.RisingEdge(self.dut.clk)


def partners(env, one_step):
    peers = {}
    clocks = {nm.PORT_A: PeerClock(1_000_000_000_321, 38_000), nm.PORT_B: PeerClock(5_000_000_000_017, -41_000)}
    for port, interval in ((nm.PORT_A, 2000), (nm.PORT_B, 2300)):
        peers[port] = PdelayPeer(env, port, 0x0011_22FF_FE00_0000 + port, bytes.fromhex("02DD0000000%d" % port),
                                 one_step=one_step[port], clock=clocks[port], cable_ns=CABLE[port],
                                 phy_ns=PHY[port], interval=interval)
    return peers


def loop_delay_ns(peers):
    """Mean of the two directions through both virtual cables and the crossover register."""
    total = sum(peer.mean_cable_ns() for peer in peers.values())
    return REGISTER_NS + total


def check_measurements(peers, minimum):
    wanted = loop_delay_ns(peers)
    for peer in peers.values():
        assert not peer.errors, peer.errors[0]
        taken = peer.measurements
        assert len(taken) >= minimum, "partner %d measured %d exchanges" % (peer.port, len(taken))
        for item in taken:
            assert abs(item["delay_ns"] - wanted) <= TOLERANCE_NS, \
                "partner %d measured %.4f ns, loop %.4f ns" % (peer.port, item["delay_ns"], wanted)


def requests_of(peer):
    return [record for record in peer.sent if record.message.message_type == 2]


@cocotb.parametrize(one_step=[(False, False), (True, False), (False, True), (True, True)])
@cocotb.test()
async def test_partners_measure_the_loop(dut, one_step):
    """Each partner measures the other through both cables, in every mix of one-step and two-step."""
    env = LoopEnv(dut)
    await env.start()
    peers = partners(env, one_step)
    for peer in peers.values():
        peer.start()
    await env.cycles(20_000)
    check_measurements(peers, 8)


@cocotb.test()
async def test_partner_faults(dut):
    """Dropped, doubled and misaddressed answers each cost the initiator one measurement."""
    env = LoopEnv(dut)
    await env.start()
    peers = partners(env, {nm.PORT_A: False, nm.PORT_B: True})
    for peer in peers.values():
        peer.start()
    await env.cycles(4_500)
    initiator = peers[nm.PORT_A]
    measured = len(initiator.measurements)
    asked = len(requests_of(initiator))
    for name in ("drop_response", "drop_follow_up", "foreign_identity"):
        peers[nm.PORT_B].one_step = name == "foreign_identity"
        peers[nm.PORT_B].fault(name)
        await env.cycles(2_000)
    peers[nm.PORT_B].one_step = True
    await env.cycles(2_000)
    taken = len(initiator.measurements) - measured
    requests = len(requests_of(initiator)) - asked
    assert requests - taken >= 3, "%d requests gave %d measurements despite three faults" % (requests, taken)
    peers[nm.PORT_B].fault("answer_twice")
    await env.cycles(2_000)
    answers = [r for r in peers[nm.PORT_B].sent if r.message.message_type == 3]
    sequence = [r.message.sequence_id for r in answers]
    assert any(a == b for a, b in zip(sequence, sequence[1:])), "no answer was sent twice"
    check_measurements(peers, 3)
