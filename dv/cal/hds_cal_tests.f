+incdir+dv/cal
dv/cal/hds_cal_model_pkg.sv
dv/cal/hds_cal_tests_pkg.sv
