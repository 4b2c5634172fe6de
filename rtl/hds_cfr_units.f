// ============================================================================
// hds_cfr_units.f : crest-factor reduction engine, less the shared files
// ============================================================================

rtl/hds_cfr_pkg.sv
rtl/hds_cfr_vector.sv
rtl/hds_cfr_rotate.sv
rtl/hds_cfr_detect.sv
rtl/hds_cfr_cpg.sv
rtl/hds_cfr_sum.sv
rtl/hds_cfr_cancel.sv
rtl/hds_cfr_delay.sv
rtl/hds_cfr_stage.sv
rtl/hds_cfr_regs.sv
rtl/hds_cfr_top.sv
