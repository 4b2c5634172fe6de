// ============================================================================
// hds_tb.vlt : Verilator lint waivers of the testbench, each with its reason
// ============================================================================

`verilator_config

// Related classes share one include file, so class names differ from file names
lint_off -rule DECLFILENAME -file "*dv/tb/*.svh"

// Constructors take arguments named after the members that they set
lint_off -rule VARHIDDEN -file "*dv/tb/*"

// Class members are set and read through handles held by other classes, and
// covergroups declare members of their own, which this check does not follow
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/*.svh"
lint_off -rule UNDRIVEN -file "*dv/tb/*.svh"

// Interface signals are driven and read through virtual interfaces
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/hds_*_if.sv"

// Package constants name every field of the register map, used or not
lint_off -rule UNUSEDPARAM -file "*dv/tb/hds_reg_map.svh"
