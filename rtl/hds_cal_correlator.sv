// ============================================================================
// hds_cal_correlator.sv : eighteen products and nine segmented block sums
// ============================================================================

module hds_cal_correlator
  import hds_pkg::*;
  import hds_cal_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          align_corr_accumulate,
    input  hds_cal_pair_t align_corr_pair,
    input  logic          cal_corr_clear,
    output logic          corr_cal_block_end,
    output hds_cal_sums_t corr_cal_sums
);

  // --------------------------------------------------------------------------
  // Products
  // --------------------------------------------------------------------------
  // Factors: i1, q1, i2, q2, yi, yq. Each sum takes two products, the second
  // subtracted for the imaginary parts.
  localparam int unsigned Factors = 6;
  localparam int unsigned Products = 2 * SumCount;
  localparam int unsigned LowWidth = 8;
  localparam int unsigned HighWidth = FactorWidth - LowWidth;
  localparam int unsigned PartialLowWidth = FactorWidth + LowWidth + 1;
  localparam int unsigned PartialHighWidth = FactorWidth + HighWidth;

  localparam int unsigned FactorA[Products] = '{
      0,
      1,
      2,
      3,
      0,
      1,
      0,
      1,
      0,
      1,
      0,
      1,
      2,
      3,
      2,
      3,
      4,
      5
  };
  localparam int unsigned FactorB[Products] = '{
      0,
      1,
      2,
      3,
      2,
      3,
      3,
      2,
      4,
      5,
      5,
      4,
      4,
      5,
      5,
      4,
      4,
      5
  };

  // R11, R22, R12 re/im, P1 re/im, P2 re/im, Eyy
  localparam logic [SumCount-1:0] Subtract = 9'b0_1010_1000;

  typedef logic signed [FactorWidth-1:0] factor_t;
  typedef logic signed [TermWidth-1:0] term_t;
  typedef logic [SegmentWidth-1:0] segment_t;
  typedef logic [CarryWidth-1:0] carry_t;

  factor_t factor[Factors];

  assign factor[0] = FactorWidth'(align_corr_pair.branches.i1);
  assign factor[1] = FactorWidth'(align_corr_pair.branches.q1);
  assign factor[2] = FactorWidth'(align_corr_pair.branches.i2);
  assign factor[3] = FactorWidth'(align_corr_pair.branches.q2);
  assign factor[4] = align_corr_pair.feedback.i;
  assign factor[5] = align_corr_pair.feedback.q;

  // Stage 1: partial products on the low and high byte of the multiplier
  logic                                    accumulate_s1;
  logic signed [   FactorWidth+LowWidth:0] partial_low_s1 [Products];
  logic signed [FactorWidth+HighWidth-1:0] partial_high_s1[Products];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accumulate_s1 <= 1'b0;
    end else begin
      accumulate_s1 <= align_corr_accumulate && !cal_corr_clear;
    end
  end

  for (genvar product = 0; product < Products; product++) begin : g_partial
    factor_t multiplicand;
    factor_t multiplier;

    assign multiplicand = factor[FactorA[product]];
    assign multiplier   = factor[FactorB[product]];

    always_ff @(posedge clk) begin
      partial_low_s1[product] <= PartialLowWidth'(multiplicand) * PartialLowWidth'($signed(
          {1'b0, multiplier[LowWidth-1:0]}
      ));
      partial_high_s1[product] <= PartialHighWidth'(multiplicand) * PartialHighWidth'($signed(
          multiplier[FactorWidth-1:LowWidth]
      ));
    end
  end

  // Stage 2: final add of each product
  logic  accumulate_s2;
  term_t term_s2       [Products];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accumulate_s2 <= 1'b0;
    end else begin
      accumulate_s2 <= accumulate_s1 && !cal_corr_clear;
    end
  end

  for (genvar product = 0; product < Products; product++) begin : g_term
    always_ff @(posedge clk) begin
      term_s2[product] <= (TermWidth'(partial_high_s1[product]) <<< LowWidth) +
          TermWidth'(partial_low_s1[product]);
    end
  end

  // --------------------------------------------------------------------------
  // Block count and skewed control
  // --------------------------------------------------------------------------
  // Segment n of every sum works on a pair n cycles after segment 0. The last
  // pair of a block and a restart travel up the segments with the same skew,
  // so each segment is copied or cleared when the last carry reaches it.
  logic [PairCountWidth-1:0] pair_count_q;
  logic                      last_s3;
  logic                      last_s4;
  logic                      last_s5;
  logic                      clear_s4;
  logic                      clear_s5;
  logic                      solvable_s4;
  logic                      solvable_s5;

  assign last_s3 = accumulate_s2 && (pair_count_q == PairCountWidth'(BlockPairs - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_count_q <= '0;
    end else if (cal_corr_clear) begin
      pair_count_q <= '0;
    end else if (accumulate_s2) begin
      pair_count_q <= pair_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_s4     <= 1'b0;
      last_s5     <= 1'b0;
      clear_s4    <= 1'b0;
      clear_s5    <= 1'b0;
      solvable_s4 <= 1'b0;
      solvable_s5 <= 1'b0;
    end else begin
      last_s4     <= last_s3;
      last_s5     <= last_s4;
      clear_s4    <= cal_corr_clear;
      clear_s5    <= clear_s4;
      solvable_s4 <= last_s3 && !cal_corr_clear;
      solvable_s5 <= solvable_s4 && !cal_corr_clear;
    end
  end

  // A block is solved only when no restart came after its last pair
  assign corr_cal_block_end = last_s5 && solvable_s5 && !cal_corr_clear;

  // --------------------------------------------------------------------------
  // Accumulators
  // --------------------------------------------------------------------------
  segment_t copy_q[SumCount][SegmentCount];

  for (genvar sum = 0; sum < SumCount; sum++) begin : g_sum
    logic     [              TermWidth-1:0] first;
    logic     [              TermWidth-1:0] second;
    logic                                   carry_in;
    segment_t                               accumulator_q   [  SegmentCount];
    logic     [SegmentWidth+CarryWidth-1:0] total           [  SegmentCount];
    carry_t                                 carry_q         [SegmentCount-1];
    segment_t                               upper_first_s4;
    segment_t                               upper_second_s4;
    logic                                   sign_first_s4;
    logic                                   sign_second_s4;
    logic                                   sign_first_s5;
    logic                                   sign_second_s5;
    logic                                   last            [  SegmentCount];
    logic                                   clear           [  SegmentCount];

    // Subtraction adds the inverse and a carry into the lowest segment
    assign first = accumulate_s2 ? $unsigned(term_s2[2*sum]) : '0;
    assign second = accumulate_s2 ? $unsigned(
        Subtract[sum] ? ~term_s2[2*sum+1] : term_s2[2*sum+1]
    ) : '0;
    assign carry_in = accumulate_s2 && Subtract[sum];

    assign last[0] = last_s3;
    assign last[1] = last_s4;
    assign last[2] = last_s5;
    assign clear[0] = cal_corr_clear;
    assign clear[1] = clear_s4;
    assign clear[2] = clear_s5;

    // Segment adds
    assign total[0] = {CarryWidth'(0), accumulator_q[0]} + {CarryWidth'(0), first[15:0]} +
        {CarryWidth'(0), second[15:0]} + {{(SegmentWidth + CarryWidth - 1) {1'b0}}, carry_in};
    assign total[1] = {CarryWidth'(0), accumulator_q[1]} + {CarryWidth'(0), upper_first_s4} +
        {CarryWidth'(0), upper_second_s4} + {SegmentWidth'(0), carry_q[0]};
    assign total[2] = {CarryWidth'(0), accumulator_q[2]} + {CarryWidth'(0), {SegmentWidth{sign_first_s5}}} +
        {CarryWidth'(0), {SegmentWidth{sign_second_s5}}} + {SegmentWidth'(0), carry_q[1]};

    // Upper parts of the term travel beside the carries
    always_ff @(posedge clk) begin
      upper_first_s4  <= first[31:16];
      upper_second_s4 <= second[31:16];
      sign_first_s4   <= first[31];
      sign_second_s4  <= second[31];
      sign_first_s5   <= sign_first_s4;
      sign_second_s5  <= sign_second_s4;
    end

    for (genvar segment = 0; segment < SegmentCount; segment++) begin : g_segment
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          accumulator_q[segment] <= '0;
        end else if (last[segment] || clear[segment]) begin
          accumulator_q[segment] <= '0;
        end else begin
          accumulator_q[segment] <= total[segment][SegmentWidth-1:0];
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          copy_q[sum][segment] <= '0;
        end else if (last[segment]) begin
          copy_q[sum][segment] <= total[segment][SegmentWidth-1:0];
        end
      end
    end

    // The last pair's carry always moves up, so a block that meets a restart
    // on its way up still copies whole sums
    for (genvar segment = 0; segment < SegmentCount - 1; segment++) begin : g_carry
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          carry_q[segment] <= '0;
        end else if (clear[segment] && !last[segment]) begin
          carry_q[segment] <= '0;
        end else begin
          carry_q[segment] <= total[segment][SegmentWidth+:CarryWidth];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sums of the last completed block
  // --------------------------------------------------------------------------
  assign corr_cal_sums.r11    = {copy_q[0][2], copy_q[0][1], copy_q[0][0]};
  assign corr_cal_sums.r22    = {copy_q[1][2], copy_q[1][1], copy_q[1][0]};
  assign corr_cal_sums.r12_re = {copy_q[2][2], copy_q[2][1], copy_q[2][0]};
  assign corr_cal_sums.r12_im = {copy_q[3][2], copy_q[3][1], copy_q[3][0]};
  assign corr_cal_sums.p1_re  = {copy_q[4][2], copy_q[4][1], copy_q[4][0]};
  assign corr_cal_sums.p1_im  = {copy_q[5][2], copy_q[5][1], copy_q[5][0]};
  assign corr_cal_sums.p2_re  = {copy_q[6][2], copy_q[6][1], copy_q[6][0]};
  assign corr_cal_sums.p2_im  = {copy_q[7][2], copy_q[7][1], copy_q[7][0]};
  assign corr_cal_sums.eyy    = {copy_q[8][2], copy_q[8][1], copy_q[8][0]};

endmodule
