# =============================================================================
# synth.tcl : one build synthesized and timed at the slow corner
# =============================================================================

set top     $env(SYNTH_TOP)
set out     $env(SYNTH_OUT)

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------
# Standard cells come first because the first library sets the time unit (ps).
# The macro libraries are in ns and are read after them.
foreach lib $env(SYNTH_LIBS) {
    read_liberty $lib
}
foreach lib $env(SYNTH_MACRO_LIBS) {
    read_liberty $lib
}
foreach lef $env(SYNTH_LEFS) {
    read_lef $lef
}
set_dont_use $env(SYNTH_DONT_USE)

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
set_thread_count $env(SYNTH_THREADS)

# Registers keep the polarity of the RTL so that equivalence runs can pair them.
set_design_rules -same_polarity

set read_options [list -top $top]
foreach dir $env(SYNTH_INCLUDES) {
    lappend read_options -include $dir
}
foreach define $env(SYNTH_DEFINES) {
    lappend read_options -define $define
}
if {[info exists env(SYNTH_PARAMETERS)]} {
    foreach parameter $env(SYNTH_PARAMETERS) {
        lappend read_options -parameter $parameter
    }
}
read_rtl {*}$read_options {*}$env(SYNTH_SOURCES)

read_sdc $env(SYNTH_SDC)

# -----------------------------------------------------------------------------
# Build and reports
# -----------------------------------------------------------------------------
# inner stages guide the equivalence checker
synthesize -effort $env(SYNTH_EFFORT) -stages $out/stages

report_results              > $out/results.txt
report_checks -path_count 1 > $out/worst_path.txt
report_checks -path_count 30 -format end > $out/endpoints.txt
report_checks -from [all_registers -clock_pins] -path_count 30 -format end > $out/register_endpoints.txt
report_checks -path_count 2000 -slack_max 0 -format end > $out/violations.txt
report_estimate -path_count 4 > $out/estimate.txt
report_cell_usage           > $out/cells.txt
report_memories             > $out/memories.txt
report_check_types          > $out/design_rules.txt

write_netlist $out/$top.v
