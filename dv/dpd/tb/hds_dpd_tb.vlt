// ============================================================================
// hds_dpd_tb.vlt : Verilator lint waivers of the predistorter's testbench
// ============================================================================

`verilator_config

// Related classes share one include file, so class names differ from file names
lint_off -rule DECLFILENAME -file "*dv/dpd/tb/*.svh"
lint_off -rule DECLFILENAME -file "*dv/tb/*.svh"

// Constructors take arguments named after the members that they set
lint_off -rule VARHIDDEN -file "*dv/dpd/tb/*"
lint_off -rule VARHIDDEN -file "*dv/tb/*"

// Class members are set and read through handles held by other classes
lint_off -rule UNUSEDSIGNAL -file "*dv/dpd/tb/*.svh"
lint_off -rule UNDRIVEN -file "*dv/dpd/tb/*.svh"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/*.svh"
lint_off -rule UNDRIVEN -file "*dv/tb/*.svh"

// Interface signals are driven and read through virtual interfaces
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/hds_*_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/dpd/tb/hds_*_if.sv"

// Register map constants name every field, used or not
lint_off -rule UNUSEDPARAM -file "*dv/dpd/tb/hds_dpd_reg_map.svh"

// Covergroups declare members of their own, which this check does not follow
lint_off -rule UNUSEDSIGNAL -file "*dv/dpd/tb/hds_dpd_coverage.svh"
