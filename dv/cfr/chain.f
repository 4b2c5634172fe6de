// ============================================================================
// chain.f : crest-factor engine ahead of the separator, with the chain bench
// ============================================================================

// Separator, default build, with the shared packages and wrappers
-f rtl/hds.f

// Crest-factor engine, less the RAM wrapper that the separator's list holds
-f rtl/hds_cfr_units.f

// Bound checkers of both blocks
-f rtl/sva.f
-f rtl/cfr_sva_units.f

// Testbench
+incdir+dv/tb
+incdir+dv/cfr/chain
dv/tb/hds_sys_if.sv
dv/tb/hds_stream_if.sv
dv/tb/hds_strobe_if.sv
dv/tb/hds_apb_if.sv
dv/tb/hds_out_if.sv
dv/cfr/chain/hds_cfr_chain_irq_if.sv
dv/tb/hds_env_pkg.sv
dv/cfr/chain/hds_cfr_chain_pkg.sv
dv/cfr/chain/hds_cfr_chain_tb.sv
