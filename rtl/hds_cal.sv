// ============================================================================
// hds_cal.sv : calibration estimator for the two branch gains
// ============================================================================

module hds_cal
  import hds_pkg::*;
  import hds_cal_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic             [31:0] fb_axis_tdata,
    input  logic                    fb_axis_tvalid,
    output logic                    fb_axis_tready,
    // Phase words and the derived bank constants are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  hds_branch_out_t         combine_cal_branch,
    input  hds_branch_bank_t [ 1:0] regs_cal_branch_bank,
    /* verilator lint_on UNUSEDSIGNAL */
    input  hds_cal_config_t         regs_cal_config,
    input  logic                    regs_cal_branch_ptr,
    output hds_cal_update_t         cal_regs_update,
    output logic                    cal_regs_update_valid,
    input  logic                    regs_cal_update_ready,
    output hds_cal_result_t         cal_regs_result,
    output hds_cal_event_t          cal_regs_event,
    output hds_cal_sums_t           cal_regs_sums
);

  // --------------------------------------------------------------------------
  // Feedback port
  // --------------------------------------------------------------------------
  // tready is a flop that loads 1, so that rst_n reaches no output port. It
  // does not follow the calibration enable, because a source that stalls
  // while calibration is off would add its queue to the feedback delay.
  logic ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign fb_axis_tready = ready_q;

  // --------------------------------------------------------------------------
  // Settings and restarts
  // --------------------------------------------------------------------------
  logic                  enable_q;
  logic [DelayWidth-1:0] delay_q;
  logic                  delay_change;
  logic                  block_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      delay_q  <= '0;
    end else begin
      enable_q <= regs_cal_config.enable;
      delay_q  <= regs_cal_config.delay;
    end
  end

  // Held empty while disabled, restarted on enable or a new delay
  assign delay_change = (regs_cal_config.delay != delay_q);
  assign block_clear  = !regs_cal_config.enable || !enable_q || delay_change;

  // --------------------------------------------------------------------------
  // Alignment and correlation
  // --------------------------------------------------------------------------
  hds_cal_reference_t cal_align_reference;
  logic               align_corr_accumulate;
  hds_cal_pair_t      align_corr_pair;
  logic               align_cal_fill_done;
  logic               corr_cal_block_end;

  assign cal_align_reference.valid       = combine_cal_branch.valid;
  assign cal_align_reference.branches.i1 = combine_cal_branch.i1;
  assign cal_align_reference.branches.q1 = combine_cal_branch.q1;
  assign cal_align_reference.branches.i2 = combine_cal_branch.i2;
  assign cal_align_reference.branches.q2 = combine_cal_branch.q2;

  hds_cal_align u_align (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cal_align_reference  (cal_align_reference),
      .fb_axis_tdata        (fb_axis_tdata),
      .fb_axis_tvalid       (fb_axis_tvalid),
      .fb_axis_tready       (ready_q),
      .cal_align_enable     (regs_cal_config.enable),
      .cal_align_delay_now  (regs_cal_config.delay),
      .cal_align_delay      (delay_q),
      .cal_align_clear      (block_clear),
      .align_cal_fill_done  (align_cal_fill_done),
      .align_corr_accumulate(align_corr_accumulate),
      .align_corr_pair      (align_corr_pair)
  );

  hds_cal_correlator u_correlator (
      .clk                  (clk),
      .rst_n                (rst_n),
      .align_corr_accumulate(align_corr_accumulate),
      .align_corr_pair      (align_corr_pair),
      .cal_corr_clear       (block_clear),
      .corr_cal_block_end   (corr_cal_block_end),
      .corr_cal_sums        (cal_regs_sums)
  );

  // --------------------------------------------------------------------------
  // Solver and update
  // --------------------------------------------------------------------------
  logic                               solver_cal_busy;
  logic                               solver_cal_outcome_valid;
  hds_cal_outcome_t                   solver_cal_outcome;
  logic                               solver_update_start;
  logic             [TargetWidth-1:0] solver_update_target1;
  logic             [TargetWidth-1:0] solver_update_target2;
  logic             [ PhaseWidth-1:0] solver_update_angle1;
  logic             [ PhaseWidth-1:0] solver_update_angle2;
  logic                               update_solver_done;
  logic                               update_cal_pending;
  hds_cal_state_t                     update_cal_state;
  logic                               solve_start;
  logic                               overrun;
  logic                               commit;

  hds_cal_update_t                    cal_update_active;

  assign cal_update_active.a1      = regs_cal_branch_bank[regs_cal_branch_ptr].a1;
  assign cal_update_active.a2      = regs_cal_branch_bank[regs_cal_branch_ptr].a2;
  assign cal_update_active.offset1 = regs_cal_branch_bank[regs_cal_branch_ptr].offset1;
  assign cal_update_active.offset2 = regs_cal_branch_bank[regs_cal_branch_ptr].offset2;

  // A block that ends while a solve runs or its update waits is dropped
  assign solve_start               = corr_cal_block_end && !solver_cal_busy && !update_cal_pending;
  assign overrun                   = corr_cal_block_end && (solver_cal_busy || update_cal_pending);
  assign commit                    = solver_cal_outcome_valid && solver_cal_outcome.accepted;

  hds_cal_solver u_solver (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cal_solver_start        (solve_start),
      .cal_solver_abort        (block_clear),
      .corr_solver_sums        (cal_regs_sums),
      .cal_solver_min_quality  (regs_cal_config.min_quality),
      .cal_solver_nominal      (regs_cal_config.nominal),
      .solver_cal_busy         (solver_cal_busy),
      .solver_cal_outcome_valid(solver_cal_outcome_valid),
      .solver_cal_outcome      (solver_cal_outcome),
      .solver_update_start     (solver_update_start),
      .solver_update_target1   (solver_update_target1),
      .solver_update_target2   (solver_update_target2),
      .solver_update_angle1    (solver_update_angle1),
      .solver_update_angle2    (solver_update_angle2),
      .update_solver_done      (update_solver_done)
  );

  hds_cal_update u_update (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cal_update_enable    (regs_cal_config.enable),
      .cal_update_load      (!enable_q),
      .cal_update_active    (cal_update_active),
      .cal_update_step      (regs_cal_config.step),
      .solver_update_start  (solver_update_start),
      .solver_update_target1(solver_update_target1),
      .solver_update_target2(solver_update_target2),
      .solver_update_angle1 (solver_update_angle1),
      .solver_update_angle2 (solver_update_angle2),
      .update_solver_done   (update_solver_done),
      .cal_update_commit    (commit),
      .update_cal_state     (update_cal_state),
      .cal_regs_update      (cal_regs_update),
      .cal_regs_update_valid(cal_regs_update_valid),
      .regs_cal_update_ready(regs_cal_update_ready),
      .update_cal_pending   (update_cal_pending)
  );

  // --------------------------------------------------------------------------
  // Results and events
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_regs_result <= '{reason: RefuseNone, default: '0};
    end else if (solver_cal_outcome_valid) begin
      if (solver_cal_outcome.report) begin
        cal_regs_result.quality     <= solver_cal_outcome.quality;
        cal_regs_result.gain1_mag   <= solver_cal_outcome.gain1_mag;
        cal_regs_result.gain2_mag   <= solver_cal_outcome.gain2_mag;
        cal_regs_result.gain1_angle <= solver_cal_outcome.gain1_angle;
        cal_regs_result.gain2_angle <= solver_cal_outcome.gain2_angle;
      end
      if (solver_cal_outcome.accepted) begin
        cal_regs_result.accepted <= cal_regs_result.accepted + 1'b1;
      end else begin
        cal_regs_result.refused <= cal_regs_result.refused + 1'b1;
        cal_regs_result.reason  <= solver_cal_outcome.reason;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_regs_event <= '0;
    end else begin
      cal_regs_event.accepted <= commit;
      cal_regs_event.refused  <= solver_cal_outcome_valid && !solver_cal_outcome.accepted;
      cal_regs_event.overrun  <= overrun;
    end
  end

endmodule
