# =============================================================================
# test_top_withdraw_ncell256.py : host disable at the grant, 256 cells
# =============================================================================
import cocotb

import node_model as nm
import switch_model as sm
from tm_withdraw import WithdrawBench, sweep

BUILD_CELLS = 256


def bench_for(dut, seed, mode=nm.MODE_DANH):
    assert sm.NCELL == BUILD_CELLS, "the model is set for %d cells, the suite builds %d" % (sm.NCELL, BUILD_CELLS)
    return WithdrawBench(dut, seed, mode=mode)


@cocotb.test()
async def test_host_disable_around_grant(dut):
    """DANH, interlink class-2 limit 30 cells, m_il_tready low, three 1,000-byte raw host frames
    (port_mask 0x7, class 2), the second waiting at its first beat when m_il is released. CTRL 0x7
    is written so that its response lands in every cycle from 12 before to 3 after the cycle in which
    a reference run with the host port on takes the waiting frame. After each placement no host frame
    starts after the response, BUF_FREE returns to 01000100, a stopped interlink admits floor(131 /
    16) = 8 ring frames of 1,000 bytes to OWN_MAC and counts the other two in TAIL_DROP, and the model
    matches every frame and counter."""
    bench = bench_for(dut, 3800)
    await bench.start()
    await sweep(bench, range(-12, 4), "withdraw_danh_ncell256", bench.pool_check)


@cocotb.test()
async def test_danp_interlink_after_disable(dut):
    """The same race in DANP (pool 81 cells) with the response 6 cycles before to 1 cycle after the
    reference take. A 60-byte interlink frame offered afterwards, with the host port still off, is
    taken within 100 cycles and leaves both LANs as the model gives."""
    bench = bench_for(dut, 3810, mode=nm.MODE_DANP)
    await bench.start()
    await sweep(bench, range(-6, 2), "withdraw_danp_ncell256", bench.interlink_check)
