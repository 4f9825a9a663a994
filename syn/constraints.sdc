# =============================================================================
# constraints.sdc : clock and port timing of the top and its units
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
# 312.5 MHz, the 32-bit XGMII word rate of a 10GBASE-R port. Units are ps.
set clock_period 3200
create_clock -name clk -period $clock_period [get_ports clk]
set_input_transition 30 [get_ports clk]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------
# The ports of tm_hsr_engine are the chip's ports. The PCS, the switch fabric
# and the host bus are synchronous neighbours on the same clock, and each
# side of such a port gets 40 % of the period, with 20 % kept for skew and
# the flop overheads between them. The reserve is charged to the port delays,
# so the top keeps exactly its 40 % at every port and register-to-register
# paths keep the whole period. The minimum delays are 0 because the
# neighbours launch and capture on the same edge.
#
# A unit synthesized alone faces sibling units, and its port paths are timed
# flat in the top, where the chip-level rule above is enforced. Its ports are
# held to 40 % per side instead, so a path straight through the unit (a
# ready handed back as a ready) keeps 20 % of the period rather than none.
if {![info exists ::env(DESIGN_NAME)]} {
    error "constraints.sdc: DESIGN_NAME is not set"
}
if {$::env(DESIGN_NAME) eq "tm_hsr_engine"} {
    set port_delay_share 0.6
} else {
    set port_delay_share 0.4
}
set input_max  [expr {$port_delay_share * $clock_period}]
set input_min  0
set output_max [expr {$port_delay_share * $clock_period}]
set output_min 0

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]

# rst, pps_in and event_in are timed like any data input: rst is
# synchronous, and the timing inputs enter through synchronizers
set_input_delay  -clock clk -max $input_max  $data_inputs
set_input_delay  -clock clk -min $input_min  $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# -----------------------------------------------------------------------------
# Port electrical environment
# -----------------------------------------------------------------------------
# Every input is driven by an X2 buffer whose own input slews at 30 ps. An
# output drives about 100 um of chip-level wire (0.17 fF/um) and one buffer.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y \
    -input_transition_rise 30 -input_transition_fall 30 $data_inputs
set_load 18 [all_outputs]
