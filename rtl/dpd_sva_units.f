// ============================================================================
// dpd_sva_units.f : predistorter checkers, less the package
// ============================================================================

rtl/sva/hds_dpd_capture_checker.sv
dv/formal/hds_dpd_accum_reference.sv
rtl/sva/hds_dpd_accum_checker.sv
rtl/sva/hds_dpd_apply_checker.sv
rtl/sva/hds_dpd_regs_checker.sv
dv/formal/hds_dpd_regs_reference.sv
dv/formal/hds_dpd_regs_formal_checker.sv
rtl/sva/hds_dpd_update_checker.sv
rtl/sva/hds_dpd_top_checker.sv
