# ============================================================================
# pdn.tcl : alc_shared block grid over its SRAM macros
# ============================================================================

# ----------------------------------------------------------------------------
# Nets and domain
# ----------------------------------------------------------------------------

add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# ----------------------------------------------------------------------------
# Standard cell grid, pins on M6 for the top
# ----------------------------------------------------------------------------

define_pdn_grid -name {block} -voltage_domains {CORE} -pins {M6}

add_pdn_stripe -grid {block} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {block} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_ring -grid {block} -layers {M5 M6} -widths {0.12 0.288} -spacings {0.096} \
  -core_offset {0.084}
add_pdn_stripe -grid {block} -layer {M5} -width {0.12} -spacing {0.072} -pitch {2.976} \
  -offset {1.5} -extend_to_core_ring
add_pdn_stripe -grid {block} -layer {M6} -width {0.288} -spacing {0.096} -pitch {4.32} \
  -offset {1.504} -extend_to_core_ring

add_pdn_connect -grid {block} -layers {M1 M2}
add_pdn_connect -grid {block} -layers {M2 M5}
add_pdn_connect -grid {block} -layers {M5 M6}

# ----------------------------------------------------------------------------
# SRAM macros, M4 pins strapped from M5
# ----------------------------------------------------------------------------

set sram_cells {}
foreach macro [find_macros] {
  lappend sram_cells [[$macro getMaster] getName]
}
set sram_cells [lsort -unique $sram_cells]

set halo_x $::env(MACRO_ROWS_HALO_X)
set halo_y $::env(MACRO_ROWS_HALO_Y)

if {[llength $sram_cells] > 0} {
  define_pdn_grid -macro -cells $sram_cells -halo "$halo_x $halo_y $halo_x $halo_y" \
    -voltage_domains {CORE} -name {sram}
  add_pdn_connect -grid {sram} -layers {M4 M5}
}
