// ============================================================================
// hds_cfr_sum.sv : segmented sum tree and rounding of the products
// ============================================================================

module hds_cfr_sum
  import hds_cfr_pkg::*;
#(
    parameter int unsigned Cpgs = 8
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic        [      Cpgs-1:0]                   cpg_sum_hit_s3,
    input  logic        [      Cpgs-1:0][ProductWidth-1:0] cpg_sum_product_i_s3,
    input  logic        [      Cpgs-1:0][ProductWidth-1:0] cpg_sum_product_q_s3,
    output logic signed [RoundWidth-1:0]                   sum_cancel_corr_i_s9,
    output logic signed [RoundWidth-1:0]                   sum_cancel_corr_q_s9,
    output logic                                           sum_cancel_hit_s9
);

  // Registers from the products (s3) to the presented sum (s9)
  localparam int unsigned SumStages = SumLatency - 3;
  localparam int unsigned Levels = $clog2(Cpgs);
  localparam int unsigned Leaves = 1 << Levels;
  localparam int unsigned SegmentWidth = SumWidth / 2;
  localparam int unsigned RoundLowWidth = SegmentWidth - SumFraction;
  localparam int unsigned PadStages = SumStages - Levels - 2;

  if (Cpgs < 1 || Cpgs > MaxCpgs) begin : g_bad_cpgs
    $error("hds_cfr_sum: %0d CPGs, 1 to %0d supported", Cpgs, MaxCpgs);
  end

  typedef logic [SegmentWidth-1:0] segment_t;
  typedef logic signed [RoundWidth-1:0] round_t;

  // --------------------------------------------------------------------------
  // Hit
  // --------------------------------------------------------------------------
  // Bit k holds the hit of stage s4 + k
  logic [SumStages-1:0] hit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_q <= '0;
    end else begin
      hit_q <= {hit_q[SumStages-2:0], |cpg_sum_hit_s3};
    end
  end

  assign sum_cancel_hit_s9 = hit_q[SumStages-1];

  // --------------------------------------------------------------------------
  // Sum tree, one per rail
  // --------------------------------------------------------------------------
  // Each sum is split into a low and a high segment of 20 bits. The high
  // segment of every node runs one register behind its low segment and takes
  // the low segment's registered carry. Nodes are in heap order with the root
  // at 1, and leaves past the last CPG are zero.
  round_t corr_s9[2];

  for (genvar rail = 0; rail < 2; rail++) begin : g_rail
    logic     [Cpgs-1:0][ProductWidth-1:0] product_s3;
    segment_t                              node_low   [1:2*Leaves-1];
    segment_t                              node_high  [1:2*Leaves-1];

    assign product_s3 = (rail == 0) ? cpg_sum_product_i_s3 : cpg_sum_product_q_s3;

    for (genvar node = 1; node < 2 * Leaves; node++) begin : g_node
      if (node >= Leaves && node - Leaves < Cpgs) begin : g_leaf
        segment_t high_q;

        always_ff @(posedge clk) begin
          high_q <= $unsigned(
              SegmentWidth'($signed(product_s3[node-Leaves][ProductWidth-1:SegmentWidth])));
        end

        assign node_low[node]  = product_s3[node-Leaves][SegmentWidth-1:0];
        assign node_high[node] = high_q;
      end else if (node >= Leaves) begin : g_empty
        assign node_low[node]  = '0;
        assign node_high[node] = '0;
      end else begin : g_add
        logic     [SegmentWidth:0] low_total;
        segment_t                  low_q;
        logic                      carry_q;
        segment_t                  high_q;

        assign low_total = {1'b0, node_low[2*node]} + {1'b0, node_low[2*node+1]};

        always_ff @(posedge clk) begin
          low_q   <= low_total[SegmentWidth-1:0];
          carry_q <= low_total[SegmentWidth];
          high_q  <= node_high[2*node] + node_high[2*node+1] + SegmentWidth'(carry_q);
        end

        assign node_low[node]  = low_q;
        assign node_high[node] = high_q;
      end
    end

    // Rounding: the sum without its 17 fraction bits, plus fraction bit 16
    logic     [  RoundLowWidth:0] round_low_total;
    logic     [RoundLowWidth-1:0] round_low_q;
    logic                         round_carry_q;
    logic     [RoundLowWidth-1:0] round_low_aligned_q;
    segment_t                     round_high_q;
    round_t                       delayed             [PadStages];

    assign round_low_total = {1'b0, node_low[1][SegmentWidth-1:SumFraction]} +
        (RoundLowWidth + 1)'(node_low[1][SumFraction-1]);

    always_ff @(posedge clk) begin
      round_low_q         <= round_low_total[RoundLowWidth-1:0];
      round_carry_q       <= round_low_total[RoundLowWidth];
      round_high_q        <= node_high[1] + SegmentWidth'(round_carry_q);
      round_low_aligned_q <= round_low_q;
    end

    // Padding to the fixed latency. The last register clears the sum of a slot
    // without a hit, which also hides data left in the tree by a reset.
    assign delayed[0] = $signed({round_high_q, round_low_aligned_q});

    for (genvar stage = 1; stage < PadStages; stage++) begin : g_pad
      always_ff @(posedge clk) begin
        delayed[stage] <= delayed[stage-1];
      end
    end

    always_ff @(posedge clk) begin
      corr_s9[rail] <= hit_q[SumStages-2] ? delayed[PadStages-1] : round_t'(0);
    end
  end

  assign sum_cancel_corr_i_s9 = corr_s9[0];
  assign sum_cancel_corr_q_s9 = corr_s9[1];

endmodule
