// ============================================================================
// tb.f : top-level testbench of the adaptive predistorter
// ============================================================================

+incdir+dv/tb
+incdir+dv/dpd/tb
dv/tb/hds_sys_if.sv
dv/tb/hds_strobe_if.sv
dv/tb/hds_apb_if.sv
dv/dpd/tb/hds_dpd_in_if.sv
dv/dpd/tb/hds_dpd_out_if.sv
dv/dpd/tb/hds_dpd_fb_if.sv
dv/dpd/tb/hds_dpd_env_pkg.sv
dv/dpd/tb/hds_dpd_tests_pkg.sv
dv/dpd/tb/hds_dpd_tb.sv
