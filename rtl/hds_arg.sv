// ============================================================================
// hds_arg.sv : branch cosines and sines for the arcsine CORDICs
// ============================================================================

module hds_arg
  import hds_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  hds_polar_arg_t         polar_arg_slot,
    input  hds_branch_bank_t [1:0] regs_arg_branch_bank,
    output hds_arg_asin_t          arg_asin_slot
);

  // --------------------------------------------------------------------------
  // Formats and stages
  // --------------------------------------------------------------------------
  localparam int unsigned Branches = 2;

  // Reciprocal and Newton step
  localparam int unsigned QuotientWidth = 20;
  localparam int unsigned RemainderWidth = 20;
  localparam int unsigned DividendExp = 15;
  localparam int unsigned SquareWidth = 25;
  localparam int unsigned SquareDrop = 14;
  localparam int unsigned ScaledEnergyWidth = 24;
  localparam int unsigned ScaledEnergyDrop = 11;
  localparam int unsigned ScaledEnergyFull = ScaledEnergyWidth + ScaledEnergyDrop;
  localparam int unsigned NewtonWidth = 22;
  localparam int unsigned NewtonDrop = 25;
  localparam int unsigned NewtonOneExp = 20;
  localparam int unsigned InverseWidth = 25;
  localparam int unsigned InverseDrop = 16;
  localparam int unsigned ScaleWidth = 26;
  localparam int unsigned ScaleDrop = 23;

  // Distances and square root
  localparam int unsigned DistanceWidth = LimitWidth;
  localparam int unsigned DistanceLowWidth = 17;
  localparam int unsigned CountWidth = 6;
  localparam int unsigned CountSumWidth = 7;
  localparam int unsigned MantissaWidth = 21;
  localparam int unsigned ProductWidth = 2 * MantissaWidth;
  localparam int unsigned RootWidth = 20;
  localparam int unsigned RadicandWidth = 2 * RootWidth;
  localparam int unsigned ExponentWidth = 6;

  // Numerators and operands
  localparam int unsigned NumeratorWidth = 35;
  localparam int unsigned NumeratorLowWidth = 18;
  localparam int unsigned OperandWidth = 25;
  localparam int unsigned OperandDrop = 10;
  localparam int unsigned RootScaleDrop = 30;
  localparam int unsigned RootScaleFull = OperandWidth + RootScaleDrop;
  localparam int unsigned ShiftSumWidth = 6;
  localparam int unsigned RootShiftWidth = 7;
  localparam int unsigned ResultWidth = 21;
  localparam int unsigned ResultDrop = 27;

  // The root exponent is carried as h + ExponentBias, which is never negative.
  localparam int unsigned ExponentBias = RootScaleDrop - OperandDrop;
  localparam int unsigned ExponentOffset = 2 * (DistanceWidth - MantissaWidth) + 2 * ExponentBias;

  localparam int unsigned NewtonHighWidth = NewtonWidth - NewtonOneExp;
  localparam logic [NewtonHighWidth-1:0] NewtonThreeHigh = NewtonHighWidth'(3);
  localparam logic [ArgWidth-1:0] ArgMax = ArgWidth'(741455);  // floor(2^20 / sqrt(2))

  localparam int unsigned SelectStage = 32;

  if (SelectStage != ArgLatency) begin : g_bad_latency
    $error("hds_arg: %0d stages built, ArgLatency is %0d", SelectStage, ArgLatency);
  end

  // --------------------------------------------------------------------------
  // Sideband and theta delay
  // --------------------------------------------------------------------------
  hds_side_t                  side_s [1:SelectStage];
  logic      [ThetaWidth-1:0] theta_s[1:SelectStage];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_s[1] <= '0;
    end else begin
      side_s[1] <= polar_arg_slot.side;
    end
  end

  always_ff @(posedge clk) begin
    theta_s[1] <= polar_arg_slot.theta;
  end

  for (genvar stage = 2; stage <= SelectStage; stage++) begin : g_delay
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        side_s[stage] <= '0;
      end else begin
        side_s[stage] <= side_s[stage-1];
      end
    end

    always_ff @(posedge clk) begin
      theta_s[stage] <= theta_s[stage-1];
    end
  end

  // --------------------------------------------------------------------------
  // Bank copies by slot tag
  // --------------------------------------------------------------------------
  logic        [LimitWidth-1:0] upper_limit_s0;
  logic        [LimitWidth-1:0] lower_limit_s0;
  logic signed [ DiffWidth-1:0] diff_s24;
  logic signed [ DiffWidth-1:0] diff_s31;
  logic        [RecipWidth-1:0] recip1_s27;
  logic        [RecipWidth-1:0] recip2_s27;
  logic        [ShiftWidth-1:0] recip1_shift_s27;
  logic        [ShiftWidth-1:0] recip2_shift_s27;

  assign upper_limit_s0   = regs_arg_branch_bank[polar_arg_slot.side.branch_tag].upper;
  assign lower_limit_s0   = regs_arg_branch_bank[polar_arg_slot.side.branch_tag].lower;
  assign diff_s24         = regs_arg_branch_bank[side_s[24].branch_tag].diff;
  assign diff_s31         = regs_arg_branch_bank[side_s[31].branch_tag].diff;
  assign recip1_shift_s27 = regs_arg_branch_bank[side_s[27].branch_tag].recip1_shift;
  assign recip2_shift_s27 = regs_arg_branch_bank[side_s[27].branch_tag].recip2_shift;

  // The mantissas feed a multiply, so they are read a stage early and
  // registered to keep the bank select out of its partial products. The copy
  // that a slot names does not change while the slot is in flight.
  always_ff @(posedge clk) begin
    recip1_s27 <= regs_arg_branch_bank[side_s[26].branch_tag].recip1;
    recip2_s27 <= regs_arg_branch_bank[side_s[26].branch_tag].recip2;
  end

  // --------------------------------------------------------------------------
  // Reciprocal, stages 1 to 20
  // --------------------------------------------------------------------------
  logic [QuotientWidth-1:0] recip_s20;

  hds_arg_divider #(
      .DivisorWidth  (MagWidth),
      .RemainderWidth(RemainderWidth),
      .QuotientWidth (QuotientWidth),
      .DividendExp   (DividendExp)
  ) u_divider (
      .clk     (clk),
      .divisor (polar_arg_slot.mag),
      .quotient(recip_s20)
  );

  // --------------------------------------------------------------------------
  // Newton step, stages 21 to 27
  // --------------------------------------------------------------------------
  logic [      EnergyWidth-1:0] energy_s21;
  logic [       ShiftWidth-1:0] shift_s21;
  logic [      SquareWidth-1:0] square_s22;
  logic [ ScaledEnergyFull-1:0] energy_scaled;
  logic [ScaledEnergyWidth-1:0] scaled_energy_s22;
  logic [      NewtonWidth-1:0] error_s24;
  logic [     NewtonOneExp-1:0] error_low_s24;
  logic [  NewtonHighWidth-1:0] error_high_s24;
  logic [     NewtonOneExp-1:0] newton_low;
  logic                         newton_borrow;
  logic [  NewtonHighWidth-1:0] newton_high;
  logic [      NewtonWidth-1:0] newton_s25;
  logic [    QuotientWidth-1:0] recip_s25;
  logic [     InverseWidth-1:0] inverse_s27;

  hds_arg_delay #(
      .Width(EnergyWidth),
      .Depth(21)
  ) u_energy_delay (
      .clk     (clk),
      .data_in (polar_arg_slot.energy),
      .data_out(energy_s21)
  );

  hds_arg_delay #(
      .Width(ShiftWidth),
      .Depth(21)
  ) u_shift_delay (
      .clk     (clk),
      .data_in (polar_arg_slot.shift),
      .data_out(shift_s21)
  );

  // R0 squared
  hds_arg_mult #(
      .AWidth  (QuotientWidth),
      .BWidth  (QuotientWidth),
      .Drop    (SquareDrop),
      .OutWidth(SquareWidth)
  ) u_square (
      .clk    (clk),
      .a      (recip_s20),
      .b      (recip_s20),
      .product(square_s22)
  );

  // Energy times 2^(2 shift)
  assign energy_scaled = ScaledEnergyFull'(energy_s21) << {shift_s21, 1'b0};

  always_ff @(posedge clk) begin
    scaled_energy_s22 <= ScaledEnergyWidth'(energy_scaled >> ScaledEnergyDrop);
  end

  // Product r^2 R0^2, close to 1
  hds_arg_mult #(
      .AWidth  (ScaledEnergyWidth),
      .BWidth  (SquareWidth),
      .APieces (3),
      .BPieces (2),
      .Drop    (NewtonDrop),
      .OutWidth(NewtonWidth)
  ) u_error (
      .clk    (clk),
      .a      (scaled_energy_s22),
      .b      (square_s22),
      .product(error_s24)
  );

  // Newton factor 3 - r^2 R0^2. The constant has no bit below 2^20, so the
  // low bits are a negate and their borrow into the top two is a zero test.
  assign error_low_s24 = error_s24[NewtonOneExp-1:0];
  assign error_high_s24 = error_s24[NewtonWidth-1:NewtonOneExp];
  assign newton_low = -error_low_s24;
  assign newton_borrow = error_low_s24 != '0;
  assign newton_high = NewtonThreeHigh - error_high_s24 - NewtonHighWidth'(newton_borrow);

  always_ff @(posedge clk) begin
    newton_s25 <= {newton_high, newton_low};
  end

  hds_arg_delay #(
      .Width(QuotientWidth),
      .Depth(5)
  ) u_recip_delay (
      .clk     (clk),
      .data_in (recip_s20),
      .data_out(recip_s25)
  );

  // Refined reciprocal
  hds_arg_mult #(
      .AWidth  (QuotientWidth),
      .BWidth  (NewtonWidth),
      .Drop    (InverseDrop),
      .OutWidth(InverseWidth)
  ) u_inverse (
      .clk    (clk),
      .a      (recip_s25),
      .b      (newton_s25),
      .product(inverse_s27)
  );

  // --------------------------------------------------------------------------
  // Limit distances, stages 1 to 4
  // --------------------------------------------------------------------------
  logic [DistanceWidth-1:0] energy_wide_s0;
  logic [DistanceWidth-1:0] upper_distance_s2;
  logic [DistanceWidth-1:0] lower_distance_s2;
  logic [DistanceWidth-1:0] upper_distance_s3;
  logic [DistanceWidth-1:0] lower_distance_s3;
  logic [   CountWidth-1:0] upper_zeros_s3;
  logic [   CountWidth-1:0] lower_zeros_s3;
  logic [DistanceWidth-1:0] upper_normal;
  logic [DistanceWidth-1:0] lower_normal;
  logic [MantissaWidth-1:0] upper_mantissa_s4;
  logic [MantissaWidth-1:0] lower_mantissa_s4;
  logic [CountSumWidth-1:0] zeros_s4;

  function automatic logic [CountWidth-1:0] leading_zeros(input logic [DistanceWidth-1:0] value);
    leading_zeros = CountWidth'(DistanceWidth);
    for (int unsigned position = 0; position < DistanceWidth; position++) begin
      if (value[position]) begin
        leading_zeros = CountWidth'(DistanceWidth - 1 - position);
      end
    end
  endfunction

  assign energy_wide_s0 = DistanceWidth'(polar_arg_slot.energy);

  // S - r^2 and r^2 - T
  hds_arg_add #(
      .Width   (DistanceWidth),
      .LowWidth(DistanceLowWidth)
  ) u_upper_distance (
      .clk     (clk),
      .a       (upper_limit_s0),
      .b       (~energy_wide_s0),
      .carry_in(1'b1),
      .sum     (upper_distance_s2)
  );

  hds_arg_add #(
      .Width   (DistanceWidth),
      .LowWidth(DistanceLowWidth)
  ) u_lower_distance (
      .clk     (clk),
      .a       (energy_wide_s0),
      .b       (~lower_limit_s0),
      .carry_in(1'b1),
      .sum     (lower_distance_s2)
  );

  // Leading-zero counts
  always_ff @(posedge clk) begin
    upper_distance_s3 <= upper_distance_s2;
    lower_distance_s3 <= lower_distance_s2;
    upper_zeros_s3    <= leading_zeros(upper_distance_s2);
    lower_zeros_s3    <= leading_zeros(lower_distance_s2);
  end

  // Normalized mantissas
  assign upper_normal = upper_distance_s3 << upper_zeros_s3;
  assign lower_normal = lower_distance_s3 << lower_zeros_s3;

  always_ff @(posedge clk) begin
    upper_mantissa_s4 <= MantissaWidth'(upper_normal >> (DistanceWidth - MantissaWidth));
    lower_mantissa_s4 <= MantissaWidth'(lower_normal >> (DistanceWidth - MantissaWidth));
    zeros_s4          <= CountSumWidth'(upper_zeros_s3) + CountSumWidth'(lower_zeros_s3);
  end

  // --------------------------------------------------------------------------
  // Distance product and root, stages 5 to 27
  // --------------------------------------------------------------------------
  logic [ ProductWidth-1:0] product_s6;
  logic [CountSumWidth-1:0] zeros_s6;
  logic [              1:0] pair_shift;
  logic [CountSumWidth-1:0] exponent_sum;
  logic [RadicandWidth-1:0] radicand_s7;
  logic [ExponentWidth-1:0] exponent_s7;
  logic [    RootWidth-1:0] root_s27;
  logic [ExponentWidth-1:0] exponent_s27;

  hds_arg_mult #(
      .AWidth  (MantissaWidth),
      .BWidth  (MantissaWidth),
      .Drop    (0),
      .OutWidth(ProductWidth)
  ) u_distance_product (
      .clk    (clk),
      .a      (upper_mantissa_s4),
      .b      (lower_mantissa_s4),
      .product(product_s6)
  );

  hds_arg_delay #(
      .Width(CountSumWidth),
      .Depth(2)
  ) u_zeros_delay (
      .clk     (clk),
      .data_in (zeros_s4),
      .data_out(zeros_s6)
  );

  // Radicand in [2^38, 2^40) with an even exponent left over
  always_comb begin
    if (!zeros_s6[0]) begin
      pair_shift = 2'd2;
    end else if (product_s6[ProductWidth-1]) begin
      pair_shift = 2'd3;
    end else begin
      pair_shift = 2'd1;
    end
  end

  assign exponent_sum = CountSumWidth'(pair_shift) + CountSumWidth'(ExponentOffset) - zeros_s6;

  always_ff @(posedge clk) begin
    radicand_s7 <= RadicandWidth'(product_s6 >> pair_shift);
    exponent_s7 <= ExponentWidth'(exponent_sum >> 1);
  end

  hds_arg_root #(
      .RootWidth(RootWidth)
  ) u_root (
      .clk     (clk),
      .radicand(radicand_s7),
      .root    (root_s27)
  );

  hds_arg_delay #(
      .Width(ExponentWidth),
      .Depth(20)
  ) u_exponent_delay (
      .clk     (clk),
      .data_in (exponent_s7),
      .data_out(exponent_s27)
  );

  // --------------------------------------------------------------------------
  // Numerators, stages 25 to 28
  // --------------------------------------------------------------------------
  logic [   EnergyWidth-1:0] energy_s24;
  logic [    ShiftWidth-1:0] shift_s27;
  logic [NumeratorWidth-1:0] energy_numerator_s24;
  logic [NumeratorWidth-1:0] diff_numerator_s24;
  logic [     RootWidth-1:0] root_s28;

  hds_arg_delay #(
      .Width(EnergyWidth),
      .Depth(3)
  ) u_energy_late (
      .clk     (clk),
      .data_in (energy_s21),
      .data_out(energy_s24)
  );

  hds_arg_delay #(
      .Width(ShiftWidth),
      .Depth(6)
  ) u_shift_late (
      .clk     (clk),
      .data_in (shift_s21),
      .data_out(shift_s27)
  );

  assign energy_numerator_s24 = NumeratorWidth'(energy_s24);
  assign diff_numerator_s24   = {{(NumeratorWidth - DiffWidth) {diff_s24[DiffWidth-1]}}, diff_s24};

  always_ff @(posedge clk) begin
    root_s28 <= root_s27;
  end

  // --------------------------------------------------------------------------
  // Branch arguments, stages 25 to 32
  // --------------------------------------------------------------------------
  logic                     diff_zero_s31;
  logic                     diff_negative_s31;
  logic [1:0]               sine_mode_s32;
  logic [1:0]               negative_s32;
  logic [1:0][ArgWidth-1:0] arg_s32;

  assign diff_zero_s31     = diff_s31 == '0;
  assign diff_negative_s31 = diff_s31[DiffWidth-1];

  for (genvar k = 0; k < Branches; k++) begin : g_branch
    logic [    RecipWidth-1:0] recip_s27;
    logic [    ShiftWidth-1:0] recip_shift_s27;
    logic [NumeratorWidth-1:0] diff_operand_s24;
    logic [NumeratorWidth-1:0] numerator_s26;
    logic                      numerator_sign_s26;
    logic [NumeratorWidth-1:0] magnitude_s28;
    logic [ ShiftSumWidth-1:0] numerator_shift_s28;
    logic [RootShiftWidth-1:0] root_shift_s28;
    logic [NumeratorWidth-1:0] numerator_scaled;
    logic [ RootScaleFull-1:0] root_scaled;
    logic [  OperandWidth-1:0] cosine_operand_s29;
    logic [  OperandWidth-1:0] sine_operand_s29;
    logic [    ScaleWidth-1:0] scale_s29;
    logic [   ResultWidth-1:0] cosine_s31;
    logic [   ResultWidth-1:0] sine_s31;
    logic                      negative_s31;
    logic                      cosine_first;
    logic                      cosine_over;
    logic                      sine_over;
    logic [      ArgWidth-1:0] selected;
    logic [      ArgWidth-1:0] arg_q;
    logic                      sine_mode_q;
    logic                      negative_q;

    if (k == 0) begin : g_first
      assign recip_s27        = recip1_s27;
      assign recip_shift_s27  = recip1_shift_s27;
      assign diff_operand_s24 = diff_numerator_s24;
    end else begin : g_second
      assign recip_s27        = recip2_s27;
      assign recip_shift_s27  = recip2_shift_s27;
      assign diff_operand_s24 = ~diff_numerator_s24;
    end

    // r^2 + D for branch 1, r^2 - D for branch 2
    hds_arg_add #(
        .Width   (NumeratorWidth),
        .LowWidth(NumeratorLowWidth)
    ) u_numerator (
        .clk     (clk),
        .a       (energy_numerator_s24),
        .b       (diff_operand_s24),
        .carry_in(k != 0),
        .sum     (numerator_s26)
    );

    assign numerator_sign_s26 = numerator_s26[NumeratorWidth-1];

    // Numerator magnitude
    hds_arg_add #(
        .Width   (NumeratorWidth),
        .LowWidth(NumeratorLowWidth)
    ) u_magnitude (
        .clk     (clk),
        .a       (numerator_s26 ^ {NumeratorWidth{numerator_sign_s26}}),
        .b       ('0),
        .carry_in(numerator_sign_s26),
        .sum     (magnitude_s28)
    );

    hds_arg_delay #(
        .Width(1),
        .Depth(5)
    ) u_negative_delay (
        .clk     (clk),
        .data_in (numerator_sign_s26),
        .data_out(negative_s31)
    );

    // Scale c_k / r
    hds_arg_mult #(
        .AWidth  (RecipWidth),
        .BWidth  (InverseWidth),
        .APieces (3),
        .BPieces (2),
        .Drop    (ScaleDrop),
        .OutWidth(ScaleWidth)
    ) u_scale (
        .clk    (clk),
        .a      (recip_s27),
        .b      (inverse_s27),
        .product(scale_s29)
    );

    // Operand shift counts
    always_ff @(posedge clk) begin
      numerator_shift_s28 <= ShiftSumWidth'(shift_s27) + ShiftSumWidth'(recip_shift_s27);
      root_shift_s28 <= RootShiftWidth'(exponent_s27) + RootShiftWidth'(shift_s27) +
          RootShiftWidth'(recip_shift_s27);
    end

    // Operands on the common scale
    assign numerator_scaled = magnitude_s28 << numerator_shift_s28;
    assign root_scaled = RootScaleFull'(root_s28) << root_shift_s28;

    always_ff @(posedge clk) begin
      cosine_operand_s29 <= OperandWidth'(numerator_scaled >> OperandDrop);
      sine_operand_s29   <= OperandWidth'(root_scaled >> RootScaleDrop);
    end

    // |x_k| and u_k
    hds_arg_mult #(
        .AWidth  (OperandWidth),
        .BWidth  (ScaleWidth),
        .APieces (3),
        .BPieces (2),
        .Drop    (ResultDrop),
        .OutWidth(ResultWidth)
    ) u_cosine (
        .clk    (clk),
        .a      (cosine_operand_s29),
        .b      (scale_s29),
        .product(cosine_s31)
    );

    hds_arg_mult #(
        .AWidth  (OperandWidth),
        .BWidth  (ScaleWidth),
        .APieces (3),
        .BPieces (2),
        .Drop    (ResultDrop),
        .OutWidth(ResultWidth)
    ) u_sine (
        .clk    (clk),
        .a      (sine_operand_s29),
        .b      (scale_s29),
        .product(sine_s31)
    );

    // Smaller of the two, ties to the cosine
    assign cosine_first = cosine_s31 <= sine_s31;
    assign cosine_over  = cosine_s31 > ResultWidth'(ArgMax);
    assign sine_over    = sine_s31 > ResultWidth'(ArgMax);

    always_comb begin
      if (cosine_first) begin
        selected = cosine_over ? ArgMax : ArgWidth'(cosine_s31);
      end else begin
        selected = sine_over ? ArgMax : ArgWidth'(sine_s31);
      end
    end

    // Forced limit angles
    always_ff @(posedge clk) begin
      if (side_s[31].upper) begin
        arg_q       <= '0;
        sine_mode_q <= 1'b1;
        negative_q  <= 1'b0;
      end else if (side_s[31].lower || side_s[31].zero) begin
        arg_q       <= '0;
        sine_mode_q <= !diff_zero_s31;
        negative_q  <= (k == 0) ? diff_negative_s31 : !diff_negative_s31 && !diff_zero_s31;
      end else begin
        arg_q       <= selected;
        sine_mode_q <= !cosine_first;
        negative_q  <= negative_s31;
      end
    end

    assign arg_s32[k]       = arg_q;
    assign sine_mode_s32[k] = sine_mode_q;
    assign negative_s32[k]  = negative_q;
  end

  // --------------------------------------------------------------------------
  // Output
  // --------------------------------------------------------------------------
  assign arg_asin_slot = '{
          side: side_s[SelectStage],
          theta: theta_s[SelectStage],
          sine_mode: sine_mode_s32,
          negative: negative_s32,
          arg: arg_s32
      };

endmodule
