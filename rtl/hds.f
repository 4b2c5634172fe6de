rtl/hds_pkg.sv
rtl/hds_cordic_pkg.sv
rtl/hds_in.sv
rtl/hds_polar.sv
rtl/hds_arg.sv
rtl/hds_asin.sv
rtl/hds_combine.sv
rtl/hds_ram_2p.sv
rtl/hds_cal.sv
rtl/hds_regs.sv
rtl/hds_top.sv
