// ============================================================================
// hds_cal_cordic.sv : sequential vectoring CORDIC for gain magnitude and angle
// ============================================================================

module hds_cal_cordic
  import hds_pkg::*;
  import hds_cal_pkg::*;
  import hds_cordic_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   solver_cordic_start,
    input  logic signed [         VectorWidth-1:0] solver_cordic_x,
    input  logic signed [         VectorWidth-1:0] solver_cordic_y,
    output logic                                   cordic_solver_done,
    output logic        [CordicMagnitudeWidth-1:0] cordic_solver_magnitude,  // CORDIC gain included
    output logic        [          PhaseWidth-1:0] cordic_solver_angle
);

  // The vector is turned into the right half plane and then normalized to
  // +-2^17, so the magnitude with the CORDIC gain of 1.647 stays below 2^19
  // and the signed paths never wrap. The magnitude is scaled back by the
  // normalizing shift, so both gains keep one scale.
  localparam int unsigned StepCountWidth = 5;
  localparam int unsigned VectorSpanWidth = 5;
  localparam int unsigned AngleRound = AngleWidth - PhaseWidth;

  typedef logic signed [VectorWidth-1:0] vector_t;
  typedef logic [AngleWidth-1:0] angle_t;

  typedef enum logic [2:0] {
    CordicIdle,
    CordicSpan,
    CordicShift,
    CordicRun,
    CordicDone
  } cordic_state_e;

  localparam angle_t HalfTurn = angle_t'(1) << (AngleWidth - 1);

  cordic_state_e                      state_q;
  logic          [StepCountWidth-1:0] step_q;
  vector_t                            x_q;
  vector_t                            y_q;
  angle_t                             z_q;

  // --------------------------------------------------------------------------
  // Sequencer
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CordicIdle;
      step_q  <= '0;
    end else begin
      case (state_q)
        CordicIdle: begin
          if (solver_cordic_start) begin
            state_q <= CordicSpan;
            step_q  <= '0;
          end
        end
        CordicSpan: begin
          state_q <= CordicShift;
        end
        CordicShift: begin
          state_q <= CordicRun;
        end
        CordicRun: begin
          step_q <= step_q + 1'b1;
          if (step_q == StepCountWidth'(CordicSteps - 1)) begin
            state_q <= CordicDone;
          end
        end
        CordicDone: begin
          state_q <= CordicIdle;
        end
        default: begin
          state_q <= CordicIdle;
        end
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Normalization
  // --------------------------------------------------------------------------
  // Shift s = span - 17 of the turned vector, right when positive. x lies in
  // [0, 2^18] and y in (-2^18, 2^18], so s runs from -17 to 2.
  logic    [    VectorWidth-1:0] span_word;
  logic    [VectorSpanWidth-1:0] span_bits;
  logic                          left_q;
  logic    [VectorSpanWidth-1:0] amount_q;
  vector_t                       x_normal;
  vector_t                       y_normal;

  assign span_word = ($unsigned(
      x_q
  ) ^ {VectorWidth{x_q[VectorWidth-1]}}) | ($unsigned(
      y_q
  ) ^ {VectorWidth{y_q[VectorWidth-1]}});

  always_comb begin
    span_bits = '0;
    for (int unsigned bit_index = 0; bit_index < VectorWidth; bit_index++) begin
      if (span_word[bit_index]) begin
        span_bits = VectorSpanWidth'(bit_index + 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == CordicSpan) begin
      left_q <= span_bits < VectorSpanWidth'(CordicNormWidth);
      amount_q <= span_bits < VectorSpanWidth'(CordicNormWidth) ?
          VectorSpanWidth'(CordicNormWidth) - span_bits : span_bits - VectorSpanWidth'(CordicNormWidth);
    end
  end

  assign x_normal = left_q ? (x_q <<< amount_q) : (x_q >>> amount_q);
  assign y_normal = left_q ? (y_q <<< amount_q) : (y_q >>> amount_q);

  // --------------------------------------------------------------------------
  // Rotations
  // --------------------------------------------------------------------------
  // A vector in the left half plane is first turned by half a turn. Each
  // step then turns toward the x axis, with three adds side by side.
  vector_t x_shifted;
  vector_t y_shifted;
  angle_t  atan_step;
  logic    toward_minus;

  assign x_shifted    = x_q >>> step_q;
  assign y_shifted    = y_q >>> step_q;
  assign toward_minus = !y_q[VectorWidth-1];

  // Angle of the next step, read a cycle ahead
  always_ff @(posedge clk) begin
    if (state_q == CordicIdle && solver_cordic_start) begin
      atan_step <= angle_t'(AtanTurns20[0]);
    end else if (state_q == CordicRun) begin
      atan_step <= angle_t'(AtanTurns20[step_q+1'b1]);
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == CordicIdle && solver_cordic_start) begin
      if (solver_cordic_x[VectorWidth-1]) begin
        x_q <= -solver_cordic_x;
        y_q <= -solver_cordic_y;
        z_q <= HalfTurn;
      end else begin
        x_q <= solver_cordic_x;
        y_q <= solver_cordic_y;
        z_q <= '0;
      end
    end else if (state_q == CordicShift) begin
      x_q <= x_normal;
      y_q <= y_normal;
    end else if (state_q == CordicRun) begin
      if (toward_minus) begin
        x_q <= x_q + y_shifted;
        y_q <= y_q - x_shifted;
        z_q <= z_q + atan_step;
      end else begin
        x_q <= x_q - y_shifted;
        y_q <= y_q + x_shifted;
        z_q <= z_q - atan_step;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Results
  // --------------------------------------------------------------------------
  assign cordic_solver_done = (state_q == CordicDone);
  // Magnitude scaled back, the other way from the normalizing shift
  logic [CordicMagnitudeWidth-1:0] magnitude;

  assign magnitude               = CordicMagnitudeWidth'($unsigned(x_q));
  assign cordic_solver_magnitude = left_q ? (magnitude >> amount_q) : (magnitude << amount_q);
  assign cordic_solver_angle     = z_q[AngleWidth-1:AngleRound] + PhaseWidth'(z_q[AngleRound-1]);

endmodule
