# =============================================================================
# test_top_ncell256.py : 256-cell build at its reset values
# =============================================================================

import cocotb

import node_model as nm
import switch_model as sm
import tm_topframes as tf
from tm_env import TopEnv, report
from tm_fabric import host_sideband
from tm_review import release_interlink, stall_interlink

BUILD_CELLS = 256
GROUP = "01:00:5e:00:00:09"
OTHER_NODE = bytes.fromhex("02CC00000009")
FABRIC_SOURCE = bytes.fromhex("02EE00000009")
STREAM_WAIT = 5000


def split_free(value):
    return value & 0xFFF, value >> 16 & 0xFFF


async def start_env(dut, seed):
    assert sm.NCELL == BUILD_CELLS, "the model is set for %d cells, the suite builds %d" % (sm.NCELL, BUILD_CELLS)
    env = TopEnv(dut, seed=seed)
    await env.start()
    return env


@cocotb.test()
async def test_stream_frames_at_reset_values(dut):
    """With only OWN_MAC and CTRL = 0xF written, a 60-byte interlink frame, a redundant host frame and
    a raw host frame for ring A are taken and sent."""
    env = await start_env(dut, 4800)
    env.il.send(tf.plain_frame(GROUP, FABRIC_SOURCE, 60, 480001))
    env.host.send(tf.plain_frame(GROUP, env.own_mac, 60, 480002), sideband=host_sideband(redundant=True))
    env.host.send(tf.plain_frame(OTHER_NODE, env.own_mac, 60, 480003), sideband=host_sideband(port_mask=0x1))
    try:
        await env.wait_sources(limit=STREAM_WAIT)
    except AssertionError as error:
        ready = {name: int(getattr(dut, name).value) for name in ("s_il_tready", "s_host_tready")}
        raise AssertionError("%s; %s" % (error, ", ".join("%s %d" % item for item in ready.items())))
    board = await env.check("ncell256_streams")
    sent = {egress: len(board.matched(egress)) for egress in (nm.PORT_A, nm.PORT_B)}
    report(env.log, "ncell256_streams", ["256 cells at reset values: %d frames out of ring A, %d out of ring B"
                                     % (sent[nm.PORT_A], sent[nm.PORT_B])])


@cocotb.test()
async def test_buf_free(dut):
    """BUF_FREE of an idle 256-cell block after initialization, and with six 60-byte frames held at
    a stopped interlink."""
    env = await start_env(dut, 4810)
    model = env.model_class()
    idle = await env.read("BUF_FREE")
    wanted = model.read(nm.REG["BUF_FREE"])
    assert idle == wanted, "idle BUF_FREE reads %08X, model %08X" % (idle, wanted)

    stall_interlink(env)
    frames = [tf.plain_frame(GROUP, env.own_mac, 60, 481000 + n) for n in range(6)]
    for frame in frames:
        env.host.send(frame, sideband=host_sideband(port_mask=0x4))
    await env.wait_sources(limit=STREAM_WAIT)
    await env.cycles(200)
    first = await env.read("BUF_FREE")
    held = await env.read("BUF_FREE")
    free = BUILD_CELLS - sum(sm.cells_of(len(frame)) for frame in frames)
    wanted_held = free << 16 | free

    release_interlink(env)
    report(env.log, "ncell256_buf_free", ["BUF_FREE idle %08X (model %08X), six frames held %08X then %08X "
                                      "(model %08X)" % (idle, wanted, first, held, wanted_held)])
    now, fewest = split_free(first)
    assert now == free and fewest <= now, "BUF_FREE reads %08X with six frames held, %d cells free" % (first, free)
    assert held == wanted_held, "BUF_FREE reads %08X on the next read, model %08X" % (held, wanted_held)
    await env.check("ncell256_buf_free")
