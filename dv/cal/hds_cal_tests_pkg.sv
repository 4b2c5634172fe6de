// ============================================================================
// hds_cal_tests_pkg.sv : top-level calibration tests
// ============================================================================

// Several classes share a file; tests set the plant's and sources' switches
// from outside their class and read only parts of register words.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
package hds_cal_tests_pkg;
  timeunit 1ns;
  timeprecision 1ps;

  import hds_env_pkg::*;
  import hds_cal_model_pkg::*;

  `include "hds_cal_top_env.svh"
  `include "hds_cal_top_test.svh"
  `include "hds_cal_top_tests.svh"

endpackage
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
