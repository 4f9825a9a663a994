# =============================================================================
# flow.mk : team tool commands used by the Makefile
# =============================================================================

SIM_CMD      ?= poppy
SYNTH_CMD    ?= gatesyn

# cocotb suite on the simulator: SUITE_DIR BUILD_DIR SEED
COCOTB_RUN   := bash tools/cocotb_sim.sh

# plain SystemVerilog testbench on the simulator: FILELIST TOP BUILD_DIR SEED
SV_RUN       := bash tools/sv_sim.sh

# structural checks: no latch, loop, undriven or multiply driven net
ELAB_RUN     := bash tools/elab.sh

# slow-corner synthesis: unit FILELIST TOP OUT_DIR, or all OUT_DIR TOP..
SYNTH_RUN    := bash tools/synth.sh

# layout on the ORFS flow: UNIT OUT_DIR [VARIANT [PARAMETER=VALUE..]]
PNR_RUN      := bash tools/pnr.sh

# routed netlist against its RTL: UNIT PNR_DIR [VARIANT]
EQUIV_NETLIST_RUN := bash tools/equiv_netlist.sh

# cocotb tests on a gate netlist: NETLIST TOP TEST_DIR MODULE OUT_DIR [SEED]
NETLIST_SIM_RUN := bash tools/netlist_sim.sh
