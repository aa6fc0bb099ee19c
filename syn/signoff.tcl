# ============================================================================
# signoff.tcl : routed nets, cells and slack per corner
# ============================================================================

set report_path $::env(REPORTS_DIR)/6_signoff.rpt
set report [open $report_path w]
set block [ord::get_db_block]

# ----------------------------------------------------------------------------
# Cells, macros and area
# ----------------------------------------------------------------------------

# Fillers, taps and end caps are left out of the cell count, so the count
# compares with the synthesized netlist.
set physical_only [find_physical_only_masters]
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
set dbu [expr {double([$block getDbUnitsPerMicron])}]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getName] in $physical_only} {
    continue
  }
  set area [expr {[$master getWidth] / $dbu * [$master getHeight] / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {[$core dx] / $dbu * [$core dy] / $dbu}]

puts $report [format "%-14s %d" cells $cells]
puts $report [format "%-14s %d" macros $macros]
puts $report [format "%-14s %.1f" cell_area_um2 $cell_area]
puts $report [format "%-14s %.1f" macro_area_um2 $macro_area]
puts $report [format "%-14s %.1f" core_area_um2 $core_area]
puts $report [format "%-14s %.1f" utilization [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]

# ----------------------------------------------------------------------------
# Nets without a routed wire
# ----------------------------------------------------------------------------

set unrouted 0
foreach net [$block getNets] {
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
puts $report [format "%-14s %d" unrouted_nets $unrouted]

# ----------------------------------------------------------------------------
# Worst setup and hold slack per corner
# ----------------------------------------------------------------------------

# A hold repair margin on the clock pin of alc_siso in the slice layout
# (syn/alc_slice/constraint.sdc) only steers the repair, so it is taken off
# here and the pins of the block are checked with the clock's own
# uncertainty, like every other path.
if {[info exists ::env(ALC_SISO_HOLD_MARGIN)] && $::env(ALC_SISO_HOLD_MARGIN) > 0} {
  set siso_clock_pins [get_pins -quiet -of_objects \
    [get_cells -quiet -hierarchical -filter "ref_name == alc_siso" *] -filter "name == clk_i"]
  if {[llength $siso_clock_pins] > 0} {
    unset_clock_uncertainty -hold $siso_clock_pins
    puts "signoff: hold repair margin at [llength $siso_clock_pins] alc_siso clock pin taken off"
  }
}

# A corner without a constrained path is written as none, which the check
# reads as a failure.
foreach corner $::env(CORNERS) {
  foreach {name delay} {setup_ws max hold_ws min} {
    set paths [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1 \
      -sort_by_slack]
    if {[llength $paths] == 0} {
      set slack none
    } else {
      set slack [format "%.1f" [get_property [lindex $paths 0] slack]]
    }
    puts $report [format "%-14s %-4s %s" $name $corner $slack]
  }
}

close $report

# ----------------------------------------------------------------------------
# Worst paths per corner
# ----------------------------------------------------------------------------

# The ten worst endpoints of each check and the worst path in full are
# saved with the block, because its routed database is not.
set paths_path $::env(REPORTS_DIR)/6_paths.rpt
close [open $paths_path w]
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -path_delay $delay -scenes $corner -group_path_count 10 \
      -endpoint_path_count 1 -sort_by_slack -format end >> $paths_path
    report_checks -path_delay $delay -scenes $corner -group_path_count 1 \
      -sort_by_slack -fields {slew capacitance fanout} >> $paths_path
  }
}
