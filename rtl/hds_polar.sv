// ============================================================================
// hds_polar.sv : vectoring CORDIC, exact energy and envelope limits
// ============================================================================

module hds_polar
  import hds_pkg::*;
  import hds_cordic_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input hds_in_polar_t          in_polar_slot,
    // Only S and T of the branch bank are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input hds_branch_bank_t [1:0] regs_polar_branch_bank,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic           polar_regs_upper,
    output logic           polar_regs_lower,
    output hds_polar_arg_t polar_arg_slot
);

  // --------------------------------------------------------------------------
  // Widths and constants
  // --------------------------------------------------------------------------
  localparam int unsigned MagnitudeWidth = SampleWidth;
  localparam int unsigned NormTop = 16;
  localparam int unsigned NormWidth = NormTop + 1;
  localparam int unsigned Iterations = 18;
  localparam int unsigned YFraction = 2;
  localparam int unsigned AngleWidth = 22;
  localparam int unsigned AngleRound = AngleWidth - ThetaWidth;
  localparam int unsigned AngleLowWidth = 11;
  localparam int unsigned AngleHighWidth = AngleWidth - AngleLowWidth;

  localparam int unsigned ByteWidth = 8;
  localparam int unsigned SquareWidth = 2 * MagnitudeWidth;
  localparam int unsigned SquarePartial = MagnitudeWidth + ByteWidth;
  localparam int unsigned EnergyLowWidth = EnergyWidth / 2;
  localparam int unsigned EnergyHighWidth = EnergyWidth - EnergyLowWidth;

  localparam int unsigned LimitLowWidth = LimitWidth / 2;
  localparam int unsigned LimitHighWidth = LimitWidth - LimitLowWidth;

  // 2^18 / K for the 18-iteration CORDIC gain K = 1.6467602581
  localparam int unsigned CompWidth = 18;
  localparam int unsigned CompSplit = 9;
  localparam logic [CompWidth-1:0] CompGain = 18'd159188;
  localparam logic signed [CompSplit:0] CompGainLow = $signed({1'b0, CompGain[CompSplit-1:0]});
  localparam logic signed [CompSplit:0] CompGainHigh = $signed(
      {1'b0, CompGain[CompWidth-1:CompSplit]}
  );
  localparam int unsigned CompPartial = PathWidth + CompSplit + 1;
  localparam int unsigned CompProduct = PathWidth + CompWidth + 1;

  // Register stages
  localparam int unsigned CordicFirst = 4;
  localparam int unsigned CordicLast = CordicFirst + Iterations - 1;
  localparam int unsigned AngleFirst = CordicFirst + 2;
  localparam int unsigned EnergyFirst = 5;
  localparam int unsigned FinishFirst = CordicLast + 1;
  localparam int unsigned LimitStage = FinishFirst + 1;
  localparam int unsigned OutStage = PolarLatency;

  typedef logic signed [PathWidth-1:0] path_t;

  typedef struct packed {
    logic [MagnitudeWidth-1:0] abs_i;
    logic [MagnitudeWidth-1:0] abs_q;
    logic                      half;        // I < 0, half turn added back at the end
    logic                      y_negative;  // y of the mapped vector is below zero
  } front_t;

  typedef struct packed {
    front_t                front;
    logic [ShiftWidth-1:0] shift;
  } count_t;

  // Carried to the finishing stages
  typedef struct packed {
    logic                  half;
    logic [ShiftWidth-1:0] shift;
  } passenger_t;

  typedef struct packed {
    logic [SquarePartial-1:0] low;
    logic [SquarePartial-1:0] high;
  } square_partial_t;

  typedef struct packed {
    logic                       carry;
    logic [EnergyLowWidth-1:0]  low;
    logic [EnergyHighWidth-1:0] high_i;
    logic [EnergyHighWidth-1:0] high_q;
  } energy_split_t;

  typedef struct packed {
    logic [AngleLowWidth:0]           angle_low;    // with its carry
    logic signed [AngleHighWidth-3:0] angle_high;
    logic signed [AngleHighWidth-1:0] base_high;
    logic                             half;
    logic [ShiftWidth-1:0]            shift;
    logic signed [CompPartial-1:0]    comp_low;
    logic signed [CompPartial-1:0]    comp_high;
    logic                             below_upper;  // borrow of the low half of r^2 - S
    logic                             above_lower;  // borrow of the low half of T - r^2
  } finish_t;

  typedef struct packed {
    logic [ThetaWidth-1:0] theta;
    logic                  half;
    logic [MagWidth-1:0]   mag;
    logic [ShiftWidth-1:0] shift;
  } result_t;

  // --------------------------------------------------------------------------
  // Arithmetic
  // --------------------------------------------------------------------------
  function automatic logic [MagnitudeWidth-1:0] magnitude(logic signed [SampleWidth-1:0] value);
    return value[SampleWidth-1] ? $unsigned(-value) : $unsigned(value);
  endfunction

  // Normalizing shift, 0 for zero
  function automatic logic [ShiftWidth-1:0] norm_shift(logic [MagnitudeWidth-1:0] bits);
    logic [ShiftWidth-1:0] shift;
    shift = '0;
    for (int unsigned b = 0; b < MagnitudeWidth; b++) begin
      if (bits[b]) begin
        shift = ShiftWidth'(NormTop - b);
      end
    end
    return shift;
  endfunction

  function automatic logic signed [1:0] carry_in(logic carry);
    return $signed({1'b0, carry});
  endfunction

  // base + term or base - term, rounded by the half bit, as one adder with carry-in
  function automatic path_t add_rounded(path_t base, path_t term, logic half_bit, logic subtract);
    path_t operand;
    logic  carry;
    operand = subtract ? ~term : term;
    carry   = subtract ? !half_bit : half_bit;
    return base + operand + PathWidth'(carry_in(carry));
  endfunction

  // sigma_0 A_0 + sigma_1 A_1 plus the rounding half of theta
  function automatic logic signed [AngleWidth-1:0] angle_base(logic [1:0] leading);
    logic signed [AngleWidth-1:0] first;
    logic signed [AngleWidth-1:0] second;
    first  = AngleWidth'($signed({1'b0, AtanTurns22[0]}));
    second = AngleWidth'($signed({1'b0, AtanTurns22[1]}));
    first  = leading[0] ? first : -first;
    second = leading[1] ? second : -second;
    return first + second + AngleWidth'(1 << (AngleRound - 1));
  endfunction

  function automatic square_partial_t square_partial(logic [MagnitudeWidth-1:0] value);
    square_partial_t partial;
    partial.low  = SquarePartial'(value) * SquarePartial'(value[ByteWidth-1:0]);
    partial.high = SquarePartial'(value) * SquarePartial'(value[MagnitudeWidth-1:ByteWidth]);
    return partial;
  endfunction

  function automatic logic [SquareWidth-1:0] square(square_partial_t partial);
    return (SquareWidth'(partial.high) << ByteWidth) + SquareWidth'(partial.low);
  endfunction

  // Product bits below 2^17 only reach the result through the carry.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [MagWidth-1:0] comp_sum(logic signed [CompPartial-1:0] low,
                                                   logic signed [CompPartial-1:0] high);
    logic signed [CompProduct-1:0] product;
    product = (CompProduct'(high) <<< CompSplit) + CompProduct'(low)
        + CompProduct'(1 << (CompWidth - 1));
    return product[CompWidth+MagWidth-1:CompWidth];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Sideband
  // --------------------------------------------------------------------------
  hds_side_t side_s      [1:OutStage];
  logic      limit_upper;
  logic      limit_lower;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_s[1] <= '0;
    end else begin
      side_s[1] <= in_polar_slot.side;
      side_s[1].zero <= in_polar_slot.side.live
          && (in_polar_slot.i == '0) && (in_polar_slot.q == '0);
    end
  end

  for (genvar stage = 2; stage < LimitStage; stage++) begin : g_side
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        side_s[stage] <= '0;
      end else begin
        side_s[stage] <= side_s[stage-1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_s[LimitStage] <= '0;
      side_s[OutStage]   <= '0;
    end else begin
      side_s[LimitStage]       <= side_s[LimitStage-1];
      side_s[LimitStage].lower <= side_s[LimitStage-1].live && limit_lower;
      side_s[LimitStage].upper <= side_s[LimitStage-1].live && limit_upper && !limit_lower;
      side_s[OutStage]         <= side_s[LimitStage];
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: magnitudes and quadrant
  // --------------------------------------------------------------------------
  front_t front_s1;
  logic   q_positive;

  assign q_positive = !in_polar_slot.q[SampleWidth-1] && (in_polar_slot.q != '0);

  always_ff @(posedge clk) begin
    front_s1.abs_i <= magnitude(in_polar_slot.i);
    front_s1.abs_q <= magnitude(in_polar_slot.q);
    front_s1.half <= in_polar_slot.i[SampleWidth-1];
    front_s1.y_negative <= in_polar_slot.i[SampleWidth-1] ? q_positive
                                                          : in_polar_slot.q[SampleWidth-1];
  end

  // --------------------------------------------------------------------------
  // Stage 2: leading-zero count, square partial products
  // --------------------------------------------------------------------------
  count_t          count_s2;
  square_partial_t square_i_s2;
  square_partial_t square_q_s2;

  always_ff @(posedge clk) begin
    count_s2.front <= front_s1;
    count_s2.shift <= norm_shift(front_s1.abs_i | front_s1.abs_q);
    square_i_s2    <= square_partial(front_s1.abs_i);
    square_q_s2    <= square_partial(front_s1.abs_q);
  end

  // --------------------------------------------------------------------------
  // Stage 3: normalizing shift, squares
  // --------------------------------------------------------------------------
  logic       [  NormWidth-1:0] norm_x_s3;
  logic       [  NormWidth-1:0] norm_u_s3;
  logic                         y_negative_s3;
  passenger_t                   pass_s3;
  logic       [SquareWidth-1:0] square_i_s3;
  logic       [SquareWidth-1:0] square_q_s3;

  always_ff @(posedge clk) begin
    norm_x_s3     <= NormWidth'(count_s2.front.abs_i) << count_s2.shift;
    norm_u_s3     <= NormWidth'(count_s2.front.abs_q) << count_s2.shift;
    y_negative_s3 <= count_s2.front.y_negative;
    pass_s3.half  <= count_s2.front.half;
    pass_s3.shift <= count_s2.shift;
    square_i_s3   <= square(square_i_s2);
    square_q_s3   <= square(square_q_s2);
  end

  // --------------------------------------------------------------------------
  // Stages 4 to 21: CORDIC iterations 0 to 17
  // --------------------------------------------------------------------------
  path_t            cordic_x_s       [CordicFirst:CordicLast];
  path_t            cordic_y_s       [CordicFirst:CordicLast];  // two fraction bits
  path_t            cordic_angle_s   [ AngleFirst:CordicLast];  // iterations 2 and up, 2^-22 turn
  logic       [1:0] cordic_leading_s [CordicFirst:CordicLast];  // sigma of iterations 1 and 0 is +1
  passenger_t       cordic_pass_s    [CordicFirst:CordicLast];
  path_t            first_x;
  path_t            first_u;
  path_t            first_difference;

  assign first_x          = $signed(PathWidth'(norm_x_s3));
  assign first_u          = $signed(PathWidth'(norm_u_s3));
  assign first_difference = y_negative_s3 ? first_x - first_u : first_u - first_x;

  // Iteration 0 on magnitude and sign: X1 = x0 + u0, Y1 = 4 (y0 - sigma_0 x0)
  always_ff @(posedge clk) begin
    cordic_x_s[CordicFirst] <= first_x + first_u;
    cordic_y_s[CordicFirst] <= first_difference <<< YFraction;
    cordic_leading_s[CordicFirst] <= {1'b0, !y_negative_s3};
    cordic_pass_s[CordicFirst] <= pass_s3;
  end

  for (genvar i = 1; i < Iterations; i++) begin : g_iteration
    localparam int unsigned Stage = CordicFirst + i;

    path_t previous_x;
    path_t previous_y;
    logic  positive;
    path_t y_term;
    logic  y_half;
    path_t x_term;
    logic  x_half;

    assign previous_x = cordic_x_s[Stage-1];
    assign previous_y = cordic_y_s[Stage-1];
    assign positive   = !previous_y[PathWidth-1];
    assign y_term     = previous_y >>> (i + YFraction);
    assign y_half     = $unsigned(previous_y[i+YFraction-1]);

    if (i <= YFraction) begin : g_x_exact
      assign x_term = previous_x <<< (YFraction - i);
      assign x_half = 1'b0;
    end else begin : g_x_rounded
      assign x_term = previous_x >>> (i - YFraction);
      assign x_half = $unsigned(previous_x[i-YFraction-1]);
    end

    always_ff @(posedge clk) begin
      cordic_x_s[Stage]    <= add_rounded(previous_x, y_term, y_half, !positive);
      cordic_y_s[Stage]    <= add_rounded(previous_y, x_term, x_half, positive);
      cordic_pass_s[Stage] <= cordic_pass_s[Stage-1];
    end

    // The angles of iterations 0 and 1 stay as direction bits to keep the angle path at 20 bits.
    if (i == 1) begin : g_leading
      always_ff @(posedge clk) begin
        cordic_leading_s[Stage] <= {positive, cordic_leading_s[Stage-1][0]};
      end
    end else begin : g_angle
      path_t previous_angle;
      path_t atan_term;

      assign atan_term = $signed(AtanTurns22[i]);

      if (Stage == AngleFirst) begin : g_angle_start
        assign previous_angle = '0;
      end else begin : g_angle_sum
        assign previous_angle = cordic_angle_s[Stage-1];
      end

      always_ff @(posedge clk) begin
        cordic_angle_s[Stage] <= positive ? previous_angle + atan_term : previous_angle - atan_term;
        cordic_leading_s[Stage] <= cordic_leading_s[Stage-1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stages 4 and 5: r^2 in two segments
  // --------------------------------------------------------------------------
  energy_split_t                   energy_split_s4;
  logic          [EnergyWidth-1:0] energy_s        [EnergyFirst:LimitStage];

  always_ff @(posedge clk) begin
    {energy_split_s4.carry, energy_split_s4.low} <=
        {1'b0, square_i_s3[EnergyLowWidth-1:0]} + {1'b0, square_q_s3[EnergyLowWidth-1:0]};
    energy_split_s4.high_i <= square_i_s3[SquareWidth-1:EnergyLowWidth];
    energy_split_s4.high_q <= square_q_s3[SquareWidth-1:EnergyLowWidth];
  end

  always_ff @(posedge clk) begin
    energy_s[EnergyFirst] <= {
      energy_split_s4.high_i + energy_split_s4.high_q + EnergyHighWidth'(energy_split_s4.carry),
      energy_split_s4.low
    };
  end

  for (genvar stage = EnergyFirst + 1; stage <= LimitStage; stage++) begin : g_energy
    always_ff @(posedge clk) begin
      energy_s[stage] <= energy_s[stage-1];
    end
  end

  // --------------------------------------------------------------------------
  // Stage 22: angle sum, gain compensation and limits, low halves
  // --------------------------------------------------------------------------
  logic        [LimitLowWidth-1:0] upper_low_finish;
  logic        [LimitLowWidth-1:0] lower_low_finish;
  logic        [LimitLowWidth-1:0] energy_low_finish;
  logic signed [   AngleWidth-1:0] base_finish;
  finish_t                         finish_s22;

  assign upper_low_finish =
      regs_polar_branch_bank[side_s[FinishFirst-1].branch_tag].upper[LimitLowWidth-1:0];
  assign lower_low_finish =
      regs_polar_branch_bank[side_s[FinishFirst-1].branch_tag].lower[LimitLowWidth-1:0];
  assign energy_low_finish = energy_s[FinishFirst-1][LimitLowWidth-1:0];
  assign base_finish = angle_base(cordic_leading_s[CordicLast]);

  always_ff @(posedge clk) begin
    finish_s22.angle_low <= {1'b0, cordic_angle_s[CordicLast][AngleLowWidth-1:0]}
        + {1'b0, base_finish[AngleLowWidth-1:0]};
    finish_s22.angle_high <= cordic_angle_s[CordicLast][PathWidth-1:AngleLowWidth];
    finish_s22.base_high <= $signed(base_finish[AngleWidth-1:AngleLowWidth]);
    finish_s22.half <= cordic_pass_s[CordicLast].half;
    finish_s22.shift <= cordic_pass_s[CordicLast].shift;
    finish_s22.comp_low <= CompPartial'(cordic_x_s[CordicLast]) * CompPartial'(CompGainLow);
    finish_s22.comp_high <= CompPartial'(cordic_x_s[CordicLast]) * CompPartial'(CompGainHigh);
    finish_s22.below_upper <= energy_low_finish < upper_low_finish;
    finish_s22.above_lower <= lower_low_finish < energy_low_finish;
  end

  // --------------------------------------------------------------------------
  // Stage 23: angle sum, envelope and limit flags, high halves
  // --------------------------------------------------------------------------
  logic        [LimitHighWidth-1:0] upper_high_limit;
  logic        [LimitHighWidth-1:0] lower_high_limit;
  logic        [LimitHighWidth-1:0] energy_high_limit;
  logic        [  LimitHighWidth:0] upper_difference;
  logic        [  LimitHighWidth:0] lower_difference;
  logic signed [AngleHighWidth-1:0] angle_high_sum;
  result_t                          result_s23;

  assign upper_high_limit =
      regs_polar_branch_bank[side_s[LimitStage-1].branch_tag].upper[LimitWidth-1:LimitLowWidth];
  assign lower_high_limit =
      regs_polar_branch_bank[side_s[LimitStage-1].branch_tag].lower[LimitWidth-1:LimitLowWidth];
  assign energy_high_limit = LimitHighWidth'(energy_s[LimitStage-1][EnergyWidth-1:LimitLowWidth]);

  // r^2 - S and T - r^2, high halves
  assign upper_difference = {1'b0, energy_high_limit} + {1'b0, ~upper_high_limit}
      + (LimitHighWidth + 1)'(!finish_s22.below_upper);
  assign lower_difference = {1'b0, lower_high_limit} + {1'b0, ~energy_high_limit}
      + (LimitHighWidth + 1)'(!finish_s22.above_lower);

  assign limit_upper = upper_difference[LimitHighWidth];
  assign limit_lower = lower_difference[LimitHighWidth];

  assign angle_high_sum = AngleHighWidth'(finish_s22.angle_high) + finish_s22.base_high
      + AngleHighWidth'(carry_in(
      finish_s22.angle_low[AngleLowWidth]
  ));

  always_ff @(posedge clk) begin
    result_s23.theta <= {angle_high_sum, finish_s22.angle_low[AngleLowWidth-1:AngleRound]};
    result_s23.half  <= finish_s22.half;
    result_s23.mag   <= comp_sum(finish_s22.comp_low, finish_s22.comp_high);
    result_s23.shift <= finish_s22.shift;
  end

  // --------------------------------------------------------------------------
  // Stage 24: output register
  // --------------------------------------------------------------------------
  // T of 16-bit amplitudes is below 2^32, and S is chosen only when r^2 reaches it.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LimitWidth-1:0]  upper_out;
  logic [LimitWidth-1:0]  lower_out;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ThetaWidth-1:0]  theta_out;
  logic [MagWidth-1:0]    mag_out;
  logic [EnergyWidth-1:0] energy_out;
  logic [ThetaWidth-1:0]  theta_s24;
  logic [MagWidth-1:0]    mag_s24;
  logic [ShiftWidth-1:0]  shift_s24;
  logic [EnergyWidth-1:0] energy_s24;

  assign upper_out = regs_polar_branch_bank[side_s[OutStage-1].branch_tag].upper;
  assign lower_out = regs_polar_branch_bank[side_s[OutStage-1].branch_tag].lower;

  always_comb begin
    theta_out = result_s23.theta;
    theta_out[ThetaWidth-1] = result_s23.theta[ThetaWidth-1] ^ result_s23.half;
    if (side_s[OutStage-1].zero) begin
      theta_out = '0;
    end
  end

  // A vector just off an axis can come out one LSB below 2^16, so mag is held at 2^16.
  always_comb begin
    mag_out = result_s23.mag;
    if (!side_s[OutStage-1].zero && (result_s23.mag[MagWidth-1:NormTop] == '0)) begin
      mag_out = MagWidth'(1 << NormTop);
    end
  end

  always_comb begin
    if (side_s[OutStage-1].lower) begin
      energy_out = lower_out[EnergyWidth-1:0];
    end else if (side_s[OutStage-1].upper) begin
      energy_out = upper_out[EnergyWidth-1:0];
    end else begin
      energy_out = energy_s[OutStage-1];
    end
  end

  always_ff @(posedge clk) begin
    theta_s24  <= theta_out;
    mag_s24    <= mag_out;
    shift_s24  <= result_s23.shift;
    energy_s24 <= energy_out;
  end

  assign polar_arg_slot.side   = side_s[OutStage];
  assign polar_arg_slot.theta  = theta_s24;
  assign polar_arg_slot.mag    = mag_s24;
  assign polar_arg_slot.shift  = shift_s24;
  assign polar_arg_slot.energy = energy_s24;

  assign polar_regs_upper = side_s[OutStage].upper && side_s[OutStage].valid;
  assign polar_regs_lower = side_s[OutStage].lower && side_s[OutStage].valid;

endmodule
