# GLOBAL CONNECTIONS
add_global_connection -net {VDD} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -pin_pattern {^VSS$} -ground
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# ENGINE GRID
# The grid comes up as Metal5 stripes, the macro's power pins, for the TopMetal1 stripes of the top.
define_pdn_grid -name {grid} -voltage_domains {CORE} -pins {Metal5}
add_pdn_stripe -grid {grid} -layer {Metal1} -width {0.44} -pitch {7.56} -offset {0} -followpins
add_pdn_stripe -grid {grid} -layer {Metal4} -width {1.84} -pitch {37.8} -offset {10.0}
add_pdn_stripe -grid {grid} -layer {Metal5} -width {1.84} -pitch {37.8} -offset {10.0}
add_pdn_connect -grid {grid} -layers {Metal1 Metal4}
add_pdn_connect -grid {grid} -layers {Metal4 Metal5}
