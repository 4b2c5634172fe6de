// ============================================================================
// hds_tests_pkg.sv : top-level tests and their factory
// ============================================================================

package hds_tests_pkg;
  timeunit 1ns;
  timeprecision 1ps;

  import hds_env_pkg::*;

  `include "hds_test_utils.svh"
  `include "hds_sample_tests.svh"
  `include "hds_reg_tests.svh"
  `include "hds_cal_case_tests.svh"

  // Unknown names return null, for the calibration tests' factory
  function automatic hds_base_test create_test(string name);
    case (name)
      "smoke": begin
        hds_smoke_test test = new();
        return test;
      end
      "phase_matched": begin
        hds_phase_matched_test test = new();
        return test;
      end
      "phase_mismatch": begin
        hds_phase_mismatch_test test = new();
        return test;
      end
      "phase_small": begin
        hds_phase_small_test test = new();
        return test;
      end
      "phase_limits": begin
        hds_phase_limits_test test = new();
        return test;
      end
      "recombination": begin
        hds_recombination_test test = new();
        return test;
      end
      "invariants": begin
        hds_invariants_test test = new();
        return test;
      end
      "corners": begin
        hds_corners_test test = new();
        return test;
      end
      "underflow": begin
        hds_underflow_test test = new();
        return test;
      end
      "start_gap": begin
        hds_start_gap_test test = new();
        return test;
      end
      "reg_access": begin
        hds_reg_access_test test = new();
        return test;
      end
      "swap_traffic": begin
        hds_swap_traffic_test test = new();
        return test;
      end
      "swap_dr5": begin
        hds_swap_dr5_test test = new();
        return test;
      end
      "swap_random": begin
        hds_swap_random_test test = new();
        return test;
      end
      "irq": begin
        hds_irq_test test = new();
        return test;
      end
      "reset_idle": begin
        hds_reset_idle_test test = new();
        return test;
      end
      "reset_traffic": begin
        hds_reset_traffic_test test = new();
        return test;
      end
      "random_init": begin
        hds_random_init_test test = new();
        return test;
      end
      "requests_meet": begin
        hds_requests_meet_test test = new();
        return test;
      end
      "strobe_rules": begin
        hds_strobe_rules_test test = new();
        return test;
      end
      "cal_gain_edit": begin
        hds_cal_gain_edit_test test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction
endpackage
