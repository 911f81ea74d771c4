# GLOBAL CONNECTIONS
add_global_connection -net {VDD} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -pin_pattern {^VSS$} -ground
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# TOP GRID
# The rows between the blocks are fed from TopMetal1, which TopMetal2 crosses.
define_pdn_grid -name {grid} -voltage_domains {CORE} -pins {TopMetal1 TopMetal2}
add_pdn_ring -grid {grid} -layers {TopMetal1 TopMetal2} -widths {5.0} -spacings {2.0} \
  -core_offsets {4.5} -connect_to_pads
add_pdn_stripe -grid {grid} -layer {Metal1} -width {0.44} -pitch {7.56} -offset {0} -followpins \
  -extend_to_core_ring
add_pdn_stripe -grid {grid} -layer {TopMetal1} -width {2.200} -pitch {75.6} -offset {13.600} \
  -extend_to_core_ring
add_pdn_stripe -grid {grid} -layer {TopMetal2} -width {2.200} -pitch {75.6} -offset {13.600} \
  -extend_to_core_ring
add_pdn_connect -grid {grid} -layers {Metal1 TopMetal1}
add_pdn_connect -grid {grid} -layers {TopMetal1 TopMetal2}

# BLOCKS
# Most units bring their grid up as Metal5 stripes, which the TopMetal1 stripes cross. The units of
# LMK_TOP_LAYER_UNITS route on TopMetal1 and bring their grid up on it, so the top reaches them from
# TopMetal2, and their abstracts keep the top's TopMetal1 stripes off them.
set top_layer_blocks {}
foreach unit $::env(LMK_TOP_LAYER_UNITS) {
  lappend top_layer_blocks lmk_$unit
}
set metal5_blocks {}
set top_metal_blocks {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock] || [string match RM_IHPSG13_* [$master getName]]} {
    continue
  }
  if {[lsearch -exact $top_layer_blocks [$master getName]] >= 0} {
    lappend top_metal_blocks [$master getName]
  } else {
    lappend metal5_blocks [$master getName]
  }
}
set metal5_blocks [lsort -unique $metal5_blocks]
set top_metal_blocks [lsort -unique $top_metal_blocks]
if {[llength $metal5_blocks] > 0} {
  define_pdn_grid -name {blocks} -voltage_domains {CORE} -macro -cells $metal5_blocks \
    -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid {blocks} -layers {Metal5 TopMetal1}
}
if {[llength $top_metal_blocks] > 0} {
  define_pdn_grid -name {top_metal_blocks} -voltage_domains {CORE} -macro \
    -cells $top_metal_blocks -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid {top_metal_blocks} -layers {TopMetal1 TopMetal2}
}
