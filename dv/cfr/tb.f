// ============================================================================
// tb.f : top-level testbench of the crest-factor reduction engine
// ============================================================================

+incdir+dv/tb
+incdir+dv/cfr/tb
dv/tb/hds_sys_if.sv
dv/tb/hds_stream_if.sv
dv/tb/hds_strobe_if.sv
dv/tb/hds_apb_if.sv
dv/cfr/tb/hds_cfr_irq_if.sv
dv/cfr/tb/hds_cfr_env_pkg.sv
dv/cfr/tb/hds_cfr_tests_pkg.sv
dv/cfr/tb/hds_cfr_tb.sv
