// ============================================================================
// hds_dpd_units.f : adaptive predistorter, less the shared files
// ============================================================================

rtl/hds_dpd_pkg.sv
rtl/hds_dpd_update_pkg.sv
rtl/hds_dpd_apply.sv
rtl/hds_dpd_capture_line.sv
rtl/hds_dpd_capture_dot.sv
rtl/hds_dpd_capture_products.sv
rtl/hds_dpd_capture_sum.sv
rtl/hds_dpd_capture.sv
rtl/hds_dpd_accum.sv
rtl/hds_dpd_update_divider.sv
rtl/hds_dpd_update_float.sv
rtl/hds_dpd_update_pass.sv
rtl/hds_dpd_update.sv
rtl/hds_dpd_regs_bank.sv
rtl/hds_dpd_regs.sv
rtl/hds_dpd_top.sv
