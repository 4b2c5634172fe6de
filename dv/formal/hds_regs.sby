# ============================================================================
# hds_regs.sby : bank ownership, swaps, held writes and updates of hds_regs
# ============================================================================

[tasks]
default
phase
small
cover

[options]
default: mode prove
default: depth 4
phase:   mode prove
phase:   depth 4
small:   mode prove
small:   depth 4
cover:   mode cover
cover:   depth 64

[engines]
smtbmc yices

[script]
default: read_slang --top hds_regs_formal -G CAL=1 -G LATENCY=119 -f files.f
phase:   read_slang --top hds_regs_formal -G CAL=0 -G LATENCY=100 -f files.f
small:   read_slang --top hds_regs_formal -G CAL=1 -G LATENCY=6 -f files.f
cover:   read_slang --top hds_regs_formal -G CAL=1 -G LATENCY=6 -f files.f
prep -top hds_regs_formal

[file files.f]
hds_pkg.sv
hds_regs_pkg.sv
hds_regs_closure.sv
hds_regs_prep.sv
hds_regs_bank.sv
hds_regs.sv
hds_regs_reference.sv
hds_regs_formal.sv

[files]
rtl/hds_pkg.sv
rtl/hds_regs_pkg.sv
rtl/hds_regs_closure.sv
rtl/hds_regs_prep.sv
rtl/hds_regs_bank.sv
rtl/hds_regs.sv
dv/formal/hds_regs_reference.sv
dv/formal/hds_regs_formal.sv
