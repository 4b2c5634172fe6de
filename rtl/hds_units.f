// ============================================================================
// hds_units.f : separator RTL of both builds, less the shared files
// ============================================================================

rtl/hds_regs_pkg.sv
rtl/hds_in.sv
rtl/hds_polar.sv
rtl/hds_arg_add.sv
rtl/hds_arg_delay.sv
rtl/hds_arg_divider.sv
rtl/hds_arg_mult.sv
rtl/hds_arg_root.sv
rtl/hds_arg.sv
rtl/hds_asin_cordic.sv
rtl/hds_asin.sv
rtl/hds_combine.sv
rtl/hds_regs_bank.sv
rtl/hds_regs_closure.sv
rtl/hds_regs_prep.sv
rtl/hds_regs.sv
rtl/hds_top.sv
