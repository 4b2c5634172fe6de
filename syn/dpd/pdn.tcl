# ============================================================================
# pdn.tcl : power grid of the core and both kinds of SRAM macro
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

# The supplies of both macros are Metal4 columns: VDD! over the 47 um of
# periphery next to the pin edge, VDDARRAY! over the array beyond it and
# VSS! full height. Metal5 stripes cross them at a pitch that puts two pairs
# over the periphery and the rest over the array (three on the 256-word
# macro, one on the 64-word one), the same in either vertical orientation,
# and the core's TopMetal1 stripes land on the Metal5 stripes.
define_pdn_grid -name {macro} -macro \
  -cells {RM_IHPSG13_2P_256x32_c2_bm_bist RM_IHPSG13_2P_64x32_c2} \
  -voltage_domains {CORE} -halo {2.0}
add_pdn_stripe -grid {macro} -layer {Metal5} -width {2.0} -spacing {2.0} -pitch {27.0} \
  -offset {8.0}
add_pdn_connect -grid {macro} -layers {Metal4 Metal5}
add_pdn_connect -grid {macro} -layers {Metal5 TopMetal1}
