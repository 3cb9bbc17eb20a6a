# Power grid with SRAM macros

source $::env(PLATFORM_DIR)/pdn.tcl

# Join the macro supplies to the core nets
add_global_connection -net {VDD} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -pin_pattern {^VSS!$} -ground
global_connect

# Strap the Metal4 macro pins with Metal5 up to the core grid
define_pdn_grid -macro -name {sram} -voltage_domains {CORE} -cells {RM_IHPSG13_.*} \
  -halo {2.0 2.0} -grid_over_boundary
add_pdn_stripe -grid {sram} -layer {Metal5} -width {2.2} -pitch {15.0} -offset {5.0} \
  -extend_to_boundary
add_pdn_connect -grid {sram} -layers {Metal4 Metal5}
add_pdn_connect -grid {sram} -layers {Metal5 TopMetal1}
