// ============================================================================
// hds_shared.f : packages and rotator of the separator and the predistorter
// ============================================================================

rtl/hds_pkg.sv
rtl/hds_cordic_pkg.sv
rtl/hds_combine_rotator.sv
