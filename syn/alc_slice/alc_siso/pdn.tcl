# ============================================================================
# pdn.tcl : alc_siso block grid with its SRAM macros
# ============================================================================

# ----------------------------------------------------------------------------
# Nets and domain
# ----------------------------------------------------------------------------

add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# ----------------------------------------------------------------------------
# Standard cell grid, pins on M5 for the slice
# ----------------------------------------------------------------------------

define_pdn_grid -name {block} -voltage_domains {CORE} -pins {M5}

add_pdn_ring -grid {block} -layers {M5 M4} -widths {0.12 0.12} -spacings {0.072} \
  -core_offset {0.084}

add_pdn_stripe -grid {block} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {block} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {block} -layer {M5} -width {0.12} -spacing {0.072} -pitch {2.976} \
  -offset {1.5} -extend_to_core_ring

add_pdn_connect -grid {block} -layers {M1 M2}
add_pdn_connect -grid {block} -layers {M2 M5}
add_pdn_connect -grid {block} -layers {M4 M5}

# ----------------------------------------------------------------------------
# SRAM macros, M4 pins strapped from M5
# ----------------------------------------------------------------------------

define_pdn_grid -name {macro_r0} -voltage_domains {CORE} -macro \
  -orient {R0 R180 MX MY} -halo {2.0 2.0 2.0 2.0} -default
add_pdn_connect -grid {macro_r0} -layers {M4 M5}

define_pdn_grid -name {macro_r90} -voltage_domains {CORE} -macro \
  -orient {R90 R270 MXR90 MYR90} -halo {2.0 2.0 2.0 2.0} -default
add_pdn_connect -grid {macro_r90} -layers {M4 M5}
