+incdir+dv/tb
dv/tb/hds_sys_if.sv
dv/tb/hds_stream_if.sv
dv/tb/hds_strobe_if.sv
dv/tb/hds_apb_if.sv
dv/tb/hds_out_if.sv
dv/tb/hds_env_pkg.sv
dv/tb/hds_tests_pkg.sv
-f dv/cal/hds_cal_tests.f
dv/tb/hds_tb.sv
