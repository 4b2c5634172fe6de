// ============================================================================
// hds_cal_update.sv : damped calibration state and the update handshake
// ============================================================================

module hds_cal_update
  import hds_pkg::*;
  import hds_cal_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic cal_update_enable,  // setting seen at this edge
    input logic cal_update_load,  // calibration was disabled at the last edge
    input hds_cal_update_t cal_update_active,
    input logic [StepWidth-1:0] cal_update_step,
    input logic solver_update_start,
    input logic [TargetWidth-1:0] solver_update_target1,
    input logic [TargetWidth-1:0] solver_update_target2,
    input logic [PhaseWidth-1:0] solver_update_angle1,
    input logic [PhaseWidth-1:0] solver_update_angle2,
    output logic update_solver_done,
    input logic cal_update_commit,
    output hds_cal_state_t update_cal_state,
    output hds_cal_update_t cal_regs_update,
    output logic cal_regs_update_valid,
    input logic regs_cal_update_ready,
    output logic update_cal_pending
);

  // Every add is 25 bits wide and takes two cycles on one 13-bit limb adder
  localparam int unsigned OperandWidth = StateWidth + 1;
  localparam int unsigned HighLimbWidth = OperandWidth - StepLimbWidth;
  localparam logic [StateWidth-1:0] TargetMax = '1;
  localparam logic [StateWidth-1:0] TargetMin = StateWidth'(1) << ExtraBits;

  typedef logic signed [OperandWidth-1:0] operand_t;
  typedef logic [StateWidth-1:0] state_word_t;

  typedef enum logic [3:0] {
    UpdateIdle,
    UpdateAmplitude1Error,
    UpdateAmplitude1Step,
    UpdateAmplitude2Error,
    UpdateAmplitude2Step,
    UpdatePhaseTarget,
    UpdatePhaseOffset1,
    UpdatePhaseOffset2,
    UpdateOffset1Step,
    UpdateOffset2Step,
    UpdateDone
  } update_step_e;

  // --------------------------------------------------------------------------
  // Targets
  // --------------------------------------------------------------------------
  state_word_t target1;
  state_word_t target2;

  function automatic state_word_t limit_target(input logic [TargetWidth-1:0] target);
    state_word_t limited;
    if (|target[TargetWidth-1:StateWidth]) begin
      limited = TargetMax;
    end else if (~|target[StateWidth-1:ExtraBits]) begin
      limited = TargetMin;
    end else begin
      limited = target[StateWidth-1:0];
    end
    return limited;
  endfunction

  assign target1 = limit_target(solver_update_target1);
  assign target2 = limit_target(solver_update_target2);

  // --------------------------------------------------------------------------
  // Sequencer
  // --------------------------------------------------------------------------
  update_step_e step_q;
  logic         high_limb_q;
  logic         working;

  assign working = (step_q != UpdateIdle) && (step_q != UpdateDone);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q      <= UpdateIdle;
      high_limb_q <= 1'b0;
    end else if (solver_update_start) begin
      step_q      <= UpdateAmplitude1Error;
      high_limb_q <= 1'b0;
    end else if (working) begin
      high_limb_q <= !high_limb_q;
      if (high_limb_q) begin
        step_q <= update_step_e'(4'(step_q) + 4'd1);
      end
    end else if (step_q == UpdateDone && (cal_update_commit || !cal_update_enable)) begin
      step_q <= UpdateIdle;
    end
  end

  assign update_solver_done = (step_q == UpdateDone);

  // --------------------------------------------------------------------------
  // Operands
  // --------------------------------------------------------------------------
  hds_cal_state_t                    state_q;
  hds_cal_state_t                    next_q;
  logic           [OperandWidth-1:0] error_q;
  operand_t                          amplitude_step;
  operand_t                          offset_step;
  operand_t                          operand_x;
  operand_t                          operand_y;
  logic                              subtract;

  // Amplitude steps round toward minus infinity. The offset error is the
  // 24-bit wrapped difference, and each offset takes half of the step.
  assign amplitude_step = $signed(error_q) >>> cal_update_step;
  assign offset_step = (operand_t'($signed(error_q[StateWidth-1:0])) >>> 1) >>> cal_update_step;

  always_comb begin
    operand_x = '0;
    operand_y = '0;
    subtract  = 1'b0;
    case (step_q)
      UpdateAmplitude1Error: begin
        operand_x = operand_t'(target1);
        operand_y = operand_t'(state_q.a1);
        subtract  = 1'b1;
      end
      UpdateAmplitude1Step: begin
        operand_x = operand_t'(state_q.a1);
        operand_y = amplitude_step;
      end
      UpdateAmplitude2Error: begin
        operand_x = operand_t'(target2);
        operand_y = operand_t'(state_q.a2);
        subtract  = 1'b1;
      end
      UpdateAmplitude2Step: begin
        operand_x = operand_t'(state_q.a2);
        operand_y = amplitude_step;
      end
      UpdatePhaseTarget: begin
        operand_x = operand_t'({solver_update_angle2, ExtraBits'(0)});
        operand_y = operand_t'({solver_update_angle1, ExtraBits'(0)});
        subtract  = 1'b1;
      end
      UpdatePhaseOffset1: begin
        operand_x = $signed(error_q);
        operand_y = operand_t'(state_q.offset1);
        subtract  = 1'b1;
      end
      UpdatePhaseOffset2: begin
        operand_x = $signed(error_q);
        operand_y = operand_t'(state_q.offset2);
      end
      UpdateOffset1Step: begin
        operand_x = operand_t'(state_q.offset1);
        operand_y = offset_step;
      end
      UpdateOffset2Step: begin
        operand_x = operand_t'(state_q.offset2);
        operand_y = offset_step;
        subtract  = 1'b1;
      end
      UpdateIdle, UpdateDone: begin
        subtract = 1'b0;
      end
      default: begin
        subtract = 1'b0;
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // Limb adder
  // --------------------------------------------------------------------------
  logic [ OperandWidth-1:0] operand_y_signed;
  logic [ OperandWidth-1:0] operand_x_bits;
  logic [StepLimbWidth-1:0] limb_x;
  logic [StepLimbWidth-1:0] limb_y;
  logic                     limb_carry_in;
  logic                     carry_q;
  logic [  StepLimbWidth:0] limb_sum;

  assign operand_x_bits = $unsigned(operand_x);
  assign operand_y_signed = $unsigned(subtract ? ~operand_y : operand_y);
  assign limb_x = high_limb_q ? StepLimbWidth'(operand_x_bits[OperandWidth-1:StepLimbWidth]) :
      operand_x_bits[StepLimbWidth-1:0];
  assign limb_y = high_limb_q ? StepLimbWidth'(operand_y_signed[OperandWidth-1:StepLimbWidth]) :
      operand_y_signed[StepLimbWidth-1:0];
  assign limb_carry_in = high_limb_q ? carry_q : subtract;
  assign limb_sum = {1'b0, limb_x} + {1'b0, limb_y} + {{StepLimbWidth{1'b0}}, limb_carry_in};

  always_ff @(posedge clk) begin
    if (working) begin
      carry_q <= limb_sum[StepLimbWidth];
    end
  end

  // Results land limb by limb. The error register is read as operand x
  // while its low limb is written, which is safe because the high limb is
  // read only in the second cycle.
  logic write_error;
  logic write_amplitude1;
  logic write_amplitude2;
  logic write_offset1;
  logic write_offset2;

  assign write_error = working && (step_q == UpdateAmplitude1Error ||
      step_q == UpdateAmplitude2Error || step_q == UpdatePhaseTarget ||
      step_q == UpdatePhaseOffset1 || step_q == UpdatePhaseOffset2);
  assign write_amplitude1 = (step_q == UpdateAmplitude1Step);
  assign write_amplitude2 = (step_q == UpdateAmplitude2Step);
  assign write_offset1 = (step_q == UpdateOffset1Step);
  assign write_offset2 = (step_q == UpdateOffset2Step);

  always_ff @(posedge clk) begin
    if (write_error && !high_limb_q) begin
      error_q[StepLimbWidth-1:0] <= limb_sum[StepLimbWidth-1:0];
    end
    if (write_error && high_limb_q) begin
      error_q[OperandWidth-1:StepLimbWidth] <= limb_sum[HighLimbWidth-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (write_amplitude1 && !high_limb_q) begin
      next_q.a1[StepLimbWidth-1:0] <= limb_sum[StepLimbWidth-1:0];
    end
    if (write_amplitude1 && high_limb_q) begin
      next_q.a1[StateWidth-1:StepLimbWidth] <= limb_sum[StateWidth-StepLimbWidth-1:0];
    end
    if (write_amplitude2 && !high_limb_q) begin
      next_q.a2[StepLimbWidth-1:0] <= limb_sum[StepLimbWidth-1:0];
    end
    if (write_amplitude2 && high_limb_q) begin
      next_q.a2[StateWidth-1:StepLimbWidth] <= limb_sum[StateWidth-StepLimbWidth-1:0];
    end
    if (write_offset1 && !high_limb_q) begin
      next_q.offset1[StepLimbWidth-1:0] <= limb_sum[StepLimbWidth-1:0];
    end
    if (write_offset1 && high_limb_q) begin
      next_q.offset1[StateWidth-1:StepLimbWidth] <= limb_sum[StateWidth-StepLimbWidth-1:0];
    end
    if (write_offset2 && !high_limb_q) begin
      next_q.offset2[StepLimbWidth-1:0] <= limb_sum[StepLimbWidth-1:0];
    end
    if (write_offset2 && high_limb_q) begin
      next_q.offset2[StateWidth-1:StepLimbWidth] <= limb_sum[StateWidth-StepLimbWidth-1:0];
    end
  end

  // --------------------------------------------------------------------------
  // State, rounded update and handshake
  // --------------------------------------------------------------------------
  // Round to nearest with ties up, from the bank LSB and the bit below it
  function automatic logic [AmpWidth-1:0] round_amplitude(input logic [AmpWidth:0] upper);
    logic [AmpWidth:0] rounded;
    rounded = {1'b0, upper[AmpWidth:1]} + {{AmpWidth{1'b0}}, upper[0]};
    return rounded[AmpWidth] ? '1 : rounded[AmpWidth-1:0];
  endfunction

  function automatic logic [PhaseWidth-1:0] round_offset(input logic [PhaseWidth:0] upper);
    return upper[PhaseWidth:1] + {{(PhaseWidth - 1) {1'b0}}, upper[0]};
  endfunction

  logic valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '{
          a1: {ResetAmp, ExtraBits'(0)},
          a2: {ResetAmp, ExtraBits'(0)},
          offset1: '0,
          offset2: '0
      };
    end else if (cal_update_load) begin
      state_q <= '{
          a1: {cal_update_active.a1, ExtraBits'(0)},
          a2: {cal_update_active.a2, ExtraBits'(0)},
          offset1: {cal_update_active.offset1, ExtraBits'(0)},
          offset2: {cal_update_active.offset2, ExtraBits'(0)}
      };
    end else if (cal_update_commit) begin
      state_q <= next_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else if (!cal_update_enable) begin
      valid_q <= 1'b0;
    end else if (cal_update_commit) begin
      valid_q <= 1'b1;
    end else if (regs_cal_update_ready) begin
      valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_regs_update <= '{a1: ResetAmp, a2: ResetAmp, offset1: '0, offset2: '0};
    end else if (cal_update_commit) begin
      cal_regs_update.a1      <= round_amplitude(next_q.a1[StateWidth-1:ExtraBits-1]);
      cal_regs_update.a2      <= round_amplitude(next_q.a2[StateWidth-1:ExtraBits-1]);
      cal_regs_update.offset1 <= round_offset(next_q.offset1[StateWidth-1:ExtraBits-1]);
      cal_regs_update.offset2 <= round_offset(next_q.offset2[StateWidth-1:ExtraBits-1]);
    end
  end

  // An update offered is withdrawn in the cycle calibration is disabled
  assign cal_regs_update_valid = valid_q && cal_update_enable;
  assign update_cal_pending    = valid_q;
  assign update_cal_state      = state_q;

endmodule
