// ============================================================================
// hds_asin_cordic.sv : double-rotation arcsine CORDIC for one branch
// ============================================================================

module hds_asin_cordic
  import hds_pkg::*;
  import hds_cordic_pkg::*;
#(
    parameter int unsigned AngleWidth = 22
) (
    input  logic                  clk,
    input  logic [  ArgWidth-1:0] asin_cordic_arg,
    output logic [AngleWidth-1:0] cordic_asin_angle
);

  // --------------------------------------------------------------------------
  // Formats
  // --------------------------------------------------------------------------
  localparam int unsigned Iterations = 18;
  localparam int unsigned VectorFraction = 17;
  localparam int unsigned TargetFraction = 19;
  localparam int unsigned AlignShift = TargetFraction - VectorFraction;

  typedef logic signed [PathWidth-1:0] vector_t;
  typedef logic [PathWidth-1:0] target_t;
  typedef logic [AngleWidth-1:0] angle_t;

  typedef struct packed {
    vector_t x;
    vector_t y;
    target_t target;
    angle_t  angle;
  } state_t;

  typedef struct packed {
    vector_t x_up;
    vector_t y_up;
    vector_t x_down;
    vector_t y_down;
    logic    up;
    target_t target;
    angle_t  angle;
  } half_t;

  // Iteration 0 always turns (1, 0) up by a quarter turn, with gain 2.
  localparam vector_t StartY = vector_t'(2 << VectorFraction);
  localparam angle_t StartAngle = angle_t'(1 << (AngleWidth - 2));

  if (AngleWidth != 22) begin : g_bad_width
    $error("hds_asin_cordic: the angle table has 22 fraction bits");
  end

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
    partial = $unsigned(operand >>> (shift - 1));
    shifted = {partial[PathWidth-1], partial[PathWidth-1:1]};
    carry   = partial[0] ^ subtract;
    sum     = $unsigned(base) + (shifted ^ {PathWidth{subtract}}) + PathWidth'(carry);
    return $signed(sum);
  endfunction

  // target * (1 + 2^-shift), the product rounded half up
  function automatic target_t rescale(target_t target, int unsigned shift);
    target_t partial;
    target_t shifted;
    target_t carry;
    partial = target >> (shift - 1);
    shifted = partial >> 1;
    carry   = target_t'(partial[0]);
    return target + shifted + carry;
  endfunction

  // --------------------------------------------------------------------------
  // Iterations 1 to 17, two stages each
  // --------------------------------------------------------------------------
  state_t state_s[1:Iterations-1];
  half_t  half_s [1:Iterations-1];

  assign state_s[1] = '{
          x: '0,
          y: StartY,
          target: target_t'(asin_cordic_arg),
          angle: StartAngle
      };

  for (genvar i = 1; i < Iterations; i++) begin : g_iteration
    localparam angle_t Step = angle_t'({AtanTurns22[i], 1'b0});

    half_t  half_d;
    angle_t angle_d;

    // Compare and both first rotations
    always_comb begin
      half_d.up = ($signed({state_s[i].y, AlignShift'(0)}) <
                   $signed({AlignShift'(0), state_s[i].target})) && !state_s[i].x[PathWidth-1];
      half_d.x_up = add_shifted(state_s[i].x, state_s[i].y, i, 1'b1);
      half_d.y_up = add_shifted(state_s[i].y, state_s[i].x, i, 1'b0);
      half_d.x_down = add_shifted(state_s[i].x, state_s[i].y, i, 1'b0);
      half_d.y_down = add_shifted(state_s[i].y, state_s[i].x, i, 1'b1);
      half_d.target = rescale(state_s[i].target, 2 * i);
      half_d.angle = state_s[i].angle;
    end

    always_ff @(posedge clk) begin
      half_s[i] <= half_d;
    end

    // Angle update
    assign angle_d = half_s[i].up ? half_s[i].angle + Step : half_s[i].angle - Step;

    if (i < Iterations - 1) begin : g_next
      vector_t x_mid;
      vector_t y_mid;
      state_t  state_d;

      // Select and second rotation
      assign x_mid = half_s[i].up ? half_s[i].x_up : half_s[i].x_down;
      assign y_mid = half_s[i].up ? half_s[i].y_up : half_s[i].y_down;

      always_comb begin
        state_d.x      = add_shifted(x_mid, y_mid, i, half_s[i].up);
        state_d.y      = add_shifted(y_mid, x_mid, i, !half_s[i].up);
        state_d.target = half_s[i].target;
        state_d.angle  = angle_d;
      end

      always_ff @(posedge clk) begin
        state_s[i+1] <= state_d;
      end
    end else begin : g_last
      always_ff @(posedge clk) begin
        cordic_asin_angle <= angle_d;
      end
    end
  end

endmodule
