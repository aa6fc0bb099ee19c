# ============================================================================
# synth.tcl : generic Yosys synthesis with per-unit cell counts
# ============================================================================

yosys -import

set build_file $::env(BUILD_FILE)
if {[info exists ::env(SYNTH_OUT)]} {
  set out_dir $::env(SYNTH_OUT)
} else {
  set out_dir build/synth
}
file mkdir $out_dir

# ----------------------------------------------------------------------------
# Statistics helpers
# ----------------------------------------------------------------------------

# Reads the module records of a "stat -json" report. Each record holds the
# own cell count, the memory bits and the submodule instances.
proc read_stat {path} {
  set records [dict create]
  set module ""
  set in_types 0
  set handle [open $path r]
  while {[gets $handle line] >= 0} {
    if {[regexp {^      "\\\\(.+)": \{$} $line -> name]} {
      set module $name
      dict set records $module [dict create cells 0 bits 0 children {}]
      set in_types 0
    } elseif {$module eq ""} {
      continue
    } elseif {[regexp {"num_cells":\s+([0-9]+)} $line -> count]} {
      dict set records $module cells $count
    } elseif {[regexp {"num_memory_bits":\s+([0-9]+)} $line -> count]} {
      dict set records $module bits $count
    } elseif {[regexp {"num_cells_by_type"} $line]} {
      set in_types 1
    } elseif {$in_types && [regexp {^\s+\}} $line]} {
      set in_types 0
    } elseif {$in_types && [regexp {^\s+"([^$"][^"]*)":\s+([0-9]+)} $line -> child count]} {
      dict with records $module {
        lappend children $child $count
      }
    } elseif {[regexp {^   \},?$} $line]} {
      set module ""
    }
  }
  close $handle
  return $records
}

proc base_name {module} {
  return [lindex [split $module {$}] 0]
}

proc hier_cells {records module} {
  if {![dict exists $records $module]} {
    return 0
  }
  set total [dict get $records $module cells]
  foreach {child count} [dict get $records $module children] {
    incr total [expr {$count * [hier_cells $records $child]}]
  }
  return $total
}

proc emit {text} {
  global table
  puts $text
  puts $table $text
}

proc rule {} {
  emit [string repeat "-" 72]
}

# ----------------------------------------------------------------------------
# Read and elaborate
# ----------------------------------------------------------------------------

read_slang --top alc_top -F $build_file -D SYNTHESIS --keep-hierarchy
hierarchy -check -top alc_top

# ----------------------------------------------------------------------------
# Memory bits, then RAM wrappers as black boxes
# ----------------------------------------------------------------------------

tee -q -o $out_dir/memories.json stat -json alc_ram_*
set memories [read_stat $out_dir/memories.json]
blackbox alc_ram_*

# ----------------------------------------------------------------------------
# Generic synthesis, hierarchy kept
# ----------------------------------------------------------------------------

synth -top alc_top
opt_clean -purge
tee -q -o $out_dir/cells.json stat -json
tee -q -o $out_dir/cells.txt stat

# ----------------------------------------------------------------------------
# Cell table per unit
# ----------------------------------------------------------------------------

set table [open $out_dir/units.txt w]
set records [read_stat $out_dir/cells.json]
set units [dict create]
dict for {module record} $records {
  set unit [base_name $module]
  if {[string match "alc_ram_*" $unit]} {
    continue
  }
  set own [dict get $record cells]
  set hier [hier_cells $records $module]
  if {[dict exists $units $unit]} {
    dict with units $unit {
      incr count
      incr own_total $own
      incr hier_total $hier
    }
  } else {
    dict set units $unit [dict create count 1 own_total $own hier_total $hier]
  }
}

emit ""
rule
emit [format "%-16s %9s %12s %12s %12s" unit instances own/inst hier/inst hier_total]
rule
foreach unit [lsort [dict keys $units]] {
  dict with units $unit {
    emit [format "%-16s %9d %12d %12d %12d" $unit $count \
      [expr {$own_total / $count}] [expr {$hier_total / $count}] $hier_total]
  }
}
rule

# ----------------------------------------------------------------------------
# Memory table per wrapper shape
# ----------------------------------------------------------------------------

set shapes [dict create]
dict for {module record} $memories {
  set key "[base_name $module] [dict get $record bits]"
  dict incr shapes $key
}

set total_bits 0
emit ""
rule
emit [format "%-16s %12s %9s %14s" wrapper bits/inst instances bits_total]
rule
foreach key [lsort [dict keys $shapes]] {
  lassign [split $key] wrapper bits
  set count [dict get $shapes $key]
  incr total_bits [expr {$bits * $count}]
  emit [format "%-16s %12d %9d %14d" $wrapper $bits $count [expr {$bits * $count}]]
}
rule
emit [format "%-16s %12s %9s %14d" total "" "" $total_bits]
rule
close $table
