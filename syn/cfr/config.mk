# ============================================================================
# config.mk : layout of hds_cfr_top on IHP SG13G2
# ============================================================================

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
# The netlist of the default build comes from synthesis, named by
# SYNTH_NETLIST_FILES on the command line, because it lies in the build
# folder. The reset and report hooks are the separator's.
export DESIGN_NAME     = hds_cfr_top
export DESIGN_NICKNAME = hds_cfr_top
export PLATFORM        = ihp-sg13g2

export SDC_FILE        = $(DESIGN_DIR)/../hds_cfr.sdc

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
export CORNERS         = slow fast

# ----------------------------------------------------------------------------
# Floorplan
# ----------------------------------------------------------------------------
# No macros, so the platform's own power grid serves
export CORE_UTILIZATION    = 45
export CORE_ASPECT_RATIO   = 1
export PLACE_DENSITY       = 0.60

# The tie-high net of synthesis, which holds the unused resets of the delay
# line registers, is split into one tie cell for each load before placement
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
