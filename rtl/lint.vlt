// ============================================================================
// lint.vlt : Verilator lint waivers, each with its reason
// ============================================================================

`verilator_config

// The bound checkers disable their properties on rst_n, which also drives the
// asynchronous resets of the design, so Verilator sees one net used both ways.
lint_off -rule SYNCASYNCNET -file "*rtl/hds_top.sv"

// The phase-only build has no rotators and reads only one of the angle tables.
lint_off -rule UNUSEDPARAM -file "*rtl/hds_cordic_pkg.sv"

// The phase-only build has no calibration unit, so the feedback port and the
// calibration settings have no reader there. The default build reads them all.
lint_off -rule UNUSEDSIGNAL -file "*rtl/hds_top.sv" -match "*fb_axis_t*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hds_top.sv" -match "*regs_cal_*"

// The engine's bound checkers disable their properties on rst_n in the same
// way, which Verilator reports at the engine's top.
lint_off -rule SYNCASYNCNET -file "*rtl/hds_cfr_top.sv"
