// ============================================================================
// hds_cal_pkg.sv : calibration unit formats and internal structs
// ============================================================================

package hds_cal_pkg;

  import hds_pkg::*;

  // --------------------------------------------------------------------------
  // Alignment and correlation
  // --------------------------------------------------------------------------
  localparam int unsigned FeedbackWidth = 16;
  localparam int unsigned LineDepth = 256;
  localparam int unsigned LineAddrWidth = 8;
  localparam int unsigned FillWidth = 9;
  localparam int unsigned BlockPairs = 4096;
  localparam int unsigned PairCountWidth = 12;
  localparam int unsigned SumCount = 9;
  localparam int unsigned SegmentWidth = 16;
  localparam int unsigned SegmentCount = 3;
  localparam int unsigned CarryWidth = 2;
  localparam int unsigned TermWidth = 32;  // one product, sign-extended
  localparam int unsigned FactorWidth = 16;  // correlator multiplier operands

  // Pair latency past the feedback acceptance edge f: pair register at
  // f + 3, partial products at f + 4, products at f + 5, segments from f + 6
  localparam int unsigned FeedbackStages = 2;

  typedef struct packed {
    logic signed [CartWidth-1:0] i1;
    logic signed [CartWidth-1:0] q1;
    logic signed [CartWidth-1:0] i2;
    logic signed [CartWidth-1:0] q2;
  } hds_cal_branches_t;

  // Reference word stored in the delay line
  typedef struct packed {
    logic              valid;
    hds_cal_branches_t branches;
  } hds_cal_reference_t;

  localparam int unsigned ReferenceWidth = $bits(hds_cal_reference_t);

  typedef struct packed {
    logic signed [FeedbackWidth-1:0] i;
    logic signed [FeedbackWidth-1:0] q;
  } hds_cal_feedback_t;

  // Aligned pair handed to the correlator
  typedef struct packed {
    hds_cal_branches_t branches;
    hds_cal_feedback_t feedback;
  } hds_cal_pair_t;

  // --------------------------------------------------------------------------
  // Solver
  // --------------------------------------------------------------------------
  localparam int unsigned WordWidth = 54;  // register file word, signed
  localparam int unsigned LimbWidth = 18;  // adder limb
  localparam int unsigned LimbCount = 3;
  localparam int unsigned MantissaWidth = 24;  // multiplier operands
  localparam int unsigned QuotientWidth = 26;
  localparam int unsigned DenominatorWidth = 19;  // divisor, below 2^19
  localparam int unsigned RemainderWidth = DenominatorWidth + 1;
  localparam int unsigned ShiftAmountWidth = 8;  // signed, right when positive
  localparam int unsigned SpanWidth = 6;
  localparam int unsigned ExponentWidth = 9;

  // CORDIC
  localparam int unsigned VectorWidth = 20;
  localparam int unsigned AngleWidth = 20;  // turns
  localparam int unsigned CordicSteps = 18;
  localparam int unsigned CordicNormWidth = 17;  // vector span after normalization
  localparam int unsigned CordicMagnitudeWidth = 22;  // magnitude scaled back

  // Update state, eight fraction bits beyond the bank
  localparam int unsigned ExtraBits = 8;
  localparam int unsigned StateWidth = AmpWidth + ExtraBits;
  localparam int unsigned TargetWidth = QuotientWidth;
  localparam int unsigned StepLimbWidth = 13;

  typedef struct packed {
    logic [StateWidth-1:0] a1;
    logic [StateWidth-1:0] a2;
    logic [StateWidth-1:0] offset1;
    logic [StateWidth-1:0] offset2;
  } hds_cal_state_t;

  // Solved block handed to the result registers
  typedef struct packed {
    logic                  accepted;
    logic                  report;       // quality, magnitudes and angles are new
    hds_refuse_e           reason;
    logic [15:0]           quality;
    logic [15:0]           gain1_mag;
    logic [15:0]           gain2_mag;
    logic [PhaseWidth-1:0] gain1_angle;
    logic [PhaseWidth-1:0] gain2_angle;
  } hds_cal_outcome_t;

  // --------------------------------------------------------------------------
  // Solver micro-operations
  // --------------------------------------------------------------------------
  localparam int unsigned ProgramWidth = 7;
  localparam int unsigned RegisterCount = 16;
  localparam int unsigned RegisterIndexWidth = 4;
  localparam int unsigned SourceWidth = 5;
  localparam int unsigned OpStepWidth = 3;

  typedef logic [WordWidth-1:0] word_t;
  typedef logic signed [ShiftAmountWidth-1:0] amount_t;
  typedef logic signed [ExponentWidth-1:0] exponent_t;
  typedef logic [ProgramWidth-1:0] pc_t;
  typedef logic [RegisterIndexWidth-1:0] register_t;
  typedef logic [SourceWidth-1:0] source_t;
  typedef logic [LimbCount:0][LimbWidth-1:0] limbs_t;
  typedef logic [7:0] immediate_t;
  typedef logic [4:0] fraction_t;

  typedef enum logic [4:0] {
    OpSpan,              // span |= magnitude bits of a, restarted by imm
    OpSpanSums,          // span = magnitude bits of R11, R22, R12, and of P1, P2
    OpSpanQuad,          // span = magnitude bits of the registers of dst's quad in mask imm
    OpScale,             // shift = span bits - imm, with the mode's exponent rule
    OpSetShift,          // shift = imm, or imm - exponent
    OpShift,             // dst = a >>> shift (a << -shift when negative)
    OpMultiply,          // dst = a * b on 24-bit mantissas
    OpMultiplyAdd,       // dst = c + a * b
    OpMultiplySubtract,  // dst = c - a * b
    OpAdd,               // dst = a + b over three limbs
    OpSubtract,          // dst = a - b over three limbs
    OpDivide,            // dst = a * 2^fraction / b with imm quotient bits
    OpCordic,            // dst = |(a, a + 1)|, angle register imm
    OpJumpNotPositive,   // pc = imm when a <= 0
    OpMarkEmpty,         // energy test fails when a <= 0
    OpJumpEmpty,         // pc = imm when a <= 0 or the energy test failed
    OpJumpFail,          // pc = imm when the quality test failed
    OpFailNotPositive,   // quality test fails when a <= 0
    OpFailNegative,      // quality test fails when a < 0
    OpQuality,           // quality = a limited to 16 bits
    OpFitZero,           // quality = 0 when a <= 0
    OpUpdate,            // next state from the targets in a and b
    OpFinish,            // accepted, or refused for quality
    OpRefuse             // refused with reason imm
  } op_e;

  typedef enum logic [2:0] {
    ModeNone,
    ModeClampExponentSubtract,  // no left shift
    ModeClampFeedback,          // span of P1, P2, no left shift, exponent twice added
    ModeExponentAdd,
    ModeExponentSubtract,
    ModeFromExponent
  } mode_e;

  typedef struct packed {
    op_e        op;
    register_t  dst;
    register_t  c;
    source_t    a;
    source_t    b;
    immediate_t imm;
    fraction_t  fraction;
    mode_e      mode;
  } micro_op_t;

  // Register file
  localparam register_t R11 = 4'd0;
  localparam register_t R22 = 4'd1;
  localparam register_t R12Re = 4'd2;
  localparam register_t R12Im = 4'd3;
  localparam register_t P1Re = 4'd4;
  localparam register_t P1Im = 4'd5;
  localparam register_t P2Re = 4'd6;
  localparam register_t P2Im = 4'd7;
  localparam register_t T0 = 4'd9;
  localparam register_t T1 = 4'd10;
  localparam register_t T2 = 4'd11;
  localparam register_t G1Re = 4'd12;
  localparam register_t G1Im = 4'd13;
  localparam register_t G2Re = 4'd14;
  localparam register_t G2Im = 4'd15;

  // Sources beyond the register file
  localparam source_t SourceSum = 5'd16;  // 16 to 24, the nine block sums
  localparam source_t SourceMinQuality = 5'd25;
  localparam source_t SourceNominal = 5'd26;

  // Program labels
  localparam immediate_t PcFinish = 8'd80;
  localparam immediate_t PcRefuseEnergy = 8'd81;
  localparam immediate_t PcRefuseSingular = 8'd82;

  // Outcome edges after the edge that starts the solve. The sequence is
  // shorter on every path, and an outcome waits for its edge, so the timing
  // does not depend on the sequence.
  localparam int unsigned ScheduleWidth = 9;
  localparam int unsigned EnergyOutcome = 46;
  localparam int unsigned SingularOutcome = 73;
  localparam int unsigned QualityOutcome = 383;
  localparam int unsigned AcceptedOutcome = 470;
  localparam immediate_t RefuseEnergyCode = immediate_t'(RefuseEnergy);
  localparam immediate_t RefuseSingularCode = immediate_t'(RefuseSingular);

  function automatic source_t reg_source(input register_t index);
    return source_t'(index);
  endfunction

  function automatic source_t sum_source(input logic [3:0] index);
    return SourceSum + source_t'(index);
  endfunction

  function automatic micro_op_t op_word(input op_e op, input register_t dst, input source_t a,
                                        input source_t b, input immediate_t imm,
                                        input fraction_t fraction, input mode_e mode);
    micro_op_t micro_op;
    micro_op.op       = op;
    micro_op.dst      = dst;
    micro_op.c        = dst;
    micro_op.a        = a;
    micro_op.b        = b;
    micro_op.imm      = imm;
    micro_op.fraction = fraction;
    micro_op.mode     = mode;
    return micro_op;
  endfunction

  function automatic micro_op_t span(input source_t a, input logic first);
    return op_word(OpSpan, R11, a, '0, immediate_t'(first), '0, ModeNone);
  endfunction

  function automatic micro_op_t span_quad(input register_t first, input immediate_t mask);
    return op_word(OpSpanQuad, first, '0, '0, mask, '0, ModeNone);
  endfunction

  function automatic micro_op_t scale(input immediate_t target, input mode_e mode);
    return op_word(OpScale, R11, '0, '0, target, '0, mode);
  endfunction

  function automatic micro_op_t set_shift(input immediate_t amount, input mode_e mode);
    return op_word(OpSetShift, R11, '0, '0, amount, '0, mode);
  endfunction

  function automatic micro_op_t shift(input register_t dst, input source_t a);
    return op_word(OpShift, dst, a, '0, '0, '0, ModeNone);
  endfunction

  function automatic micro_op_t binary(input op_e op, input register_t dst, input source_t a,
                                       input source_t b);
    return op_word(op, dst, a, b, '0, '0, ModeNone);
  endfunction

  // dst = c + a * b and dst = c - a * b on registers
  function automatic micro_op_t multiply_add(input register_t dst, input register_t c,
                                             input register_t a, input register_t b);
    micro_op_t micro_op;
    micro_op   = binary(OpMultiplyAdd, dst, reg_source(a), reg_source(b));
    micro_op.c = c;
    return micro_op;
  endfunction

  function automatic micro_op_t multiply_subtract(input register_t dst, input register_t c,
                                                  input register_t a, input register_t b);
    micro_op_t micro_op;
    micro_op   = binary(OpMultiplySubtract, dst, reg_source(a), reg_source(b));
    micro_op.c = c;
    return micro_op;
  endfunction

  function automatic micro_op_t divide(input register_t dst, input register_t a, input register_t b,
                                       input immediate_t bits, input fraction_t fraction);
    return op_word(OpDivide, dst, reg_source(a), reg_source(b), bits, fraction, ModeNone);
  endfunction

  function automatic micro_op_t control(input op_e op, input source_t a, input immediate_t imm);
    return op_word(op, R11, a, '0, imm, '0, ModeNone);
  endfunction

  // --------------------------------------------------------------------------
  // Program
  // --------------------------------------------------------------------------
  // Common normalization, energy and singularity tests, feedback sums on
  // their own scale, numerators, division by det, fit quality without a
  // division, magnitudes and angles, targets.
  function automatic micro_op_t program_word(input pc_t pc);
    micro_op_t micro_op;
    case (pc)
      // Reference sums into 24-bit mantissas by the common shift c
      7'd0: micro_op = control(OpSpanSums, '0, '0);
      7'd1: micro_op = scale(immediate_t'(MantissaWidth - 1), ModeClampExponentSubtract);
      7'd2: micro_op = shift(R11, sum_source(4'd0));
      7'd3: micro_op = shift(R22, sum_source(4'd1));
      7'd4: micro_op = shift(R12Re, sum_source(4'd2));
      7'd5: micro_op = shift(R12Im, sum_source(4'd3));

      // Energies, Eyy as the whole sum. All three are tested before the one
      // exit, so an energy refusal leaves at the same edge whichever is zero.
      7'd6: micro_op = control(OpMarkEmpty, reg_source(R11), '0);
      7'd7: micro_op = control(OpMarkEmpty, reg_source(R22), '0);
      7'd8: micro_op = control(OpJumpEmpty, sum_source(4'd8), PcRefuseEnergy);

      // Feedback correlations into 24-bit mantissas by their own shift cp
      7'd9: micro_op = scale(immediate_t'(MantissaWidth - 1), ModeClampFeedback);
      7'd10: micro_op = shift(P1Re, sum_source(4'd4));
      7'd11: micro_op = shift(P1Im, sum_source(4'd5));
      7'd12: micro_op = shift(P2Re, sum_source(4'd6));
      7'd13: micro_op = shift(P2Im, sum_source(4'd7));

      // det = r11 r22 - |r12|^2 in T1, refused unless det > floor(r11 r22 / 4096)
      7'd14: micro_op = binary(OpMultiply, T0, reg_source(R11), reg_source(R22));
      7'd15: micro_op = multiply_subtract(T1, T0, R12Re, R12Re);
      7'd16: micro_op = multiply_subtract(T1, T1, R12Im, R12Im);
      7'd17: micro_op = set_shift(8'd12, ModeNone);
      7'd18: micro_op = shift(T2, reg_source(T0));
      7'd19: micro_op = binary(OpSubtract, T2, reg_source(T1), reg_source(T2));
      7'd20: micro_op = control(OpJumpNotPositive, reg_source(T2), PcRefuseSingular);

      // N1 = r22 p1 - r12 p2
      7'd21: micro_op = binary(OpMultiply, G1Re, reg_source(R22), reg_source(P1Re));
      7'd22: micro_op = multiply_subtract(G1Re, G1Re, R12Re, P2Re);
      7'd23: micro_op = multiply_add(G1Re, G1Re, R12Im, P2Im);
      7'd24: micro_op = binary(OpMultiply, G1Im, reg_source(R22), reg_source(P1Im));
      7'd25: micro_op = multiply_subtract(G1Im, G1Im, R12Re, P2Im);
      7'd26: micro_op = multiply_subtract(G1Im, G1Im, R12Im, P2Re);

      // N2 = r11 p2 - conj(r12) p1
      7'd27: micro_op = binary(OpMultiply, G2Re, reg_source(R11), reg_source(P2Re));
      7'd28: micro_op = multiply_subtract(G2Re, G2Re, R12Re, P1Re);
      7'd29: micro_op = multiply_subtract(G2Re, G2Re, R12Im, P1Im);
      7'd30: micro_op = binary(OpMultiply, G2Im, reg_source(R11), reg_source(P2Im));
      7'd31: micro_op = multiply_subtract(G2Im, G2Im, R12Re, P1Im);
      7'd32: micro_op = multiply_add(G2Im, G2Im, R12Im, P1Re);

      // Numerators into [-2^19, 2^19), det into [2^18, 2^19)
      7'd33: micro_op = span_quad(G1Re, 8'b1111);
      7'd34: micro_op = scale(8'd19, ModeExponentAdd);
      7'd35: micro_op = shift(G1Re, reg_source(G1Re));
      7'd36: micro_op = shift(G1Im, reg_source(G1Im));
      7'd37: micro_op = shift(G2Re, reg_source(G2Re));
      7'd38: micro_op = shift(G2Im, reg_source(G2Im));
      7'd39: micro_op = span(reg_source(T1), 1'b1);
      7'd40: micro_op = scale(8'd19, ModeExponentSubtract);
      7'd41: micro_op = shift(T1, reg_source(T1));

      // G = N / det with 17 fraction bits
      7'd42: micro_op = divide(G1Re, G1Re, T1, 8'd19, 5'd17);
      7'd43: micro_op = divide(G1Im, G1Im, T1, 8'd19, 5'd17);
      7'd44: micro_op = divide(G2Re, G2Re, T1, 8'd19, 5'd17);
      7'd45: micro_op = divide(G2Im, G2Im, T1, 8'd19, 5'd17);

      // Fit A = Re(conj(G1) p1 + conj(G2) p2)
      7'd46: micro_op = binary(OpMultiply, T0, reg_source(G1Re), reg_source(P1Re));
      7'd47: micro_op = multiply_add(T0, T0, G1Im, P1Im);
      7'd48: micro_op = multiply_add(T0, T0, G2Re, P2Re);
      7'd49: micro_op = multiply_add(T0, T0, G2Im, P2Im);

      // A fit that is not positive is refused for quality here and reported
      // with quality zero at 66. It runs the whole quality sequence.
      7'd50: micro_op = control(OpFailNotPositive, reg_source(T0), '0);

      // Quality: A and Eyy into [2^18, 2^19), Eyy from the whole sum. The
      // exponent then holds t with 2^16 Q = A 2^t / Eyy, and the block is
      // refused when floor(A 2^t) < Qmin Eyy.
      7'd51: micro_op = span(reg_source(T0), 1'b1);
      7'd52: micro_op = scale(8'd19, ModeExponentAdd);
      7'd53: micro_op = shift(T0, reg_source(T0));
      7'd54: micro_op = span(sum_source(4'd8), 1'b1);
      7'd55: micro_op = scale(8'd19, ModeExponentSubtract);
      7'd56: micro_op = shift(T1, sum_source(4'd8));
      7'd57: micro_op = binary(OpMultiply, T2, SourceMinQuality, reg_source(T1));
      7'd58: micro_op = set_shift(8'd0, ModeFromExponent);
      7'd59: micro_op = shift(R11, reg_source(T0));
      7'd60: micro_op = binary(OpSubtract, R11, reg_source(R11), reg_source(T2));
      7'd61: micro_op = control(OpFailNegative, reg_source(R11), '0);

      // Reported quality floor(A 2^t / e) from floor(A 2^17 / e)
      7'd62: micro_op = divide(T2, T0, T1, 8'd18, 5'd17);
      7'd63: micro_op = set_shift(8'd17, ModeFromExponent);
      7'd64: micro_op = shift(T2, reg_source(T2));
      7'd65: micro_op = control(OpQuality, reg_source(T2), '0);
      7'd66: micro_op = control(OpFitZero, reg_source(T0), '0);

      // Magnitudes and angles, magnitudes to a common 16-bit scale
      7'd67: micro_op = op_word(OpCordic, R11, reg_source(G1Re), '0, 8'd0, '0, ModeNone);
      7'd68: micro_op = op_word(OpCordic, R22, reg_source(G2Re), '0, 8'd1, '0, ModeNone);
      7'd69: micro_op = span_quad(R11, 8'b0011);
      7'd70: micro_op = scale(8'd16, ModeNone);
      7'd71: micro_op = shift(R11, reg_source(R11));
      7'd72: micro_op = shift(R22, reg_source(R22));
      7'd73: micro_op = control(OpJumpFail, '0, PcFinish);

      // Targets NOM Mk 2^9 / (M1 + M2)
      7'd74:   micro_op = binary(OpMultiply, T0, SourceNominal, reg_source(R11));
      7'd75:   micro_op = binary(OpAdd, T2, reg_source(R11), reg_source(R22));
      7'd76:   micro_op = divide(R12Re, T0, T2, 8'd25, 5'd9);
      7'd77:   micro_op = binary(OpMultiply, T0, SourceNominal, reg_source(R22));
      7'd78:   micro_op = divide(R12Im, T0, T2, 8'd25, 5'd9);
      7'd79:   micro_op = binary(OpUpdate, R11, reg_source(R12Re), reg_source(R12Im));
      7'd80:   micro_op = control(OpFinish, '0, '0);
      7'd81:   micro_op = control(OpRefuse, '0, RefuseEnergyCode);
      7'd82:   micro_op = control(OpRefuse, '0, RefuseSingularCode);
      default: micro_op = control(OpRefuse, '0, RefuseSingularCode);
    endcase
    return micro_op;
  endfunction

endpackage
