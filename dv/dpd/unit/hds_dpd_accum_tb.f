dv/dpd/unit/hds_dpd_accum_tb.sv
