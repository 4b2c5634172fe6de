// ============================================================================
// hds_dpd_env_pkg.sv : verification environment of the predistorter
// ============================================================================

package hds_dpd_env_pkg;
  timeunit 1ns;
  timeprecision 1ps;

  // --------------------------------------------------------------------------
  // Bit-exact model
  // --------------------------------------------------------------------------
  import "DPI-C" function void hds_dpd_model_correct(
    input int phase1, input int phase2, input int enable, input int table1[64],
    input int table2[64], output int corrected1, output int corrected2);
  import "DPI-C" function void hds_dpd_model_rotate(
    input int phase, output int out_i, output int out_q);
  import "DPI-C" function chandle hds_dpd_model_new();
  import "DPI-C" function void hds_dpd_model_free(input chandle model);
  import "DPI-C" function void hds_dpd_model_restart(input chandle model);
  import "DPI-C" function void hds_dpd_model_block(input chandle model);
  import "DPI-C" function void hds_dpd_model_pair(
    input chandle model, input int phase1, input int phase2, input int corrected1,
    input int corrected2, input int fb_i, input int fb_q, input int a1, input int a2,
    input int o1, input int o2);
  import "DPI-C" function int hds_dpd_model_decide(
    input chandle model, input int qmin, output int quality);
  import "DPI-C" function int hds_dpd_model_pass(
    input chandle model, input int step_exp, input int kappa_exp, input int eta_exp,
    input int limit, input int a1, input int a2, input int table1[64], input int table2[64],
    output int new_table1[64], output int new_table2[64]);
  import "DPI-C" function int hds_dpd_model_gain(
    input chandle model, output int re, output int im, output int shift);
  import "DPI-C" function void hds_dpd_model_block_sums(
    input chandle model, output longint corr_re, output longint corr_im,
    output longint ref_power, output longint fb_power);
  import "DPI-C" function void hds_dpd_model_pass_steps(
    input chandle model, input int bin, output int c_sign, output int c_mant, output int c_exp,
    output int d_sign, output int d_mant, output int d_exp);

  // --------------------------------------------------------------------------
  // Double-precision model and plant
  // --------------------------------------------------------------------------
  import "DPI-C" function void hds_dpd_real_correct(
    input int phase1, input int phase2, input int enable, input int table1[64],
    input int table2[64], output real corrected1, output real corrected2);
  import "DPI-C" function void hds_dpd_real_rotate(
    input int phase, output real out_i, output real out_q);
  import "DPI-C" function chandle hds_dpd_plant_new(
    input int variant, input int seed, input int a1, input int a2, input real snr_db);
  import "DPI-C" function void hds_dpd_plant_free(input chandle plant);
  import "DPI-C" function void hds_dpd_plant_sample(
    input chandle plant, input int phase1, input int phase2, output int fb_i, output int fb_q,
    output real out_re, output real out_im);

  // --------------------------------------------------------------------------
  // Figures of the specification and of the bench
  // --------------------------------------------------------------------------
  localparam real         ClockPeriod      = 12.5;  // ns, 80 MHz
  localparam real         FirstEdge        = 6.25;  // ns, first rising edge
  localparam real         PhaseBoundLsb    = 1.0;
  localparam real         CartMaxLsb       = 4.0;
  localparam real         CartRmsLsb       = 1.0;
  localparam real         AmplitudeBoundDb = 0.01;
  localparam real         CartAmplitude    = 8000.0;
  localparam int unsigned ErrorTextLimit   = 200;
  localparam int unsigned Lookahead        = 3;  // edges the scoreboard waits to see irq

  // --------------------------------------------------------------------------
  // Edge numbering: edge n is the n-th rising edge of clk
  // --------------------------------------------------------------------------
  function automatic longint unsigned edge_now();
    real now = $realtime;
    if (now < FirstEdge) return 0;
    return longint'($floor((now - FirstEdge) / ClockPeriod)) + 1;
  endfunction

  // Drivers change inputs one nanosecond after a rising edge
  function automatic bit at_drive_point();
    real now = $realtime;
    if (now < FirstEdge) return 1'b0;
    return now - FirstEdge - ClockPeriod * real'(edge_now() - 1) == 1.0;
  endfunction

  // Edge that messages name: after a falling edge the monitor works on the next edge
  function automatic longint unsigned edge_label();
    real now = $realtime;
    if (now < FirstEdge) return 0;
    if (now - FirstEdge - ClockPeriod * real'(edge_now() - 1) >= ClockPeriod / 2.0) begin
      return edge_now() + 1;
    end
    return edge_now();
  endfunction

  // Signed 24-bit table entry
  function automatic int entry_value(bit [31:0] word);
    int value = $signed(word[23:0]);
    return value;
  endfunction

  function automatic int rail(bit [15:0] word);
    int value = $signed(word);
    return value;
  endfunction

  // Distance of two phase words in LSB, across the wrap
  function automatic real phase_distance(real a, real b);
    real difference = a - b;
    while (difference > 32768.0) difference -= 65536.0;
    while (difference < -32768.0) difference += 65536.0;
    return difference < 0.0 ? -difference : difference;
  endfunction

  `include "hds_dpd_reg_map.svh"
  `include "hds_log.svh"
  `include "hds_dpd_config.svh"
  `include "hds_dpd_cycle.svh"
  `include "hds_apb_driver.svh"
  `include "hds_strobe_driver.svh"
  `include "hds_dpd_drivers.svh"
  `include "hds_dpd_monitor.svh"
  `include "hds_dpd_coverage.svh"
  `include "hds_dpd_reg_model.svh"
  `include "hds_dpd_scoreboard.svh"
  `include "hds_dpd_env.svh"

endpackage
