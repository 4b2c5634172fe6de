// ============================================================================
// hds_cal_cordic.sv : sequential vectoring CORDIC for gain magnitude and angle
// ============================================================================

module hds_cal_cordic
  import hds_pkg::*;
  import hds_cal_pkg::*;
  import hds_cordic_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          solver_cordic_start,
    input  logic signed [VectorWidth-1:0] solver_cordic_x,
    input  logic signed [VectorWidth-1:0] solver_cordic_y,
    output logic                          cordic_solver_done,
    output logic        [VectorWidth-1:0] cordic_solver_magnitude,  // CORDIC gain included
    output logic        [ PhaseWidth-1:0] cordic_solver_angle
);

  // Inputs stay within +-2^17, so the magnitude with the CORDIC gain of
  // 1.647 stays below 2^19 and the signed paths never wrap.
  localparam int unsigned StepCountWidth = 5;
  localparam int unsigned AngleRound = AngleWidth - PhaseWidth;

  typedef logic signed [VectorWidth-1:0] vector_t;
  typedef logic [AngleWidth-1:0] angle_t;

  typedef enum logic [1:0] {
    CordicIdle,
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
            state_q <= CordicRun;
            step_q  <= '0;
          end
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
  assign cordic_solver_done      = (state_q == CordicDone);
  assign cordic_solver_magnitude = $unsigned(x_q);
  assign cordic_solver_angle     = z_q[AngleWidth-1:AngleRound] + PhaseWidth'(z_q[AngleRound-1]);

endmodule
