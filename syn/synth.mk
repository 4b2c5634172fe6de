# ============================================================================
# synth.mk : synthesis settings for IHP SG13G2 at the slow corner
# ============================================================================

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
SYN_TOP      := hds_top
SYN_SDC      := syn/hds.sdc
SYN_RESET    := rst_n

# Delay line of the calibration unit, 256 words of 64 bits in two macros
SYN_MACROS   := 2

# Units reported apart, as instance path and module
SYN_UNITS    := u_in=hds_in \
                u_polar=hds_polar \
                u_arg=hds_arg \
                u_asin=hds_asin \
                u_combine=hds_combine \
                g_cal/u_cal=hds_cal \
                u_regs=hds_regs

# ----------------------------------------------------------------------------
# Process kit
# ----------------------------------------------------------------------------
# The standard cells come first because the first library sets the units.
SYN_KIT      := $(PDK_ROOT)/ihp-sg13g2/libs.ref
SYN_LIBS     := $(SYN_KIT)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
                $(SYN_KIT)/sg13g2_sram/lib/RM_IHPSG13_2P_256x32_c2_bm_bist_slow_1p08V_125C.lib
SYN_LEFS     := $(SYN_KIT)/sg13g2_stdcell/lef/sg13g2_tech.lef

# Cells that the kit's OpenROAD platform bars are barred here too
SYN_DONT_USE := sg13g2_lgcp_1 \
                sg13g2_sighold \
                sg13g2_slgcp_1 \
                sg13g2_dfrbp_2
