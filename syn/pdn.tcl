# Power grid: the platform's grid (global connections, core ring, Metal1 rails, TopMetal1 and
# TopMetal2 stripes), sourced unchanged, and a grid for the RAM macros.
source $::env(PLATFORM_DIR)/pdn.tcl

# RAM macro supplies: periphery VDD! and array VDDARRAY! both on VDD
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS!$} -ground
global_connect

# The macro's supply pins are full-height Metal4 columns, VDD! and VSS! about 5.6 um apart,
# except that VDD! covers only the 38.8 um of periphery at the pin edge and VDDARRAY! the
# array above it, from 45.5 um, on the same x. Horizontal Metal5 stripes across the macro
# join every column to the TopMetal1 stripes of the core grid. The offset is the stripe's
# centre line: VDD at 11.4, 35.4, 59.4, 83.4 and 107.4 um from the macro's lower edge, VSS
# halfway between. The pattern is symmetric about the macro's middle, so in R0 and in MX alike
# two VDD stripes cross the periphery VDD! and three the VDDARRAY! array, and none the
# 38.8 to 45.5 um gap between them (73.3 to 80.0 um from the lower edge in MX).
define_pdn_grid -name {macro} -macro -cells {RM_IHPSG13_1P_256x64_c2_bm_bist} \
  -voltage_domains {CORE} -halo {2 2 2 2} -grid_over_boundary
add_pdn_stripe -grid {macro} -layer {Metal5} -width {2.0} -pitch {24.0} -offset {11.4} \
  -starts_with POWER
add_pdn_connect -grid {macro} -layers {Metal4 Metal5}
add_pdn_connect -grid {macro} -layers {Metal5 TopMetal1}
