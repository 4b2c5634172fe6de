# ============================================================================
# hds_cal_update.sby : update offer of the calibration unit
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang --top hds_cal_update_formal -f files.f
prep -top hds_cal_update_formal

[file files.f]
hds_pkg.sv
hds_cal_pkg.sv
hds_cal_update.sv
hds_cal_update_formal.sv

[files]
rtl/hds_pkg.sv
rtl/hds_cal_pkg.sv
rtl/hds_cal_update.sv
dv/formal/hds_cal_update_formal.sv
