// ============================================================================
// hds_dpd_update_float.sv : pass number convert, multiply, add and int units
// ============================================================================

module hds_dpd_update_float
  import hds_dpd_pkg::*;
  import hds_dpd_update_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            pass_float_flush,
    input  hds_dpd_issue_t                  pass_float_issue,
    input  logic signed     [WordWidth-1:0] pass_float_limit,      // 512 Lc
    input  logic signed     [WordWidth-1:0] pass_float_neg_limit,  // -512 Lc
    output hds_dpd_result_t                 float_pass_convert,
    output hds_dpd_result_t                 float_pass_scale,
    output hds_dpd_result_t                 float_pass_mul,
    output hds_dpd_result_t                 float_pass_add,
    output hds_dpd_result_t                 float_pass_int,
    output hds_dpd_result_t                 float_pass_integer,
    output logic                            float_pass_clamped     // with an OpClamp result
);

  localparam int unsigned HalfMant = MantWidth / 2;
  localparam int unsigned SegWidth = 20;
  localparam int unsigned IntLow = 15;  // low segment of the integer adder
  localparam int unsigned IntHigh = WordWidth - IntLow;
  localparam int unsigned SumWidth18 = MantWidth + 1;

  hds_dpd_issue_t issue;
  logic           take_convert;
  logic           take_scale;
  logic           take_mul;
  logic           take_add;
  logic           take_int;
  logic           take_integer;

  assign issue = pass_float_issue;
  assign take_convert = issue.valid && issue.op == OpConvert;
  assign take_scale = issue.valid && issue.op == OpScale;
  assign take_mul = issue.valid && issue.op == OpMul;
  assign take_add = issue.valid && (issue.op == OpAdd || issue.op == OpSub);
  assign take_int = issue.valid && issue.op == OpInt;
  assign take_integer = issue.valid &&
      (issue.op == OpIntAdd || issue.op == OpIntSub || issue.op == OpClamp);

  // ==========================================================================
  // Convert, three stages
  // ==========================================================================
  // Stage 1: magnitude. Each segment adds the carry of a negation, which is set
  // when every lower segment is zero, so no carry runs from one segment to the
  // next.
  localparam int unsigned Segments = (IntWidth + SegWidth - 1) / SegWidth;
  localparam int unsigned PaddedWidth = Segments * SegWidth;
  localparam int unsigned TopWidth = 6;  // bit index within the integer
  localparam int unsigned WideWidth = 2 ** TopWidth;

  logic                     convert_valid_q;
  logic [RegIndexWidth-1:0] convert_dst_q;
  logic                     convert_sign_q;
  logic [     IntWidth-1:0] convert_mag_q;
  logic [     IntWidth-1:0] convert_mag;
  logic                     convert_sign;
  logic [  PaddedWidth-1:0] convert_padded;
  logic [     Segments-1:0] convert_segment_zero;
  logic [     Segments-1:0] convert_zero_below;
  // The padding above the integer is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  PaddedWidth-1:0] convert_negated;
  /* verilator lint_on UNUSEDSIGNAL */

  assign convert_sign   = issue.int_a[IntWidth-1];
  assign convert_padded = PaddedWidth'(unsigned'(issue.int_a));

  always_comb begin
    logic below;
    below = 1'b1;
    for (int unsigned segment = 0; segment < Segments; segment++) begin
      convert_segment_zero[segment] = convert_padded[segment*SegWidth+:SegWidth] == '0;
      convert_zero_below[segment]   = below;
      below                         = below && convert_segment_zero[segment];
    end
  end

  always_comb begin
    for (int unsigned segment = 0; segment < Segments; segment++) begin
      convert_negated[segment*SegWidth+:SegWidth] = ~convert_padded[segment*SegWidth+:SegWidth] +
          SegWidth'(convert_zero_below[segment]);
    end
  end

  assign convert_mag = convert_sign ? convert_negated[IntWidth-1:0] : unsigned'(issue.int_a);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      convert_valid_q <= 1'b0;
    end else begin
      convert_valid_q <= take_convert && !pass_float_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (take_convert) begin
      convert_dst_q  <= issue.dst;
      convert_sign_q <= convert_sign;
      convert_mag_q  <= convert_mag;
    end
  end

  // Stage 2: leading one, searched in each segment in parallel
  logic [Segments-1:0]               convert_found;
  logic [Segments-1:0][TopWidth-1:0] convert_top_in;
  logic [TopWidth-1:0]               convert_top;

  always_comb begin
    convert_found  = '0;
    convert_top_in = '0;
    for (int unsigned bit_index = 0; bit_index < IntWidth; bit_index++) begin
      if (convert_mag_q[bit_index]) begin
        convert_found[bit_index/SegWidth]  = 1'b1;
        convert_top_in[bit_index/SegWidth] = TopWidth'(bit_index);
      end
    end
    convert_top = '0;
    for (int unsigned segment = 0; segment < Segments; segment++) begin
      if (convert_found[segment]) begin
        convert_top = convert_top_in[segment];
      end
    end
  end

  logic                     convert2_valid_q;
  logic [RegIndexWidth-1:0] convert2_dst_q;
  logic                     convert2_sign_q;
  logic                     convert2_nonzero_q;
  logic [     IntWidth-1:0] convert2_mag_q;
  logic [     TopWidth-1:0] convert2_top_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      convert2_valid_q <= 1'b0;
    end else begin
      convert2_valid_q <= convert_valid_q && !pass_float_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (convert_valid_q) begin
      convert2_dst_q     <= convert_dst_q;
      convert2_sign_q    <= convert_sign_q;
      convert2_nonzero_q <= convert_found != '0;
      convert2_mag_q     <= convert_mag_q;
      convert2_top_q     <= convert_top;
    end
  end

  // Stage 3: shift the leading one to the top of the mantissa
  logic           [WideWidth-1:0] convert_wide;
  logic           [MantWidth-1:0] convert_mant;
  hds_dpd_float_t                 convert_result;

  assign convert_wide = WideWidth'(convert2_mag_q);
  assign convert_mant = MantWidth'((convert_wide << ~convert2_top_q) >> (WideWidth - MantWidth));

  always_comb begin
    convert_result = '0;
    if (convert2_nonzero_q) begin
      convert_result.sign = convert2_sign_q;
      convert_result.exp  = signed'(ExpWidth'(convert2_top_q));
      convert_result.mant = convert_mant;
    end
  end

  assign float_pass_convert = '{
          valid: convert2_valid_q && !pass_float_flush,
          dst: convert2_dst_q,
          data: convert_result
      };

  // ==========================================================================
  // Scale, one stage
  // ==========================================================================
  logic                               scale_valid_q;
  logic           [RegIndexWidth-1:0] scale_dst_q;
  hds_dpd_float_t                     scale_result_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_valid_q <= 1'b0;
    end else begin
      scale_valid_q <= take_scale && !pass_float_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (take_scale) begin
      scale_dst_q    <= issue.dst;
      scale_result_q <= issue.float_a;
      if (!float_zero(issue.float_a.mant)) begin
        scale_result_q.exp <= issue.float_a.exp + ExpWidth'(issue.shift);
      end
    end
  end

  assign float_pass_scale = '{valid: scale_valid_q, dst: scale_dst_q, data: scale_result_q};

  // ==========================================================================
  // Multiply, three stages
  // ==========================================================================
  // Stage 1: partial products of the 9-bit halves
  logic                                                mul_valid_q;
  logic        [RegIndexWidth-1:0]                     mul_dst_q;
  logic                                                mul_sign_q;
  logic                                                mul_zero_q;
  logic signed [     ExpWidth-1:0]                     mul_exp_q;
  logic        [              1:0][1:0][MantWidth-1:0] mul_partial_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_valid_q <= 1'b0;
    end else begin
      mul_valid_q <= take_mul && !pass_float_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (take_mul) begin
      mul_dst_q  <= issue.dst;
      mul_sign_q <= issue.float_a.sign ^ issue.float_b.sign;
      mul_zero_q <= float_zero(issue.float_a.mant) || float_zero(issue.float_b.mant);
      mul_exp_q  <= issue.float_a.exp + issue.float_b.exp;
      for (int unsigned i = 0; i < 2; i++) begin
        for (int unsigned j = 0; j < 2; j++) begin
          mul_partial_q[i][j] <= MantWidth'(issue.float_a.mant[i*HalfMant+:HalfMant]) *
              MantWidth'(issue.float_b.mant[j*HalfMant+:HalfMant]);
        end
      end
    end
  end

  // Stage 2: low half of the product
  logic                            mul2_valid_q;
  logic        [RegIndexWidth-1:0] mul2_dst_q;
  logic                            mul2_sign_q;
  logic                            mul2_zero_q;
  logic signed [     ExpWidth-1:0] mul2_exp_q;
  logic signed [     ExpWidth-1:0] mul2_exp_up_q;
  logic        [    MantWidth-1:0] mul2_low_q;
  logic        [              1:0] mul2_carry_q;
  logic        [     HalfMant-1:0] mul2_cross1_q;
  logic        [     HalfMant-1:0] mul2_cross2_q;
  logic        [    MantWidth-1:0] mul2_top_q;
  logic        [    MantWidth+1:0] mul_low;

  assign mul_low = (MantWidth + 2)'(mul_partial_q[0][0]) +
      (MantWidth + 2)'({mul_partial_q[0][1][HalfMant-1:0], HalfMant'(0)}) +
      (MantWidth + 2)'({mul_partial_q[1][0][HalfMant-1:0], HalfMant'(0)});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul2_valid_q <= 1'b0;
    end else begin
      mul2_valid_q <= mul_valid_q && !pass_float_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (mul_valid_q) begin
      mul2_dst_q    <= mul_dst_q;
      mul2_sign_q   <= mul_sign_q;
      mul2_zero_q   <= mul_zero_q;
      mul2_exp_q    <= mul_exp_q;
      mul2_exp_up_q <= mul_exp_q + ExpWidth'(1);
      mul2_low_q    <= mul_low[MantWidth-1:0];
      mul2_carry_q  <= mul_low[MantWidth+:2];
      mul2_cross1_q <= mul_partial_q[0][1][MantWidth-1:HalfMant];
      mul2_cross2_q <= mul_partial_q[1][0][MantWidth-1:HalfMant];
      mul2_top_q    <= mul_partial_q[1][1];
    end
  end

  // Stage 3: high half, normalize
  logic           [MantWidth-1:0] mul_high;
  hds_dpd_float_t                 mul_result;

  assign mul_high = mul2_top_q + MantWidth'(mul2_cross1_q) + MantWidth'(mul2_cross2_q) +
      MantWidth'(mul2_carry_q);

  always_comb begin
    mul_result = '0;
    if (!mul2_zero_q) begin
      mul_result.sign = mul2_sign_q;
      if (mul_high[MantWidth-1]) begin
        mul_result.mant = mul_high;
        mul_result.exp  = mul2_exp_up_q;
      end else begin
        mul_result.mant = {mul_high[MantWidth-2:0], mul2_low_q[MantWidth-1]};
        mul_result.exp  = mul2_exp_q;
      end
    end
  end

  assign float_pass_mul = '{
          valid: mul2_valid_q && !pass_float_flush,
          dst: mul2_dst_q,
          data: mul_result
      };

  // ==========================================================================
  // Add, four stages
  // ==========================================================================
  // Stage 1: exponent difference, operand order, alignment
  hds_dpd_float_t                  add_b;
  logic signed    [ShiftWidth-1:0] add_diff_ab;
  logic signed    [ShiftWidth-1:0] add_diff_ba;

  always_comb begin
    add_b = issue.float_b;
    if (issue.op == OpSub && !float_zero(issue.float_b.mant)) begin
      add_b.sign = !issue.float_b.sign;
    end
  end

  assign add_diff_ab = ShiftWidth'(issue.float_a.exp) - ShiftWidth'(add_b.exp);
  assign add_diff_ba = ShiftWidth'(add_b.exp) - ShiftWidth'(issue.float_a.exp);

  localparam logic signed [ShiftWidth-1:0] AlignMax = ShiftWidth'(MantWidth);

  logic                               add_valid_q;
  logic           [RegIndexWidth-1:0] add_dst_q;
  logic                               add_bypass_q;
  hds_dpd_float_t                     add_bypass_value_q;
  hds_dpd_float_t                     add_big_q;
  logic                               add_small_sign_q;
  logic           [    MantWidth-1:0] add_aligned_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_valid_q <= 1'b0;
    end else begin
      add_valid_q <= take_add && !pass_float_flush;
    end
  end

  logic                         add_a_big;
  logic signed [ShiftWidth-1:0] add_distance;
  logic        [ MantWidth-1:0] add_small_mant;
  logic        [ MantWidth-1:0] add_aligned;

  assign add_a_big = !add_diff_ab[ShiftWidth-1];
  assign add_distance = add_a_big ? add_diff_ab : add_diff_ba;
  assign add_small_mant = add_a_big ? add_b.mant : issue.float_a.mant;
  assign add_aligned = (add_distance >= AlignMax) ? '0 : add_small_mant >> add_distance[4:0];

  always_ff @(posedge clk) begin
    if (take_add) begin
      add_dst_q          <= issue.dst;
      add_bypass_q       <= float_zero(issue.float_a.mant) || float_zero(add_b.mant);
      add_bypass_value_q <= float_zero(issue.float_a.mant) ? add_b : issue.float_a;
      add_big_q          <= add_a_big ? issue.float_a : add_b;
      add_small_sign_q   <= add_a_big ? add_b.sign : issue.float_a.sign;
      add_aligned_q      <= add_aligned;
    end
  end

  // Stage 2: add or subtract
  logic [SumWidth18-1:0] add_same;
  logic [SumWidth18-1:0] add_minus;
  logic [SumWidth18-1:0] add_reverse;

  assign add_same = SumWidth18'(add_big_q.mant) + SumWidth18'(add_aligned_q);
  assign add_minus = SumWidth18'(add_big_q.mant) - SumWidth18'(add_aligned_q);
  assign add_reverse = SumWidth18'(add_aligned_q) - SumWidth18'(add_big_q.mant);

  logic                               add2_valid_q;
  logic           [RegIndexWidth-1:0] add2_dst_q;
  logic                               add2_bypass_q;
  hds_dpd_float_t                     add2_bypass_value_q;
  logic                               add2_sign_q;
  logic signed    [     ExpWidth-1:0] add2_exp_q;
  logic signed    [     ExpWidth-1:0] add2_exp_up_q;
  logic           [   SumWidth18-1:0] add2_sum_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add2_valid_q <= 1'b0;
    end else begin
      add2_valid_q <= add_valid_q && !pass_float_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (add_valid_q) begin
      add2_dst_q          <= add_dst_q;
      add2_bypass_q       <= add_bypass_q;
      add2_bypass_value_q <= add_bypass_value_q;
      add2_exp_q          <= add_big_q.exp;
      add2_exp_up_q       <= add_big_q.exp + ExpWidth'(1);
      if (add_big_q.sign == add_small_sign_q) begin
        add2_sign_q <= add_big_q.sign;
        add2_sum_q  <= add_same;
      end else if (!add_minus[SumWidth18-1]) begin
        add2_sign_q <= add_big_q.sign;
        add2_sum_q  <= add_minus;
      end else begin
        add2_sign_q <= add_small_sign_q;
        add2_sum_q  <= add_reverse;
      end
    end
  end

  // Stage 3: leading zeros of the sum
  localparam int unsigned ZerosWidth = 5;

  logic [ZerosWidth-1:0] add_zeros;

  always_comb begin
    add_zeros = '0;
    for (int unsigned bit_index = 0; bit_index < MantWidth; bit_index++) begin
      if (add2_sum_q[bit_index]) begin
        add_zeros = ZerosWidth'(MantWidth - 1 - bit_index);
      end
    end
  end

  logic                               add3_valid_q;
  logic           [RegIndexWidth-1:0] add3_dst_q;
  logic                               add3_bypass_q;
  hds_dpd_float_t                     add3_bypass_value_q;
  logic                               add3_sign_q;
  logic signed    [     ExpWidth-1:0] add3_exp_q;
  logic signed    [     ExpWidth-1:0] add3_exp_up_q;
  logic           [   SumWidth18-1:0] add3_sum_q;
  logic           [   ZerosWidth-1:0] add3_zeros_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add3_valid_q <= 1'b0;
    end else begin
      add3_valid_q <= add2_valid_q && !pass_float_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (add2_valid_q) begin
      add3_dst_q          <= add2_dst_q;
      add3_bypass_q       <= add2_bypass_q;
      add3_bypass_value_q <= add2_bypass_value_q;
      add3_sign_q         <= add2_sign_q;
      add3_exp_q          <= add2_exp_q;
      add3_exp_up_q       <= add2_exp_up_q;
      add3_sum_q          <= add2_sum_q;
      add3_zeros_q        <= add_zeros;
    end
  end

  // Stage 4: normalize
  logic           [MantWidth-1:0] add_normal;
  hds_dpd_float_t                 add_result;

  assign add_normal = add3_sum_q[MantWidth-1:0] << add3_zeros_q;

  always_comb begin
    add_result = '0;
    if (add3_bypass_q) begin
      add_result = add3_bypass_value_q;
    end else if (add3_sum_q[MantWidth]) begin
      add_result.sign = add3_sign_q;
      add_result.mant = add3_sum_q[MantWidth:1];
      add_result.exp  = add3_exp_up_q;
    end else if (add3_sum_q != '0) begin
      add_result.sign = add3_sign_q;
      add_result.mant = add_normal;
      add_result.exp  = add3_exp_q - signed'(ExpWidth'(add3_zeros_q));
    end
  end

  assign float_pass_add = '{
          valid: add3_valid_q && !pass_float_flush,
          dst: add3_dst_q,
          data: add_result
      };

  // ==========================================================================
  // To an integer, three stages
  // ==========================================================================
  // Stage 1: distances of the exponent from the integer point
  localparam logic signed [ShiftWidth-1:0] IntPoint = ShiftWidth'(MantWidth - 1);
  localparam logic signed [ShiftWidth-1:0] HalfPoint = ShiftWidth'(MantWidth - 2);

  logic                            int_valid_q;
  logic        [RegIndexWidth-1:0] int_dst_q;
  logic                            int_zero_q;
  logic                            int_sign_q;
  logic        [    MantWidth-1:0] int_mant_q;
  logic signed [   ShiftWidth-1:0] int_left_q;  // X - 17
  logic signed [   ShiftWidth-1:0] int_right_q;  // 16 - X

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_valid_q <= 1'b0;
    end else begin
      int_valid_q <= take_int && !pass_float_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (take_int) begin
      int_dst_q   <= issue.dst;
      int_zero_q  <= issue.gate || float_zero(issue.float_a.mant);
      int_sign_q  <= issue.float_a.sign;
      int_mant_q  <= issue.float_a.mant;
      int_left_q  <= ShiftWidth'(issue.float_a.exp) - IntPoint;
      int_right_q <= HalfPoint - ShiftWidth'(issue.float_a.exp);
    end
  end

  // Stage 2: shift and round, saturate
  localparam logic [MagWidth-1:0] MagMax = '1;
  localparam logic signed [ShiftWidth-1:0] RightMax = ShiftWidth'(MantWidth - 1);
  localparam logic signed [ShiftWidth-1:0] LeftMax = ShiftWidth'(MagWidth - MantWidth + 1);

  logic [MantWidth-1:0] int_halves;
  logic [MantWidth-1:0] int_rounded;
  logic [ MagWidth-1:0] int_mag;

  // Round half up: add one half, then drop it
  assign int_halves  = int_mant_q >> int_right_q[4:0];
  assign int_rounded = MantWidth'(((MantWidth + 1)'(int_halves) + (MantWidth + 1)'(1'b1)) >> 1);

  always_comb begin
    if (int_zero_q || int_right_q > RightMax) begin
      int_mag = '0;
    end else if (int_left_q >= LeftMax) begin
      int_mag = MagMax;
    end else if (!int_left_q[ShiftWidth-1]) begin
      int_mag = MagWidth'(int_mant_q) << int_left_q[3:0];
    end else begin
      int_mag = MagWidth'(int_rounded);
    end
  end

  logic                     int2_valid_q;
  logic [RegIndexWidth-1:0] int2_dst_q;
  logic                     int2_sign_q;
  logic [     MagWidth-1:0] int2_mag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int2_valid_q <= 1'b0;
    end else begin
      int2_valid_q <= int_valid_q && !pass_float_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (int_valid_q) begin
      int2_dst_q  <= int_dst_q;
      int2_sign_q <= int_sign_q;
      int2_mag_q  <= int_mag;
    end
  end

  // Stage 3: sign, negated in two segments whose carries come from a zero test
  logic [WordWidth-1:0] int_signed;

  always_comb begin
    logic [WordWidth-1:0] wide;
    logic [WordWidth-1:0] inverted;
    logic                 carry;
    wide = WordWidth'(int2_mag_q);
    inverted = ~wide;
    carry = (wide[IntLow-1:0] == '0);
    int_signed = wide;
    if (int2_sign_q) begin
      int_signed[IntLow-1:0] = inverted[IntLow-1:0] + 1'b1;
      int_signed[WordWidth-1:IntLow] = inverted[WordWidth-1:IntLow] + IntHigh'(carry);
    end
  end

  assign float_pass_int = '{
          valid: int2_valid_q && !pass_float_flush,
          dst: int2_dst_q,
          data: int_signed
      };

  // ==========================================================================
  // Integer add, subtract and clamp, two stages
  // ==========================================================================
  // Stage 1: low segments. A clamp forms limit - x and x - (-limit) in
  // parallel, and their signs decide.
  logic [WordWidth-1:0] integer_left;
  logic [WordWidth-1:0] integer_right;
  logic                 integer_carry_in;
  logic [WordWidth-1:0] clamp_right;
  logic [WordWidth-1:0] clamp_left;
  logic [     IntLow:0] integer_low;
  logic [     IntLow:0] clamp_upper_low;
  logic [     IntLow:0] clamp_lower_low;

  always_comb begin
    integer_left = issue.int_a[WordWidth-1:0];
    integer_right = unsigned'(issue.int_b);
    integer_carry_in = 1'b0;
    if (issue.op == OpIntSub) begin
      integer_right = ~unsigned'(issue.int_b);
      integer_carry_in = 1'b1;
    end
  end

  assign clamp_right = ~issue.int_a[WordWidth-1:0];
  assign clamp_left = ~unsigned'(pass_float_neg_limit);
  assign integer_low = (IntLow + 1)'(integer_left[IntLow-1:0]) +
      (IntLow + 1)'(integer_right[IntLow-1:0]) + (IntLow + 1)'(integer_carry_in);
  assign clamp_upper_low = (IntLow + 1)'(pass_float_limit[IntLow-1:0]) +
      (IntLow + 1)'(clamp_right[IntLow-1:0]) + 1'b1;
  assign clamp_lower_low = (IntLow + 1)'(issue.int_a[IntLow-1:0]) +
      (IntLow + 1)'(clamp_left[IntLow-1:0]) + 1'b1;

  logic                     integer_valid_q;
  logic                     integer_clamp_q;
  logic [RegIndexWidth-1:0] integer_dst_q;
  logic [    WordWidth-1:0] integer_value_q;
  logic [      IntHigh-1:0] integer_left_q;
  logic [      IntHigh-1:0] integer_right_q;
  logic [       IntLow-1:0] integer_low_q;
  logic                     integer_carry_q;
  logic [      IntHigh-1:0] clamp_right_q;
  logic                     clamp_upper_carry_q;
  logic                     clamp_lower_carry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integer_valid_q <= 1'b0;
    end else begin
      integer_valid_q <= take_integer && !pass_float_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (take_integer) begin
      integer_clamp_q     <= issue.op == OpClamp;
      integer_dst_q       <= issue.dst;
      integer_value_q     <= issue.int_a[WordWidth-1:0];
      integer_left_q      <= integer_left[WordWidth-1:IntLow];
      integer_right_q     <= integer_right[WordWidth-1:IntLow];
      integer_low_q       <= integer_low[IntLow-1:0];
      integer_carry_q     <= integer_low[IntLow];
      clamp_right_q       <= clamp_right[WordWidth-1:IntLow];
      clamp_upper_carry_q <= clamp_upper_low[IntLow];
      clamp_lower_carry_q <= clamp_lower_low[IntLow];
    end
  end

  // Stage 2: high segments
  logic [  IntHigh-1:0] integer_high;
  logic [  IntHigh-1:0] clamp_upper_high;
  logic [  IntHigh-1:0] clamp_lower_high;
  logic [WordWidth-1:0] integer_result;
  logic                 integer_clamped;

  assign integer_high = integer_left_q + integer_right_q + IntHigh'(integer_carry_q);
  assign clamp_upper_high = pass_float_limit[WordWidth-1:IntLow] + clamp_right_q +
      IntHigh'(clamp_upper_carry_q);
  assign clamp_lower_high = integer_value_q[WordWidth-1:IntLow] +
      clamp_left[WordWidth-1:IntLow] + IntHigh'(clamp_lower_carry_q);

  always_comb begin
    integer_result  = {integer_high, integer_low_q};
    integer_clamped = 1'b0;
    if (integer_clamp_q) begin
      integer_result = integer_value_q;
      if (clamp_upper_high[IntHigh-1]) begin
        integer_result  = unsigned'(pass_float_limit);
        integer_clamped = 1'b1;
      end else if (clamp_lower_high[IntHigh-1]) begin
        integer_result  = unsigned'(pass_float_neg_limit);
        integer_clamped = 1'b1;
      end
    end
  end

  assign float_pass_integer = '{
          valid: integer_valid_q && !pass_float_flush,
          dst: integer_dst_q,
          data: integer_result
      };
  assign float_pass_clamped = integer_valid_q && integer_clamped;

endmodule
