# ============================================================================
# report_timing.tcl : setup and hold per unit, before and after buffering
# ============================================================================

proc env_or {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

set top          $::env(STA_TOP)
set netlists     $::env(STA_NETLISTS)
set wc_libraries $::env(STA_LIBS)
set bc_libraries $::env(STA_BC_LIBS)
set sdc_file     $::env(STA_SDC)
set lefs         $::env(STA_LEFS)
set dont_use     [env_or STA_DONT_USE ""]
set path_count   [env_or STA_PATHS 10]
set report       [env_or STA_REPORT ""]

# Setup at the slow corner, hold at both
set checks {
  setup max WC
  hold  min BC
  hold  min WC
}

# ----------------------------------------------------------------------------
# Read and link
# ----------------------------------------------------------------------------

foreach lef $lefs {
  read_lef $lef
}
if {$wc_libraries eq "" || $bc_libraries eq ""} {
  error "sta: the libraries of a corner are missing"
}
define_corners WC BC
foreach library $wc_libraries {
  read_liberty -corner WC $library
}
foreach library $bc_libraries {
  read_liberty -corner BC $library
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
# The synchronizer sits in alc_shared, or at the top of an alc_shared netlist.
set reset_sources [get_cells -quiet {u_shared/u_rst_sync/* u_rst_sync/*}]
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
# instance path (alc_acs at u_core/u_siso/u_fwd). A port of the top is its
# own unit, so that port paths stay visible in every table.
set unit_cache [dict create]
proc pin_unit {pin_name} {
  global unit_cache top
  set parts [split_path $pin_name]
  if {[llength $parts] == 1} {
    return "ports ($top)"
  }
  set levels [lrange $parts 0 end-2]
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
# Paths and slack
# ----------------------------------------------------------------------------

proc path_start {path_end} {
  return [get_full_name [get_property [lindex [get_property $path_end points] 0] pin]]
}

proc path_end_pin {path_end} {
  return [get_full_name [get_property $path_end endpoint]]
}

# The worst path of every endpoint of one check, worst first, over every
# path group. Each call of find_timing_paths frees the paths of the call
# before, so everything the report needs is copied out here.
proc check_results {delay corner} {
  global path_count
  set paths [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1000000 \
    -endpoint_path_count 1 -sort_by_slack]
  set slacks {}
  set groups [dict create]
  set worst_paths {}
  set per_unit [dict create]
  foreach path_end $paths {
    set slack [get_property $path_end slack]
    set group [get_name [get_property $path_end endpoint_clock]]
    lappend slacks $slack
    if {![dict exists $groups $group]} {
      dict set groups $group $slack
    }

    set end [path_end_pin $path_end]
    set end_unit [pin_unit $end]
    set known [dict exists $per_unit $end_unit]
    if {$known} {
      dict set per_unit $end_unit endpoint_count \
        [expr {[dict get $per_unit $end_unit endpoint_count] + 1}]
      if {[llength $worst_paths] >= $path_count} {
        continue
      }
    }

    set points [get_property $path_end points]
    set start [path_start $path_end]
    set crossed [path_units $points]
    if {[llength $worst_paths] < $path_count} {
      lappend worst_paths [list $slack [expr {([llength $points] - 2) / 2}] $group \
        "$start > $end" $crossed]
    }
    if {!$known} {
      dict set per_unit $end_unit [dict create slack $slack start [pin_unit $start] \
        endpoint_count 1 crossed $crossed]
    }
  }
  return [dict create slacks $slacks groups $groups worst_paths $worst_paths per_unit $per_unit]
}

proc slack_text {slack} {
  if {$slack eq ""} {
    return none
  }
  return [format "%.1f" $slack]
}

proc module_worst {per_unit} {
  set per_module [dict create]
  dict for {unit record} $per_unit {
    set module [unit_module $unit]
    set slack [dict get $record slack]
    if {![dict exists $per_module $module] || $slack < [dict get $per_module $module]} {
      dict set per_module $module $slack
    }
  }
  return $per_module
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

proc emit_paths {title worst_paths} {
  emit $title
  rule
  emit [format "%4s %9s %6s %-8s  %s" rank slack levels group "start > end, units crossed"]
  rule
  set rank 0
  foreach record $worst_paths {
    lassign $record slack levels group ends crossed
    incr rank
    emit [format "%4d %9.1f %6d %-8s  %s" $rank $slack $levels $group $ends]
    emit [format "%31s units: %s" "" [join $crossed " > "]]
  }
  rule
}

# ----------------------------------------------------------------------------
# Report of one netlist state
# ----------------------------------------------------------------------------

proc report_stage {stage} {
  global top checks reset_sources

  set results [dict create]
  foreach {check delay corner} $checks {
    set result [check_results $delay $corner]
    if {[llength [dict get $result slacks]] == 0} {
      error "sta: no constrained $check path at $corner in $top"
    }
    dict set results "$check $corner" $result
  }

  # Input paths are grouped under the capturing clock clk_i, so they get a
  # row of their own from the launching virtual clock.
  set launched {}
  foreach {check delay corner} $checks {
    set paths [find_timing_paths -path_delay $delay -scenes $corner -from [get_clocks clk_in] \
      -group_path_count 1 -sort_by_slack]
    lappend launched [slack_text [expr {[llength $paths] ? [get_property [lindex $paths 0] slack] : ""}]]
  }

  # summary
  emit "summary $stage"
  rule
  emit [format "%-34s %s" design $top]
  emit [format "%-34s %.0f" clock_period_ps [get_property [get_clocks clk_i] period]]
  foreach {check delay corner} $checks {
    set tag [expr {$check eq "setup" ? "" : "_[string tolower $corner]"}]
    set slacks [dict get $results "$check $corner" slacks]
    set failing 0
    set total_negative 0.0
    foreach slack $slacks {
      if {$slack >= 0} {
        break
      }
      incr failing
      set total_negative [expr {$total_negative + $slack}]
    }
    emit [format "%-34s %.1f" worst_${check}_slack${tag}_ps [lindex $slacks 0]]
    emit [format "%-34s %.1f" total_negative_${check}_slack${tag}_ps $total_negative]
    emit [format "%-34s %d" failing_${check}_endpoints${tag} $failing]
  }
  emit [format "%-34s %d" timed_endpoints [llength [dict get $results "setup WC" slacks]]]
  emit [format "%-34s %d" reset_sources_cut [llength $reset_sources]]
  emit [format "%-34s %d" cell_instances [llength [[ord::get_db_block] getInsts]]]
  rule

  # slack per path group
  set groups {}
  foreach clock [get_clocks *] {
    lappend groups [get_name $clock]
  }
  dict for {key result} $results {
    lappend groups {*}[dict keys [dict get $result groups]]
  }
  emit ""
  emit "worst slack per path group $stage"
  rule
  emit [format "%-28s %12s %12s %12s" paths "setup WC" "hold BC" "hold WC"]
  rule
  foreach group [lsort -unique $groups] {
    set row {}
    dict for {key result} $results {
      set worst [expr {[dict exists $result groups $group] ? [dict get $result groups $group] : ""}]
      lappend row [slack_text $worst]
    }
    emit [format "%-28s %12s %12s %12s" "captured by $group" {*}$row]
  }
  emit [format "%-28s %12s %12s %12s" "launched by clk_in" {*}$launched]
  rule

  emit ""
  emit_paths "worst paths $stage" [dict get $results "setup WC" worst_paths]
  emit ""
  emit_paths "worst hold paths at BC $stage" [dict get $results "hold BC" worst_paths]
  emit ""
  emit_paths "worst hold paths at WC $stage" [dict get $results "hold WC" worst_paths]

  # setup per unit
  set per_unit [dict get $results "setup WC" per_unit]
  emit ""
  emit "worst slack per endpoint unit $stage"
  rule
  emit [format "%9s %9s  %-56s %s" slack endpoints "endpoint unit" "start unit"]
  rule
  dict for {unit record} $per_unit {
    emit [format "%9.1f %9d  %-56s %s" [dict get $record slack] \
      [dict get $record endpoint_count] $unit [dict get $record start]]
  }
  rule

  emit ""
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
  set setup_modules [module_worst $per_unit]
  emit ""
  emit "worst slack per module $stage"
  rule
  emit [format "%-28s %9s" module slack]
  rule
  foreach module [lsort [dict keys $setup_modules]] {
    emit [format "%-28s %9.1f" $module [dict get $setup_modules $module]]
  }
  rule

  set bc_modules [module_worst [dict get $results "hold BC" per_unit]]
  set wc_modules [module_worst [dict get $results "hold WC" per_unit]]
  emit ""
  emit "worst hold slack per module $stage"
  rule
  emit [format "%-28s %9s %9s" module BC WC]
  rule
  foreach module [lsort [dict keys [dict merge $bc_modules $wc_modules]]] {
    set bc [expr {[dict exists $bc_modules $module] ? [dict get $bc_modules $module] : ""}]
    set wc [expr {[dict exists $wc_modules $module] ? [dict get $wc_modules $module] : ""}]
    emit [format "%-28s %9s %9s" $module [slack_text $bc] [slack_text $wc]]
  }
  rule
}

# ----------------------------------------------------------------------------
# As synthesized, then buffered
# ----------------------------------------------------------------------------

emit "setup timing of $top at the slow corner (WC) and hold timing at the fast"
emit "(BC) and slow corners, ideal clock, no wire parasitics"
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

report_checks -path_delay max -scenes WC -group_path_count 3 -endpoint_path_count 1 \
  -fields {slew cap fanout} -digits 1
report_checks -path_delay min -scenes BC -group_path_count 3 -endpoint_path_count 1 \
  -fields {slew cap fanout} -digits 1
