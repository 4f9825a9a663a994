# =============================================================================
# floorplan_pre.tcl : floorplan repair times data paths only
# =============================================================================

# The synthesized reset net is one unbuffered net to every register, so the
# floorplan's setup repair (before any buffering) would size cells for it.
# Paths from rst are cut for this step only and restored in floorplan_post.tcl.
set_false_path -from [get_ports rst]
