# =============================================================================
# test_top_checker.py : port rules at disables, mode writes and the PPS gate
# =============================================================================
import cocotb
from cocotb.triggers import ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

import node_model as nm
import ptp_regs_model as pr
import tm_topframes as tf
from tm_fabric import host_sideband
from tm_prp import ModeEnv
from tm_review import set_queue
from tm_ring import cycle_of
from tm_traffic import GROUP

RING_NODE = bytes.fromhex("02B7000000F2")
FABRIC = bytes.fromhex("02EE000000F1")
STRANGER = bytes.fromhex("02CC000000F4")
PHC_CMD_SET = 1


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
class PinLog:
    """Every cycle: beats taken on the stream inputs, first beats offered on the stream outputs and
    Starts on the ring transmit, each with init_done of that cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.ready_low_init = []
        self.taken = {"s_il": [], "s_host": []}
        self.starts = {"m_il": [], "m_host": [], "a": [], "b": []}
        self.pps = []
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        held = {"m_il": False, "m_host": False}
        open_out = {"m_il": False, "m_host": False}
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle = cycle_of(get_sim_time())
            if int(dut.rst.value):
                continue
            init = int(dut.init_done.value)
            for name in ("s_il", "s_host"):
                ready = int(getattr(dut, name + "_tready").value)
                if ready and not init:
                    self.ready_low_init.append((name, cycle))
                if ready and int(getattr(dut, name + "_tvalid").value):
                    self.taken[name].append((cycle, int(getattr(dut, name + "_tlast").value)))
            for name in ("m_il", "m_host"):
                valid = int(getattr(dut, name + "_tvalid").value)
                ready = int(getattr(dut, name + "_tready").value)
                if valid and not held[name] and not open_out[name]:
                    self.starts[name].append((cycle, init))
                held[name] = bool(valid and not ready)
                if valid and ready:
                    open_out[name] = not int(getattr(dut, name + "_tlast").value)
            for ring in ("a", "b"):
                txc = int(getattr(dut, "xgmii_%s_txc" % ring).value)
                txd = int(getattr(dut, "xgmii_%s_txd" % ring).value)
                if txc & 1 and txd & 0xFF == 0xFB:
                    self.starts[ring].append((cycle, init))
            self.pps.append(int(dut.pps_out.value))


async def start_env(dut, seed):
    env = ModeEnv(dut, seed=seed)
    await env.start()
    return env, PinLog(dut)


async def until(dut, condition, limit=4000):
    for _ in range(limit):
        await RisingEdge(dut.clk)
        if condition():
            return
    raise AssertionError("stimulus: condition not reached in %d cycles" % limit)


async def wait_init(env):
    for _ in range(400):
        if await env.read("STATUS") & nm.STATUS_INIT_DONE:
            return
        await env.cycles(16)
    raise AssertionError("STATUS bit 0 did not rise after the mode write")


# -----------------------------------------------------------------------------
# PPS gate
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_pps_with_gate_open(dut):
    """PPS_CTRL 1 and CLOCK_STATE 1 written by the host with the servo disabled, PPS_WIDTH 40, PTP
    time set 500 ns before a second: pps_out pulses for 40 cycles at the second, with the checker on."""
    env, pins = await start_env(dut, 400)
    await env.write(pr.PPS_WIDTH, 40)
    await env.write(pr.CLOCK_STATE, 1)
    await env.write(pr.PPS_CTRL, 1)
    await env.write("PHC_SEC_HI", 0)
    await env.write("PHC_SEC_LO", 1000)
    await env.write("PHC_NS", 1_000_000_000 - 500)
    first = len(pins.pps)
    await env.write("PHC_CMD", PHC_CMD_SET)
    await env.cycles(400)
    trace = pins.pps[first:]
    rises = [n for n in range(1, len(trace)) if trace[n] and not trace[n - 1]]
    assert len(rises) == 1, "pps_out rose %d times" % len(rises)
    width = 0
    while rises[0] + width < len(trace) and trace[rises[0] + width]:
        width += 1
    assert width == 40, "pps_out high for %d cycles" % width


# -----------------------------------------------------------------------------
# Frames leaving at a disable and mode write
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_il_beat_held_in_sweep(dut):
    """DANH with m_il_tready held low and three 100-byte ring frames from A queued for the interlink,
    the first beat of the first one offered. CTRL 0 and CTRL 0x40 back to back: the offered beat stays
    offered, the frame is sent whole once m_il is released inside the sweep, and no other frame starts
    on m_il before initialization is done."""
    env, pins = await start_env(dut, 401)
    env.il.sink.pause = True
    for n in range(3):
        env.rings[nm.PORT_A].send(tf.hsr_frame(GROUP, RING_NODE, 40 + n, 0, 100, 9900000 + n))
    await until(dut, lambda: int(dut.m_il_tvalid.value))
    await env.cycles(20)
    await env.write("CTRL", nm.MODE_DANH << 4)
    written = await env.write("CTRL", nm.MODE_QUADBOX << 4)
    await env.cycles(120)
    env.il.sink.pause = False
    await wait_init(env)
    await env.cycles(200)
    env.collect()
    assert [o.data[6:12] for o in env.il.received] == [RING_NODE], "interlink frames %d" % len(env.il.received)
    first = env.il.received[0]
    offered = pins.starts["m_il"][0][0]
    assert not first.bad and offered < written < first.end, "stimulus: the frame was not leaving"
    late = [c for c, init in pins.starts["m_il"] if not init]
    assert len(late) == 0, "m_il first beats offered before initialization at %s" % late


@cocotb.test()
async def test_ring_frame_ends_in_sweep(dut):
    """A 1,500-byte unicast ring frame from A, not for the node, leaves B by cut-through while CTRL 0
    and CTRL 0x40 are written back to back: it leaves B whole with a good FCS, and no Start follows
    on either ring before initialization is done."""
    env, pins = await start_env(dut, 402)
    sent = tf.hsr_frame(STRANGER, RING_NODE, 77, 0, 1500, 9900100)
    env.rings[nm.PORT_A].send(sent)
    await until(dut, lambda: int(dut.xgmii_b_txc.value) & 1 and int(dut.xgmii_b_txd.value) & 0xFF == 0xFB)
    await env.cycles(60)
    await env.write("CTRL", nm.MODE_DANH << 4)
    written = await env.write("CTRL", nm.MODE_QUADBOX << 4)
    await wait_init(env)
    await env.cycles(100)
    env.collect()
    frames = env.rings[nm.PORT_B].received
    assert len(frames) == 1 and not frames[0].bad and frames[0].data == sent, "ring B frames %s" % [
        (len(f.data), f.bad) for f in frames]
    assert frames[0].start < written < frames[0].end, "stimulus: the frame was not leaving"
    late = [(ring, c) for ring in ("a", "b") for c, init in pins.starts[ring] if not init]
    assert not late, "ring Starts before initialization: %s" % late


# -----------------------------------------------------------------------------
# Stream inputs at a disable and mode write
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_il_ready_at_mode_write(dut):
    """A 1,400-byte interlink frame at full rate, with CTRL 0 and CTRL 0x20 written back to back 60 to
    75 cycles after its first beat: s_il_tready is low in every cycle without init_done, the cycle of
    the mode write's response included."""
    env, pins = await start_env(dut, 403)
    mode = nm.MODE_DANH
    for phase in (60, 65, 70, 75):
        env.il.send(tf.plain_frame(GROUP, FABRIC, 1400, 9900200 + phase))
        await until(dut, lambda: int(dut.s_il_tvalid.value) and int(dut.s_il_tready.value))
        await env.cycles(phase - 12)
        await env.write("CTRL", mode << 4)
        mode = nm.MODE_REDBOX_SAN if mode == nm.MODE_DANH else nm.MODE_DANH
        await env.write("CTRL", mode << 4)
        await wait_init(env)
        await env.write("CTRL", mode << 4 | nm.CTRL_ALL)
        await env.wait_sources()
    assert not pins.ready_low_init, "tready high without init_done: %s" % pins.ready_low_init[:8]


