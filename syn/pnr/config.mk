# =============================================================================
# config.mk : ASAP7 layout settings of every Tourmaline-HSR unit
# =============================================================================

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
# DESIGN_NAME is the unit's top and SYNTH_NETLIST_FILES its synthesized
# netlist, both given on the command line. FLOW_VARIANT names the size.
export PLATFORM             = asap7
export DESIGN_NICKNAME      = $(DESIGN_NAME)
export VERILOG_FILES        = $(SYNTH_NETLIST_FILES)

PNR_DIR                    := $(dir $(lastword $(MAKEFILE_LIST)))
export SDC_FILE             = $(PNR_DIR)constraints.sdc

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
# The fakeram Liberty files hold one corner, so both corners read them.
export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------
# Every macro type the RAM wrappers can choose is loaded, used or not.
MACROS                      = fakeram7_256x256 fakeram7_2048x39 fakeram7_128x64 \
                              fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64 \
                              fakeregfile_32x46

export ADDITIONAL_LEFS      = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS      = $(foreach m,$(MACROS),$(LIB_DIR)/$(m).lib)
export GDS_ALLOW_EMPTY      = fake.*
export MACRO_PLACE_HALO     = 2 2

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------
# The small units have many ports for their area, so their die is sized by
# the pin ring rather than by the cells.
export CORE_UTILIZATION    ?= 40
export PLACE_DENSITY       ?= 0.60
export CORE_MARGIN         ?= 2

SMALL_UNITS                 = tm_axis_tx tm_axis_rx tm_parser tm_phc tm_mac_rx tm_mac_tx \
                              tm_frame_edit tm_tc_edit tm_pdelay
ifneq ($(filter $(SMALL_UNITS),$(DESIGN_NAME)),)
export CORE_UTILIZATION     = 15
export PLACE_DENSITY        = 0.40
endif

ifeq ($(DESIGN_NAME),tm_fwd)
export CORE_UTILIZATION     = 20
export PLACE_DENSITY        = 0.45
endif

# 2,551 ports: at 20 % the pin-side M4 tracks were left with shorts
ifeq ($(DESIGN_NAME),tm_host_regs)
export CORE_UTILIZATION     = 15
export PLACE_DENSITY        = 0.45
endif

# the channels between the top's macros shorted on M4 at 40 %
ifeq ($(DESIGN_NAME),tm_hsr_engine)
export CORE_UTILIZATION     = 30
export PLACE_DENSITY        = 0.50
endif

# -----------------------------------------------------------------------------
# Hooks
# -----------------------------------------------------------------------------
export PRE_FLOORPLAN_TCL    = $(PNR_DIR)floorplan_pre.tcl
export POST_FLOORPLAN_TCL   = $(PNR_DIR)floorplan_post.tcl
export POST_FINAL_REPORT_TCL = $(PNR_DIR)signoff.tcl
