dv/unit/hds_unit_pkg.sv
dv/unit/hds_asin_tb.sv
