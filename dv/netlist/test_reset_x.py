# =============================================================================
# test_reset_x.py : control outputs known after reset, from an unknown start
# =============================================================================

import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

CLOCK_NS = 3.2
RESET_CYCLES = int(os.environ.get("TM_RESET_CYCLES", "8"))
WATCH_CYCLES = 256
XGMII_IDLE = 0x07070707

CONTROL_OUTPUTS = (
    "xgmii_a_txc",
    "xgmii_b_txc",
    "s_il_tready",
    "m_il_tvalid",
    "s_host_tready",
    "m_host_tvalid",
    "s_axil_awready",
    "s_axil_wready",
    "s_axil_bvalid",
    "s_axil_arready",
    "s_axil_rvalid",
    "irq",
    "pps_out",
)

IDLE_INPUTS = {
    "xgmii_a_rxd": XGMII_IDLE,
    "xgmii_a_rxc": 0xF,
    "xgmii_b_rxd": XGMII_IDLE,
    "xgmii_b_rxc": 0xF,
    "s_il_tdata": 0,
    "s_il_tkeep": 0,
    "s_il_tlast": 0,
    "s_il_tuser": 0,
    "s_il_tvalid": 0,
    "m_il_tready": 1,
    "s_host_tdata": 0,
    "s_host_tkeep": 0,
    "s_host_tlast": 0,
    "s_host_tuser": 0,
    "s_host_tvalid": 0,
    "m_host_tready": 1,
    "s_axil_awaddr": 0,
    "s_axil_awvalid": 0,
    "s_axil_wdata": 0,
    "s_axil_wstrb": 0,
    "s_axil_wvalid": 0,
    "s_axil_bready": 1,
    "s_axil_araddr": 0,
    "s_axil_arvalid": 0,
    "s_axil_rready": 1,
    "pps_in": 0,
    "event_in": 0,
}


def unknown(handle):
    return not handle.value.is_resolvable


@cocotb.test()
async def test_control_outputs_known_after_reset(dut):
    """Every control output is 0 or 1 from the first cycle after reset, with idle inputs."""
    # TM_RESET_CYCLES=0 leaves reset off, which must fail
    dut.rst.value = 1 if RESET_CYCLES else 0
    for name, value in IDLE_INPUTS.items():
        getattr(dut, name).value = value
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())

    await ClockCycles(dut.clk, RESET_CYCLES)
    await FallingEdge(dut.clk)
    dut.rst.value = 0

    # registered outputs settle at the first edge after reset ends
    first_unknown = {}
    for cycle in range(WATCH_CYCLES):
        await RisingEdge(dut.clk)
        await ReadOnly()
        for name in CONTROL_OUTPUTS:
            if name not in first_unknown and unknown(getattr(dut, name)):
                first_unknown[name] = (cycle, str(getattr(dut, name).value))

    data_unknown = [name for name in ("xgmii_a_txd", "xgmii_b_txd", "m_il_tdata", "m_host_tdata", "s_axil_rdata")
                    if unknown(getattr(dut, name))]
    if data_unknown:
        dut._log.info("data outputs still unknown (not a control output): %s", ", ".join(data_unknown))

    for name, (cycle, value) in sorted(first_unknown.items()):
        dut._log.error("%s unknown at cycle %d after reset: %s", name, cycle, value)
    assert not first_unknown, "control outputs unknown after reset: %s" % ", ".join(sorted(first_unknown))
