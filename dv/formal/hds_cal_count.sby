# ============================================================================
# hds_cal_count.sby : accepted and refused block counters of hds_cal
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
# The cut units are read for their ports alone, and the RAM wrapper's
# macro branch is left out, as no macro model is read
read_slang --top hds_cal_count_formal -U SYNTHESIS -f files.f --blackboxed-module hds_cal_align --blackboxed-module hds_cal_correlator --blackboxed-module hds_cal_solver --blackboxed-module hds_cal_update
cutpoint -blackbox
prep -top hds_cal_count_formal

[file files.f]
hds_pkg.sv
hds_cal_pkg.sv
hds_cordic_pkg.sv
hds_ram_2p.sv
hds_cal_align.sv
hds_cal_correlator.sv
hds_cal_divider.sv
hds_cal_cordic.sv
hds_cal_solver.sv
hds_cal_update.sv
hds_cal.sv
hds_cal_count_reference.sv
hds_cal_count_formal.sv

[files]
rtl/hds_pkg.sv
rtl/hds_cal_pkg.sv
rtl/hds_cordic_pkg.sv
rtl/hds_ram_2p.sv
rtl/hds_cal_align.sv
rtl/hds_cal_correlator.sv
rtl/hds_cal_divider.sv
rtl/hds_cal_cordic.sv
rtl/hds_cal_solver.sv
rtl/hds_cal_update.sv
rtl/hds_cal.sv
dv/formal/hds_cal_count_reference.sv
dv/formal/hds_cal_count_formal.sv
