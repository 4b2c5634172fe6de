// ============================================================================
// hds_cal_update_formal.sv : formal harness of the calibration update offer
// ============================================================================

module hds_cal_update_formal
  import hds_pkg::*;
  import hds_cal_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              enable,
    input hds_cal_update_t                   active,
    input logic            [  StepWidth-1:0] step,
    input logic                              solver_update_start,
    input logic            [TargetWidth-1:0] target1,
    input logic            [TargetWidth-1:0] target2,
    input logic            [ PhaseWidth-1:0] angle1,
    input logic            [ PhaseWidth-1:0] angle2,
    input logic                              commit,
    input logic                              update_ready
);

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  logic            enable_q;
  logic            solver_done;
  hds_cal_state_t  state;
  hds_cal_update_t update;
  logic            update_valid;
  logic            pending;

  // Calibration was disabled at the last edge, as hds_cal forms it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= enable;
    end
  end

  hds_cal_update u_update (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cal_update_enable    (enable),
      .cal_update_load      (!enable_q),
      .cal_update_active    (active),
      .cal_update_step      (step),
      .solver_update_start  (solver_update_start),
      .solver_update_target1(target1),
      .solver_update_target2(target2),
      .solver_update_angle1 (angle1),
      .solver_update_angle2 (angle2),
      .update_solver_done   (solver_done),
      .cal_update_commit    (commit),
      .update_cal_state     (state),
      .cal_regs_update      (update),
      .cal_regs_update_valid(update_valid),
      .regs_cal_update_ready(update_ready),
      .update_cal_pending   (pending)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The proof starts in reset, which the initial value of this flag forces
  logic first_q = 1'b1;
  logic live_q;
  logic check;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign check = rst_n && live_q;

  // The solver reports an accepted block only while calibration is enabled,
  // and starts no block while an update waits, so no commit meets a pending
  // update
  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
    if (commit) begin
      assume (enable && !pending);
    end
  end

  // ==========================================================================
  // Offer as the register unit expects it
  // ==========================================================================
  logic            offer_q;
  logic            taken_q;
  hds_cal_update_t offered_q;

  always_ff @(posedge clk) begin
    offer_q   <= update_valid;
    taken_q   <= update_valid && update_ready;
    offered_q <= update;
  end

  always_comb begin
    if (!rst_n || !enable) begin
      assert (!update_valid);
    end
    if (check && offer_q && !taken_q && enable) begin
      assert (update_valid && (update == offered_q));
    end
    if (check && taken_q) begin
      assert (!update_valid);
    end
  end

  always_comb begin
    cover (check && offer_q && !taken_q && update_valid);
    cover (check && taken_q);
  end

endmodule
