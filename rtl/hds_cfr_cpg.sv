// ============================================================================
// hds_cfr_cpg.sv : one cancellation pulse generator
// ============================================================================

module hds_cfr_cpg
  import hds_cfr_pkg::*;
#(
    parameter int unsigned HalfLength = 32
) (
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  logic                                                         cancel_cpg_take,
    input  logic          [             1:0][HalfLength:0][TapWidth-1:0] regs_cpg_pulse,
    // The take stands in for the peak bit, and the slot's tag is not read
    // because the pulse copy is the peak's.
    /* verilator lint_off UNUSEDSIGNAL */
    input  hds_cfr_peak_t                                                detect_cpg_peak,
    input  hds_cfr_side_t                                                stage_cpg_side,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                         cpg_cancel_busy,
    output logic                                                         cpg_cancel_last,
    output logic                                                         cpg_sum_hit_s3,
    output logic          [ProductWidth-1:0]                             cpg_sum_product_i_s3,
    output logic          [ProductWidth-1:0]                             cpg_sum_product_q_s3
);

  localparam int unsigned Taps = 2 * HalfLength + 1;
  localparam int unsigned TapIndexWidth = $clog2(Taps);
  localparam int unsigned DistanceWidth = $clog2(HalfLength + 1);
  localparam int unsigned LowWidth = TapWidth / 2;
  localparam int unsigned HighWidth = TapWidth - LowWidth;
  localparam int unsigned PartialLowWidth = CorrWidth + LowWidth + 1;
  localparam int unsigned PartialHighWidth = CorrWidth + HighWidth;

  typedef logic [TapIndexWidth-1:0] tap_index_t;
  typedef logic signed [CorrWidth-1:0] corr_t;

  // --------------------------------------------------------------------------
  // Busy state and tap index
  // --------------------------------------------------------------------------
  logic       busy_q;
  tap_index_t tap_q;

  assign cpg_cancel_busy = busy_q;
  assign cpg_cancel_last = busy_q && (tap_q == tap_index_t'(Taps - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      tap_q  <= '0;
    end else if (cancel_cpg_take) begin
      busy_q <= 1'b1;
      tap_q  <= '0;
    end else if (busy_q) begin
      busy_q <= !cpg_cancel_last;
      tap_q  <= cpg_cancel_last ? '0 : tap_q + 1'b1;
    end
  end

  // Peak latch
  logic                   peak_tag_q;
  logic  [EpochWidth-1:0] peak_epoch_q;
  corr_t                  peak_corr_q  [2];

  always_ff @(posedge clk) begin
    if (cancel_cpg_take) begin
      peak_tag_q     <= detect_cpg_peak.tag;
      peak_epoch_q   <= detect_cpg_peak.epoch;
      peak_corr_q[0] <= detect_cpg_peak.c_i;
      peak_corr_q[1] <= detect_cpg_peak.c_q;
    end
  end

  // --------------------------------------------------------------------------
  // Land test and pulse read
  // --------------------------------------------------------------------------
  logic                                               land;
  logic        [     DistanceWidth-1:0]               distance;
  logic signed [          TapWidth-1:0]               tap;
  logic        [(1<<DistanceWidth)-1:0][TapWidth-1:0] pulse;

  assign land = busy_q && stage_cpg_side.valid && (stage_cpg_side.epoch == peak_epoch_q);

  assign distance = (tap_q < tap_index_t'(HalfLength)) ?
      DistanceWidth'(tap_index_t'(HalfLength) - tap_q) :
      DistanceWidth'(tap_q - tap_index_t'(HalfLength));

  // The copy is padded to a power of two so that no read index falls outside
  // it, although the distance never passes M.
  always_comb begin
    pulse = '0;
    pulse[HalfLength:0] = regs_cpg_pulse[peak_tag_q];
  end

  assign tap = $signed(pulse[distance]);

  // Stage 1: a tap that does not land goes on as a zero product
  logic                       land_s1;
  logic signed [TapWidth-1:0] tap_s1;
  corr_t                      corr_s1 [2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_s1 <= 1'b0;
    end else begin
      land_s1 <= land;
    end
  end

  always_ff @(posedge clk) begin
    tap_s1     <= land ? tap : TapWidth'(0);
    corr_s1[0] <= land ? peak_corr_q[0] : corr_t'(0);
    corr_s1[1] <= land ? peak_corr_q[1] : corr_t'(0);
  end

  // --------------------------------------------------------------------------
  // Products
  // --------------------------------------------------------------------------
  logic                               land_s2;
  logic signed [ PartialLowWidth-1:0] partial_low_s2 [2];
  logic signed [PartialHighWidth-1:0] partial_high_s2[2];
  logic signed [    ProductWidth-1:0] product_s3     [2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_s2        <= 1'b0;
      cpg_sum_hit_s3 <= 1'b0;
    end else begin
      land_s2        <= land_s1;
      cpg_sum_hit_s3 <= land_s2;
    end
  end

  for (genvar rail = 0; rail < 2; rail++) begin : g_rail
    // Stage 2: partial products on the low and high byte of the tap
    always_ff @(posedge clk) begin
      partial_low_s2[rail] <= PartialLowWidth'(corr_s1[rail]) * PartialLowWidth'($signed(
          {1'b0, tap_s1[LowWidth-1:0]}
      ));
      partial_high_s2[rail] <= PartialHighWidth'(corr_s1[rail]) * PartialHighWidth'($signed(
          tap_s1[TapWidth-1:LowWidth]
      ));
    end

    // Stage 3: final add of each product
    always_ff @(posedge clk) begin
      product_s3[rail] <= (ProductWidth'(partial_high_s2[rail]) <<< LowWidth) +
          ProductWidth'(partial_low_s2[rail]);
    end
  end

  assign cpg_sum_product_i_s3 = $unsigned(product_s3[0]);
  assign cpg_sum_product_q_s3 = $unsigned(product_s3[1]);

endmodule
