# =============================================================================
# test_top_queue_writes.py : QUEUE writes while traffic flows
# =============================================================================
import cocotb

import tm_queue_writes as qw
from tm_env import TopEnv


async def start_env(dut, seed):
    env = TopEnv(dut, seed=seed)
    await env.start()
    return env


@cocotb.test()
async def test_reserve_over_full_pool(dut):
    """150 frames of 1,000 bytes fill the pool behind a stopped interlink, then QUEUE of ring B class 0
    is written 0x07FF003C: no frame is taken from the pool, the reservation is kept for ring B and the
    buffer empties once the interlink runs."""
    env = await start_env(dut, 3801)
    await qw.reservation_over_full_pool(env, 150, "reservation_over_full_pool")


# -----------------------------------------------------------------------------
# Random QUEUE writes, one seed per test
# -----------------------------------------------------------------------------
async def random_queue_writes(dut, name):
    env = await start_env(dut, qw.seed_of(name) & 0xFFFF)
    await qw.queue_writes_under_traffic(env, name)


@cocotb.test()
async def test_queue_writes_amber(dut):
    """Random reservations and limits written under traffic on every port (seed amber)."""
    await random_queue_writes(dut, "queue_writes_amber")


@cocotb.test()
async def test_queue_writes_basalt(dut):
    """Random reservations and limits written under traffic on every port (seed basalt)."""
    await random_queue_writes(dut, "queue_writes_basalt")


@cocotb.test()
async def test_queue_writes_cobalt(dut):
    """Random reservations and limits written under traffic on every port (seed cobalt)."""
    await random_queue_writes(dut, "queue_writes_cobalt")


@cocotb.test()
async def test_queue_writes_dolomite(dut):
    """Random reservations and limits written under traffic on every port (seed dolomite)."""
    await random_queue_writes(dut, "queue_writes_dolomite")
