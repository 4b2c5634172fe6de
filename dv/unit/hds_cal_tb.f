+incdir+dv/cal
dv/cal/hds_cal_model_pkg.sv
dv/unit/hds_cal_tb.sv
