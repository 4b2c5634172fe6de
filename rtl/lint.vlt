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

// The predistorter's bound checkers disable their properties on rst_n in the
// same way, which Verilator reports at its top.
lint_off -rule SYNCASYNCNET -file "*rtl/hds_dpd_top.sv"

// The phase build has no estimator, so the settings and the active copy's
// scalars have no reader there. The default build reads them all.
lint_off -rule UNUSEDSIGNAL -file "*rtl/hds_dpd_top.sv" -match "*regs_adapt_*"

// The predistorter takes only the rotator's formats from the separator's
// package, and the phase build uses only part of its own.
lint_off -rule UNUSEDPARAM -file "*rtl/hds_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/hds_dpd_pkg.sv"
