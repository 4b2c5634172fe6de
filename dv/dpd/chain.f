// ============================================================================
// chain.f : engine, separator and predistorter with the chain bench
// ============================================================================

// Separator, default build, with the shared packages and wrappers
-f rtl/hds.f

// Crest-factor engine and predistorter, less the files that the separator's
// list holds
-f rtl/hds_cfr_units.f
-f rtl/hds_dpd_units.f

// Bound checkers of the three blocks
-f rtl/sva.f
-f rtl/cfr_sva_units.f
-f rtl/dpd_sva_units.f

// Testbench
+incdir+dv/tb
+incdir+dv/cfr/chain
+incdir+dv/dpd/tb
+incdir+dv/dpd/chain
dv/tb/hds_sys_if.sv
dv/tb/hds_stream_if.sv
dv/tb/hds_strobe_if.sv
dv/tb/hds_apb_if.sv
dv/tb/hds_out_if.sv
dv/cfr/chain/hds_cfr_chain_irq_if.sv
dv/dpd/tb/hds_dpd_in_if.sv
dv/dpd/tb/hds_dpd_out_if.sv
dv/dpd/tb/hds_dpd_fb_if.sv
dv/tb/hds_env_pkg.sv
dv/cfr/chain/hds_cfr_chain_pkg.sv
dv/dpd/tb/hds_dpd_env_pkg.sv
dv/dpd/chain/hds_dpd_chain_pkg.sv
dv/dpd/chain/hds_dpd_chain_tb.sv
