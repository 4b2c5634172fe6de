// ============================================================================
// hds_dpd_tests_pkg.sv : tests of the predistorter and their factory
// ============================================================================

package hds_dpd_tests_pkg;
  timeunit 1ns;
  timeprecision 1ps;

  import hds_dpd_env_pkg::*;

  `include "hds_dpd_test_utils.svh"
  `include "hds_dpd_path_tests.svh"
  `include "hds_dpd_adapt_tests.svh"
  `include "hds_dpd_random_tests.svh"
  `include "hds_dpd_target_tests.svh"
  `include "hds_dpd_gain_tests.svh"
  `include "hds_dpd_step_tests.svh"

  function automatic hds_dpd_base_test create_own_test(string name);
    case (name)
      "smoke": begin
        hds_dpd_smoke_test test = new();
        return test;
      end
      "latency": begin
        hds_dpd_latency_test test = new();
        return test;
      end
      "registers": begin
        hds_dpd_registers_test test = new();
        return test;
      end
      "bypass": begin
        hds_dpd_bypass_test test = new();
        return test;
      end
      "symmetry": begin
        hds_dpd_symmetry_test test = new();
        return test;
      end
      "interpolation": begin
        hds_dpd_interpolation_test test = new();
        return test;
      end
      "clamp_limits": begin
        hds_dpd_clamp_limits_test test = new();
        return test;
      end
      "offsets": begin
        hds_dpd_offsets_test test = new();
        return test;
      end
      "zero_feedback": begin
        hds_dpd_zero_feedback_test test = new();
        return test;
      end
      "delay_ends": begin
        hds_dpd_delay_ends_test test = new();
        return test;
      end
      "fb_gaps": begin
        hds_dpd_fb_gaps_test test = new();
        return test;
      end
      "delay_change": begin
        hds_dpd_delay_change_test test = new();
        return test;
      end
      "swap_gap": begin
        hds_dpd_swap_gap_test test = new();
        return test;
      end
      "strobe_closed": begin
        hds_dpd_strobe_closed_test test = new();
        return test;
      end
      "shadow_write_adapting": begin
        hds_dpd_shadow_write_adapting_test test = new();
        return test;
      end
      "restart_between_blocks": begin
        hds_dpd_restart_test test = new("restart_between_blocks", 1'b0);
        return test;
      end
      "restart_mid_pass": begin
        hds_dpd_restart_test test = new("restart_mid_pass", 1'b1);
        return test;
      end
      "arm_restart": begin
        hds_dpd_arm_restart_test test = new();
        return test;
      end
      "block_lengths": begin
        hds_dpd_block_lengths_test test = new();
        return test;
      end
      "reset_mid_pass": begin
        hds_dpd_reset_mid_pass_test test = new();
        return test;
      end
      "reset_traffic": begin
        hds_dpd_reset_traffic_test test = new();
        return test;
      end
      "random": begin
        hds_dpd_constrained_random_test test = new();
        return test;
      end
      "gain_steps": begin
        hds_dpd_gain_steps_test test = new();
        return test;
      end
      "gain_floor": begin
        hds_dpd_gain_floor_test test = new();
        return test;
      end
      "gain_ceiling": begin
        hds_dpd_gain_ceiling_test test = new();
        return test;
      end
      "step_edge": begin
        hds_dpd_step_edge_test test = new();
        return test;
      end
      default: return create_target_test(name);
    endcase
  endfunction

  // random_init_<test> runs <test>; the run starts the design from a random state
  function automatic hds_dpd_base_test create_test(string name);
    string prefix = "random_init_";
    if (name.len() > prefix.len() && name.substr(0, prefix.len() - 1) == prefix) begin
      return create_own_test(name.substr(prefix.len(), name.len() - 1));
    end
    return create_own_test(name);
  endfunction
endpackage
