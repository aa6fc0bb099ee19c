# ============================================================================
# cts_hold.tcl : slice repair after the clock tree, HB cells for hold
# ============================================================================

set hold_cells [get_lib_cells */HB*xp67_ASAP7_75t_R]

repair_timing_helper -setup

# Hold with the HB cells first, then BUFx2 on the paths whose setup slack
# is too small for an HB cell
unset_dont_use $hold_cells
repair_timing_helper -hold
set_dont_use $hold_cells

repair_timing_helper -hold

detailed_placement
check_placement -verbose
