// ============================================================================
// hds_dpd_update_checker.sv : assertions bound to hds_dpd_update
// ============================================================================

module hds_dpd_update_checker
  import hds_dpd_pkg::*;
  import hds_dpd_update_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    // The block sums, the gain, the entries and the bin index are checked
    // where they are used
    /* verilator lint_off UNUSEDSIGNAL */
    input hds_dpd_regs_ctrl_t                          regs_adapt_ctrl,
    input hds_dpd_capture_status_t                     capture_update_status,
    input hds_dpd_capture_ctrl_t                       update_capture_ctrl,
    input hds_dpd_bin_read_t                           update_accum_read,
    input hds_dpd_update_regs_t                        update_regs_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input hds_dpd_state_e                              state_q,
    input logic                                        measuring_q,
    input logic                                        align_q,
    input logic                                        pass_operand_valid,
    input logic                    [RegIndexWidth-1:0] pass_operand_dst,
    input logic                    [     RegCount-1:0] pass_pending,
    // Only the valid bit and the destination of a result are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input hds_dpd_result_t                             pass_results         [ResultPorts],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                        divider_take,
    input logic                                        divider_running
);

  localparam int unsigned AgeWidth = 16;

  // --------------------------------------------------------------------------
  // Edges since the last pair of the block under test
  // --------------------------------------------------------------------------
  // The full pulse follows edge n_L + FullLag, so the count starts there.
  localparam logic [Entries-1:0] LastBin = {1'b1, (Entries - 1)'(0)};

  logic                flush;
  logic                full;
  logic                tracking_q;
  logic [AgeWidth-1:0] age_q;  // edge that ends this cycle, from n_L
  logic [ Entries-1:0] written_q;
  logic                tests_ready_q;  // gain alignment done since the full pulse

  assign flush = !regs_adapt_ctrl.active || regs_adapt_ctrl.restart;
  assign full  = capture_update_status.full && (state_q == StateMeasure || state_q == StateCollect);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q    <= 1'b0;
      age_q         <= '0;
      written_q     <= '0;
      tests_ready_q <= 1'b0;
    end else begin
      if (flush || update_regs_req.decided || full) begin
        tests_ready_q <= 1'b0;
      end else if (align_q) begin
        tests_ready_q <= 1'b1;
      end
      if (flush || update_regs_req.swap || update_regs_req.arm) begin
        tracking_q <= 1'b0;
      end else if (full) begin
        tracking_q <= 1'b1;
        age_q      <= AgeWidth'(FullLag + 2);
      end else if (tracking_q) begin
        age_q <= age_q + 1'b1;
      end
      if (flush || update_regs_req.decided) begin
        written_q <= '0;
      end else if (update_regs_req.write) begin
        written_q[update_regs_req.bin] <= 1'b1;
      end
    end
  end

  // Events of the previous cycle, so that every property reads one cycle
  logic inactive_q;
  logic restart_q;
  logic measured_q;  // a measuring block was decided
  logic no_pass_q;  // a block was decided without a pass

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inactive_q <= 1'b0;
      restart_q  <= 1'b0;
      measured_q <= 1'b0;
      no_pass_q  <= 1'b0;
    end else begin
      inactive_q <= !regs_adapt_ctrl.active;
      restart_q  <= regs_adapt_ctrl.active && regs_adapt_ctrl.restart;
      measured_q <= update_regs_req.decided && measuring_q;
      no_pass_q  <= update_regs_req.decided && (update_regs_req.refused || measuring_q);
    end
  end

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  property p_state_legal;
    @(posedge clk) disable iff (!rst_n) state_q inside {StateOff, StateMeasure, StateCollect,
                                                        StateDecide, StatePass, StateWait};
  endproperty
  a_state_legal :
  assert property (p_state_legal)
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_update: illegal adaptation state");
  end

  property p_state_output;
    @(posedge clk) disable iff (!rst_n) update_regs_req.state == state_q;
  endproperty
  a_state_output :
  assert property (p_state_output)
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_update: reported state differs");
  end

  property p_off_inactive;
    @(posedge clk) disable iff (!rst_n) inactive_q |-> state_q == StateOff;
  endproperty
  a_off_inactive :
  assert property (p_off_inactive)
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_update: adaptation state while inactive");
  end

  property p_restart_measures;
    @(posedge clk) disable iff (!rst_n) restart_q |-> state_q == StateMeasure;
  endproperty
  a_restart_measures :
  assert property (p_restart_measures)
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_update: restart without a measuring block");
  end

  // --------------------------------------------------------------------------
  // Decision
  // --------------------------------------------------------------------------
  property p_decision_edge;
    @(posedge clk) disable iff (!rst_n)
        update_regs_req.decided == (tracking_q && state_q == StateDecide &&
                                    age_q == AgeWidth'(DecisionEdges) && !flush);
  endproperty
  a_decision_edge :
  assert property (p_decision_edge)
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_update: decision not at n_L + %0d", DecisionEdges);
  end

  property p_tests_ready;
    @(posedge clk) disable iff (!rst_n) update_regs_req.decided |-> tests_ready_q;
  endproperty
  a_tests_ready :
  assert property (p_tests_ready)
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_update: tests not finished at the decision edge");
  end

  property p_refused_with_decision;
    @(posedge clk) disable iff (!rst_n)
        update_regs_req.refused |-> update_regs_req.decided &&
        update_regs_req.reason inside {ReasonEnergy, ReasonQuality};
  endproperty
  a_refused_with_decision :
  assert property (p_refused_with_decision)
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_update: refusal outside a decision or without a reason");
  end

  property p_measuring_no_pass;
    @(posedge clk) disable iff (!rst_n) measured_q |-> state_q != StatePass;
  endproperty
  a_measuring_no_pass :
  assert property (p_measuring_no_pass)
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_update: a measuring block ran a pass");
  end

  property p_block_start;
    @(posedge clk) disable iff (!rst_n) no_pass_q |-> update_capture_ctrl.block_start;
  endproperty
  a_block_start :
  assert property (p_block_start)
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_update: no block start after a block without a pass");
  end

  // --------------------------------------------------------------------------
  // Pass
  // --------------------------------------------------------------------------
  property p_finish_in_time;
    @(posedge clk) disable iff (!rst_n)
        tracking_q && state_q == StatePass |-> age_q <= AgeWidth'(PassMaxEdges);
  endproperty
  a_finish_in_time :
  assert property (p_finish_in_time)
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_update: no swap or arm within %0d edges", PassMaxEdges);
  end

  property p_busy_in_pass;
    @(posedge clk) disable iff (!rst_n) update_regs_req.busy |-> state_q == StatePass;
  endproperty
  a_busy_in_pass :
  assert property (p_busy_in_pass)
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_update: busy outside the pass");
  end

  property p_pass_busy;
    @(posedge clk) disable iff (!rst_n) state_q == StatePass |-> update_regs_req.busy;
  endproperty
  a_pass_busy :
  assert property (p_pass_busy)
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_update: pass without busy");
  end

  property p_write_in_pass;
    @(posedge clk) disable iff (!rst_n)
        update_regs_req.write |-> update_regs_req.busy && state_q == StatePass;
  endproperty
  a_write_in_pass :
  assert property (p_write_in_pass)
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_update: shadow write outside a pass");
  end

  property p_write_once;
    @(posedge clk) disable iff (!rst_n) update_regs_req.write |-> !written_q[update_regs_req.bin];
  endproperty
  a_write_once :
  assert property (p_write_once)
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_update: bin written twice in one pass");
  end

  property p_done_with_last;
    @(posedge clk) disable iff (!rst_n)
        update_regs_req.pass_done |-> update_regs_req.write &&
        update_regs_req.bin == IndexWidth'(Entries - 1) &&
        (written_q | LastBin) == '1 &&
        update_regs_req.clamped <= ClampCountWidth'(Entries);
  endproperty
  a_done_with_last :
  assert property (p_done_with_last)
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_update: pass done before every bin was written");
  end

  property p_finish_after_done;
    @(posedge clk) disable iff (!rst_n)
        update_regs_req.swap || update_regs_req.arm |->
        written_q == '1 && update_regs_req.busy && !(update_regs_req.swap && update_regs_req.arm);
  endproperty
  a_finish_after_done :
  assert property (p_finish_after_done)
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_update: swap or arm before the pass wrote every bin");
  end

  property p_read_in_pass;
    @(posedge clk) disable iff (!rst_n) update_accum_read.read |-> state_q == StatePass;
  endproperty
  a_read_in_pass :
  assert property (p_read_in_pass)
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_update: bin read outside the pass");
  end

  // --------------------------------------------------------------------------
  // Issue and results
  // --------------------------------------------------------------------------
  // An operation waits in the operand register for one cycle, so its
  // destination must already be pending there, and every result must find its
  // destination pending.
  property p_operand_pending;
    @(posedge clk) disable iff (!rst_n) pass_operand_valid |-> pass_pending[pass_operand_dst];
  endproperty
  a_operand_pending :
  assert property (p_operand_pending)
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_update: operation issued without a pending destination");
  end

  for (genvar port = 0; port < ResultPorts; port++) begin : g_result
    property p_result_pending;
      @(posedge clk) disable iff (!rst_n)
          pass_results[port].valid |-> pass_pending[pass_results[port].dst];
    endproperty
    a_result_pending :
    assert property (p_result_pending)
    else begin
      hds_sva_pkg::failed();
      $error("hds_dpd_update: result %0d for a register not pending", port);
    end

    for (genvar other = port + 1; other < ResultPorts; other++) begin : g_other
      property p_result_single;
        @(posedge clk) disable iff (!rst_n)
            pass_results[port].valid && pass_results[other].valid |->
            pass_results[port].dst != pass_results[other].dst;
      endproperty
      a_result_single :
      assert property (p_result_single)
      else begin
        hds_sva_pkg::failed();
        $error("hds_dpd_update: results %0d and %0d write one register", port, other);
      end
    end
  end

  property p_divider_free;
    @(posedge clk) disable iff (!rst_n) divider_take |-> !divider_running;
  endproperty
  a_divider_free :
  assert property (p_divider_free)
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_update: divider took an operation while running");
  end

endmodule

bind hds_dpd_update hds_dpd_update_checker u_checker (
    .*,
    .pass_operand_valid(u_pass.operand_valid_q),
    .pass_operand_dst  (u_pass.operand_q.dst),
    .pass_pending      (u_pass.pending_q),
    .pass_results      (u_pass.results),
    .divider_take      (u_pass.u_divider.take),
    .divider_running   (u_pass.u_divider.busy_q)
);
