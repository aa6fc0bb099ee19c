# ============================================================================
# report_timing.tcl : setup timing per unit, before and after buffering
# ============================================================================

proc env_or {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

set top        $::env(STA_TOP)
set netlists   $::env(STA_NETLISTS)
set libraries  $::env(STA_LIBS)
set sdc_file   $::env(STA_SDC)
set lefs       $::env(STA_LEFS)
set dont_use   [env_or STA_DONT_USE ""]
set path_count [env_or STA_PATHS 10]
set report     [env_or STA_REPORT ""]

# ----------------------------------------------------------------------------
# Read and link
# ----------------------------------------------------------------------------

foreach lef $lefs {
  read_lef $lef
}
foreach library $libraries {
  read_liberty $library
}
# A black box keeps its parameter overrides in the netlist, which OpenSTA
# cannot read, so they are stripped into a copy beside the report.
foreach netlist $netlists {
  set handle [open $netlist r]
  set text [read $handle]
  close $handle
  if {[regsub -all {#\(\n(    \.[^\n]*\n)*  \) } $text {} text] > 0} {
    set netlist [file rootname $report].[file tail $netlist]
    set handle [open $netlist w]
    puts -nonewline $handle $text
    close $handle
  }
  read_verilog $netlist
}

# The design is linked with its hierarchy kept, so every pin can be named by
# the module instance that holds it.
link_design -hier $top
read_sdc $sdc_file

# repair_design must pick its cells from those the flow allows.
if {$dont_use ne ""} {
  set_dont_use $dont_use
}

# The reset tree is only built in layout, so recovery and removal checks and
# the paths that start at the reset synchronizer are left to the layout flow.
set sta_recovery_removal_checks_enabled 0
set reset_sources [get_cells -quiet u_rst_sync/*]
if {[llength $reset_sources] > 0} {
  set_false_path -from $reset_sources
}

# ----------------------------------------------------------------------------
# Unit of a pin
# ----------------------------------------------------------------------------

# Splits a hierarchical name at the dividers that are not escaped.
proc split_path {name} {
  set parts {}
  set part ""
  set escaped 0
  foreach char [split $name ""] {
    if {$escaped} {
      append part $char
      set escaped 0
    } elseif {$char eq "\\"} {
      append part $char
      set escaped 1
    } elseif {$char eq "/"} {
      lappend parts $part
      set part ""
    } else {
      append part $char
    }
  }
  lappend parts $part
  return $parts
}

# The unit of a pin is the module that holds its cell, named by module and
# instance path (alc_acs at u_core/u_siso/u_fwd).
set unit_cache [dict create]
proc pin_unit {pin_name} {
  global unit_cache top
  set levels [lrange [split_path $pin_name] 0 end-2]
  if {[llength $levels] == 0} {
    return "$top (top)"
  }
  set parent [join $levels "/"]
  if {![dict exists $unit_cache $parent]} {
    set module [get_property [get_cells $parent] ref_name]
    set module [lindex [split $module {$}] 0]

    # In the sixteen-core build the linker names each slice module after its
    # instance (alc_slice_g_slice\[4\].u_slice), so the instance path is
    # taken off again.
    set suffix "_$parent"
    set module [string map [list "\\" ""] $module]
    if {[string range $module end-[expr {[string length $suffix] - 1}] end] eq $suffix} {
      set module [string range $module 0 end-[string length $suffix]]
    }
    dict set unit_cache $parent "$module ($parent)"
  }
  return [dict get $unit_cache $parent]
}

proc path_units {points} {
  set units {}
  foreach point $points {
    set unit [pin_unit [get_full_name [get_property $point pin]]]
    if {[lindex $units end] ne $unit} {
      lappend units $unit
    }
  }
  return $units
}

proc unit_module {unit} {
  return [lindex [split $unit] 0]
}

# ----------------------------------------------------------------------------
# Output
# ----------------------------------------------------------------------------

set output {}
if {$report ne ""} {
  set output [open $report w]
}

proc emit {text} {
  global output
  puts $text
  if {$output ne {}} {
    puts $output $text
  }
}

proc rule {} {
  emit [string repeat "-" 110]
}

# ----------------------------------------------------------------------------
# Report of one netlist state
# ----------------------------------------------------------------------------

proc report_stage {stage} {
  global top path_count reset_sources

  set worst [find_timing_paths -path_delay max -group_path_count 1]
  if {[llength $worst] == 0} {
    error "sta: no constrained setup path in $top"
  }
  set worst_slack [get_property [lindex $worst 0] slack]
  set endpoints [find_timing_paths -path_delay max -group_path_count 1000000 \
    -endpoint_path_count 1 -sort_by_slack]

  set failing 0
  set total_negative 0.0
  foreach path_end $endpoints {
    set slack [get_property $path_end slack]
    if {$slack < 0} {
      incr failing
      set total_negative [expr {$total_negative + $slack}]
    }
  }

  emit "summary $stage"
  rule
  emit [format "%-28s %s" design $top]
  emit [format "%-28s %.0f" clock_period_ps [get_property [get_clocks clk_i] period]]
  emit [format "%-28s %.1f" worst_setup_slack_ps $worst_slack]
  emit [format "%-28s %.1f" total_negative_slack_ps $total_negative]
  emit [format "%-28s %d" failing_endpoints $failing]
  emit [format "%-28s %d" timed_endpoints [llength $endpoints]]
  emit [format "%-28s %d" reset_sources_cut [llength $reset_sources]]
  emit [format "%-28s %d" cell_instances [llength [[ord::get_db_block] getInsts]]]
  rule

  emit ""

  # worst paths
  emit "worst paths $stage"
  rule
  emit [format "%4s %9s %6s  %s" rank slack levels "start > end, units crossed"]
  rule
  set rank 0
  foreach path_end [lrange $endpoints 0 [expr {$path_count - 1}]] {
    incr rank
    set points [get_property $path_end points]
    set start [get_full_name [get_property [lindex $points 0] pin]]
    set end [get_full_name [get_property $path_end endpoint]]
    emit [format "%4d %9.1f %6d  %s" $rank [get_property $path_end slack] \
      [expr {[llength $points] / 2}] "$start > $end"]
    emit [format "%22s units: %s" "" [join [path_units $points] " > "]]
  }
  rule

  # slack per unit
  set per_unit [dict create]
  foreach path_end $endpoints {
    set end_unit [pin_unit [get_full_name [get_property $path_end endpoint]]]
    if {[dict exists $per_unit $end_unit]} {
      dict with per_unit $end_unit {
        incr endpoint_count
      }
      continue
    }
    set points [get_property $path_end points]
    set start_unit [pin_unit [get_full_name [get_property [lindex $points 0] pin]]]
    dict set per_unit $end_unit [dict create slack [get_property $path_end slack] \
      start $start_unit endpoint_count 1 crossed [path_units $points]]
  }

  emit ""
  emit "worst slack per endpoint unit $stage"
  rule
  emit [format "%9s %9s  %-56s %s" slack endpoints "endpoint unit" "start unit"]
  rule
  foreach unit [dict keys $per_unit] {
    dict with per_unit $unit {
      emit [format "%9.1f %9d  %-56s %s" $slack $endpoint_count $unit $start]
    }
  }
  rule

  emit ""

  # units of failing paths
  emit "units crossed by the worst path into each failing unit $stage"
  rule
  dict for {unit record} $per_unit {
    if {[dict get $record slack] >= 0} {
      break
    }
    emit [format "%9.1f  %s" [dict get $record slack] [join [dict get $record crossed] " > "]]
  }
  rule

  # slack per module
  set per_module [dict create]
  dict for {unit record} $per_unit {
    set module [unit_module $unit]
    set slack [dict get $record slack]
    if {![dict exists $per_module $module] || $slack < [dict get $per_module $module]} {
      dict set per_module $module $slack
    }
  }

  emit ""
  emit "worst slack per module $stage"
  rule
  emit [format "%-28s %9s" module slack]
  rule
  foreach module [lsort [dict keys $per_module]] {
    emit [format "%-28s %9.1f" $module [dict get $per_module $module]]
  }
  rule
}

# ----------------------------------------------------------------------------
# As synthesized, then buffered
# ----------------------------------------------------------------------------

emit "setup timing of $top at the slow corner, ideal clock, no wire parasitics"
emit "as synthesized: the yosys netlist, high-fanout nets driven by one cell"
emit "after repair_design: buffered and resized for slew, capacitance and fanout"
emit "as placement starts, with no timing repair and no clock change"
emit ""
report_stage "as synthesized"

repair_design
emit ""
report_stage "after repair_design"

if {$output ne {}} {
  close $output
}

report_checks -path_delay max -group_path_count 3 -endpoint_path_count 1 \
  -fields {slew cap fanout} -digits 1
