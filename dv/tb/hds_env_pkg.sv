// ============================================================================
// hds_env_pkg.sv : top-level verification environment
// ============================================================================

package hds_env_pkg;
  timeunit 1ns;
  timeprecision 1ps;

  // --------------------------------------------------------------------------
  // Reference models
  // --------------------------------------------------------------------------
  import "DPI-C" function void hds_model_sample(
    input int tdata, input int valid, input int gain, input int a1, input int a2,
    input int offset1, input int offset2, output int phase1, output int phase2,
    output int i1, output int q1, output int i2, output int q2, output int flags);
  import "DPI-C" function void hds_real_sample(
    input int tdata, input int valid, input int gain, input int a1, input int a2,
    input int offset1, input int offset2, output real phase1, output real phase2);
  import "DPI-C" function void hds_model_gain(
    input int tdata, input int gain, output int i, output int q, output int saturated);

  // --------------------------------------------------------------------------
  // Figures of the interface specification
  // --------------------------------------------------------------------------
  localparam real         ClockPeriod       = 12.5;   // ns, 80 MHz
  localparam real         FirstEdge         = 6.25;   // ns, first rising edge
  localparam longint unsigned LatencyCartesian = 119;
  localparam longint unsigned LatencyPhaseOnly = 100;
  localparam longint unsigned MaxLatency       = 128;
  localparam bit [15:0]   IdlePhase1        = 16'h4000;
  localparam bit [15:0]   IdlePhase2        = 16'hC000;
  localparam int          CartAmplitude     = 8000;
  localparam real         CartLevelDb       = 0.01;
  localparam real         PhaseMaxLsb       = 4.0;
  localparam real         PhaseRmsLsb       = 1.0;
  localparam int unsigned RmsMinimumSamples = 256;
  localparam int unsigned ErrorTextLimit    = 200;
  localparam real         TwoPi             = 6.283185307179586;
  localparam int unsigned OffsetTenDegrees  = 1820;   // 10 degrees in 16-bit turns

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

  function automatic real cart_level_db(bit [13:0] i_word, bit [13:0] q_word);
    real i_value = real'($signed(i_word));
    real q_value = real'($signed(q_word));
    real amplitude = $sqrt(i_value * i_value + q_value * q_value);
    if (amplitude == 0.0) return -1000.0;
    return 20.0 * $log10(amplitude / real'(CartAmplitude));
  endfunction

  `include "hds_reg_map.svh"
  `include "hds_log.svh"
  `include "hds_config.svh"
  `include "hds_cycle.svh"
  `include "hds_sample_beat.svh"
  `include "hds_stream_driver.svh"
  `include "hds_apb_driver.svh"
  `include "hds_strobe_driver.svh"
  `include "hds_monitor.svh"
  `include "hds_reg_model.svh"
  `include "hds_coverage.svh"
  `include "hds_scoreboard.svh"
  `include "hds_stimulus.svh"
  `include "hds_env.svh"

endpackage
