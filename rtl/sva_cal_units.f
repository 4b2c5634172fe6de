// ============================================================================
// sva_cal_units.f : checkers of the calibration unit
// ============================================================================

rtl/sva/hds_cal_checker.sv
dv/formal/hds_cal_count_reference.sv
dv/formal/hds_cal_count_formal_checker.sv
