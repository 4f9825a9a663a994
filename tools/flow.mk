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
