// ============================================================================
// hds_combine_rotator.sv : constant-amplitude I/Q from a phase word
// ============================================================================

module hds_combine_rotator
  import hds_pkg::*;
  import hds_cordic_pkg::*;
(
    input  logic                         clk,
    input  logic        [PhaseWidth-1:0] combine_rotator_phase,
    output logic signed [ CartWidth-1:0] rotator_combine_i,
    output logic signed [ CartWidth-1:0] rotator_combine_q
);

  // --------------------------------------------------------------------------
  // Formats
  // --------------------------------------------------------------------------
  localparam int unsigned Iterations = 17;
  localparam int unsigned VectorFraction = 6;
  localparam int unsigned AngleFraction = 20;
  localparam int unsigned QuadrantWidth = 2;
  localparam int unsigned ResidualWidth = PhaseWidth - QuadrantWidth;

  typedef logic signed [PathWidth-1:0] vector_t;
  typedef logic signed [PathWidth-1:0] angle_t;

  typedef struct packed {
    vector_t x;
    vector_t y;
    angle_t  angle;
  } state_t;

  // 8000 * 2^6 / 1.6467603, so the 17 iterations end at the amplitude CartAmp.
  localparam vector_t StartAmplitude = 20'sd310914;

  // --------------------------------------------------------------------------
  // Arithmetic
  // --------------------------------------------------------------------------

  // base -/+ operand * 2^-shift rounded half up, the round bit as carry in
  function automatic vector_t add_shifted(vector_t base, vector_t operand, int unsigned shift,
                                          logic subtract);
    logic [PathWidth-1:0] partial;
    logic [PathWidth-1:0] shifted;
    logic [PathWidth-1:0] sum;
    logic                 carry;
    if (shift == 0) begin
      shifted = $unsigned(operand);
      carry   = subtract;
    end else begin
      partial = $unsigned(operand >>> (shift - 1));
      shifted = {partial[PathWidth-1], partial[PathWidth-1:1]};
      carry   = partial[0] ^ subtract;
    end
    sum = $unsigned(base) + (shifted ^ {PathWidth{subtract}}) + PathWidth'(carry);
    return $signed(sum);
  endfunction

  // --------------------------------------------------------------------------
  // Quadrant stage
  // --------------------------------------------------------------------------
  logic        [QuadrantWidth-1:0] quadrant;
  logic signed [ResidualWidth-1:0] residual;
  state_t                          start_d;
  state_t                          state_s  [Iterations+1];

  assign quadrant = combine_rotator_phase[PhaseWidth-1-:QuadrantWidth] +
      QuadrantWidth'(combine_rotator_phase[ResidualWidth-1]);
  assign residual = $signed(combine_rotator_phase[ResidualWidth-1:0]);

  always_comb begin
    start_d.angle = angle_t'(residual) <<< (AngleFraction - PhaseWidth);
    case (quadrant)
      2'd0: begin
        start_d.x = StartAmplitude;
        start_d.y = '0;
      end
      2'd1: begin
        start_d.x = '0;
        start_d.y = StartAmplitude;
      end
      2'd2: begin
        start_d.x = -StartAmplitude;
        start_d.y = '0;
      end
      default: begin
        start_d.x = '0;
        start_d.y = -StartAmplitude;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    state_s[0] <= start_d;
  end

  // --------------------------------------------------------------------------
  // Iterations 0 to 16, one stage each
  // --------------------------------------------------------------------------
  for (genvar i = 0; i < Iterations; i++) begin : g_iteration
    localparam angle_t Step = angle_t'(AtanTurns20[i]);

    logic   up;
    state_t state_d;

    assign up = !state_s[i].angle[PathWidth-1];

    always_comb begin
      state_d.x = add_shifted(state_s[i].x, state_s[i].y, i, up);
      state_d.y = add_shifted(state_s[i].y, state_s[i].x, i, !up);
      if (up) begin
        state_d.angle = state_s[i].angle - Step;
      end else begin
        state_d.angle = state_s[i].angle + Step;
      end
    end

    always_ff @(posedge clk) begin
      state_s[i+1] <= state_d;
    end
  end

  // --------------------------------------------------------------------------
  // Rounding stage
  // --------------------------------------------------------------------------
  logic signed [CartWidth-1:0] cart_i_d;
  logic signed [CartWidth-1:0] cart_q_d;

  // |x| and |y| stay within 512000, so bits 19:6 hold the whole rounded word.
  assign cart_i_d = state_s[Iterations].x[VectorFraction+:CartWidth] +
      CartWidth'(state_s[Iterations].x[VectorFraction-1]);
  assign cart_q_d = state_s[Iterations].y[VectorFraction+:CartWidth] +
      CartWidth'(state_s[Iterations].y[VectorFraction-1]);

  always_ff @(posedge clk) begin
    rotator_combine_i <= cart_i_d;
    rotator_combine_q <= cart_q_d;
  end

endmodule
