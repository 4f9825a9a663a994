# =============================================================================
# signoff.tcl : corner slacks and routed nets of the final layout
# =============================================================================

set signoff_file $::env(REPORTS_DIR)/signoff.rpt
set out [open $signoff_file w]

# -----------------------------------------------------------------------------
# Worst setup and hold slack per corner
# -----------------------------------------------------------------------------
proc worst_slack_line { corner delay } {
    set paths [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 -sort_by_slack]
    if { [llength $paths] == 0 } {
        return "none"
    }
    return [format "%.2f" [get_property [lindex $paths 0] slack]]
}

foreach corner $::env(CORNERS) {
    puts $out "slack $corner setup [worst_slack_line $corner max]"
    puts $out "slack $corner hold [worst_slack_line $corner min]"
}

# -----------------------------------------------------------------------------
# Constraint gaps
# -----------------------------------------------------------------------------
# A port without both a minimum and a maximum delay, an untimed endpoint or an
# unclocked register is listed, one line each.
set gaps_file $::env(REPORTS_DIR)/signoff_gaps.txt
file delete -force $gaps_file
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints -no_clock > $gaps_file
set gaps [open $gaps_file r]
while { [gets $gaps line] >= 0 } {
    if { [string trim $line] ne "" } {
        puts $out "gap [string trim $line]"
    }
}
close $gaps

# -----------------------------------------------------------------------------
# Timing exceptions
# -----------------------------------------------------------------------------
# The constraints set none, so any found here leaked from a flow hook.
set sdc_file $::env(REPORTS_DIR)/signoff.sdc
write_sdc -no_timestamp $sdc_file
set sdc [open $sdc_file r]
set exception {^(set_false_path|set_multicycle_path|set_max_delay|set_min_delay|set_disable_timing|set_case_analysis)\M}
set command ""
while { [gets $sdc line] >= 0 } {
    append command [string trim $line]
    if { [string index $command end] eq "\\" } {
        set command "[string range $command 0 end-1] "
        continue
    }
    if { [regexp $exception $command] } {
        puts $out "exception $command"
    }
    set command ""
}
close $sdc

# -----------------------------------------------------------------------------
# Routed nets
# -----------------------------------------------------------------------------
# A signal net with two or more pins counts, and it is routed when it has wire.
set block [ord::get_db_block]
set nets 0
set unrouted 0
foreach net [$block getNets] {
    if { [$net isSpecial] } {
        continue
    }
    set type [$net getSigType]
    if { $type == "POWER" || $type == "GROUND" } {
        continue
    }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if { $pins < 2 } {
        continue
    }
    incr nets
    if { [$net getWire] == "NULL" } {
        incr unrouted
        puts $out "unrouted [$net getName]"
    }
}
puts $out "nets $nets"
puts $out "nets_unrouted $unrouted"

# -----------------------------------------------------------------------------
# Cells and area
# -----------------------------------------------------------------------------
set cells 0
set macros 0
set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if { [$master isFiller] || [$master getType] == "CORE_WELLTAP" } {
        continue
    }
    incr cells
    if { [$master isBlock] } {
        incr macros
    }
    set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $out "cells $cells"
puts $out "macros $macros"
puts $out [format "area %.1f" $area]
puts $out [format "core_area %.1f" $core_area]
puts $out [format "utilization %.1f" [expr {100.0 * $area / $core_area}]]
puts $out "end"
close $out
