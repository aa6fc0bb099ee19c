# ============================================================================
# pdn.tcl : top grid over the hardened blocks
# ============================================================================

# ----------------------------------------------------------------------------
# Nets and domain
# ----------------------------------------------------------------------------

add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# ----------------------------------------------------------------------------
# Standard cell grid, rings on M6 and M7
# ----------------------------------------------------------------------------

define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M7}

add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_ring -grid {top} -layers {M6 M7} -widths {0.544 0.544} -spacings {0.096} \
  -core_offset {0.504}
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {2.16} \
  -offset {1.50} -extend_to_core_ring
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {4.32} \
  -offset {1.504} -extend_to_core_ring
add_pdn_stripe -grid {top} -layer {M7} -width {0.288} -spacing {0.096} -pitch {10.8} \
  -offset {2.0} -extend_to_core_ring

add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}
add_pdn_connect -grid {top} -layers {M6 M7}

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------

# The alc_slice and alc_shared abstracts have their pins on M6 and take the
# M7 straps. The top has no SRAM macros of its own.
set block_cells {}
foreach macro [find_macros] {
  lappend block_cells [[$macro getMaster] getName]
}
set block_cells [lsort -unique $block_cells]

set halo_x $::env(MACRO_ROWS_HALO_X)
set halo_y $::env(MACRO_ROWS_HALO_Y)

define_pdn_grid -macro -cells $block_cells -halo "$halo_x $halo_y $halo_x $halo_y" \
  -voltage_domains {CORE} -name {block}
add_pdn_connect -grid {block} -layers {M6 M7}
