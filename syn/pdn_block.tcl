# =============================================================================
# pdn_block.tcl : power grid of a block with pins for its parent
# =============================================================================

# -----------------------------------------------------------------------------
# Nets and domain
# -----------------------------------------------------------------------------

add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# -----------------------------------------------------------------------------
# Standard cell grid, brought out on M6
# -----------------------------------------------------------------------------

define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M6}

add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12}  -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}

add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}

# -----------------------------------------------------------------------------
# Memory macros, strapped from their M4 pins
# -----------------------------------------------------------------------------

define_pdn_grid -name {macro_upright} -voltage_domains {CORE} -macro \
  -orient {R0 R180 MX MY} -halo {2.0 2.0 2.0 2.0} -default
add_pdn_connect -grid {macro_upright} -layers {M4 M5}

define_pdn_grid -name {macro_turned} -voltage_domains {CORE} -macro \
  -orient {R90 R270 MXR90 MYR90} -halo {2.0 2.0 2.0 2.0} -default
add_pdn_connect -grid {macro_turned} -layers {M4 M5}
