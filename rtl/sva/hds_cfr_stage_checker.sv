// ============================================================================
// hds_cfr_stage_checker.sv : assertions bound to hds_cfr_stage
// ============================================================================

module hds_cfr_stage_checker
  import hds_cfr_pkg::*;
#(
    parameter int unsigned HalfLength = 32
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input hds_cfr_slot_t                         prev_stage_slot,
    input hds_cfr_slot_t                         stage_next_slot,
    input hds_cfr_stage_event_t                  stage_regs_event,
    input hds_cfr_side_t                         delay_cancel_side,
    input hds_cfr_slot_t                         delay_stage_slot,
    input logic signed          [RoundWidth-1:0] cancel_stage_corr_i,
    input logic signed          [RoundWidth-1:0] cancel_stage_corr_q,
    input logic                                  cancel_stage_hit
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam int unsigned LandCycle = land_cycle(HalfLength);
  localparam int unsigned SubtractCycle = LandCycle + SumLatency;
  localparam int unsigned Latency = stage_latency(HalfLength);
  localparam int unsigned SettleWidth = $clog2(Latency + 1);
  localparam int Limit = 32767;

  typedef logic signed [SampleWidth-1:0] sample_t;
  typedef logic signed [RoundWidth-1:0] corr_t;

  // y = min(max(x - r, -32767), 32767) in plain integers
  function automatic sample_t expected_rail(sample_t sample, corr_t corr);
    int difference;
    difference = int'(sample) - int'(corr);
    if (difference > Limit) begin
      difference = Limit;
    end else if (difference < -Limit) begin
      difference = -Limit;
    end
    return sample_t'(difference);
  endfunction

  function automatic logic limited_rail(sample_t sample, corr_t corr);
    int difference;
    difference = int'(sample) - int'(corr);
    return difference > Limit || difference < -Limit;
  endfunction

  // --------------------------------------------------------------------------
  // Reference delay line
  // --------------------------------------------------------------------------
  hds_cfr_slot_t                   entry_s      [        1:Latency];
  logic                            hit_s        [1:SubtractLatency];
  corr_t                           corr_i_s     [1:SubtractLatency];
  corr_t                           corr_q_s     [1:SubtractLatency];
  logic          [SettleWidth-1:0] settle_count;
  hds_cfr_slot_t                   entry;
  logic                            tapped;
  logic                            settled;

  always_ff @(posedge clk) begin
    entry_s[1] <= prev_stage_slot;
    for (int unsigned stage = 2; stage <= Latency; stage++) begin
      entry_s[stage] <= entry_s[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    hit_s[1]    <= cancel_stage_hit;
    corr_i_s[1] <= cancel_stage_corr_i;
    corr_q_s[1] <= cancel_stage_corr_q;
    for (int unsigned stage = 2; stage <= SubtractLatency; stage++) begin
      hit_s[stage]    <= hit_s[stage-1];
      corr_i_s[stage] <= corr_i_s[stage-1];
      corr_q_s[stage] <= corr_q_s[stage-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_count <= '0;
    end else if (!settled) begin
      settle_count <= settle_count + 1'b1;
    end
  end

  assign settled = (settle_count == SettleWidth'(Latency));
  assign entry   = entry_s[Latency];
  assign tapped  = entry.side.valid && hit_s[SubtractLatency];

  // --------------------------------------------------------------------------
  // Slot input
  // --------------------------------------------------------------------------
  // The data registers of the path are not reset, so a gap slot may carry
  // old data until the predecessor's subtract has been flushed.
  a_input_gap_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      (settle_count >= SettleWidth'(SubtractLatency)) && !prev_stage_slot.side.valid
      |-> prev_stage_slot.i == '0 && prev_stage_slot.q == '0)
  else begin
    hds_sva_pkg::failed();
    $error("hds_cfr_stage: gap slot with data at the input");
  end

  // --------------------------------------------------------------------------
  // Delay line taps
  // --------------------------------------------------------------------------
  a_cancel_side :
  assert property (@(posedge clk) disable iff (!rst_n)
      (settle_count >= SettleWidth'(LandCycle))
      |-> delay_cancel_side == entry_s[LandCycle].side)
  else begin
    hds_sva_pkg::failed();
    $error("hds_cfr_stage: canceller side not delayed by %0d cycles", LandCycle);
  end

  a_subtract_side :
  assert property (@(posedge clk) disable iff (!rst_n)
      (settle_count >= SettleWidth'(SubtractCycle))
      |-> delay_stage_slot.side == entry_s[SubtractCycle].side)
  else begin
    hds_sva_pkg::failed();
    $error("hds_cfr_stage: subtract side not delayed by %0d cycles", SubtractCycle);
  end

  a_subtract_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      (settle_count >= SettleWidth'(SubtractCycle)) && delay_stage_slot.side.valid
      |-> delay_stage_slot.i == entry_s[SubtractCycle].i
          && delay_stage_slot.q == entry_s[SubtractCycle].q)
  else begin
    hds_sva_pkg::failed();
    $error("hds_cfr_stage: delay line data differs from its slot");
  end

  a_subtract_gap_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !delay_stage_slot.side.valid |-> delay_stage_slot.i == '0 && delay_stage_slot.q == '0)
  else begin
    hds_sva_pkg::failed();
    $error("hds_cfr_stage: delay line passes data of a slot that is not valid");
  end

  // --------------------------------------------------------------------------
  // Canceller at the boundary
  // --------------------------------------------------------------------------
  a_hit_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      cancel_stage_hit |-> delay_stage_slot.side.valid)
  else begin
    hds_sva_pkg::failed();
    $error("hds_cfr_stage: tap on a slot that is not valid");
  end

  a_no_hit_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cancel_stage_hit |-> cancel_stage_corr_i == '0 && cancel_stage_corr_q == '0)
  else begin
    hds_sva_pkg::failed();
    $error("hds_cfr_stage: correction without a tap");
  end

  a_hit_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      cancel_stage_hit
  ) && (!cancel_stage_hit || !$isunknown(
      {cancel_stage_corr_i, cancel_stage_corr_q}
  )))
  else begin
    hds_sva_pkg::failed();
    $error("hds_cfr_stage: unknown tap or correction");
  end

  // --------------------------------------------------------------------------
  // Slot output
  // --------------------------------------------------------------------------
  a_fill_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !settled |-> stage_next_slot.side == '0)
  else begin
    hds_sva_pkg::failed();
    $error("hds_cfr_stage: slot leaves within %0d cycles of reset", Latency);
  end

  a_side_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled |-> stage_next_slot.side == entry.side)
  else begin
    hds_sva_pkg::failed();
    $error("hds_cfr_stage: valid, tag or epoch not delayed by %0d cycles", Latency);
  end

  a_output_known :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> !$isunknown(stage_next_slot))
  else begin
    hds_sva_pkg::failed();
    $error("hds_cfr_stage: unknown output");
  end

  a_gap_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && !stage_next_slot.side.valid
      |-> stage_next_slot.i == '0 && stage_next_slot.q == '0)
  else begin
    hds_sva_pkg::failed();
    $error("hds_cfr_stage: gap slot leaves with data");
  end

  a_untapped_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && entry.side.valid && !tapped
      |-> stage_next_slot.i == entry.i && stage_next_slot.q == entry.q)
  else begin
    hds_sva_pkg::failed();
    $error("hds_cfr_stage: slot without a tap leaves changed");
  end

  a_tapped_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && tapped
      |-> stage_next_slot.i == expected_rail(
      entry.i, corr_i_s[SubtractLatency]
  ) && stage_next_slot.q == expected_rail(
      entry.q, corr_q_s[SubtractLatency]
  ))
  else begin
    hds_sva_pkg::failed();
    $error("hds_cfr_stage: subtract or limit differs from x - r");
  end

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  a_saturated_event :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> $past(
      stage_regs_event.saturated
  ) == (tapped && (limited_rail(
      entry.i, corr_i_s[SubtractLatency]
  ) || limited_rail(
      entry.q, corr_q_s[SubtractLatency]
  ))))
  else begin
    hds_sva_pkg::failed();
    $error("hds_cfr_stage: saturation event differs from the limit of its slot");
  end

  a_skipped_peak :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_regs_event.skipped |-> stage_regs_event.peak)
  else begin
    hds_sva_pkg::failed();
    $error("hds_cfr_stage: skip without a peak");
  end

endmodule

bind hds_cfr_stage hds_cfr_stage_checker #(.HalfLength(HalfLength)) u_checker (.*);
