# ============================================================================
# pdn.tcl : power grid of the core and the SRAM macros
# ============================================================================

# Standard cell grid of the platform: Metal1 rails, TopMetal1 and TopMetal2
# stripes and the core ring
source $::env(PLATFORM_DIR)/pdn.tcl

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------
# Periphery (VDD!) and array (VDDARRAY!) supplies both join the core supply
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS!$} -ground
global_connect

# The macro supplies are Metal4 columns, VDD! in the lower third (eight of
# them full height), VDDARRAY! in the upper two thirds and VSS! full height.
# Metal5 stripes cross them at a pitch that puts two pairs over the
# periphery and three over the array, and the core's TopMetal1 stripes land
# on the Metal5 stripes.
define_pdn_grid -name {macro} -macro -cells {RM_IHPSG13_2P_256x32_c2_bm_bist} \
  -voltage_domains {CORE} -halo {2.0}
add_pdn_stripe -grid {macro} -layer {Metal5} -width {2.0} -spacing {2.0} -pitch {27.0} \
  -offset {8.0}
add_pdn_connect -grid {macro} -layers {Metal4 Metal5}
add_pdn_connect -grid {macro} -layers {Metal5 TopMetal1}
