# =============================================================================
# test_top_ncell256_queue.py : QUEUE write over a full 256-cell pool
# =============================================================================
import cocotb

import switch_model as sm
import tm_queue_writes as qw
from tm_env import TopEnv

BUILD_CELLS = 256


@cocotb.test()
async def test_reserve_over_full_pool(dut):
    """30 frames of 1,000 bytes fill the 131-cell pool behind a stopped interlink, then QUEUE of ring B
    class 0 is written 0x07FF003C: no frame is taken from the pool and the buffer empties once the
    interlink runs."""
    assert sm.NCELL == BUILD_CELLS, "the model is set for %d cells, the suite builds %d" % (sm.NCELL, BUILD_CELLS)
    env = TopEnv(dut, seed=3802)
    await env.start()
    await qw.reservation_over_full_pool(env, 30, "ncell256_reservation_over_full_pool")
