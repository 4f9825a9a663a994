# =============================================================================
# gap_bench.py : servo, supervision and load benches in one mode
# =============================================================================
import os
import sys

import cocotb
from cocotb.triggers import ClockCycles, Combine

# the servo and supervision benches of their own suites are shared, not copied
_TESTS = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..")
for _suite in ("top_servo", "top_servo_faults", "top_supervision"):
    sys.path.insert(0, os.path.join(_TESTS, _suite))

import node_model as nm  # noqa: E402
import sup_model as su  # noqa: E402
import tm_ptp  # noqa: E402
import tm_topframes as tf  # noqa: E402
from fault_bench import FaultBench  # noqa: E402
from servo_bench import INTERVAL  # noqa: E402
from sup_bench import SupBench  # noqa: E402
from tm_grandmaster import GM_MAC, Grandmaster, PpsSource  # noqa: E402
from tm_prp import ModeEnv  # noqa: E402
from tm_ring import CLOCK_STEPS  # noqa: E402
from tm_supring import SupRing  # noqa: E402

GAP_BYTES = 12


def slot(wire_bytes):
    """Cycles from one Start to the next at line rate: preamble, frame, minimum gap, lane-0 Start."""
    return (wire_bytes + 8 + GAP_BYTES + 3) // 4


# -----------------------------------------------------------------------------
# Servo bench in a chosen mode
# -----------------------------------------------------------------------------
class GapBench(FaultBench):
    """The servo fault bench on a testbench that changes the mode before the servo starts."""

    def __init__(self, dut, name, seed=1):
        super().__init__(dut, name, seed)
        self.env = ModeEnv(dut, seed=seed)
        self.base = self.env.now()
        self.sup = None

    async def start(self, clock, mode, prp_cfg=None, pps=True, config=None, phc_offset=None, paths=(150, 420),
                    grandmaster=Grandmaster):
        env = self.env
        await env.start()
        await env.set_mode(mode, prp_cfg=prp_cfg)
        cocotb.start_soon(self._watch_pps())
        cocotb.start_soon(self._watch_falls())
        if config:
            self.config.update(config)
        await self.configure()
        if phc_offset is not None:
            await self.set_phc(clock.at(self.now() * CLOCK_STEPS) + phc_offset)
        self.gm = grandmaster(env, clock, INTERVAL, paths=paths, two_step=True)
        self.gm.start(self.now() + 200)
        if pps:
            self.pps = PpsSource(env, self.gm, every=2)
            self.pps.start()
        self.monitor_task = cocotb.start_soon(self._monitor())

    async def attach_supervision(self, mode, seed, unit, sweep, forget, brk, interval):
        """The supervision bench on the same pins, with a looped ring and the node's own frames on."""
        sup = SupBench(self.dut, seed, mode=mode, unit=unit, sweep=sweep, forget=forget, brk=brk,
                       interval=interval, loop=True)
        sup.env = self.env
        await sup.configure()
        sup.ring = SupRing(self.env, mode, loop=True)
        await sup.set_ctrl(su.CTRL_TRANSMIT | su.CTRL_TABLE)
        self.sup = sup
        return sup


class LanGrandmaster(Grandmaster):
    """A PRP grandmaster: its messages reach each LAN port without an HSR tag or a trailer."""

    def _frame(self, port, message, hsr_sequence):
        return tm_ptp.ptp_frame(message, GM_MAC, vlan=self.vlan[port])


# -----------------------------------------------------------------------------
# Paced feed of a pair plan
# -----------------------------------------------------------------------------
async def feed_plan(env, plan, depth=3):
    """Both inputs of a PairPlan back to back, never more than depth frames queued, so that
    other frames sent meanwhile (the grandmaster's) wait for at most depth frames."""
    records = {nm.PORT_A: [], nm.PORT_B: []}
    plan.records = records

    async def one(port, items):
        ring = env.rings[port]
        for frame, ident, bad, key in items:
            while ring.source.count() >= depth:
                await ClockCycles(env.dut.clk, 4)
            corrupt = tf.corrupt_payload if bad else None
            records[port].append((ring.send(frame, ident=ident, corrupt=corrupt), key))

    await Combine(cocotb.start_soon(one(plan.early, plan.early_list)),
                  cocotb.start_soon(one(plan.late, plan.late_list)))
    return records


def pacing_faults(env, since, until):
    """Gaps on each ring input between Starts in a window that are not the line-rate slot."""
    faults = []
    for port in (nm.PORT_A, nm.PORT_B):
        sent = sorted((r for r in env.rings[port].sent if r.sent and since <= r.start <= until),
                      key=lambda r: r.start)
        for first, second in zip(sent, sent[1:]):
            if second.start - first.start != slot(len(first.wire)):
                faults.append((nm.PORT_NAMES[port], first.start, second.start - first.start, slot(len(first.wire))))
    return faults
