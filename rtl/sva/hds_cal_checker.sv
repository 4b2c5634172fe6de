// ============================================================================
// hds_cal_checker.sv : calibration unit assertions
// ============================================================================

module hds_cal_checker
  import hds_pkg::*;
  import hds_cal_pkg::*;
(
    // The checker reads only some fields of the structs
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      fb_axis_tready,
    input hds_cal_config_t                           regs_cal_config,
    input hds_cal_update_t                           cal_regs_update,
    input logic                                      cal_regs_update_valid,
    input logic                                      regs_cal_update_ready,
    input hds_cal_result_t                           cal_regs_result,
    input hds_cal_event_t                            cal_regs_event,
    input hds_cal_sums_t                             cal_regs_sums,
    input logic                                      block_clear,
    input logic                                      align_cal_fill_done,
    input logic                                      align_corr_accumulate,
    input hds_cal_pair_t                             align_corr_pair,
    input logic                                      solve_start,
    input logic                                      solver_cal_busy,
    input logic                                      solver_cal_outcome_valid,
    input hds_cal_outcome_t                          solver_cal_outcome,
    input hds_cal_state_t                            update_cal_state,
    // Internals of the units
    input logic                                      correlator_accumulate_s1,
    input logic                                      correlator_accumulate_s2,
    input logic                                      correlator_last_s3,
    input logic                                      correlator_last_s5,
    input logic             [     SumCount-1:0][1:0] correlator_carry_low,
    input logic             [     SumCount-1:0][1:0] correlator_carry_high,
    input logic                                      line_read_enable,
    input logic             [LineAddrWidth-1:0]      line_read_address,
    input logic             [LineAddrWidth-1:0]      line_write_address
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned SolveLimit = 1000;
  localparam int unsigned CountWidth = 16;

  // ==========================================================================
  // Feedback ready
  // ==========================================================================
  a_ready_first_edge :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(rst_n) |-> !fb_axis_tready)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_ready_after_first_edge :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> fb_axis_tready)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // ==========================================================================
  // Fill count before accumulation
  // ==========================================================================
  // Independent count of edges since the block started, against the delay
  // the block was started with
  logic [CountWidth-1:0] since_clear_q;
  logic [DelayWidth-1:0] block_delay_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_clear_q <= '0;
      block_delay_q <= '0;
    end else if (block_clear) begin
      since_clear_q <= '0;
      block_delay_q <= regs_cal_config.delay;
    end else if (since_clear_q != '1) begin
      since_clear_q <= since_clear_q + 1'b1;
    end
  end

  a_fill_before_pair :
  assert property (@(posedge clk) disable iff (!rst_n) align_corr_accumulate |-> $past(
      align_cal_fill_done
  ) && ($past(
      since_clear_q
  ) >= CountWidth'(block_delay_q) + CountWidth'(FeedbackStages)))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // ==========================================================================
  // No pair while calibration is disabled
  // ==========================================================================
  a_no_pair_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      !regs_cal_config.enable |=> !align_corr_accumulate && !correlator_accumulate_s1 &&
      !correlator_accumulate_s2)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_pair_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      correlator_accumulate_s2 && !block_clear |-> $past(
      regs_cal_config.enable
  ) && $past(
      regs_cal_config.enable, 2
  ) && $past(
      regs_cal_config.enable, 3
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // ==========================================================================
  // Segmented sums against whole-width sums
  // ==========================================================================
  // The carries never exceed two, and every copied block equals a plain
  // 48-bit sum of the products of its pairs.
  for (genvar sum = 0; sum < SumCount; sum++) begin : g_carry
    a_carry_low_bound :
    assert property (@(posedge clk) disable iff (!rst_n) correlator_carry_low[sum] != 2'd3)
    else begin
      hds_sva_pkg::failed();
      $error;
    end
    a_carry_high_bound :
    assert property (@(posedge clk) disable iff (!rst_n) correlator_carry_high[sum] != 2'd3)
    else begin
      hds_sva_pkg::failed();
      $error;
    end
  end

  typedef logic signed [SumWidth-1:0] sum_t;

  hds_cal_pair_t pair_s1;
  hds_cal_pair_t pair_s2;
  sum_t          addend    [SumCount];
  sum_t          running_q [SumCount];
  sum_t          block_q   [SumCount];
  logic          compare_q;

  always_ff @(posedge clk) begin
    pair_s1 <= align_corr_pair;
    pair_s2 <= pair_s1;
  end

  function automatic sum_t product(input logic signed [15:0] a, input logic signed [15:0] b);
    return sum_t'(a) * sum_t'(b);
  endfunction

  always_comb begin
    addend[0] = product(16'(pair_s2.branches.i1), 16'(pair_s2.branches.i1)) +
        product(16'(pair_s2.branches.q1), 16'(pair_s2.branches.q1));
    addend[1] = product(16'(pair_s2.branches.i2), 16'(pair_s2.branches.i2)) +
        product(16'(pair_s2.branches.q2), 16'(pair_s2.branches.q2));
    addend[2] = product(16'(pair_s2.branches.i1), 16'(pair_s2.branches.i2)) +
        product(16'(pair_s2.branches.q1), 16'(pair_s2.branches.q2));
    addend[3] = product(16'(pair_s2.branches.i1), 16'(pair_s2.branches.q2)) -
        product(16'(pair_s2.branches.q1), 16'(pair_s2.branches.i2));
    addend[4] = product(16'(pair_s2.branches.i1), pair_s2.feedback.i) +
        product(16'(pair_s2.branches.q1), pair_s2.feedback.q);
    addend[5] = product(16'(pair_s2.branches.i1), pair_s2.feedback.q) -
        product(16'(pair_s2.branches.q1), pair_s2.feedback.i);
    addend[6] = product(16'(pair_s2.branches.i2), pair_s2.feedback.i) +
        product(16'(pair_s2.branches.q2), pair_s2.feedback.q);
    addend[7] = product(16'(pair_s2.branches.i2), pair_s2.feedback.q) -
        product(16'(pair_s2.branches.q2), pair_s2.feedback.i);
    addend[8] = product(pair_s2.feedback.i, pair_s2.feedback.i) +
        product(pair_s2.feedback.q, pair_s2.feedback.q);
    if (!correlator_accumulate_s2) begin
      for (int unsigned sum = 0; sum < SumCount; sum++) begin
        addend[sum] = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned sum = 0; sum < SumCount; sum++) begin
        running_q[sum] <= '0;
        block_q[sum]   <= '0;
      end
    end else begin
      for (int unsigned sum = 0; sum < SumCount; sum++) begin
        if (correlator_last_s3) begin
          block_q[sum]   <= running_q[sum] + addend[sum];
          running_q[sum] <= '0;
        end else if (block_clear) begin
          running_q[sum] <= '0;
        end else begin
          running_q[sum] <= running_q[sum] + addend[sum];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_q <= 1'b0;
    end else begin
      compare_q <= correlator_last_s5;
    end
  end

  a_block_sums :
  assert property (@(posedge clk) disable iff (!rst_n)
      compare_q |-> cal_regs_sums == hds_cal_sums_t'({block_q[0], block_q[1], block_q[2], block_q[3], block_q[4],
      block_q[5], block_q[6], block_q[7], block_q[8]}))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // ==========================================================================
  // Solve time
  // ==========================================================================
  logic [CountWidth-1:0] busy_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_cycles_q <= '0;
    end else if (!solver_cal_busy) begin
      busy_cycles_q <= '0;
    end else if (busy_cycles_q != '1) begin
      busy_cycles_q <= busy_cycles_q + 1'b1;
    end
  end

  a_solve_time :
  assert property (@(posedge clk) disable iff (!rst_n) busy_cycles_q <= CountWidth'(SolveLimit))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // The solver reads the copied sums until its outcome, so no copy may land
  // during a solve
  a_sums_held_in_solve :
  assert property (@(posedge clk) disable iff (!rst_n) solver_cal_busy && $past(
      solver_cal_busy
  ) |-> $stable(
      cal_regs_sums
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // ==========================================================================
  // Update handshake
  // ==========================================================================
  a_update_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cal_regs_update_valid && !regs_cal_update_ready |=>
      !regs_cal_config.enable || (cal_regs_update_valid && $stable(
      cal_regs_update
  )))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_update_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      cal_regs_update_valid && regs_cal_update_ready |=> !cal_regs_update_valid)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_update_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n)
      cal_regs_update_valid |-> (cal_regs_update.a1 != '0) && (cal_regs_update.a2 != '0))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_update_state_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n)
      (update_cal_state.a1 >= StateWidth'(9'd256)) && (update_cal_state.a2 >= StateWidth'(9'd256)))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // ==========================================================================
  // Nothing after a disable
  // ==========================================================================
  // An update is offered only from a block taken wholly after the last
  // enabling edge, so never within a block length of it
  logic [CountWidth-1:0] since_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_enable_q <= '0;
    end else if (!regs_cal_config.enable) begin
      since_enable_q <= '0;
    end else if (since_enable_q != '1) begin
      since_enable_q <= since_enable_q + 1'b1;
    end
  end

  a_no_update_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      !regs_cal_config.enable |-> !cal_regs_update_valid)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_update_after_block :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      cal_regs_update_valid
  ) |-> since_enable_q > CountWidth'(BlockPairs))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_no_outcome_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      solver_cal_outcome_valid |-> regs_cal_config.enable && since_enable_q > CountWidth'(BlockPairs))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_no_event_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cal_regs_event.accepted || cal_regs_event.refused || cal_regs_event.overrun) |->
      $past(
      regs_cal_config.enable
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // ==========================================================================
  // Outcomes
  // ==========================================================================
  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(cal_regs_event.accepted && cal_regs_event.refused))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_accepted_quality :
  assert property (@(posedge clk) disable iff (!rst_n)
      cal_regs_event.accepted |-> cal_regs_result.quality >= $past(
      regs_cal_config.min_quality
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_refused_quality :
  assert property (@(posedge clk) disable iff (!rst_n)
      cal_regs_event.refused && (cal_regs_result.reason == RefuseQuality) |->
      (cal_regs_result.quality < $past(
      regs_cal_config.min_quality
  )) || (cal_regs_result.quality == '0))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // Each kind of outcome leaves a fixed number of edges after the block end
  localparam int unsigned AcceptedEdges = 470;
  localparam int unsigned QualityEdges = 383;
  localparam int unsigned SingularEdges = 73;
  localparam int unsigned EnergyEdges = 46;

  logic [CountWidth-1:0] since_start_q;
  logic [CountWidth-1:0] outcome_edges;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_start_q <= '0;
    end else if (solve_start) begin
      since_start_q <= CountWidth'(1);
    end else if (since_start_q != '1) begin
      since_start_q <= since_start_q + 1'b1;
    end
  end

  always_comb begin
    if (solver_cal_outcome.accepted) begin
      outcome_edges = CountWidth'(AcceptedEdges);
    end else if (solver_cal_outcome.reason == RefuseQuality) begin
      outcome_edges = CountWidth'(QualityEdges);
    end else if (solver_cal_outcome.reason == RefuseSingular) begin
      outcome_edges = CountWidth'(SingularEdges);
    end else begin
      outcome_edges = CountWidth'(EnergyEdges);
    end
  end

  a_outcome_edge :
  assert property (@(posedge clk) disable iff (!rst_n)
      solver_cal_outcome_valid |-> since_start_q == outcome_edges)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_magnitudes_scaled :
  assert property (@(posedge clk) disable iff (!rst_n)
      solver_cal_outcome_valid && solver_cal_outcome.accepted |->
      solver_cal_outcome.gain1_mag[15] || solver_cal_outcome.gain2_mag[15])
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // ==========================================================================
  // Delay line
  // ==========================================================================
  a_line_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_read_enable |-> line_read_address != line_write_address)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_known_outputs :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {cal_regs_update_valid, cal_regs_event, cal_regs_result}
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

endmodule

bind hds_cal hds_cal_checker u_checker (
    .*,
    .correlator_accumulate_s1(u_correlator.accumulate_s1),
    .correlator_accumulate_s2(u_correlator.accumulate_s2),
    .correlator_last_s3(u_correlator.last_s3),
    .correlator_last_s5(u_correlator.last_s5),
    .correlator_carry_low({
      u_correlator.g_sum[0].carry_q[0],
      u_correlator.g_sum[1].carry_q[0],
      u_correlator.g_sum[2].carry_q[0],
      u_correlator.g_sum[3].carry_q[0],
      u_correlator.g_sum[4].carry_q[0],
      u_correlator.g_sum[5].carry_q[0],
      u_correlator.g_sum[6].carry_q[0],
      u_correlator.g_sum[7].carry_q[0],
      u_correlator.g_sum[8].carry_q[0]
    }),
    .correlator_carry_high({
      u_correlator.g_sum[0].carry_q[1],
      u_correlator.g_sum[1].carry_q[1],
      u_correlator.g_sum[2].carry_q[1],
      u_correlator.g_sum[3].carry_q[1],
      u_correlator.g_sum[4].carry_q[1],
      u_correlator.g_sum[5].carry_q[1],
      u_correlator.g_sum[6].carry_q[1],
      u_correlator.g_sum[7].carry_q[1],
      u_correlator.g_sum[8].carry_q[1]
    }),
    .line_read_enable(u_align.read_enable),
    .line_read_address(u_align.read_address),
    .line_write_address(u_align.write_address_q)
);
