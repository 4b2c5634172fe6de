dv/dpd/unit/hds_dpd_update_tb.sv
