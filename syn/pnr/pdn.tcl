# Power grid with the work RAM macro

# Build the standard cell grid of the platform
source $::env(PLATFORM_DIR)/pdn.tcl

# Join the macro's supply pins to the core supplies
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS!$} -ground
global_connect

# Cross the macro's Metal4 rails with Metal5 stripes, which the TopMetal1 stripes reach
define_pdn_grid -macro -name {wram} -cells {RM_IHPSG13_1P_256x64_c2_bm_bist} \
  -voltage_domains {CORE} -halo {2 2 2 2} -grid_over_boundary
add_pdn_stripe -grid {wram} -layer {Metal5} -width {2.4} -pitch {12.0} -offset {6.0} \
  -spacing {3.6}
add_pdn_connect -grid {wram} -layers {Metal4 Metal5}
add_pdn_connect -grid {wram} -layers {Metal5 TopMetal1}
