# ============================================================================
# config.mk : layout of hds_top on IHP SG13G2
# ============================================================================

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
# The netlist comes from synthesis, named by SYNTH_NETLIST_FILES on the
# command line, because it lies in the build folder.
export DESIGN_NAME     = hds_top
export DESIGN_NICKNAME = hds_top
export PLATFORM        = ihp-sg13g2

export SDC_FILE        = $(DESIGN_DIR)/../hds.sdc

# ----------------------------------------------------------------------------
# Corners and macros
# ----------------------------------------------------------------------------
export CORNERS         = slow fast

# Delay line of the calibration unit, two 256 x 32 two-port SRAMs
export ADDITIONAL_LEFS      = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lef/RM_IHPSG13_2P_256x32_c2_bm_bist.lef
export ADDITIONAL_SLOW_LIBS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_2P_256x32_c2_bm_bist_slow_1p08V_125C.lib
export ADDITIONAL_TYP_LIBS  = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_2P_256x32_c2_bm_bist_typ_1p20V_25C.lib
export ADDITIONAL_FAST_LIBS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_2P_256x32_c2_bm_bist_fast_1p32V_m55C.lib
export ADDITIONAL_GDS       = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/gds/RM_IHPSG13_2P_256x32_c2_bm_bist.gds

# ----------------------------------------------------------------------------
# Floorplan
# ----------------------------------------------------------------------------
export CORE_UTILIZATION    = 45
export CORE_ASPECT_RATIO   = 1
export PLACE_DENSITY       = 0.60

export MACRO_PLACEMENT_TCL = $(DESIGN_DIR)/macros.tcl
export PDN_TCL             = $(DESIGN_DIR)/pdn.tcl

# The tie-high net of synthesis, which holds the unused resets of about
# 20,000 flip-flops, is split into one tie cell for each load before
# placement
export SKIP_REPAIR_TIE_FANOUT = 0

# ----------------------------------------------------------------------------
# Timing
# ----------------------------------------------------------------------------
# Reset timing is left out until placement has buffered the reset net
export POST_SYNTH_TCL      = $(DESIGN_DIR)/reset_untimed.tcl
export PRE_CTS_TCL         = $(DESIGN_DIR)/reset_timed.tcl

export HOLD_SLACK_MARGIN   = 0.2
export TNS_END_PERCENT     = 100

# ----------------------------------------------------------------------------
# Route and reports
# ----------------------------------------------------------------------------
# Empty sites take fill cells only, because the kit's decap cells break its
# rule M1.b
export FILL_CELLS          = sg13g2_fill_1 sg13g2_fill_2

export POST_FINAL_REPORT_TCL = $(DESIGN_DIR)/corners.tcl
