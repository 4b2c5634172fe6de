# ============================================================================
# hds_dpd_accum.sby : bin sums, forwarding and the touched mask
# ============================================================================

# The harness compares every read with plain per-bin sums. It also ties the
# RAM words and the updates in flight to those sums, bin by bin, so that
# k-induction (smtbmc) closes the proof without a bound. With the read results
# alone, IC3 (abc pdr) was still open after 18 minutes on the three-update
# forwarding. The datapath is generic in the widths, so narrow sums exercise
# the same segment adders and carries.
#
# Task bins4: four bins, sums of 3, 3, 2, 2 and 1 bits in segments of 1 bit,
# so each projection sum has three segments and two pending carries, as the
# shipped 56-bit sums in segments of 20 bits have.
# Task bins2: two bins, sums of 4, 4, 2, 2 and 2 bits in segments of 2 bits.
# Task wide2: two bins, sums of 6, 6, 3, 3 and 2 bits in segments of 2 bits,
# three segments again.

[tasks]
bins4: default
bins2: default
wide2: default
cover: default

[options]
bins4: mode prove
bins4: depth 8
bins2: mode prove
bins2: depth 8
wide2: mode prove
wide2: depth 8
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
# The behavioural RAM model is read, whose read of a word written in the same
# cycle is undefined, and every undefined value is made free at every edge
bins4: read_slang --top hds_dpd_accum_formal -U SYNTHESIS -G Bins=4 -G ProjSumWidth=3 -G PowerSumWidth=2 -G CountSumWidth=1 -G SegmentWidth=1 -f files.f
bins2: read_slang --top hds_dpd_accum_formal -U SYNTHESIS -G Bins=2 -G ProjSumWidth=4 -G PowerSumWidth=2 -G CountSumWidth=2 -G SegmentWidth=2 -f files.f
wide2: read_slang --top hds_dpd_accum_formal -U SYNTHESIS -G Bins=2 -G ProjSumWidth=6 -G PowerSumWidth=3 -G CountSumWidth=2 -G SegmentWidth=2 -f files.f
cover: read_slang --top hds_dpd_accum_formal -U SYNTHESIS -G Bins=4 -G ProjSumWidth=3 -G PowerSumWidth=2 -G CountSumWidth=1 -G SegmentWidth=1 -f files.f
setundef -anyseq
prep -top hds_dpd_accum_formal

[file files.f]
hds_dpd_pkg.sv
hds_ram_2p.sv
hds_dpd_accum.sv
hds_dpd_accum_reference.sv
hds_dpd_accum_formal.sv

[files]
rtl/hds_dpd_pkg.sv
rtl/hds_ram_2p.sv
rtl/hds_dpd_accum.sv
dv/formal/hds_dpd_accum_reference.sv
dv/formal/hds_dpd_accum_formal.sv
