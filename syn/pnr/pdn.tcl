# Unit power grid

# Connect cell and macro supply pins
add_global_connection -net {VDD} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -pin_pattern {^VDD!$}
add_global_connection -net {VDD} -pin_pattern {^VDDARRAY!$}
add_global_connection -net {VSS} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -pin_pattern {^VSS!$}
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# Core ring, rails and top stripes
define_pdn_grid -name {core} -voltage_domains {CORE} -pins {TopMetal1 TopMetal2}
add_pdn_ring -grid {core} -layers {TopMetal1 TopMetal2} -widths {5.0} -spacings {2.0} \
  -core_offsets {4.5}
add_pdn_stripe -grid {core} -layer {Metal1} -width {0.44} -pitch {7.56} -offset {0} \
  -followpins -extend_to_core_ring
add_pdn_stripe -grid {core} -layer {TopMetal1} -width {2.2} -pitch {75.6} -offset {13.6} \
  -extend_to_core_ring
add_pdn_stripe -grid {core} -layer {TopMetal2} -width {2.2} -pitch {75.6} -offset {13.6} \
  -extend_to_core_ring
add_pdn_connect -grid {core} -layers {Metal1 TopMetal1}
add_pdn_connect -grid {core} -layers {TopMetal1 TopMetal2}

# Collect the SRAM macro masters in use
set sram_masters {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock] && [lsearch -exact $sram_masters [$master getName]] < 0} {
    lappend sram_masters [$master getName]
  }
}

# The macros bring their supplies up as full-height Metal4 straps. Horizontal
# Metal5 stripes cross every strap and meet the TopMetal1 stripes above.
if {[llength $sram_masters] > 0} {
  define_pdn_grid -macro -name {sram} -cells $sram_masters -voltage_domains {CORE} \
    -halo {2.0 2.0}
  add_pdn_stripe -grid {sram} -layer {Metal5} -width {2.81} -pitch {20.0} -offset {5.0} \
    -spacing {2.0}
  add_pdn_connect -grid {sram} -layers {Metal4 Metal5}
  add_pdn_connect -grid {sram} -layers {Metal5 TopMetal1}
}
