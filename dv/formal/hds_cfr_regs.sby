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
# edges. The shipped closures (125 edges for one stage, 214 for two) take
# tens of minutes, so they run only when named (sby -f hds_cfr_regs.sby
# shipped1).

[tasks]
stages1: default
stages2: default
cover: default
shipped1
shipped2

[options]
stages1:  mode prove
stages2:  mode prove
shipped1: mode prove
shipped2: mode prove
cover:    mode cover
cover:    depth 24

[engines]
stages1:  abc pdr
stages2:  abc pdr
shipped1: abc pdr
shipped2: abc pdr
cover:    smtbmc yices

[script]
stages1:  read_slang --top hds_cfr_regs_formal -G Stages=1 -G HalfLength=2 -G ClosureEdges=6 -f files.f
stages2:  read_slang --top hds_cfr_regs_formal -G Stages=2 -G HalfLength=2 -G ClosureEdges=6 -f files.f
shipped1: read_slang --top hds_cfr_regs_formal -G Stages=1 -G HalfLength=2 -G ClosureEdges=125 -f files.f
shipped2: read_slang --top hds_cfr_regs_formal -G Stages=2 -G HalfLength=2 -G ClosureEdges=214 -f files.f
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
