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
# period at the slow corner. For hold an input is taken to change right at
# the edge (the neighbour's fastest register with no logic behind it), and
# an output must stay stable for 20 ps after the edge, which covers the hold
# time of a receiving register at the fast corner.
set input_max  [expr {0.4 * $clock_period}]
set input_min  0
set output_max [expr {0.4 * $clock_period}]
set output_min -20

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]

# rst is synchronous and is timed as data
set_input_delay  -clock clk -max $input_max  $data_inputs
set_input_delay  -clock clk -min $input_min  $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]
