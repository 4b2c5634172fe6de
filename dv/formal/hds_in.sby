# ============================================================================
# hds_in.sby : beat accounting and slot sideband of hds_in
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang --top hds_in_formal -f files.f
prep -top hds_in_formal

[file files.f]
hds_pkg.sv
hds_in.sv
hds_in_reference.sv
hds_in_formal.sv

[files]
rtl/hds_pkg.sv
rtl/hds_in.sv
dv/formal/hds_in_reference.sv
dv/formal/hds_in_formal.sv
