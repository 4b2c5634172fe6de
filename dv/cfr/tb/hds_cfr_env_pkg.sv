// ============================================================================
// hds_cfr_env_pkg.sv : verification environment of the engine
// ============================================================================

package hds_cfr_env_pkg;
  timeunit 1ns;
  timeprecision 1ps;

  // --------------------------------------------------------------------------
  // Models
  // --------------------------------------------------------------------------
  import "DPI-C" function void hds_cfr_model_init(
    input int stages, input int cpgs, input int half_length);
  import "DPI-C" function void hds_cfr_model_set_stage(
    input int copy, input int stage, input int enable, input int threshold);
  import "DPI-C" function void hds_cfr_model_set_tap(input int copy, input int k, input int tap);
  import "DPI-C" function int hds_cfr_model_push(
    input int valid, input int tag, input int epoch, input int i, input int q,
    output int out_valid, output int out_i, output int out_q, output int out_events);
  import "DPI-C" function int hds_cfr_model_delay();
  import "DPI-C" function int hds_cfr_model_peaks(input int stage);
  import "DPI-C" function int hds_cfr_model_skips(input int stage);
  import "DPI-C" function void hds_cfr_real_last(output real out_i, output real out_q);

  // --------------------------------------------------------------------------
  // Figures of the specification and of the bench
  // --------------------------------------------------------------------------
  localparam real         ClockPeriod       = 12.5;   // ns, 80 MHz
  localparam real         FirstEdge         = 6.25;   // ns, first rising edge
  localparam real         RealMaxLsb        = 4.0;
  localparam real         RealRmsLsb        = 1.0;
  localparam real         IsolatedBoundLsb  = 2.5;
  localparam int unsigned RmsMinimumSamples = 256;
  localparam int unsigned ErrorTextLimit    = 200;
  localparam real         TwoPi             = 6.283185307179586;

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

  // Rails of a sample word, I in bits 15:0 and Q in bits 31:16
  function automatic int word_i(bit [31:0] word);
    int value = $signed(word[15:0]);
    return value;
  endfunction

  function automatic int word_q(bit [31:0] word);
    int value = $signed(word[31:16]);
    return value;
  endfunction

  `include "hds_cfr_reg_map.svh"
  `include "hds_log.svh"
  `include "hds_cfr_config.svh"
  `include "hds_cfr_cycle.svh"
  `include "hds_sample_beat.svh"
  `include "hds_stream_driver.svh"
  `include "hds_apb_driver.svh"
  `include "hds_strobe_driver.svh"
  `include "hds_cfr_sink_driver.svh"
  `include "hds_cfr_monitor.svh"
  `include "hds_cfr_reg_model.svh"
  `include "hds_cfr_scoreboard.svh"
  `include "hds_cfr_stimulus.svh"
  `include "hds_cfr_env.svh"

endpackage
