// ============================================================================
// hds_cfr_cancel.sv : CPG pool, allocation and cancellation sum
// ============================================================================

module hds_cfr_cancel
  import hds_cfr_pkg::*;
#(
    parameter int unsigned Cpgs       = 8,
    parameter int unsigned HalfLength = 32
) (
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  hds_cfr_peak_t                                              detect_cancel_peak,
    input  logic          [           1:0][HalfLength:0][TapWidth-1:0] regs_cancel_pulse,
    input  hds_cfr_side_t                                              stage_cancel_side,
    output logic signed   [RoundWidth-1:0]                             cancel_stage_corr_i,
    output logic signed   [RoundWidth-1:0]                             cancel_stage_corr_q,
    output logic                                                       cancel_stage_hit,
    output logic                                                       cancel_stage_peak,
    output logic                                                       cancel_stage_skipped
);

  if (Cpgs < 1 || Cpgs > MaxCpgs) begin : g_bad_cpgs
    $error("hds_cfr_cancel: %0d CPGs, 1 to %0d supported", Cpgs, MaxCpgs);
  end

  if (HalfLength < 2 || HalfLength > MaxHalfLength) begin : g_bad_half_length
    $error("hds_cfr_cancel: half-length %0d, 2 to %0d supported", HalfLength, MaxHalfLength);
  end

  // --------------------------------------------------------------------------
  // Allocation
  // --------------------------------------------------------------------------
  // A CPG in its last tap is free, so a peak in the slot in which it frees
  // takes it at the same edge.
  logic [Cpgs-1:0] cpg_cancel_busy;
  logic [Cpgs-1:0] cpg_cancel_last;
  logic [Cpgs-1:0] free;
  logic [Cpgs-1:0] lowest_free;
  logic [Cpgs-1:0] cancel_cpg_take;

  assign free = ~cpg_cancel_busy | cpg_cancel_last;
  assign lowest_free = free & (~free + 1'b1);
  assign cancel_cpg_take = detect_cancel_peak.peak ? lowest_free : '0;

  // Events
  assign cancel_stage_peak = detect_cancel_peak.peak;
  assign cancel_stage_skipped = detect_cancel_peak.peak && (free == '0);

  // --------------------------------------------------------------------------
  // Pulse generators
  // --------------------------------------------------------------------------
  logic [Cpgs-1:0]                   cpg_sum_hit_s3;
  logic [Cpgs-1:0][ProductWidth-1:0] cpg_sum_product_i_s3;
  logic [Cpgs-1:0][ProductWidth-1:0] cpg_sum_product_q_s3;

  for (genvar cpg = 0; cpg < Cpgs; cpg++) begin : g_cpg
    hds_cfr_cpg #(
        .HalfLength(HalfLength)
    ) u_cpg (
        .clk                 (clk),
        .rst_n               (rst_n),
        .cancel_cpg_take     (cancel_cpg_take[cpg]),
        .detect_cpg_peak     (detect_cancel_peak),
        .regs_cpg_pulse      (regs_cancel_pulse),
        .stage_cpg_side      (stage_cancel_side),
        .cpg_cancel_busy     (cpg_cancel_busy[cpg]),
        .cpg_cancel_last     (cpg_cancel_last[cpg]),
        .cpg_sum_hit_s3      (cpg_sum_hit_s3[cpg]),
        .cpg_sum_product_i_s3(cpg_sum_product_i_s3[cpg]),
        .cpg_sum_product_q_s3(cpg_sum_product_q_s3[cpg])
    );
  end

  // --------------------------------------------------------------------------
  // Sum
  // --------------------------------------------------------------------------
  hds_cfr_sum #(
      .Cpgs(Cpgs)
  ) u_sum (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cpg_sum_hit_s3      (cpg_sum_hit_s3),
      .cpg_sum_product_i_s3(cpg_sum_product_i_s3),
      .cpg_sum_product_q_s3(cpg_sum_product_q_s3),
      .sum_cancel_corr_i_s9(cancel_stage_corr_i),
      .sum_cancel_corr_q_s9(cancel_stage_corr_q),
      .sum_cancel_hit_s9   (cancel_stage_hit)
  );

endmodule
