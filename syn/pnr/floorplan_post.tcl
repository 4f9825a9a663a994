# =============================================================================
# floorplan_post.tcl : reset paths timed again after the floorplan
# =============================================================================

unset_path_exceptions -from [get_ports rst]
