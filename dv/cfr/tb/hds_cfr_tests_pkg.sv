// ============================================================================
// hds_cfr_tests_pkg.sv : tests of the engine and their factory
// ============================================================================

package hds_cfr_tests_pkg;
  timeunit 1ns;
  timeprecision 1ps;

  import hds_cfr_env_pkg::*;

  `include "hds_cfr_test_utils.svh"
  `include "hds_cfr_sample_tests.svh"
  `include "hds_cfr_reg_tests.svh"
  `include "hds_cfr_peak_tests.svh"
  `include "hds_cfr_flow_tests.svh"
  `include "hds_cfr_random_tests.svh"

  function automatic hds_cfr_base_test create_test(string name);
    case (name)
      "smoke": begin
        hds_cfr_smoke_test test = new();
        return test;
      end
      "registers": begin
        hds_cfr_registers_test test = new();
        return test;
      end
      "accuracy": begin
        hds_cfr_accuracy_test test = new();
        return test;
      end
      "targets_7db": begin
        hds_cfr_targets_7db_test test = new();
        return test;
      end
      "skips_5db": begin
        hds_cfr_skips_5db_test test = new();
        return test;
      end
      "bypass": begin
        hds_cfr_bypass_test test = new();
        return test;
      end
      "gaps": begin
        hds_cfr_gaps_test test = new();
        return test;
      end
      "isolated_peak": begin
        hds_cfr_isolated_peak_test test = new();
        return test;
      end
      "zero_sample": begin
        hds_cfr_zero_sample_test test = new();
        return test;
      end
      "full_scale_peak": begin
        hds_cfr_full_scale_peak_test test = new();
        return test;
      end
      "thresholds_ends": begin
        hds_cfr_thresholds_ends_test test = new();
        return test;
      end
      "plateau": begin
        hds_cfr_plateau_test test = new();
        return test;
      end
      "cpg_exhaust": begin
        hds_cfr_cpg_exhaust_test test = new();
        return test;
      end
      "peak_gap": begin
        hds_cfr_peak_gap_test test = new();
        return test;
      end
      "swap_in_flight": begin
        hds_cfr_swap_in_flight_test test = new();
        return test;
      end
      "strobe_closed": begin
        hds_cfr_strobe_closed_test test = new();
        return test;
      end
      "held_writes": begin
        hds_cfr_held_writes_test test = new();
        return test;
      end
      "enable_epoch": begin
        hds_cfr_enable_epoch_test test = new();
        return test;
      end
      "random_swaps": begin
        hds_cfr_random_swaps_test test = new();
        return test;
      end
      "reset_traffic": begin
        hds_cfr_reset_traffic_test test = new();
        return test;
      end
      "reset_first_cycle": begin
        hds_cfr_reset_first_cycle_test test = new();
        return test;
      end
      "random_init": begin
        hds_cfr_random_init_test test = new();
        return test;
      end
      "irq": begin
        hds_cfr_irq_test test = new();
        return test;
      end
      "random": begin
        hds_cfr_constrained_random_test test = new();
        return test;
      end
      "tready_low_one": begin
        hds_cfr_tready_test test = new("tready_low_one", 1'b0);
        return test;
      end
      "tready_low_many": begin
        hds_cfr_tready_test test = new("tready_low_many", 1'b1);
        return test;
      end
      default: return null;
    endcase
  endfunction
endpackage
