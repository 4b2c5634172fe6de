dv/unit/hds_unit_pkg.sv
dv/unit/hds_arg_tb.sv
