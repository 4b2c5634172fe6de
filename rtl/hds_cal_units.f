// ============================================================================
// hds_cal_units.f : calibration unit of the separator's default build
// ============================================================================

rtl/hds_cal_pkg.sv
rtl/hds_cal_align.sv
rtl/hds_cal_correlator.sv
rtl/hds_cal_divider.sv
rtl/hds_cal_cordic.sv
rtl/hds_cal_solver.sv
rtl/hds_cal_update.sv
rtl/hds_cal.sv