@cocotb.test()
async def test_host_grant_withdrawn(dut):
    """Four 1,000-byte raw host frames to the interlink (class 2, QUEUE limit 30 cells) with m_il
    stalled, so that the third waits at its first beat, then CTRL 0x7 (host port off), then CTRL 0 and
    CTRL 0x40: s_host_tready stays low from the disable on. Once the ports are enabled again each
    frame is either sent or counted in TAIL_DROP, and RX of the host counts the frames taken."""
    env, pins = await start_env(dut, 404)
    await set_queue(env, nm.PORT_IL, 2, 0, 30)
    env.il.sink.pause = True
    side = host_sideband(port_mask=0x4, klass=2)
    for n in range(4):
        env.host.send(tf.plain_frame(GROUP, env.own_mac, 1000, 9900300 + n), sideband=side)
    await until(dut, lambda: len([t for t in pins.taken["s_host"] if t[1]]) >= 2)
    await env.cycles(200)
    assert int(dut.s_host_tvalid.value) and not int(dut.s_host_tready.value), "stimulus: no frame waiting"
    waiting = len(pins.taken["s_host"])
    disabled = await env.write("CTRL", nm.CTRL_ALL & ~(1 << nm.PORT_HOST))
    env.il.sink.pause = False
    await env.cycles(600)
    after = pins.taken["s_host"][waiting:]
    assert not after, "host beats taken after the disable"
    await env.write("CTRL", nm.MODE_DANH << 4)
    await env.write("CTRL", nm.MODE_QUADBOX << 4)
    await wait_init(env)
    await env.write("CTRL", nm.MODE_QUADBOX << 4 | nm.CTRL_ALL)
    await env.wait_sources()
    await env.cycles(2000)
    env.collect()
    taken = len([t for t in pins.taken["s_host"] if t[1]])
    sent = len([o for o in env.il.received if o.data[6:12] == env.own_mac])
    drops = await env.read_drop(nm.PORT_IL, 2)
    rx = await env.read_counter(nm.PORT_HOST, nm.CNT_RX)
    assert taken == 4, "host frames taken %d" % taken
    assert rx == taken, "RX of the host %d, frames taken %d" % (rx, taken)
    assert sent + drops == taken, "sent %d and dropped %d of %d frames taken" % (sent, drops, taken)
    assert not pins.ready_low_init, "tready high without init_done: %s" % pins.ready_low_init[:8]
