# ============================================================================
# config.mk : layout of hds_dpd_top on IHP SG13G2
# ============================================================================

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
# The netlist of the default build comes from synthesis, named by
# SYNTH_NETLIST_FILES on the command line, because it lies in the build
# folder. The reset and report hooks are the separator's, but for the
# constraints restored after placement.
export DESIGN_NAME     = hds_dpd_top
export DESIGN_NICKNAME = hds_dpd_top
export PLATFORM        = ihp-sg13g2

export SDC_FILE        = $(DESIGN_DIR)/../hds_dpd.sdc

# ----------------------------------------------------------------------------
# Corners and macros
# ----------------------------------------------------------------------------
export CORNERS         = slow fast

# Alignment line of the capture unit, three 256 x 32 two-port SRAMs, and bin
# sums of the accumulator, eight 64 x 32 two-port SRAMs
SRAM_DIR    = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS = RM_IHPSG13_2P_256x32_c2_bm_bist RM_IHPSG13_2P_64x32_c2

export ADDITIONAL_LEFS      = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)
export ADDITIONAL_GDS       = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(macro).gds)

# ----------------------------------------------------------------------------
# Floorplan
# ----------------------------------------------------------------------------
# The core is wider than high, so that four bin macros fit side by side
# with passages between them (macros.tcl)
export CORE_UTILIZATION    = 45
export CORE_ASPECT_RATIO   = 0.8
export PLACE_DENSITY       = 0.60

export MACRO_PLACEMENT_TCL = $(DESIGN_DIR)/macros.tcl
export PDN_TCL             = $(DESIGN_DIR)/pdn.tcl

# Macros line the top and bottom edges, so the ports go to the left and
# right edges
export PLACE_PINS_ARGS     = -exclude top:* -exclude bottom:*

# The tie-high net of synthesis, which holds the unused resets of about
# 3,200 flip-flops, is split into one tie cell for each load before
# placement
export SKIP_REPAIR_TIE_FANOUT = 0

# ----------------------------------------------------------------------------
# Timing
# ----------------------------------------------------------------------------
# Reset timing is left out until placement has buffered the reset net
export POST_SYNTH_TCL      = $(DESIGN_DIR)/../pnr/reset_untimed.tcl
export PRE_CTS_TCL         = $(DESIGN_DIR)/reset_timed.tcl

export HOLD_SLACK_MARGIN   = 0.2
export TNS_END_PERCENT     = 100

# ----------------------------------------------------------------------------
# Route and reports
# ----------------------------------------------------------------------------
# Empty sites take fill cells only, because the kit's decap cells break its
# rule M1.b
export FILL_CELLS          = sg13g2_fill_1 sg13g2_fill_2

export POST_FINAL_REPORT_TCL = $(DESIGN_DIR)/../pnr/corners.tcl
