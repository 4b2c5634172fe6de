// ============================================================================
// cfr_sva_units.f : engine checkers, less the package
// ============================================================================

rtl/sva/hds_cfr_detect_checker.sv
rtl/sva/hds_cfr_cancel_checker.sv
rtl/sva/hds_cfr_stage_checker.sv
rtl/sva/hds_cfr_regs_checker.sv
rtl/sva/hds_cfr_top_checker.sv
dv/formal/hds_cfr_regs_reference.sv
dv/formal/hds_cfr_regs_formal_checker.sv
