// ============================================================================
// hds_dpd_update_tb.sv : unit testbench of the adaptation pass
// ============================================================================

// Scenario variables are wider than the fields they drive.
/* verilator lint_off UNUSEDSIGNAL */
module hds_dpd_update_tb;
  timeunit 1ns; timeprecision 1ps;
  import hds_dpd_pkg::*;

  // --------------------------------------------------------------------------
  // Bit-exact model
  // --------------------------------------------------------------------------
  import "DPI-C" function chandle hds_dpd_model_new();
  import "DPI-C" function void hds_dpd_model_restart(chandle model);
  import "DPI-C" function void hds_dpd_model_block(chandle model);
  import "DPI-C" function void hds_dpd_model_pair(
    chandle model,
    int phase1,
    int phase2,
    int corrected1,
    int corrected2,
    int fb_i,
    int fb_q,
    int a1,
    int a2,
    int o1,
    int o2
  );
  import "DPI-C" function int hds_dpd_model_decide(
    chandle model,
    int qmin,
    output int quality
  );
  import "DPI-C" function int hds_dpd_model_pass(
    chandle model,
    int step_exp,
    int kappa_exp,
    int eta_exp,
    int limit,
    int a1,
    int a2,
    input int table1[Entries],
    input int table2[Entries],
    output int new_table1[Entries],
    output int new_table2[Entries]
  );
  import "DPI-C" function int hds_dpd_model_gain(
    chandle model,
    output int re,
    output int im,
    output int shift
  );
  import "DPI-C" function void hds_dpd_model_rotate(
    int phase,
    output int out_i,
    output int out_q
  );
  import "DPI-C" function void hds_dpd_model_block_sums(
    chandle model,
    output longint corr_re,
    output longint corr_im,
    output longint ref_power,
    output longint fb_power
  );
  import "DPI-C" function void hds_dpd_model_bin_sums(
    chandle model,
    int bin,
    output longint rc,
    output longint rd,
    output longint scc,
    output longint sdd,
    output int count
  );

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam longint WatchdogEdges = 20_000_000;
  localparam int FullEdge = FullLag;

  // --------------------------------------------------------------------------
  // Unit
  // --------------------------------------------------------------------------
  logic                          clk;
  logic                          rst_n;
  hds_dpd_regs_ctrl_t            regs_adapt_ctrl;
  hds_dpd_settings_t             regs_adapt_settings;
  hds_dpd_scalars_t              regs_adapt_scalars;
  hds_dpd_table_t          [1:0] regs_apply_table1;
  hds_dpd_table_t          [1:0] regs_apply_table2;
  hds_dpd_capture_status_t       capture_update_status;
  hds_dpd_bin_t                  accum_update_bin;
  hds_dpd_capture_ctrl_t         update_capture_ctrl;
  hds_dpd_bin_read_t             update_accum_read;
  hds_dpd_update_regs_t          update_regs_req;

  hds_dpd_update u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_adapt_ctrl      (regs_adapt_ctrl),
      .regs_adapt_settings  (regs_adapt_settings),
      .regs_adapt_scalars   (regs_adapt_scalars),
      .regs_apply_table1    (regs_apply_table1),
      .regs_apply_table2    (regs_apply_table2),
      .capture_update_status(capture_update_status),
      .accum_update_bin     (accum_update_bin),
      .update_capture_ctrl  (update_capture_ctrl),
      .update_accum_read    (update_accum_read),
      .update_regs_req      (update_regs_req)
  );

  initial clk = 1'b0;
  always #6.25 clk = !clk;

  // --------------------------------------------------------------------------
  // State of the bench
  // --------------------------------------------------------------------------
  chandle model;
  int     errors;
  longint edge_count;
  string  test;

  // Sums of the block under test, from the model
  longint sum_corr_re, sum_corr_im, sum_ref_power, sum_fb_power;
  longint bin_rc[Entries], bin_rd[Entries], bin_scc[Entries], bin_sdd[Entries];
  int                                 bin_count        [Entries];

  // Block timing, relative to the last pair's edge n_L
  longint                             last_pair_edge;
  bit                                 block_running;
  logic            [   QminWidth-1:0] qmin_at_decision;

  // Decision and pass observed at the ports
  longint                             decided_edge;
  int                                 decided_seen;
  bit                                 refused_seen;
  hds_dpd_reason_e                    reason_seen;
  logic            [QualityWidth-1:0] quality_seen;
  int                                 writes_seen;
  bit                                 written          [Entries];
  int                                 written_table1   [Entries];
  int                                 written_table2   [Entries];
  bit                                 done_seen;
  int                                 clamped_seen;
  longint                             finish_edge;
  bit                                 swap_seen;
  bit                                 arm_seen;
  bit                                 block_start_seen;
  longint                             busy_cycles;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  // --------------------------------------------------------------------------
  // Stand-in of the bin sums: answer BinReadLatency edges after a read
  // --------------------------------------------------------------------------
  hds_dpd_bin_read_t read_delay[BinReadLatency];

  always_ff @(posedge clk) begin
    read_delay[0] <= update_accum_read;
    for (int i = 1; i < BinReadLatency; i++) begin
      read_delay[i] <= read_delay[i-1];
    end
    if (read_delay[BinReadLatency-1].read) begin
      automatic int b = int'(read_delay[BinReadLatency-1].bin);
      accum_update_bin.rc    <= BinProjWidth'(bin_rc[b]);
      accum_update_bin.rd    <= BinProjWidth'(bin_rd[b]);
      accum_update_bin.scc   <= BinPowerWidth'(bin_scc[b]);
      accum_update_bin.sdd   <= BinPowerWidth'(bin_sdd[b]);
      accum_update_bin.count <= BinCountWidth'(bin_count[b]);
    end else begin
      // Only the answer edge carries the sums
      accum_update_bin <= {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    end
  end

  // --------------------------------------------------------------------------
  // Monitor
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    edge_count <= edge_count + 1;
    if (rst_n) begin
      if (update_regs_req.decided) begin
        decided_seen++;
        decided_edge = edge_count + 1;
        refused_seen = update_regs_req.refused;
        reason_seen = update_regs_req.reason;
        quality_seen = update_regs_req.quality;
        qmin_at_decision = regs_adapt_settings.qmin;
      end
      if (update_regs_req.write) begin
        automatic int b = int'(update_regs_req.bin);
        if (written[b]) fail($sformatf("bin %0d written twice", b));
        written[b] = 1'b1;
        written_table1[b] = int'(update_regs_req.table1);
        written_table2[b] = int'(update_regs_req.table2);
        writes_seen++;
        if (update_regs_req.pass_done) begin
          done_seen = 1'b1;
          clamped_seen = int'(update_regs_req.clamped);
        end
      end else if (update_regs_req.pass_done) begin
        fail("pass_done without a write");
      end
      if (update_regs_req.swap || update_regs_req.arm) begin
        finish_edge = edge_count + 1;
        swap_seen   = update_regs_req.swap;
        arm_seen    = update_regs_req.arm;
      end
      if (update_regs_req.busy) busy_cycles++;
      if (update_capture_ctrl.block_start) block_start_seen = 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Drivers
  // --------------------------------------------------------------------------
  task automatic step(int edges);
    repeat (edges) @(posedge clk);
    #1;
  endtask

  // Control pulses are registers in the register unit, high for one cycle
  task automatic pulse_restart();
    regs_adapt_ctrl.restart = 1'b1;
    step(1);
    regs_adapt_ctrl.restart = 1'b0;
  endtask

  task automatic random_settings();
    regs_adapt_settings.step_exp  = StepExpWidth'($urandom_range(0, 7));
    regs_adapt_settings.kappa_exp = KappaExpWidth'($urandom_range(0, 7));
    regs_adapt_settings.eta_exp   = EtaExpWidth'($urandom_range(0, 15));
    case ($urandom_range(
        0, 3
    ))
      0:       regs_adapt_settings.limit = LimitWidth'($urandom_range(0, 4));
      1:       regs_adapt_settings.limit = LimitWidth'($urandom_range(0, 32767));
      2:       regs_adapt_settings.limit = 15'h7FFF;
      default: regs_adapt_settings.limit = ResetLimit;
    endcase
    regs_adapt_settings.swap_on_strobe = 1'($urandom_range(0, 1));
  endtask

  task automatic random_tables();
    for (int copy = 0; copy < 2; copy++) begin
      for (int b = 0; b < Entries; b++) begin
        case ($urandom_range(
            0, 3
        ))
          0: begin
            regs_apply_table1[copy][b] = '0;
            regs_apply_table2[copy][b] = '0;
          end
          1: begin
            regs_apply_table1[copy][b] = EntryWidth'($urandom);
            regs_apply_table2[copy][b] = EntryWidth'($urandom);
          end
          default: begin
            regs_apply_table1[copy][b] = EntryWidth'($signed($urandom_range(0, 8000)) - 4000);
            regs_apply_table2[copy][b] = EntryWidth'($signed($urandom_range(0, 8000)) - 4000);
          end
        endcase
      end
    end
  endtask

  function automatic int clip16(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return int'(value);
  endfunction

  // Pairs of one block into the model. kind: 0 plant-like, 1 random feedback,
  // 2 silent feedback, 3 few pairs
  task automatic model_block(int kind);
    int pairs;
    int gain_phase;
    int gain_i, gain_q;
    int amplitude;
    int noise;
    int a1, a2, o1, o2;
    a1 = int'(regs_adapt_scalars.a1);
    a2 = int'(regs_adapt_scalars.a2);
    o1 = int'(regs_adapt_scalars.o1);
    o2 = int'(regs_adapt_scalars.o2);
    hds_dpd_model_block(model);
    pairs = (kind == 3) ? $urandom_range(0, 40) : $urandom_range(200, 1500);
    gain_phase = $urandom_range(0, 65535);
    hds_dpd_model_rotate(gain_phase, gain_i, gain_q);
    amplitude = $urandom_range(2000, 8000);
    noise = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 6000) : $urandom_range(0, 60);
    for (int n = 0; n < pairs; n++) begin
      int phase1, phase2, corrected1, corrected2;
      int u1_i, u1_q, u2_i, u2_q;
      longint x_i, x_q, y_i, y_q;
      phase1 = $urandom_range(0, 65535);
      phase2 = $urandom_range(0, 65535);
      corrected1 = (phase1 + $urandom_range(0, 600) - 300) & 16'hFFFF;
      corrected2 = (phase2 + $urandom_range(0, 600) - 300) & 16'hFFFF;
      hds_dpd_model_rotate((phase1 - o1) & 16'hFFFF, u1_i, u1_q);
      hds_dpd_model_rotate((phase2 - o2) & 16'hFFFF, u2_i, u2_q);
      x_i = (longint'(a1) * u1_i + longint'(a2) * u2_i) >>> 14;
      x_q = (longint'(a1) * u1_q + longint'(a2) * u2_q) >>> 14;
      y_i = ((x_i * gain_i - x_q * gain_q) * amplitude) >>> 26;
      y_q = ((x_i * gain_q + x_q * gain_i) * amplitude) >>> 26;
      y_i += $signed($urandom_range(0, 2 * noise)) - noise;
      y_q += $signed($urandom_range(0, 2 * noise)) - noise;
      if (kind == 1) begin
        y_i = $signed($urandom_range(0, 65535)) - 32768;
        y_q = $signed($urandom_range(0, 65535)) - 32768;
      end
      if (kind == 2) begin
        y_i = 0;
        y_q = 0;
      end
      hds_dpd_model_pair(model, phase1, phase2, corrected1, corrected2, clip16(y_i), clip16(y_q),
                         a1, a2, o1, o2);
    end
    hds_dpd_model_block_sums(model, sum_corr_re, sum_corr_im, sum_ref_power, sum_fb_power);
    for (int b = 0; b < Entries; b++) begin
      hds_dpd_model_bin_sums(model, b, bin_rc[b], bin_rd[b], bin_scc[b], bin_sdd[b], bin_count[b]);
    end
  endtask

  // Block sums at the capture port: random until edge n_L + SettleEdges
  task automatic garbage_sums();
    capture_update_status.sums = {
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    };
  endtask

  task automatic final_sums();
    capture_update_status.sums.corr_re   = CorrWidth'(sum_corr_re);
    capture_update_status.sums.corr_im   = CorrWidth'(sum_corr_im);
    capture_update_status.sums.ref_power = RefPowerWidth'(sum_ref_power);
    capture_update_status.sums.fb_power  = FbPowerWidth'(sum_fb_power);
  endtask

  // --------------------------------------------------------------------------
  // One block: n_L is the edge that ends the first cycle of this task.
  // restart_at > 0 restarts adaptation at that edge after n_L.
  // --------------------------------------------------------------------------
  bit measuring;
  bit strobe_mode;

  task automatic run_block(int kind, int restart_at);
    int expected_reason;
    int expected_quality;
    int gain_valid, gain_re, gain_im, gain_shift;
    int table1[Entries], table2[Entries];
    int new_table1[Entries], new_table2[Entries];
    int                expected_clamped;
    int                qmin_edge;
    int                qmin_final;
    int                settle_latest;
    bit                pass_expected;
    logic              ptr;
    hds_dpd_settings_t settings;
    longint            start_edge;

    model_block(kind);
    decided_seen = 0;
    writes_seen = 0;
    done_seen = 1'b0;
    swap_seen = 1'b0;
    arm_seen = 1'b0;
    finish_edge = -1;
    block_start_seen = 1'b0;
    busy_cycles = 0;
    for (int b = 0; b < Entries; b++) written[b] = 1'b0;

    // QMIN near the block's quality, changed late in the window
    qmin_final = $urandom_range(0, 65535);
    qmin_edge = $urandom_range(FullEdge, DecisionEdges - 1);
    settle_latest = SettleEdges;
    garbage_sums();

    start_edge = edge_count;
    // Cycle ending at n_L
    step(1);
    last_pair_edge = start_edge + 1;
    for (int e = 1; e <= DecisionEdges + 2; e++) begin
      // Now in the cycle ending at edge n_L + e. The capture unit drops a
      // full pulse still in its pipeline when a restart comes first.
      capture_update_status.full = (e == FullEdge + 1) &&
          !(restart_at > 0 && restart_at <= FullEdge);
      if (e <= settle_latest) garbage_sums();
      else final_sums();
      if (e == qmin_edge + 1) regs_adapt_settings.qmin = QminWidth'(qmin_final);
      if (e == restart_at) regs_adapt_ctrl.restart = 1'b1;
      else regs_adapt_ctrl.restart = 1'b0;
      if (e == DecisionEdges) begin
        settings = regs_adapt_settings;
      end
      step(1);
    end
    capture_update_status.full = 1'b0;

    if (restart_at > 0 && restart_at <= DecisionEdges) begin
      if (decided_seen != 0) fail("decision after a restart");
      hds_dpd_model_restart(model);
      measuring = 1'b1;
      return;
    end

    // Decision
    if (decided_seen != 1) begin
      fail($sformatf("%0d decisions in the block", decided_seen));
      return;
    end
    if (decided_edge != last_pair_edge + DecisionEdges) begin
      fail($sformatf("decision at n_L + %0d", decided_edge - last_pair_edge));
    end
    expected_reason = hds_dpd_model_decide(model, int'(qmin_at_decision), expected_quality);
    if (int'(reason_seen) != expected_reason || refused_seen != (expected_reason != 0) ||
        int'(quality_seen) != expected_quality) begin
      fail($sformatf(
           "decision: reason %0d quality %0d, model %0d and %0d (qmin %0d)",
           reason_seen,
           quality_seen,
           expected_reason,
           expected_quality,
           qmin_at_decision
           ));
    end
    gain_valid = hds_dpd_model_gain(model, gain_re, gain_im, gain_shift);
    if (expected_reason == 0) begin
      if (int'(update_capture_ctrl.gain.re) != gain_re ||
          int'(update_capture_ctrl.gain.im) != gain_im ||
          int'(update_capture_ctrl.gain.shift) != gain_shift) begin
        fail($sformatf(
             "gain (%0d, %0d, %0d), model (%0d, %0d, %0d)",
             update_capture_ctrl.gain.re,
             update_capture_ctrl.gain.im,
             update_capture_ctrl.gain.shift,
             gain_re,
             gain_im,
             gain_shift
             ));
      end
    end
    pass_expected = expected_reason == 0 && !measuring;
    if (!pass_expected) begin
      if (!block_start_seen) fail("no block start after a block without a pass");
      if (expected_reason == 0) measuring = 1'b0;
      if (update_regs_req.busy) fail("busy without a pass");
      return;
    end
    if (block_start_seen) fail("block start before a pass");

    // Pass: expected entries from the active copy
    ptr = regs_adapt_ctrl.ptr;
    for (int b = 0; b < Entries; b++) begin
      table1[b] = int'(regs_apply_table1[ptr][b]);
      table2[b] = int'(regs_apply_table2[ptr][b]);
    end
    expected_clamped = hds_dpd_model_pass(
        model,
        int'(settings.step_exp),
        int'(settings.kappa_exp),
        int'(settings.eta_exp),
        int'(settings.limit),
        int'(regs_adapt_scalars.a1),
        int'(regs_adapt_scalars.a2),
        table1,
        table2,
        new_table1,
        new_table2
    );

    // Settings may change after the decision edge
    random_settings();
    regs_adapt_settings.swap_on_strobe = strobe_mode;
    if (restart_at > DecisionEdges) begin
      step(restart_at - DecisionEdges - 2);
      pulse_restart();
      hds_dpd_model_restart(model);
      measuring   = 1'b1;
      writes_seen = 0;
      step(20);
      if (update_regs_req.busy || update_regs_req.state != StateMeasure) begin
        fail("pass not dropped by a restart");
      end
      if (writes_seen != 0) fail("write after a restart");
      return;
    end
    while (finish_edge < 0 && edge_count - last_pair_edge < PassMaxEdges + 100) step(1);
    if (finish_edge < 0) begin
      fail("no swap or arm");
      return;
    end
    $display("pass: swap or arm at n_L + %0d, busy %0d cycles", finish_edge - last_pair_edge,
             busy_cycles);
    if (finish_edge - last_pair_edge > PassMaxEdges) fail("swap or arm too late");
    if (swap_seen == strobe_mode || arm_seen != strobe_mode) fail("swap or arm of the wrong mode");
    if (writes_seen != Entries || !done_seen) fail($sformatf("%0d writes", writes_seen));
    if (clamped_seen != expected_clamped) begin
      fail($sformatf("clamped %0d, model %0d", clamped_seen, expected_clamped));
    end
    for (int b = 0; b < Entries; b++) begin
      if (written_table1[b] != new_table1[b] || written_table2[b] != new_table2[b]) begin
        fail($sformatf(
             "bin %0d: entries %0d %0d, model %0d %0d (old %0d %0d)",
             b,
             written_table1[b],
             written_table2[b],
             new_table1[b],
             new_table2[b],
             table1[b],
             table2[b]
             ));
      end
    end

    // Publish: pointer at s + 1 with the published pulse, in strobe mode after
    // a few frames
    step(1);
    if (strobe_mode) begin
      if (update_regs_req.state != StateWait) fail("not waiting after an arm");
      step($urandom_range(0, 50));
      @(negedge clk);
    end
    for (int b = 0; b < Entries; b++) begin
      regs_apply_table1[!ptr][b] = EntryWidth'(written_table1[b]);
      regs_apply_table2[!ptr][b] = EntryWidth'(written_table2[b]);
    end
    regs_adapt_ctrl.ptr = !ptr;
    regs_adapt_ctrl.published = 1'b1;
    step(1);
    regs_adapt_ctrl.published = 1'b0;
    step(3);
    if (update_regs_req.state != StateCollect) fail("not collecting after a publish");
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  task automatic run_reset();
    rst_n = 1'b0;
    regs_adapt_ctrl = '0;
    regs_adapt_settings = '{
        swap_on_strobe: 1'b0,
        delay: '0,
        block_log2: ResetBlockLog2,
        step_exp: ResetStepExp,
        kappa_exp: ResetKappaExp,
        eta_exp: ResetEtaExp,
        limit: ResetLimit,
        qmin: ResetQmin
    };
    regs_adapt_scalars = ResetScalars;
    capture_update_status = '0;
    step(3);
    rst_n = 1'b1;
    step(2);
  endtask

  task automatic start_adaptation();
    regs_adapt_ctrl.active = 1'b1;
    pulse_restart();
    hds_dpd_model_restart(model);
    measuring = 1'b1;
    step(2);
  endtask

  task automatic random_scalars();
    regs_adapt_scalars.a1 = AmpWidth'($urandom_range(0, 65535));
    regs_adapt_scalars.a2 = AmpWidth'($urandom_range(0, 65535));
    if ($urandom_range(0, 3) == 0) regs_adapt_scalars.a2 = regs_adapt_scalars.a1;
    regs_adapt_scalars.o1 = PhaseWidth'($urandom_range(0, 65535));
    regs_adapt_scalars.o2 = PhaseWidth'($urandom_range(0, 65535));
  endtask

  task automatic test_random(int blocks, bit restarts, bit strobe_only);
    for (int n = 0; n < blocks; n++) begin
      int kind;
      int restart_at;
      random_settings();
      if (strobe_only) regs_adapt_settings.swap_on_strobe = 1'b1;
      strobe_mode = regs_adapt_settings.swap_on_strobe;
      if ($urandom_range(0, 4) == 0) random_scalars();
      case ($urandom_range(
          0, 9
      ))
        0: kind = 1;
        1: kind = 2;
        2: kind = 3;
        default: kind = 0;
      endcase
      restart_at = 0;
      if (restarts && $urandom_range(0, 2) == 0) begin
        restart_at = $urandom_range(0, 1) ? $urandom_range(2, DecisionEdges) :
            $urandom_range(DecisionEdges + 3, DecisionEdges + 5000);
      end
      run_block(kind, restart_at);
      step($urandom_range(1, 30));
    end
  endtask

  initial begin
    errors = 0;
    edge_count = 0;
    model = hds_dpd_model_new();
    if (!$value$plusargs("HDS_TEST=%s", test)) test = "random";
    random_tables();
    run_reset();
    start_adaptation();
    case (test)
      "random":  test_random(40, 1'b0, 1'b0);
      "restart": test_random(40, 1'b1, 1'b0);
      "strobe":  test_random(20, 1'b0, 1'b1);
      default:   fail($sformatf("unknown test %s", test));
    endcase
    if (errors == 0 && hds_sva_pkg::failures == 0) begin
      $display("HDS_RESULT PASS");
    end else begin
      $display("HDS_RESULT FAIL errors=%0d checker=%0d", errors, hds_sva_pkg::failures);
    end
    $finish;
  end

  initial begin
    repeat (WatchdogEdges) @(posedge clk);
    $display("HDS_RESULT FAIL watchdog");
    $fatal(1, "watchdog");
  end

endmodule
