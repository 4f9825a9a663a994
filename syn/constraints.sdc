# =============================================================================
# constraints.sdc : clock and port timing of tm_hsr_engine
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
# 312.5 MHz, the 32-bit XGMII word rate of a 10GBASE-R port. Units are ps.
set clock_period 3200
create_clock -name clk -period $clock_period [get_ports clk]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------
# The PCS, the switch fabric and the host bus are synchronous neighbours on
# the same clock. Each side of a port gets 40 % of the period for its own
# logic and wiring, which leaves 20 % for skew and the flop overheads. The
# minimum delays are 0 because the neighbours launch and capture on the same
# edge, so hold is checked against an input that changes right after it.
set input_max  [expr {0.4 * $clock_period}]
set input_min  0
set output_max [expr {0.4 * $clock_period}]
set output_min 0

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]

# rst, pps_in and event_in are timed like any data input: rst is
# synchronous, and the timing inputs enter through synchronizers
set_input_delay  -clock clk -max $input_max  $data_inputs
set_input_delay  -clock clk -min $input_min  $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]
