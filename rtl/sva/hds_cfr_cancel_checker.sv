// ============================================================================
// hds_cfr_cancel_checker.sv : CPG allocation and landing assertions
// ============================================================================

module hds_cfr_cancel_checker
  import hds_cfr_pkg::*;
#(
    parameter int unsigned Cpgs       = 8,
    parameter int unsigned HalfLength = 32
) (
    // The checker reads only some fields of the structs
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                                           clk,
    input logic                                                           rst_n,
    input hds_cfr_peak_t                                                  detect_cancel_peak,
    input logic          [           1:0][    HalfLength:0][TapWidth-1:0] regs_cancel_pulse,
    input hds_cfr_side_t                                                  stage_cancel_side,
    input logic signed   [RoundWidth-1:0]                                 cancel_stage_corr_i,
    input logic signed   [RoundWidth-1:0]                                 cancel_stage_corr_q,
    input logic                                                           cancel_stage_hit,
    input logic                                                           cancel_stage_peak,
    input logic                                                           cancel_stage_skipped,
    // Internals of the unit
    input logic          [      Cpgs-1:0]                                 cpg_cancel_busy,
    input logic          [      Cpgs-1:0]                                 cpg_cancel_last,
    input logic          [      Cpgs-1:0]                                 cancel_cpg_take,
    input logic          [      Cpgs-1:0]                                 cpg_sum_hit_s3,
    input logic          [      Cpgs-1:0][ProductWidth-1:0]               cpg_sum_product_i_s3,
    input logic          [      Cpgs-1:0][ProductWidth-1:0]               cpg_sum_product_q_s3
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned Taps = 2 * HalfLength + 1;
  localparam int unsigned RemainingWidth = $clog2(Taps + 1);
  localparam int unsigned CpgLatency = 3;  // land cycle to the registered product
  localparam int unsigned SettledWidth = $clog2(SumLatency + 1);
  localparam int unsigned TapIndexWidth = $clog2(Taps);

  typedef logic signed [CorrWidth-1:0] corr_t;
  typedef logic signed [ProductWidth-1:0] product_t;

  // --------------------------------------------------------------------------
  // Reference state
  // --------------------------------------------------------------------------
  // Each CPG's remaining taps, epoch, copy and scalar, driven only by the
  // takes, and the edges since reset, up to SumLatency
  logic  [RemainingWidth-1:0]                   remaining_q     [Cpgs];
  logic  [    EpochWidth-1:0]                   epoch_q         [Cpgs];
  logic                                         tag_q           [Cpgs];
  corr_t                                        peak_corr_q     [Cpgs] [2];
  logic  [          Cpgs-1:0][ProductWidth-1:0] model_product_i;
  logic  [          Cpgs-1:0][ProductWidth-1:0] model_product_q;
  logic  [          Cpgs-1:0]                   model_busy;
  logic  [          Cpgs-1:0]                   model_last;
  logic  [          Cpgs-1:0]                   model_free;
  logic  [          Cpgs-1:0]                   model_lowest;
  logic  [          Cpgs-1:0]                   model_land;
  logic  [  SettledWidth-1:0]                   settled_q;

  for (genvar cpg = 0; cpg < Cpgs; cpg++) begin : g_model
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        remaining_q[cpg] <= '0;
        epoch_q[cpg]     <= '0;
      end else if (cancel_cpg_take[cpg]) begin
        remaining_q[cpg] <= RemainingWidth'(Taps);
        epoch_q[cpg]     <= detect_cancel_peak.epoch;
      end else if (remaining_q[cpg] != '0) begin
        remaining_q[cpg] <= remaining_q[cpg] - 1'b1;
      end
    end

    assign model_busy[cpg] = remaining_q[cpg] != '0;
    assign model_last[cpg] = remaining_q[cpg] == RemainingWidth'(1'b1);
    assign model_land[cpg] = model_busy[cpg] && stage_cancel_side.valid &&
        (stage_cancel_side.epoch == epoch_q[cpg]);

    // Products of the tap that lands, from the simulator's own multiply
    always_ff @(posedge clk) begin
      if (cancel_cpg_take[cpg]) begin
        tag_q[cpg]    <= detect_cancel_peak.tag;
        peak_corr_q[cpg][0] <= detect_cancel_peak.c_i;
        peak_corr_q[cpg][1] <= detect_cancel_peak.c_q;
      end
    end

    logic     [TapIndexWidth-1:0] tap_index;
    logic     [TapIndexWidth-1:0] distance;
    product_t                     tap;
    product_t                     product_i;
    product_t                     product_q;

    assign tap_index = TapIndexWidth'(Taps - remaining_q[cpg]);
    assign distance = (tap_index < TapIndexWidth'(HalfLength)) ?
        TapIndexWidth'(HalfLength) - tap_index : tap_index - TapIndexWidth'(HalfLength);
    assign tap = ProductWidth'($signed(regs_cancel_pulse[tag_q[cpg]][distance]));
    assign product_i = ProductWidth'(peak_corr_q[cpg][0]) * tap;
    assign product_q = ProductWidth'(peak_corr_q[cpg][1]) * tap;
    assign model_product_i[cpg] = model_land[cpg] ? $unsigned(product_i) : '0;
    assign model_product_q[cpg] = model_land[cpg] ? $unsigned(product_q) : '0;
  end

  assign model_free   = ~model_busy | model_last;
  assign model_lowest = model_free & (~model_free + 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= '0;
    end else if (settled_q != SettledWidth'(SumLatency)) begin
      settled_q <= settled_q + 1'b1;
    end
  end

  // ==========================================================================
  // Allocation and release
  // ==========================================================================
  a_take_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cancel_cpg_take))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_take_lowest_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      detect_cancel_peak.peak && (model_free != '0) |-> cancel_cpg_take == model_lowest)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_take_peak :
  assert property (@(posedge clk) disable iff (!rst_n)
      !detect_cancel_peak.peak |-> cancel_cpg_take == '0)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // A CPG is never taken again before its last tap
  a_take_free_only :
  assert property (@(posedge clk) disable iff (!rst_n) (cancel_cpg_take & ~model_free) == '0)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // Every take runs exactly 2M + 1 taps and then frees
  a_busy_taps :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpg_cancel_busy == model_busy && cpg_cancel_last == (model_busy & model_last))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // Sampled on the falling edge, after the first rising edge of a reset from
  // power-up has cleared the busy flags
  a_reset_free :
  assert property (@(negedge clk) !rst_n |-> cpg_cancel_busy == '0 && !cancel_stage_hit)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // ==========================================================================
  // Events
  // ==========================================================================
  a_peak_event :
  assert property (@(posedge clk) disable iff (!rst_n) cancel_stage_peak == detect_cancel_peak.peak)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_skip_all_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      cancel_stage_skipped == (detect_cancel_peak.peak && (model_free == '0)))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_events_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {cancel_stage_peak, cancel_stage_skipped, cancel_stage_hit, cpg_cancel_busy}
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // ==========================================================================
  // Landing
  // ==========================================================================
  // Taps land only on valid slots of the peak's own epoch, and only while the
  // CPG runs
  a_land_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      (settled_q >= SettledWidth'(CpgLatency)) |-> cpg_sum_hit_s3 == $past(
      model_land, CpgLatency
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_miss_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      (settled_q >= SettledWidth'(CpgLatency)) |-> (cpg_sum_hit_s3 != '0) || ((cpg_sum_product_i_s3 == '0)
      && (cpg_sum_product_q_s3 == '0)))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_products :
  assert property (@(posedge clk) disable iff (!rst_n)
      (settled_q >= SettledWidth'(CpgLatency)) |->
      cpg_sum_product_i_s3 == $past(
      model_product_i, CpgLatency
  ) && cpg_sum_product_q_s3 == $past(
      model_product_q, CpgLatency
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_hit_land :
  assert property (@(posedge clk) disable iff (!rst_n)
      (settled_q == SettledWidth'(SumLatency)) |-> cancel_stage_hit == $past(
      model_land != '0, SumLatency
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_hit_busy :
  assert property (@(posedge clk) disable iff (!rst_n) cancel_stage_hit |-> $past(
      cpg_cancel_busy != '0, SumLatency
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_corr_no_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cancel_stage_hit |-> cancel_stage_corr_i == '0 && cancel_stage_corr_q == '0)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // ==========================================================================
  // Coverage
  // ==========================================================================
  c_all_busy :
  cover property (@(posedge clk) disable iff (!rst_n) model_free == '0);

  c_skipped :
  cover property (@(posedge clk) disable iff (!rst_n) cancel_stage_skipped);

  c_take_last :
  cover property (@(posedge clk) disable iff (!rst_n) (cancel_cpg_take & model_last) != '0);

  c_all_land :
  cover property (@(posedge clk) disable iff (!rst_n) cpg_sum_hit_s3 == '1);

endmodule

bind hds_cfr_cancel hds_cfr_cancel_checker #(
    .Cpgs      (Cpgs),
    .HalfLength(HalfLength)
) u_checker (.*);
