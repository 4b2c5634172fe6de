// ============================================================================
// hds_cfr_coverage.svh : cover points of the engine's test plan
// ============================================================================

// Bound into hds_cfr_top, so the ports take the top's own signals and the
// names below reach the stages and the register unit from there.
module hds_cfr_coverage
  import hds_cfr_pkg::*;
#(
    parameter int unsigned STAGES      = 2,
    parameter int unsigned CPGS        = 8,
    parameter int unsigned HALF_LENGTH = 32
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                 [      31:0] s_axis_tdata,
    input logic                              s_axis_tvalid,
    input logic                              m_axis_tvalid,
    input logic                              m_axis_tready,
    input logic                              frame_strobe,
    input logic                              psel,
    input logic                              regs_top_enable,
    input logic                              regs_top_ptr,
    input logic                              enable_rise,
    input logic                              accept,
    input logic                              top_regs_underflow,
    input logic                              top_regs_overflow,
    input hds_cfr_stage_event_t [STAGES-1:0] stage_regs_event,
    input logic                              irq
);

  localparam int unsigned Latency = engine_latency(STAGES, HALF_LENGTH);
  localparam int unsigned AgeWidth = $clog2(Latency + 2);

  // Detection stages, as hds_cfr_detect counts them
  localparam int unsigned MagnitudeStage = DirectionCount + 3;

  // Sample kinds at the input
  localparam int unsigned SampleOther = 0;
  localparam int unsigned SampleZero = 1;
  localparam int unsigned SampleFullScale = 2;
  localparam int unsigned SampleMinimum = 3;

  // Neighbours at the peak test. The enable stays low for at least two
  // cycles between epochs, so a neighbour of another epoch is always a gap.
  localparam bit NeighbourCounts = 1'b0;
  localparam bit NeighbourGap = 1'b1;

  // --------------------------------------------------------------------------
  // Probes into the stages
  // --------------------------------------------------------------------------
  logic [STAGES-1:0][CPGS-1:0] cpg_tap_gap;
  logic [STAGES-1:0][CPGS-1:0] cpg_tap_epoch;
  logic [STAGES-1:0][CPGS-1:0] cpg_old_copy;
  logic [STAGES-1:0]           test_enabled;
  logic [STAGES-1:0]           test_threshold_zero;
  logic [STAGES-1:0]           test_threshold_full;
  logic [STAGES-1:0]           test_plateau;
  logic [STAGES-1:0]           peak_found;
  logic [STAGES-1:0]           peak_next;
  logic [STAGES-1:0]           peak_previous;
  logic [STAGES-1:0][3:0]      limited;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage_probe
    hds_cfr_side_t      tap_side;
    hds_cfr_side_t      test_side;
    hds_cfr_side_t      next_side;
    hds_cfr_stage_cfg_t test_cfg;
    logic               previous_valid;

    assign tap_side = g_stage[stage].u_stage.u_cancel.stage_cancel_side;

    for (genvar cpg = 0; cpg < CPGS; cpg++) begin : g_cpg_probe
      logic                  busy;
      logic                  peak_tag;
      logic [EpochWidth-1:0] peak_epoch;

      assign busy       = g_stage[stage].u_stage.u_cancel.g_cpg[cpg].u_cpg.busy_q;
      assign peak_tag   = g_stage[stage].u_stage.u_cancel.g_cpg[cpg].u_cpg.peak_tag_q;
      assign peak_epoch = g_stage[stage].u_stage.u_cancel.g_cpg[cpg].u_cpg.peak_epoch_q;

      assign cpg_tap_gap[stage][cpg]   = busy && !tap_side.valid;
      assign cpg_tap_epoch[stage][cpg] = busy && tap_side.valid && (tap_side.epoch != peak_epoch);
      assign cpg_old_copy[stage][cpg]  = busy && (peak_tag == regs_top_ptr);
    end

    // Peak test
    assign test_side = g_stage[stage].u_stage.u_detect.side_this;
    assign test_cfg = g_stage[stage].u_stage.u_detect.cfg_this;
    assign next_side = g_stage[stage].u_stage.u_detect.side_s[MagnitudeStage];
    assign previous_valid = g_stage[stage].u_stage.u_detect.valid_s23;

    assign test_enabled[stage] = test_side.valid && test_cfg.enable;
    assign test_threshold_zero[stage] = test_enabled[stage] && (test_cfg.threshold == '0);
    assign test_threshold_full[stage] = test_enabled[stage] && (test_cfg.threshold == '1);
    assign test_plateau[stage] = test_enabled[stage]
        && g_stage[stage].u_stage.u_detect.above_threshold
        && g_stage[stage].u_stage.u_detect.next_counts
        && (g_stage[stage].u_stage.u_detect.magnitude_this ==
            g_stage[stage].u_stage.u_detect.magnitude_next);

    assign peak_found[stage] = g_stage[stage].u_stage.u_detect.peak_test;
    assign peak_next[stage] = next_side.valid ? NeighbourCounts : NeighbourGap;
    assign peak_previous[stage] = previous_valid ? NeighbourCounts : NeighbourGap;

    // Limit of each rail: I high, I low, Q high, Q low
    assign limited[stage] = g_stage[stage].u_stage.tapped_s2 ? {
        g_stage[stage].u_stage.limit_i.limited && !g_stage[stage].u_stage.diff_s2.i[RoundWidth],
        g_stage[stage].u_stage.limit_i.limited && g_stage[stage].u_stage.diff_s2.i[RoundWidth],
        g_stage[stage].u_stage.limit_q.limited && !g_stage[stage].u_stage.diff_s2.q[RoundWidth],
        g_stage[stage].u_stage.limit_q.limited && g_stage[stage].u_stage.diff_s2.q[RoundWidth]
    } : 4'b0000;
  end

  // --------------------------------------------------------------------------
  // Bench state
  // --------------------------------------------------------------------------
  // Not reset, because the reset itself is sampled against it
  logic [AgeWidth-1:0] beat_age_q = '1;
  logic                traffic;
  int unsigned         stall_run_q;

  assign traffic = beat_age_q <= AgeWidth'(Latency);

  always @(posedge clk) begin
    if (accept) begin
      beat_age_q <= '0;
    end else if (beat_age_q != '1) begin
      beat_age_q <= beat_age_q + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Covergroups
  // --------------------------------------------------------------------------
  int unsigned sample_kind;
  int unsigned stall_length;
  bit          reset_traffic;
  bit          next_kind;
  bit          previous_kind;
  bit          limit_bits    [4];

  covergroup cfr_build_cg;
    cp_stages: coverpoint STAGES {bins one = {1}; bins two = {2};}
    cp_cpgs: coverpoint CPGS {bins four = {4}; bins eight = {8};}
  endgroup

  covergroup cfr_sample_cg;
    cp_kind: coverpoint sample_kind {
      bins zero = {SampleZero};
      bins full_scale = {SampleFullScale};
      bins minimum = {SampleMinimum};
    }
  endgroup

  covergroup cfr_stall_cg;
    cp_length: coverpoint stall_length {bins one = {1}; bins many = {[2 : 1000000]};}
  endgroup

  covergroup cfr_reset_cg;
    cp_kind: coverpoint reset_traffic {bins idle = {1'b0}; bins traffic = {1'b1};}
  endgroup

  covergroup cfr_neighbour_cg;
    cp_next: coverpoint next_kind {bins counts = {NeighbourCounts}; bins gap = {NeighbourGap};}
    cp_previous: coverpoint previous_kind {
      bins counts = {NeighbourCounts};
      bins gap = {NeighbourGap};
    }
  endgroup

  covergroup cfr_limit_cg;
    cp_i_high: coverpoint limit_bits[3] {bins hit = {1'b1};}
    cp_i_low: coverpoint limit_bits[2] {bins hit = {1'b1};}
    cp_q_high: coverpoint limit_bits[1] {bins hit = {1'b1};}
    cp_q_low: coverpoint limit_bits[0] {bins hit = {1'b1};}
  endgroup

  cfr_build_cg     build_cg = new();
  cfr_sample_cg    sample_cg = new();
  cfr_stall_cg     stall_cg = new();
  cfr_reset_cg     reset_cg = new();
  cfr_neighbour_cg neighbour_cg = new();
  cfr_limit_cg     limit_cg = new();

  initial build_cg.sample();

  // Input samples
  always @(posedge clk) begin
    if (rst_n && accept) begin
      case (s_axis_tdata)
        32'h0000_0000: sample_kind = SampleZero;
        32'h7FFF_7FFF, 32'h7FFF_8001, 32'h8001_7FFF, 32'h8001_8001: sample_kind = SampleFullScale;
        32'h8000_8000: sample_kind = SampleMinimum;
        default: sample_kind = SampleOther;
      endcase
      sample_cg.sample();
    end
  end

  // m_axis_tready low while the hold register is full, by run length
  always @(posedge clk) begin
    if (!rst_n) begin
      stall_run_q <= 0;
    end else if (m_axis_tvalid && !m_axis_tready) begin
      stall_run_q <= stall_run_q + 1;
    end else begin
      if (stall_run_q > 0) begin
        stall_length = stall_run_q;
        stall_cg.sample();
      end
      stall_run_q <= 0;
    end
  end

  // Resets, idle or with beats in flight
  always @(negedge rst_n) begin
    reset_traffic = traffic;
    reset_cg.sample();
  end

  // Neighbours of each peak, and limited rails
  always @(posedge clk) begin
    if (rst_n) begin
      for (int stage = 0; stage < int'(STAGES); stage++) begin
        if (peak_found[stage]) begin
          next_kind     = peak_next[stage];
          previous_kind = peak_previous[stage];
          neighbour_cg.sample();
        end
        if (limited[stage] != '0) begin
          for (int rail = 0; rail < 4; rail++) limit_bits[rail] = limited[stage][rail];
          limit_cg.sample();
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Cover properties
  // --------------------------------------------------------------------------
  c_tap_gap :
  cover property (@(posedge clk) disable iff (!rst_n) cpg_tap_gap != '0);

  c_tap_other_epoch :
  cover property (@(posedge clk) disable iff (!rst_n) cpg_tap_epoch != '0);

  c_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) limited != '0);

  c_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) top_regs_overflow);

  c_underflow :
  cover property (@(posedge clk) disable iff (!rst_n) top_regs_underflow);

  c_swap_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) u_regs.flip_q && (cpg_old_copy != '0));

  c_swap_underflow :
  cover property (@(posedge clk) disable iff (!rst_n) u_regs.swap && top_regs_underflow);

  c_strobe_closed :
  cover property (@(posedge clk) disable iff (!rst_n) frame_strobe && u_regs.closed_q);

  c_reload :
  cover property (@(posedge clk) disable iff (!rst_n) u_regs.reload);

  c_threshold_zero :
  cover property (@(posedge clk) disable iff (!rst_n) test_threshold_zero != '0);

  c_threshold_full :
  cover property (@(posedge clk) disable iff (!rst_n) test_threshold_full != '0);

  c_plateau :
  cover property (@(posedge clk) disable iff (!rst_n) test_plateau != '0);

  c_later_stage_peak :
  cover property (@(posedge clk) disable iff (!rst_n) stage_regs_event[STAGES-1].peak && STAGES > 1);

  c_enable_fall_traffic :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(regs_top_enable) && traffic);

  c_enable_rise_traffic :
  cover property (@(posedge clk) disable iff (!rst_n) enable_rise && traffic);

  c_first_cycle :
  cover property (@(posedge clk) $rose(rst_n) && psel && s_axis_tvalid);

  c_irq :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(irq));

  // Wraps of the 16-bit counters
  c_peak_count_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      stage_regs_event[0].peak && (&u_regs.peak_count_q[0]));

  c_skip_count_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      stage_regs_event[0].skipped && (&u_regs.skip_count_q[0]));

endmodule

bind hds_cfr_top hds_cfr_coverage #(
    .STAGES     (STAGES),
    .CPGS       (CPGS),
    .HALF_LENGTH(HALF_LENGTH)
) u_coverage (.*);
