// ============================================================================
// hds_cal_solver.sv : sequential least-squares solver for the branch gains
// ============================================================================

module hds_cal_solver
  import hds_pkg::*;
  import hds_cal_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               cal_solver_start,
    input  logic                               cal_solver_abort,
    input  hds_cal_sums_t                      corr_solver_sums,
    input  logic             [           15:0] cal_solver_min_quality,
    input  logic             [   AmpWidth-1:0] cal_solver_nominal,
    output logic                               solver_cal_busy,
    output logic                               solver_cal_outcome_valid,
    output hds_cal_outcome_t                   solver_cal_outcome,
    // Update unit
    output logic                               solver_update_start,
    output logic             [TargetWidth-1:0] solver_update_target1,
    output logic             [TargetWidth-1:0] solver_update_target2,
    output logic             [ PhaseWidth-1:0] solver_update_angle1,
    output logic             [ PhaseWidth-1:0] solver_update_angle2,
    input  logic                               update_solver_done
);

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  // Fields of the micro-operation that run after the fetch, with the
  // adder's controls decoded ahead
  typedef struct packed {
    op_e        op;
    register_t  dst;
    immediate_t imm;
    fraction_t  fraction;
    mode_e      mode;
    logic       subtract;     // inverts operand b
    logic       carry_first;  // carry into the first limb
  } executed_t;

  // Every micro-operation takes a fetch cycle, which reads the program word
  // and its operands into registers, and then runs from those registers.
  typedef enum logic [1:0] {
    SolverIdle,
    SolverFetch,
    SolverExecute
  } solver_state_e;

  solver_state_e                   state_q;
  pc_t                             pc_q;
  logic          [OpStepWidth-1:0] step_q;
  micro_op_t                       fetched;
  executed_t                       word;
  logic                            op_done;
  logic                            jump;
  logic                            not_positive;
  logic                            empty_q;
  logic                            fail_q;
  logic                            idle;
  logic                            fetching;
  logic                            running;
  logic                            ending;
  logic                            on_schedule;

  assign idle     = (state_q == SolverIdle);
  assign fetching = (state_q == SolverFetch);
  assign running  = (state_q == SolverExecute);
  assign fetched  = program_word(pc_q);
  assign ending   = running && (word.op == OpFinish || word.op == OpRefuse) && on_schedule;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SolverIdle;
      pc_q    <= '0;
      step_q  <= '0;
    end else if (cal_solver_abort) begin
      state_q <= SolverIdle;
      pc_q    <= '0;
      step_q  <= '0;
    end else begin
      case (state_q)
        SolverIdle: begin
          if (cal_solver_start) begin
            state_q <= SolverFetch;
            pc_q    <= '0;
          end
        end
        SolverFetch: begin
          state_q <= SolverExecute;
          step_q  <= '0;
        end
        SolverExecute: begin
          if (ending) begin
            state_q <= SolverIdle;
            pc_q    <= '0;
          end else if (op_done) begin
            state_q <= SolverFetch;
            pc_q    <= jump ? pc_t'(word.imm) : pc_q + 1'b1;
          end else if (step_q != '1) begin
            step_q <= step_q + 1'b1;
          end
        end
        default: begin
          state_q <= SolverIdle;
        end
      endcase
    end
  end

  assign solver_cal_busy = !idle;

  // Outcome schedule, counted like the edges after the start edge
  logic [ScheduleWidth-1:0] elapsed_q;
  logic [ScheduleWidth-1:0] outcome_edges;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elapsed_q <= '0;
    end else if (cal_solver_start && idle) begin
      elapsed_q <= ScheduleWidth'(1);
    end else if (!idle && elapsed_q != '1) begin
      elapsed_q <= elapsed_q + 1'b1;
    end
  end

  always_comb begin
    if (word.op == OpRefuse && word.imm[1:0] == RefuseEnergy) begin
      outcome_edges = ScheduleWidth'(EnergyOutcome);
    end else if (word.op == OpRefuse) begin
      outcome_edges = ScheduleWidth'(SingularOutcome);
    end else if (fail_q) begin
      outcome_edges = ScheduleWidth'(QualityOutcome);
    end else begin
      outcome_edges = ScheduleWidth'(AcceptedOutcome);
    end
  end

  assign on_schedule = (elapsed_q >= outcome_edges);

  // ==========================================================================
  // Operands
  // ==========================================================================
  localparam int unsigned SourceSlots = 2 ** SourceWidth;

  word_t                   registers_q    [RegisterCount];
  word_t                   sources        [  SourceSlots];
  word_t                   operand_a;
  word_t                   operand_b;
  word_t                   operand_c;
  logic  [VectorWidth-1:0] operand_a_next;
  logic                    multiplying;
  word_t                   mac_sum;
  word_t                   mac_carry;

  // Every source in one table, so an operand is a single read by index
  always_comb begin
    for (int unsigned index = 0; index < SourceSlots; index++) begin
      sources[index] = '0;
    end
    for (int unsigned index = 0; index < RegisterCount; index++) begin
      sources[index] = registers_q[index];
    end
    sources[SourceSum+0] = $unsigned(WordWidth'($signed(corr_solver_sums.r11)));
    sources[SourceSum+1] = $unsigned(WordWidth'($signed(corr_solver_sums.r22)));
    sources[SourceSum+2] = $unsigned(WordWidth'($signed(corr_solver_sums.r12_re)));
    sources[SourceSum+3] = $unsigned(WordWidth'($signed(corr_solver_sums.r12_im)));
    sources[SourceSum+4] = $unsigned(WordWidth'($signed(corr_solver_sums.p1_re)));
    sources[SourceSum+5] = $unsigned(WordWidth'($signed(corr_solver_sums.p1_im)));
    sources[SourceSum+6] = $unsigned(WordWidth'($signed(corr_solver_sums.p2_re)));
    sources[SourceSum+7] = $unsigned(WordWidth'($signed(corr_solver_sums.p2_im)));
    sources[SourceSum+8] = $unsigned(WordWidth'($signed(corr_solver_sums.eyy)));
    sources[SourceMinQuality] = WordWidth'(cal_solver_min_quality);
    sources[SourceNominal]    = WordWidth'(cal_solver_nominal);
  end

  always_ff @(posedge clk) begin
    if (fetching) begin
      word <= '{
          op: fetched.op,
          dst: fetched.dst,
          imm: fetched.imm,
          fraction: fetched.fraction,
          mode: fetched.mode,
          subtract: fetched.op == OpSubtract,
          carry_first: fetched.op == OpSubtract || fetched.op == OpMultiplySubtract
      };
      operand_a <= sources[fetched.a];
      operand_b <= sources[fetched.b];
      operand_c <= registers_q[fetched.c];
      operand_a_next <= registers_q[fetched.a[RegisterIndexWidth-1:0]+1'b1][VectorWidth-1:0];
    end else if (running && multiplying && step_q == OpStepWidth'(1'b1)) begin
      operand_a <= mac_sum;
      operand_b <= mac_carry;
    end
  end

  // ==========================================================================
  // Span, shift amount and exponent
  // ==========================================================================
  // The span is the number of bits below the sign that a group of values
  // needs, found by OR-ing each value with its sign removed. Shift amounts
  // are kept as a direction and a magnitude, so the shifter needs no negate.
  localparam int unsigned MagnitudeWidth = ShiftAmountWidth - 1;

  typedef logic [MagnitudeWidth-1:0] magnitude_t;

  word_t                             span_q;
  word_t                             span_feedback_q;
  word_t                             span_selected;
  logic       [       SpanWidth-1:0] span_bits;
  logic                              shift_left_q;
  magnitude_t                        shift_amount_q;
  logic       [ShiftAmountWidth-1:0] scale_right;
  magnitude_t                        scale_left;
  exponent_t                         exponent_q;
  logic       [   ExponentWidth-1:0] exponent_relative;
  magnitude_t                        exponent_inverse;
  logic                              exponent_below;
  logic                              exponent_above;
  logic                              exponent_add_q;
  logic                              exponent_subtract_q;
  logic                              exponent_double_q;

  assign span_selected = (word.mode == ModeClampFeedback) ? span_feedback_q : span_q;

  always_comb begin
    span_bits = '0;
    for (int unsigned bit_index = 0; bit_index < WordWidth; bit_index++) begin
      if (span_selected[bit_index]) begin
        span_bits = SpanWidth'(bit_index + 1);
      end
    end
  end

  assign scale_right = $unsigned(amount_t'(span_bits) - amount_t'(word.imm));
  assign scale_left = magnitude_t'(amount_t'(word.imm) - amount_t'(span_bits));
  assign exponent_relative = $unsigned(exponent_t'(word.imm) - exponent_q);
  assign exponent_inverse = magnitude_t'(exponent_q - exponent_t'(word.imm));

  // Left shifts from the exponent stop at 17 and right shifts at 63, and
  // neither limit changes a result. A fit of at least 2^18 shifted left by 17
  // exceeds every product of Qmin and Eyy, and a quality quotient of at least
  // 2^16 shifted left saturates whatever the shift.
  localparam int unsigned LeftLimit = 17;

  assign exponent_below = $signed(exponent_relative) < -exponent_t'(LeftLimit);
  assign exponent_above = !exponent_relative[ExponentWidth-1] &&
      (|exponent_relative[ExponentWidth-2:6]);

  // Reference sums R11 to R12 are sums 0 to 3, and the feedback correlations
  // P1 and P2 are sums 4 to 7. Eyy takes no part in either span.
  localparam int unsigned FeedbackFirst = 4;
  localparam int unsigned FeedbackLast = 7;
  localparam int unsigned QuadSize = 4;

  word_t sums_span;
  word_t feedback_span;
  word_t quad_span;

  always_comb begin
    sums_span     = '0;
    feedback_span = '0;
    for (int unsigned index = 0; index < SumCount; index++) begin
      if (index < FeedbackFirst) begin
        sums_span |= sources[32'(SourceSum)+index] ^
            {WordWidth{sources[32'(SourceSum)+index][WordWidth-1]}};
      end
      if (index >= FeedbackFirst && index <= FeedbackLast) begin
        feedback_span |= sources[32'(SourceSum)+index] ^
            {WordWidth{sources[32'(SourceSum)+index][WordWidth-1]}};
      end
    end
  end

  always_comb begin
    quad_span = '0;
    for (int unsigned index = 0; index < QuadSize; index++) begin
      if (word.imm[index]) begin
        quad_span |= registers_q[{word.dst[RegisterIndexWidth-1:2], 2'(index)}] ^
            {WordWidth{registers_q[{word.dst[RegisterIndexWidth-1:2], 2'(index)}][WordWidth-1]}};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (running && word.op == OpSpan) begin
      span_q <= (word.imm[0] ? '0 : span_q) | (operand_a ^ {WordWidth{operand_a[WordWidth-1]}});
    end else if (running && word.op == OpSpanQuad) begin
      span_q <= quad_span;
    end else if (running && word.op == OpSpanSums) begin
      span_q          <= sums_span;
      span_feedback_q <= feedback_span;
    end
  end

  always_ff @(posedge clk) begin
    if (running && word.op == OpScale) begin
      if (word.mode == ModeClampExponentSubtract || word.mode == ModeClampFeedback) begin
        shift_left_q   <= 1'b0;
        shift_amount_q <= scale_right[ShiftAmountWidth-1] ? '0 : magnitude_t'(scale_right);
      end else begin
        shift_left_q   <= scale_right[ShiftAmountWidth-1];
        shift_amount_q <= scale_right[ShiftAmountWidth-1] ? scale_left : magnitude_t'(scale_right);
      end
    end else if (running && word.op == OpSetShift) begin
      if (word.mode != ModeFromExponent) begin
        shift_left_q   <= 1'b0;
        shift_amount_q <= magnitude_t'(word.imm);
      end else if (exponent_below) begin
        shift_left_q   <= 1'b1;
        shift_amount_q <= magnitude_t'(LeftLimit);
      end else if (exponent_above) begin
        shift_left_q   <= 1'b0;
        shift_amount_q <= magnitude_t'(63);
      end else begin
        shift_left_q <= exponent_relative[ExponentWidth-1];
        shift_amount_q <= exponent_relative[ExponentWidth-1] ? exponent_inverse :
            magnitude_t'(exponent_relative);
      end
    end
  end

  // The exponent takes a scale's shift in the cycle after it, from the
  // registered amount
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exponent_add_q      <= 1'b0;
      exponent_subtract_q <= 1'b0;
      exponent_double_q   <= 1'b0;
    end else begin
      exponent_add_q <= running && word.op == OpScale && word.mode == ModeExponentAdd;
      exponent_subtract_q <= running && word.op == OpScale &&
          (word.mode == ModeExponentSubtract || word.mode == ModeClampExponentSubtract);
      exponent_double_q <= running && word.op == OpScale && word.mode == ModeClampFeedback;
    end
  end

  always_ff @(posedge clk) begin
    if (cal_solver_start && idle) begin
      exponent_q <= -exponent_t'(1);
    end else if (exponent_double_q) begin
      exponent_q <= exponent_q + exponent_t'({shift_amount_q, 1'b0});
    end else if ((exponent_add_q && !shift_left_q) || (exponent_subtract_q && shift_left_q)) begin
      exponent_q <= exponent_q + exponent_t'(shift_amount_q);
    end else if (exponent_add_q || exponent_subtract_q) begin
      exponent_q <= exponent_q - exponent_t'(shift_amount_q);
    end
  end

  word_t shifted;

  assign shifted = shift_left_q ? (operand_a << shift_amount_q) : $unsigned(
      $signed(operand_a) >>> shift_amount_q
  );

  // ==========================================================================
  // Multiplier: four 12 x 12 partial products, then a carry-save sum with the
  // accumulator, then the limb adder
  // ==========================================================================
  localparam int unsigned HalfWidth = MantissaWidth / 2;
  localparam int unsigned PartialWidth = 2 * HalfWidth;
  localparam int unsigned PartialCount = 4;

  logic                           negate_product;
  logic        [   HalfWidth-1:0] multiplicand_low;
  logic signed [   HalfWidth-1:0] multiplicand_high;
  logic        [   HalfWidth-1:0] multiplier_low;
  logic signed [   HalfWidth-1:0] multiplier_high;
  logic signed [     HalfWidth:0] multiplicand_low_signed;
  logic signed [     HalfWidth:0] multiplier_low_signed;
  logic signed [     HalfWidth:0] multiplicand_high_signed;
  logic signed [     HalfWidth:0] multiplier_high_signed;
  logic        [PartialWidth-1:0] partial_low_low_q;
  logic signed [PartialWidth-1:0] partial_low_high_q;
  logic signed [PartialWidth-1:0] partial_high_low_q;
  logic signed [PartialWidth-1:0] partial_high_high_q;
  word_t                          terms                    [PartialCount];
  word_t                          accumulator;
  word_t                          first_sum;
  word_t                          first_carry;
  word_t                          second_sum;
  word_t                          second_carry;
  word_t                          product_sum;
  word_t                          product_carry;

  assign multiplying = (word.op == OpMultiply || word.op == OpMultiplyAdd ||
      word.op == OpMultiplySubtract);
  assign negate_product = (word.op == OpMultiplySubtract);

  assign multiplicand_low = operand_a[HalfWidth-1:0];
  assign multiplicand_high = $signed(operand_a[MantissaWidth-1:HalfWidth]);
  assign multiplier_low = operand_b[HalfWidth-1:0];
  assign multiplier_high = $signed(operand_b[MantissaWidth-1:HalfWidth]);
  assign multiplicand_low_signed = $signed({1'b0, multiplicand_low});
  assign multiplier_low_signed = $signed({1'b0, multiplier_low});
  assign multiplicand_high_signed = $signed({multiplicand_high[HalfWidth-1], multiplicand_high});
  assign multiplier_high_signed = $signed({multiplier_high[HalfWidth-1], multiplier_high});

  // Every partial product fits its 24 bits
  always_ff @(posedge clk) begin
    if (running && multiplying && step_q == '0) begin
      partial_low_low_q   <= multiplicand_low * multiplier_low;
      partial_low_high_q  <= PartialWidth'(multiplicand_low_signed * multiplier_high_signed);
      partial_high_low_q  <= PartialWidth'(multiplicand_high_signed * multiplier_low_signed);
      partial_high_high_q <= multiplicand_high * multiplier_high;
    end
  end

  // Partial products at their weights
  assign terms[0] = word_t'(partial_low_low_q);
  assign terms[1] = {
    {(WordWidth - PartialWidth - HalfWidth) {partial_low_high_q[PartialWidth-1]}},
    partial_low_high_q,
    HalfWidth'(0)
  };
  assign terms[2] = {
    {(WordWidth - PartialWidth - HalfWidth) {partial_high_low_q[PartialWidth-1]}},
    partial_high_low_q,
    HalfWidth'(0)
  };
  assign terms[3] = {
    {(WordWidth - 2 * PartialWidth) {partial_high_high_q[PartialWidth-1]}},
    partial_high_high_q,
    PartialWidth'(0)
  };

  // Two carry-save levels give the product as sum plus carry, and a third
  // adds the accumulator. The result replaces the operands, which the limb
  // adder then adds as for an add. A subtract adds both product words
  // inverted, and the two missing ones enter as the free low bit of the last
  // carry and as the carry into the first limb.
  assign accumulator = (word.op == OpMultiply) ? '0 : operand_c;
  assign first_sum = terms[0] ^ terms[1] ^ terms[2];
  assign first_carry = ((terms[0] & terms[1]) | (terms[0] & terms[2]) | (terms[1] & terms[2])) << 1;
  assign second_sum = first_sum ^ first_carry ^ terms[3];
  assign second_carry = ((first_sum & first_carry) | (first_sum & terms[3]) |
      (first_carry & terms[3])) << 1;
  assign product_sum = second_sum ^ {WordWidth{negate_product}};
  assign product_carry = second_carry ^ {WordWidth{negate_product}};
  assign mac_sum = accumulator ^ product_sum ^ product_carry;
  assign mac_carry = (((accumulator & product_sum) | (accumulator & product_carry) |
      (product_sum & product_carry)) << 1) | word_t'(negate_product);

  // ==========================================================================
  // Adder, one 18-bit limb a cycle with a registered carry
  // ==========================================================================
  // A multiply adds its carry-save sum from its third step on
  localparam int unsigned LimbIndexWidth = $clog2(LimbCount + 1);
  localparam int unsigned MultiplyFirstLimb = 2;

  logic                        subtract;
  limbs_t                      limbs_a;
  limbs_t                      limbs_b;
  logic   [LimbIndexWidth-1:0] limb_q;
  logic   [     LimbWidth-1:0] limb_a;
  logic   [     LimbWidth-1:0] limb_b;
  logic                        limb_carry_in;
  logic                        carry_q;
  logic   [       LimbWidth:0] limb_sum;
  logic                        adding;

  assign adding = running && (word.op == OpAdd || word.op == OpSubtract ||
      (multiplying && step_q >= OpStepWidth'(MultiplyFirstLimb)));
  assign subtract = word.subtract;
  assign limbs_a = limbs_t'({LimbWidth'(0), operand_a});
  assign limbs_b = limbs_t'({LimbWidth'(0), operand_b});
  assign limb_a = limbs_a[limb_q];
  assign limb_b = subtract ? ~limbs_b[limb_q] : limbs_b[limb_q];
  assign limb_carry_in = (limb_q == '0) ? word.carry_first : carry_q;
  assign limb_sum = {1'b0, limb_a} + {1'b0, limb_b} + {{LimbWidth{1'b0}}, limb_carry_in};

  always_ff @(posedge clk) begin
    if (adding) begin
      carry_q <= limb_sum[LimbWidth];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limb_q <= '0;
    end else if (fetching) begin
      limb_q <= '0;
    end else if (adding) begin
      limb_q <= limb_q + 1'b1;
    end
  end

  // ==========================================================================
  // Divider and CORDIC
  // ==========================================================================
  logic                             divider_start;
  logic                             divider_done;
  word_t                            divider_quotient;
  logic                             cordic_start;
  logic                             cordic_done;
  logic  [CordicMagnitudeWidth-1:0] cordic_magnitude;
  logic  [          PhaseWidth-1:0] cordic_angle;

  assign divider_start = running && word.op == OpDivide && step_q == '0;
  assign cordic_start  = running && word.op == OpCordic && step_q == '0;

  hds_cal_divider u_divider (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .solver_divider_start   (divider_start),
      .solver_divider_dividend(operand_a),
      .solver_divider_divisor (operand_b[DenominatorWidth-1:0]),
      .solver_divider_bits    (word.imm[4:0]),
      .solver_divider_fraction(word.fraction),
      .divider_solver_done    (divider_done),
      .divider_solver_quotient(divider_quotient)
  );

  hds_cal_cordic u_cordic (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .solver_cordic_start    (cordic_start),
      .solver_cordic_x        ($signed(operand_a[VectorWidth-1:0])),
      .solver_cordic_y        ($signed(operand_a_next)),
      .cordic_solver_done     (cordic_done),
      .cordic_solver_magnitude(cordic_magnitude),
      .cordic_solver_angle    (cordic_angle)
  );

  // ==========================================================================
  // Register file write
  // ==========================================================================
  logic                  write_enable;
  logic  [LimbCount-1:0] write_limbs;
  word_t                 write_data;

  assign not_positive = operand_a[WordWidth-1] || (operand_a == '0);

  always_comb begin
    write_enable = 1'b0;
    write_limbs  = '1;
    write_data   = shifted;
    op_done      = 1'b1;
    jump         = 1'b0;
    case (word.op)
      OpShift: begin
        write_enable = 1'b1;
      end
      OpMultiply, OpMultiplyAdd, OpMultiplySubtract: begin
        write_enable = (step_q >= OpStepWidth'(MultiplyFirstLimb));
        write_limbs  = LimbCount'(1'b1) << limb_q;
        write_data   = word_t'({LimbCount{limb_sum[LimbWidth-1:0]}});
        op_done      = (step_q == OpStepWidth'(MultiplyFirstLimb + LimbCount - 1));
      end
      OpAdd, OpSubtract: begin
        write_enable = 1'b1;
        write_limbs  = LimbCount'(1'b1) << limb_q;
        write_data   = word_t'({LimbCount{limb_sum[LimbWidth-1:0]}});
        op_done      = (step_q == OpStepWidth'(LimbCount - 1));
      end
      OpDivide: begin
        write_enable = divider_done;
        write_data   = divider_quotient;
        op_done      = divider_done;
      end
      OpCordic: begin
        write_enable = cordic_done;
        write_data   = WordWidth'(cordic_magnitude);
        op_done      = cordic_done;
      end
      OpUpdate: begin
        op_done = (step_q != '0) && update_solver_done;
      end
      OpJumpNotPositive: begin
        jump = not_positive;
      end
      OpJumpEmpty: begin
        jump = not_positive || empty_q;
      end
      OpJumpFail: begin
        jump = fail_q;
      end
      OpFinish, OpRefuse: begin
        op_done = 1'b0;
      end
      OpSpan, OpSpanSums, OpSpanQuad, OpScale, OpSetShift, OpMarkEmpty, OpFailNotPositive, OpFailNegative,
      OpQuality, OpFitZero: begin
        write_enable = 1'b0;
      end
      default: begin
        write_enable = 1'b0;
      end
    endcase
  end

  for (genvar index = 0; index < RegisterCount; index++) begin : g_register
    always_ff @(posedge clk) begin
      for (int unsigned limb = 0; limb < LimbCount; limb++) begin
        if (running && write_enable && write_limbs[limb] && word.dst == register_t'(index)) begin
          registers_q[index][limb*LimbWidth+:LimbWidth] <= write_data[limb*LimbWidth+:LimbWidth];
        end
      end
    end
  end

  // ==========================================================================
  // Quality, angles and outcome
  // ==========================================================================
  logic [          15:0] quality_q;
  logic [PhaseWidth-1:0] angle_q   [2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      empty_q <= 1'b0;
    end else if (cal_solver_start && idle) begin
      empty_q <= 1'b0;
    end else if (running && word.op == OpMarkEmpty && not_positive) begin
      empty_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_q    <= 1'b0;
      quality_q <= '0;
    end else if (cal_solver_start && idle) begin
      fail_q    <= 1'b0;
      quality_q <= '0;
    end else if (running && word.op == OpFailNotPositive && not_positive) begin
      fail_q <= 1'b1;
    end else if (running && word.op == OpFailNegative && operand_a[WordWidth-1]) begin
      fail_q <= 1'b1;
    end else if (running && word.op == OpFitZero && not_positive) begin
      quality_q <= '0;
    end else if (running && word.op == OpQuality) begin
      if (|operand_a[WordWidth-1:16]) begin
        quality_q <= '1;
      end else begin
        quality_q <= operand_a[15:0];
      end
    end
  end

  for (genvar gain = 0; gain < 2; gain++) begin : g_angle
    always_ff @(posedge clk) begin
      if (running && word.op == OpCordic && cordic_done && word.imm[0] == gain[0]) begin
        angle_q[gain] <= cordic_angle;
      end
    end
  end

  assign solver_update_start = running && word.op == OpUpdate && step_q == '0;
  assign solver_update_target1 = operand_a[TargetWidth-1:0];
  assign solver_update_target2 = operand_b[TargetWidth-1:0];
  assign solver_update_angle1 = angle_q[0];
  assign solver_update_angle2 = angle_q[1];

  assign solver_cal_outcome_valid = ending && !cal_solver_abort;

  always_comb begin
    solver_cal_outcome.accepted    = (word.op == OpFinish) && !fail_q;
    solver_cal_outcome.report      = (word.op == OpFinish);
    solver_cal_outcome.reason      = RefuseNone;
    solver_cal_outcome.quality     = quality_q;
    solver_cal_outcome.gain1_mag   = registers_q[R11][15:0];
    solver_cal_outcome.gain2_mag   = registers_q[R22][15:0];
    solver_cal_outcome.gain1_angle = angle_q[0];
    solver_cal_outcome.gain2_angle = angle_q[1];
    if (word.op == OpRefuse) begin
      solver_cal_outcome.reason = hds_refuse_e'(word.imm[1:0]);
    end else if (fail_q) begin
      solver_cal_outcome.reason = RefuseQuality;
    end
  end

endmodule
