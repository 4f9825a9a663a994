# =============================================================================
# macro_place_post.tcl : register file pins toward the core, wide halo
# =============================================================================

# The fakeregfile macros have every signal pin on M4 along one long edge, the
# left one as drawn (212 pins on 33.6 um in fakeregfile_128x64). With cells
# up to 2 um from that edge the router left shorts around it, so each such
# macro is turned to face its pins to the core centre, and cells are kept
# clear of a wide band in front of the pins.

# -----------------------------------------------------------------------------
# Pin side of a placed macro
# -----------------------------------------------------------------------------
# R0 and MX keep the pin edge on the left, MY and R180 put it on the right.
proc pins_on_left { orient } {
    return [expr {$orient eq "R0" || $orient eq "MX"}]
}

proc mirrored_orient { orient } {
    return [dict get {R0 MY MY R0 MX R180 R180 MX} $orient]
}

# -----------------------------------------------------------------------------
# Turn and keep clear
# -----------------------------------------------------------------------------
proc keep_register_file_pins_clear { pin_halo_width pin_halo_extend } {
    set block [ord::get_db_block]
    set core [$block getCoreArea]
    set core_center_x [expr {([$core xMin] + [$core xMax]) / 2}]
    set halo_dbu [ord::microns_to_dbu $pin_halo_width]
    set extend_dbu [ord::microns_to_dbu $pin_halo_extend]

    set turned 0
    foreach inst [$block getInsts] {
        set master [$inst getMaster]
        if { ![$master isBlock] || ![string match fakeregfile_* [$master getName]] } {
            continue
        }
        set orient [$inst getOrient]
        if { [lsearch -exact {R0 MX MY R180} $orient] < 0 } {
            error "macro_place_post.tcl: [$inst getName] placed as $orient, pins not on a vertical edge"
        }

        set box [$inst getBBox]
        set x_min [$box xMin]
        set y_min [$box yMin]
        set x_max [$box xMax]
        set y_max [$box yMax]
        set want_left [expr {($x_min + $x_max) / 2 > $core_center_x}]

        # mirror in place, so the outline and the neighbours stay as placed
        if { [pins_on_left $orient] != $want_left } {
            $inst setPlacementStatus PLACED
            $inst setOrient [mirrored_orient $orient]
            $inst setLocation $x_min $y_min
            set box [$inst getBBox]
            if { [$box xMin] != $x_min || [$box yMin] != $y_min } {
                error "macro_place_post.tcl: [$inst getName] moved while mirrored"
            }
            incr turned
        }
        $inst setPlacementStatus FIRM

        if { $want_left } {
            set band_x_min [expr {max($x_min - $halo_dbu, [$core xMin])}]
            set band_x_max $x_min
        } else {
            set band_x_min $x_max
            set band_x_max [expr {min($x_max + $halo_dbu, [$core xMax])}]
        }
        set band_y_min [expr {max($y_min - $extend_dbu, [$core yMin])}]
        set band_y_max [expr {min($y_max + $extend_dbu, [$core yMax])}]
        odb::dbBlockage_create $block $band_x_min $band_y_min $band_x_max $band_y_max

        puts [format "macro_place_post: %s %s, pins %s, %.1f um kept clear" [$inst getName] \
            [$inst getOrient] [expr {$want_left ? "left" : "right"}] $pin_halo_width]
    }
    puts "macro_place_post: $turned register file macros mirrored"
}

# 10 um in front of the pins, reaching 5 um past each end of the edge
keep_register_file_pins_clear 10.0 5.0
