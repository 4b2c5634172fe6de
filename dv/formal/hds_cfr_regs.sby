# ============================================================================
# hds_cfr_regs.sby : coefficient bank, swaps, closure and held writes
# ============================================================================

# The unit is read through its ports alone, so its armed, closed and pending
# state has no name that an induction step could tie to the reference. The
# proofs therefore run IC3 (abc pdr), which finds its own inductive invariant
# and has no induction depth. k-induction (smtbmc) is not used because its
# induction step fails at every depth on an armed bit that no port shows.
#
# The default tasks prove both stage counts with M = 2 and a closure of 6
# edges. The single-stage build's closure of 125 edges (task shipped1) takes
# about 20 minutes, so it runs only when named. With the default build's 214
# edges the swap spacing was still open after 100 minutes, so that size is
# not listed.

[tasks]
stages1: default
stages2: default
cover: default
shipped1

[options]
stages1:  mode prove
stages2:  mode prove
shipped1: mode prove
cover:    mode cover
cover:    depth 24

[engines]
stages1:  abc pdr
stages2:  abc pdr
shipped1: abc pdr
cover:    smtbmc yices

[script]
stages1:  read_slang --top hds_cfr_regs_formal -G Stages=1 -G HalfLength=2 -G ClosureEdges=6 -f files.f
stages2:  read_slang --top hds_cfr_regs_formal -G Stages=2 -G HalfLength=2 -G ClosureEdges=6 -f files.f
shipped1: read_slang --top hds_cfr_regs_formal -G Stages=1 -G HalfLength=2 -G ClosureEdges=125 -f files.f
cover:    read_slang --top hds_cfr_regs_formal -G Stages=2 -G HalfLength=2 -G ClosureEdges=6 -f files.f
prep -top hds_cfr_regs_formal

[file files.f]
hds_cfr_pkg.sv
hds_cfr_regs.sv
hds_cfr_regs_reference.sv
hds_cfr_regs_formal.sv

[files]
rtl/hds_cfr_pkg.sv
rtl/hds_cfr_regs.sv
dv/formal/hds_cfr_regs_reference.sv
dv/formal/hds_cfr_regs_formal.sv
