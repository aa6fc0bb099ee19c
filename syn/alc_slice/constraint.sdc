# ============================================================================
# constraint.sdc : alc_slice layout, hold repair margin at alc_siso
# ============================================================================

source $::env(ALC_COMMON_SDC)

# ----------------------------------------------------------------------------
# Hold repair margin at the alc_siso block
# ----------------------------------------------------------------------------

# The hardened alc_siso asks up to 116.2 ps of hold at its input pins in its
# BC timing model, and the paths into them from the alc_core_ctrl registers
# are short. The flow repairs hold on estimated parasitics, and the routed
# ones of these paths came out a few ps faster, so the slice missed hold
# there at BC after a repair aimed at zero. A margin for every path (the
# flow's HOLD_SLACK_MARGIN) adds buffers on thousands of paths that do not
# need them and made the miss worse, so the margin is a hold uncertainty on
# the clock pin of the alc_siso instance alone, which only the checks at
# its pins see. It is a repair margin: syn/signoff.tcl puts the uncertainty
# of the clock back on this pin before it times the block, so signoff
# checks the same constraint as every other path.
set siso_hold_margin [expr {[info exists ::env(ALC_SISO_HOLD_MARGIN)] ? $::env(ALC_SISO_HOLD_MARGIN) : 0}]
set siso_clock_pins [get_pins -quiet -of_objects \
  [get_cells -quiet -hierarchical -filter "ref_name == alc_siso" *] -filter "name == clk_i"]
if {[llength $siso_clock_pins] > 0 && $siso_hold_margin > 0} {
  set_clock_uncertainty -hold [expr {10 + $siso_hold_margin}] $siso_clock_pins
}
