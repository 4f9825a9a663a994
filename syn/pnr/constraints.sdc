# =============================================================================
# constraints.sdc : layout clock and port timing of every unit
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
# 312.5 MHz in ps, the XGMII word rate of a 10GBASE-R port
set clock_period 3200
create_clock -name clk -period $clock_period [get_ports clk]
set_input_transition 30 [get_ports clk]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------
# The ports of tm_hsr_engine are the chip's ports, and every neighbour runs
# on the same clock. Each side of such a port gets 40 % of the period at the
# slow corner and 20 % is kept for skew and the flop overheads between them.
# The reserve is charged to the maximum port delays, so the top keeps exactly
# its 40 % at every port and register-to-register paths keep the whole period.
#
# A unit laid out alone faces sibling units, and its port paths are timed
# flat in the full-size top's synthesis and in the 512-cell top layout, where
# the chip-level rule above is enforced. Its ports are held to 40 % per side
# instead, so a path straight through the unit keeps 20 % of the period.
if {![info exists ::env(DESIGN_NAME)]} {
    error "constraints.sdc: DESIGN_NAME is not set"
}
if {$::env(DESIGN_NAME) eq "tm_hsr_engine"} {
    set port_delay_share 0.6
} else {
    set port_delay_share 0.4
}
set input_max  [expr {$port_delay_share * $clock_period}]
set output_max [expr {$port_delay_share * $clock_period}]

# Every neighbour is a register on the chip clock tree, balanced with this
# unit's own registers, so a port changes no earlier than a register's clock
# arrival plus 20 ps (below a flop's clock-to-output delay, above its hold
# time), and an output holds its value that long. The minimum delays are
# taken from the clock pin of one flip-flop so that they follow the tree of
# each unit. A single figure did not fit every unit: at the fast corner the
# tree is 35 ps deep in tm_axis_tx and 280 ps in the 512-cell switch.
set port_hold 20
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]

set tree_reference ""
foreach pin [all_registers -edge_triggered -clock_pins] {
    if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
        set tree_reference $pin
        break
    }
}
if {$tree_reference eq ""} {
    error "constraints.sdc: no flip-flop to take the clock arrival from"
}

# rst is synchronous and is timed as data
set_input_delay  -clock clk -max $input_max  $data_inputs
set_input_delay  -clock clk -min $port_hold  -reference_pin $tree_reference $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min [expr {-$port_hold}] -reference_pin $tree_reference [all_outputs]

# -----------------------------------------------------------------------------
# Port electrical environment
# -----------------------------------------------------------------------------
# Every input is driven by an X2 buffer whose own input slews at 30 ps. An
# output drives about 100 um of chip-level wire (0.17 fF/um) and one buffer.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y \
    -input_transition_rise 30 -input_transition_fall 30 $data_inputs
set_load 18 [all_outputs]
