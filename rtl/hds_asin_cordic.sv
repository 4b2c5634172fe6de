// ============================================================================
// hds_asin_cordic.sv : double-rotation arcsine CORDIC for one branch
// ============================================================================

module hds_asin_cordic
  import hds_pkg::*;
  import hds_cordic_pkg::*;
#(
    parameter int unsigned AngleWidth = 21
) (
    input  logic                  clk,
    input  logic [  ArgWidth-1:0] asin_cordic_arg,
    input  logic                  asin_cordic_sine_mode,
    input  logic                  asin_cordic_negative,
    output logic [AngleWidth-1:0] cordic_asin_angle
);

  // --------------------------------------------------------------------------
  // Formats
  // --------------------------------------------------------------------------
  localparam int unsigned Iterations = 18;
  localparam int unsigned VectorFraction = 17;
  localparam int unsigned TargetFraction = 19;
  localparam int unsigned AlignShift = TargetFraction - VectorFraction;
  localparam int unsigned CompareWidth = PathWidth - 1;
  localparam int unsigned LowWidth = 10;
  localparam int unsigned HighWidth = AngleWidth - LowWidth;

  typedef logic signed [PathWidth-1:0] vector_t;
  typedef logic [PathWidth-1:0] target_t;
  typedef logic [AngleWidth-1:0] turns_t;

  // Branch angle in two segments, with the carry out of the low segment
  // still owed to the high one
  typedef struct packed {
    logic [HighWidth-1:0] high;
    logic [LowWidth-1:0]  low;
    logic                 carry;
  } angle_t;

  typedef struct packed {
    vector_t x;
    vector_t y;
    target_t target;
    angle_t  angle;
    logic    flip;
  } state_t;

  typedef struct packed {
    vector_t x_up;
    vector_t y_up;
    vector_t x_down;
    vector_t y_down;
    logic    up;
    logic    turn;
    target_t target;
    angle_t  angle;
    logic    flip;
  } half_t;

  // Iteration 0 always turns (1, 0) up by a quarter turn, with gain 2.
  localparam vector_t StartY = vector_t'(2 << VectorFraction);
  localparam turns_t QuarterTurn = turns_t'(1 << (AngleWidth - 2));
  localparam turns_t HalfTurn = turns_t'(1 << (AngleWidth - 1));

  // The angle steps are twice the 22-bit table entries, so the angle is kept
  // in units of 2^-21 turn without its bit 0, which is always 0.
  if (AngleWidth != 21) begin : g_bad_width
    $error("hds_asin_cordic: the angle is kept in units of 2^-21 turn");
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

  // 4 y < t, taken on 19 bits. A negative y is always below. Otherwise
  // 4 y < t holds exactly when y < floor(t / 4) + (t mod 4 != 0), and the
  // carry out of y - floor(t / 4) - (t mod 4 != 0) is clear.
  function automatic logic below_target(vector_t y, target_t target);
    logic [CompareWidth:0] difference;
    logic                  carry;
    carry = target[AlignShift-1:0] == '0;
    difference = {1'b0, y[CompareWidth-1:0]} +
        {1'b0, ~CompareWidth'(target[PathWidth-1:AlignShift])} + (CompareWidth + 1)'(carry);
    return y[PathWidth-1] || !difference[CompareWidth];
  endfunction

  // angle +/- step, the carry of the low segment paid one update late
  function automatic angle_t turn_angle(angle_t angle, turns_t step, logic add);
    turns_t              operand;
    logic   [LowWidth:0] low_sum;
    angle_t              result;
    operand      = add ? step : ~step;
    low_sum      = {1'b0, angle.low} + {1'b0, operand[LowWidth-1:0]} + (LowWidth + 1)'(!add);
    result.high  = angle.high + operand[AngleWidth-1:LowWidth] + HighWidth'(angle.carry);
    result.low   = low_sum[LowWidth-1:0];
    result.carry = low_sum[LowWidth];
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Start
  // --------------------------------------------------------------------------
  // The branch angle is carried from the start. It begins where z = a quarter
  // turn puts it, and it turns against d where the branch angle subtracts z.
  turns_t start_angle;
  logic   start_flip;

  always_comb begin
    case ({
      asin_cordic_sine_mode, asin_cordic_negative
    })
      2'b00:   start_angle = '0;
      2'b01:   start_angle = HalfTurn;
      default: start_angle = QuarterTurn;
    endcase
  end

  assign start_flip = asin_cordic_sine_mode == asin_cordic_negative;

  // --------------------------------------------------------------------------
  // Iterations 1 to 17, two stages each
  // --------------------------------------------------------------------------
  state_t state_s [1:Iterations-1];
  half_t  half_s  [1:Iterations-1];
  angle_t angle_s;

  assign state_s[1] = '{
          x: '0,
          y: StartY,
          target: target_t'(asin_cordic_arg),
          angle: '{
              high: start_angle[AngleWidth-1:LowWidth],
              low: start_angle[LowWidth-1:0],
              carry: 1'b0
          },
          flip: start_flip
      };

  for (genvar i = 1; i < Iterations; i++) begin : g_iteration
    localparam turns_t Step = turns_t'(AtanTurns22[i]);

    half_t  half_d;
    angle_t angle_d;

    // Compare and both first rotations
    always_comb begin
      half_d.up = below_target(state_s[i].y, state_s[i].target) && !state_s[i].x[PathWidth-1];
      half_d.turn = half_d.up ^ state_s[i].flip;
      half_d.x_up = add_shifted(state_s[i].x, state_s[i].y, i, 1'b1);
      half_d.y_up = add_shifted(state_s[i].y, state_s[i].x, i, 1'b0);
      half_d.x_down = add_shifted(state_s[i].x, state_s[i].y, i, 1'b0);
      half_d.y_down = add_shifted(state_s[i].y, state_s[i].x, i, 1'b1);
      half_d.target = rescale(state_s[i].target, 2 * i);
      half_d.angle = state_s[i].angle;
      half_d.flip = state_s[i].flip;
    end

    always_ff @(posedge clk) begin
      half_s[i] <= half_d;
    end

    // Angle update
    assign angle_d = turn_angle(half_s[i].angle, Step, half_s[i].turn);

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
        state_d.flip   = half_s[i].flip;
      end

      always_ff @(posedge clk) begin
        state_s[i+1] <= state_d;
      end
    end else begin : g_last
      always_ff @(posedge clk) begin
        angle_s <= angle_d;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Carry owed by the last update
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    cordic_asin_angle <= {angle_s.high + HighWidth'(angle_s.carry), angle_s.low};
  end

endmodule
