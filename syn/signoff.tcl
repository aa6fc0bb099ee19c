# ============================================================================
# signoff.tcl : routed nets and slack per corner after the final report
# ============================================================================

set report_path $::env(REPORTS_DIR)/6_signoff.rpt
set report [open $report_path w]

# ----------------------------------------------------------------------------
# Nets without a routed wire
# ----------------------------------------------------------------------------

set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report [format "%-12s %s" unrouted_nets $unrouted]

# ----------------------------------------------------------------------------
# Worst setup and hold slack per corner
# ----------------------------------------------------------------------------

# A corner without a constrained path is written as none, which the check
# reads as a failure.
foreach corner $::env(CORNERS) {
  foreach {name delay} {setup_ws max hold_ws min} {
    set paths [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1]
    if {[llength $paths] == 0} {
      set slack none
    } else {
      set slack [format "%.1f" [get_property [lindex $paths 0] slack]]
    }
    puts $report [format "%-12s %-4s %s" $name $corner $slack]
  }
}

close $report
