# =============================================================================
# test_host_regs_ncell256.py : register block tests in the 256-cell build
# =============================================================================

import os
import sys

import cocotb

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "host_regs"))

import test_host_regs as base  # noqa: E402


@cocotb.test()
async def test_reset_values_small_buffer(dut):
    """QUEUE and every other register read the reset values of the 256-cell build."""
    await base.check_reset_values(dut)


@cocotb.test()
async def test_buf_free_small_buffer(dut):
    """BUF_FREE fields of the 9-bit free count, each widened to 12 bits."""
    await base.check_buf_free(dut)


@cocotb.test()
async def test_c_header_small_buffer(dut):
    """The header compiled with TM_BUF_CELLS 256 gives that build's reset values."""
    await base.check_c_header(dut)
