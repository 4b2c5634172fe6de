# ============================================================================
# hds_dpd_regs.sby : predistorter bank, swaps, closure, reload and pass writes
# ============================================================================

# The harness names the unit's software arm, pending update, closure and
# transfer state and ties it to the reference, so k-induction (smtbmc) closes
# the proof without a bound. IC3 (abc pdr) on the ports alone proves each of
# the 32 outputs apart, and after 10 minutes most of them were still open, so
# it is not used.
#
# The tables are cut to two entries each, and the closure keeps its shipped
# length of four edges. With the full 64-entry tables the front end was still
# elaborating after 15 minutes, so that size is not listed.

[tasks]
adapt: default
phase: default
cover: default

[options]
adapt:   mode prove
adapt:   depth 8
phase:   mode prove
phase:   depth 8
cover:   mode cover
cover:   depth 24

[engines]
smtbmc yices

[script]
adapt:   read_slang --top hds_dpd_regs_formal -G Adapt=1 -G TableEntries=2 -f files.f
phase:   read_slang --top hds_dpd_regs_formal -G Adapt=0 -G TableEntries=2 -f files.f
cover:   read_slang --top hds_dpd_regs_formal -G Adapt=1 -G TableEntries=2 -f files.f
prep -top hds_dpd_regs_formal

[file files.f]
hds_dpd_pkg.sv
hds_dpd_regs_bank.sv
hds_dpd_regs.sv
hds_dpd_regs_reference.sv
hds_dpd_regs_formal.sv

[files]
rtl/hds_dpd_pkg.sv
rtl/hds_dpd_regs_bank.sv
rtl/hds_dpd_regs.sv
dv/formal/hds_dpd_regs_reference.sv
dv/formal/hds_dpd_regs_formal.sv
