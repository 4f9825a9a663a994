# =============================================================================
# test_top_withdraw.py : host disable at the grant, reserved pool
# =============================================================================
import cocotb

import node_model as nm
import switch_model as sm
from tm_withdraw import RESET_POOL, WithdrawBench, sweep

# pool left by the class-7 reservation of the host egress, that of the 256-cell build
CUT_POOL = 131


@cocotb.test()
async def test_host_disable_around_grant_reserved_pool(dut):
    """DANH with the class-7 reservation of the host egress raised so that the shared pool holds 131
    cells, then the race of the 256-cell suite with the response of CTRL 0x7 placed 10 cycles before,
    and 6 before to 1 after, the reference take. After each placement a stopped interlink admits 8
    ring frames of 1,000 bytes to OWN_MAC, BUF_FREE returns to 08000800 and the model matches."""
    reserve = sm.top_reserve() + RESET_POOL[sm.NCELL][0] - CUT_POOL
    bench = WithdrawBench(dut, 3900, queues=[(nm.PORT_HOST, 7, reserve, 2047)])
    await bench.start()
    await sweep(bench, (-10, -6, -5, -4, -3, -2, -1, 0, 1), "withdraw_reserved_pool", bench.pool_check)
