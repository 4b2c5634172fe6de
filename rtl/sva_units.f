// ============================================================================
// sva_units.f : separator checkers of both builds, less the package
// ============================================================================

rtl/sva/hds_in_checker.sv
rtl/sva/hds_polar_checker.sv
rtl/sva/hds_arg_checker.sv
rtl/sva/hds_asin_checker.sv
rtl/sva/hds_combine_checker.sv
rtl/sva/hds_regs_checker.sv
dv/formal/hds_in_reference.sv
dv/formal/hds_in_formal_checker.sv
dv/formal/hds_regs_reference.sv
dv/formal/hds_regs_formal_checker.sv
