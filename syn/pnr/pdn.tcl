# platform grid, then a grid over each SRAM macro
source $::env(PLATFORM_DIR)/pdn.tcl

# the array supply is tied to the core supply
add_global_connection -net {VDD} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -pin_pattern {^VSS!$} -ground
global_connect

# The macro supply pins are Metal4 columns along the lower edge of the macro.
# Metal5 stripes cross them and meet the TopMetal1 stripes of the core grid.
define_pdn_grid -macro -default -name {sram} -voltage_domains {CORE} -halo {2.0 2.0}
add_pdn_stripe -grid {sram} -layer {Metal5} -width {2.0} -pitch {8.0} -offset {2.0}
add_pdn_connect -grid {sram} -layers {Metal4 Metal5}
add_pdn_connect -grid {sram} -layers {Metal5 TopMetal1}
