# ============================================================================
# report_timing.tcl : worst setup paths and the units they cross
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl

if {[info exists ::env(TIMING_STAGE)]} {
  set stage $::env(TIMING_STAGE)
} else {
  set stage 2_floorplan
}
if {[info exists ::env(TIMING_PATHS)]} {
  set path_count $::env(TIMING_PATHS)
} else {
  set path_count 10
}

load_design $stage.odb $stage.sdc

# Before placement the reset tree is a single net of every flop, and buffers
# can only be placed later. An estimate from synthesis therefore resizes the
# cells and leaves the reset release out, which placement times in full.
if {[info exists ::env(TIMING_REPAIR)] && $::env(TIMING_REPAIR)} {
  repair_design
  set_false_path -from [get_cells u_rst_sync/*]
}

# ----------------------------------------------------------------------------
# Unit of a pin
# ----------------------------------------------------------------------------

# Instance names keep the hierarchy. The unit of a pin is its instance path
# less the cell, descending through the slice, core and SISO wrappers.
proc pin_unit {pin_name} {
  set levels [lrange [split $pin_name "/"] 0 end-2]
  if {[llength $levels] == 0} {
    return top
  }
  set unit {}
  foreach level $levels {
    lappend unit $level
    if {![regexp {u_slice$|^u_core$|^u_siso$} $level]} {
      break
    }
  }
  return [join $unit "/"]
}

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------

foreach scene {WC BC} {
  foreach delay {max min} {
    set worst [find_timing_paths -path_delay $delay -scenes $scene -group_path_count 1]
    if {[llength $worst] > 0} {
      puts [format "scene %-3s %-3s worst slack %9.1f ps" $scene $delay \
        [get_property [lindex $worst 0] slack]]
    }
  }
}
report_tns -max -digits 1
report_tns -min -digits 1

# ----------------------------------------------------------------------------
# Worst paths, one per endpoint
# ----------------------------------------------------------------------------

set paths [find_timing_paths -path_delay max -scenes WC -group_path_count $path_count \
  -endpoint_path_count 1 -sort_by_slack]

puts ""
puts [string repeat "-" 100]
puts [format "%3s %9s %6s  %-40s %s" rank slack levels endpoint units]
puts [string repeat "-" 100]
set rank 0
foreach path_end [lrange $paths 0 [expr {$path_count - 1}]] {
  incr rank
  set units {}
  set levels 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    set pin_name [get_full_name $pin]
    set unit [pin_unit $pin_name]
    if {[lindex $units end] ne $unit} {
      lappend units $unit
    }
    incr levels
  }
  set endpoint [get_full_name [get_property $path_end endpoint]]
  puts [format "%3d %9.1f %6d  %-40s %s" $rank [get_property $path_end slack] \
    [expr {$levels / 2}] $endpoint [join $units " > "]]
}
puts [string repeat "-" 100]

# ----------------------------------------------------------------------------
# Worst path per endpoint unit
# ----------------------------------------------------------------------------

set many [find_timing_paths -path_delay max -scenes WC -group_path_count 20000 \
  -endpoint_path_count 1 -sort_by_slack]
set seen [dict create]

puts ""
puts [string repeat "-" 100]
puts [format "%9s %6s  %-40s %s" slack levels "endpoint unit" "start unit"]
puts [string repeat "-" 100]
foreach path_end $many {
  set points [get_property $path_end points]
  set end_unit [pin_unit [get_full_name [get_property $path_end endpoint]]]
  if {[dict exists $seen $end_unit]} {
    continue
  }
  dict set seen $end_unit 1
  set start_unit [pin_unit [get_full_name [get_property [lindex $points 0] pin]]]
  puts [format "%9.1f %6d  %-40s %s" [get_property $path_end slack] \
    [expr {[llength $points] / 2}] $end_unit $start_unit]
}
puts [string repeat "-" 100]

report_checks -path_delay max -scenes WC -group_path_count 3 -endpoint_path_count 1 \
  -fields {slew cap fanout} -digits 1
