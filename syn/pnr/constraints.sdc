# =============================================================================
# constraints.sdc : layout clock and port timing of every unit
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
# 312.5 MHz in ps, the XGMII word rate of a 10GBASE-R port
set clock_period 3200
create_clock -name clk -period $clock_period [get_ports clk]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------
# Every neighbour runs on the same clock. Each side of a port gets 40 % of the
# period at the slow corner.
set input_max  [expr {0.4 * $clock_period}]
set output_max [expr {0.4 * $clock_period}]

# Every neighbour is a register on the chip clock tree, whose insertion delay
# at the fast corner is at least 190 ps (the top with every unit on one tree
# shows 196 ps at its earliest sink). A port therefore changes no earlier than
# that latency plus 20 ps, less than a flop's clock-to-output delay and more
# than its hold time, and an output must hold its value until then.
set tree_latency_min 190
set port_hold        [expr {$tree_latency_min + 20}]
set input_min        $port_hold
set output_min       [expr {-$port_hold}]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]

# rst is synchronous and is timed as data
set_input_delay  -clock clk -max $input_max  $data_inputs
set_input_delay  -clock clk -min $input_min  $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]
