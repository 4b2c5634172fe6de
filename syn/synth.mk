# ============================================================================
# synth.mk : synthesis settings for IHP SG13G2 at the slow corner
# ============================================================================

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
SYN_TOP      := hds_top
SYN_SDC      := syn/hds.sdc
SYN_RESET    := rst_n

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------
# The delay line of the calibration unit, 256 words of 64 bits, is two
# macros. The phase-only build has no calibration unit and no macro.
SYN_MACROS_default := 2
SYN_MACROS_phase   := 0

# Units reported apart, as instance path and module
SYN_UNITS_phase    := u_in=hds_in \
                      u_polar=hds_polar \
                      u_arg=hds_arg \
                      u_asin=hds_asin \
                      u_combine=hds_combine \
                      u_regs=hds_regs
SYN_UNITS_default  := $(SYN_UNITS_phase) \
                      g_cal/u_cal=hds_cal

# ----------------------------------------------------------------------------
# Crest-factor reduction engine
# ----------------------------------------------------------------------------
# Its delay lines are register arrays below the macro size, so neither build
# has a macro. The units of each stage sit in a generate block of the top.
SYN_CFR_TOP    := hds_cfr_top
SYN_CFR_SDC    := syn/hds_cfr.sdc

SYN_CFR_MACROS_default := 0
SYN_CFR_MACROS_single  := 0

cfr_stage_units = g_stage[$(1)]/u_stage/u_detect=hds_cfr_detect \
                  g_stage[$(1)]/u_stage/u_cancel=hds_cfr_cancel \
                  g_stage[$(1)]/u_stage/u_delay=hds_cfr_delay

SYN_CFR_UNITS_single  := $(call cfr_stage_units,0) \
                         u_regs=hds_cfr_regs
SYN_CFR_UNITS_default := $(call cfr_stage_units,0) \
                         $(call cfr_stage_units,1) \
                         u_regs=hds_cfr_regs

# ----------------------------------------------------------------------------
# Adaptive predistorter
# ----------------------------------------------------------------------------
# The default build holds the alignment line (256 records of 66 bits, three
# 256-word macros) and the bin sums (64 words of 237 bits, eight 64-word
# macros). The phase build has neither.
SYN_DPD_TOP    := hds_dpd_top
SYN_DPD_SDC    := syn/hds_dpd.sdc

SYN_DPD_MACROS_default := 11
SYN_DPD_MACROS_phase   := 0

SYN_DPD_UNITS_phase   := u_apply=hds_dpd_apply \
                         u_regs=hds_dpd_regs
SYN_DPD_UNITS_default := $(SYN_DPD_UNITS_phase) \
                         g_adapt/u_capture=hds_dpd_capture \
                         g_adapt/u_accum=hds_dpd_accum \
                         g_adapt/u_update=hds_dpd_update

# ----------------------------------------------------------------------------
# Process kit
# ----------------------------------------------------------------------------
# The standard cells come first because the first library sets the units.
SYN_KIT        := $(PDK_ROOT)/ihp-sg13g2/libs.ref
SYN_CELL_LIB   := $(SYN_KIT)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
SYN_MACRO_LIBS := $(SYN_KIT)/sg13g2_sram/lib/RM_IHPSG13_2P_256x32_c2_bm_bist_slow_1p08V_125C.lib
SYN_LIBS_default := $(SYN_CELL_LIB) $(SYN_MACRO_LIBS)
SYN_LIBS_phase   := $(SYN_CELL_LIB)
SYN_DPD_MACRO_LIBS := $(SYN_MACRO_LIBS) \
                      $(SYN_KIT)/sg13g2_sram/lib/RM_IHPSG13_2P_64x32_c2_slow_1p08V_125C.lib
SYN_DPD_LIBS_default := $(SYN_CELL_LIB) $(SYN_DPD_MACRO_LIBS)
SYN_DPD_LIBS_phase   := $(SYN_CELL_LIB)
SYN_CFR_LIBS_default := $(SYN_CELL_LIB)
SYN_CFR_LIBS_single  := $(SYN_CELL_LIB)
SYN_LEFS       := $(SYN_KIT)/sg13g2_stdcell/lef/sg13g2_tech.lef

# Cells that the kit's OpenROAD platform bars are barred here too
SYN_DONT_USE := sg13g2_lgcp_1 \
                sg13g2_sighold \
                sg13g2_slgcp_1 \
                sg13g2_dfrbp_2

# ----------------------------------------------------------------------------
# Netlist runs and equivalence
# ----------------------------------------------------------------------------
# Verilog models of the kit's cells and macros. FUNCTIONAL selects the
# macro model without timing checks.
SYN_CLOCK         := clk
SYN_CELL_MODELS   := $(SYN_KIT)/sg13g2_stdcell/verilog/sg13g2_stdcell.v \
                     $(SYN_KIT)/sg13g2_stdcell/verilog/sg13g2_udp.v \
                     $(SYN_KIT)/sg13g2_sram/verilog/RM_IHPSG13_2P_256x32_c2_bm_bist.v \
                     $(SYN_KIT)/sg13g2_sram/verilog/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v
SYN_MODEL_DEFINES := FUNCTIONAL

# The predistorter's bin sums add the 64-word macro, whose model sits on a
# core model of its own
SYN_DPD_CELL_MODELS := $(SYN_CELL_MODELS) \
                       $(SYN_KIT)/sg13g2_sram/verilog/RM_IHPSG13_2P_64x32_c2.v \
                       $(SYN_KIT)/sg13g2_sram/verilog/RM_IHPSG13_2P_core_behavioral_ideal.v
