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
  import "DPI-C" function void hds_dpd_model_pass_steps(
    chandle model,
    int bin,
    output int c_sign,
    output int c_mant,
    output int c_exp,
    output int d_sign,
    output int d_mant,
    output int d_exp
  );
  import "DPI-C" function void hds_dpd_model_set_block_sums(
    chandle model,
    longint corr_re,
    longint corr_im,
    longint ref_power,
    longint fb_power
  );
  import "DPI-C" function void hds_dpd_model_set_bin_sums(
    chandle model,
    int bin,
    longint rc,
    longint rd,
    longint scc,
    longint sdd,
    int count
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

  // A model's pass with these settings and the active a1 and a2
  function automatic int model_pass(chandle source, hds_dpd_settings_t settings,
                                    int table1[Entries], int table2[Entries],
                                    output int new_table1[Entries],
                                    output int new_table2[Entries]);
    return hds_dpd_model_pass(
        source,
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
  endfunction

  // --------------------------------------------------------------------------
  // One block on the sums in the model and the bench: n_L is the edge that
  // ends the first cycle of this task. restart_at > 0 restarts adaptation at
  // that edge after n_L. A negative qmin draws QMIN at random.
  // --------------------------------------------------------------------------
  bit measuring;
  bit strobe_mode;

  // Model's pass of the last block
  int model_table1[Entries];
  int model_table2[Entries];
  int model_clamped;
  int passes_checked;

  task automatic run_block_sums(int restart_at, int qmin);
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
    qmin_final = (qmin < 0) ? $urandom_range(0, 65535) : qmin;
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
    expected_clamped = model_pass(model, settings, table1, table2, new_table1, new_table2);
    model_table1 = new_table1;
    model_table2 = new_table2;
    model_clamped = expected_clamped;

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
    passes_checked++;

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

  task automatic run_block(int kind, int restart_at);
    model_block(kind);
    run_block_sums(restart_at, -1);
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

  // --------------------------------------------------------------------------
  // Steps at the edges of int()
  // --------------------------------------------------------------------------
  localparam longint BinSumMax = (longint'(1) << (BinProjWidth - 1)) - 1;
  localparam longint StepMax = (longint'(1) << StepSatWidth) - 1;
  localparam int MantTop = 1 << (MantWidth - 1);
  localparam int MantMax = (1 << MantWidth) - 1;
  localparam int SaturateExp = StepSatWidth;  // first X whose magnitude saturates
  localparam int SearchAttempts = 64;
  localparam int LimitBins = 3;

  typedef enum int {
    RoleFree,
    RoleEdge,
    RoleLimitC,
    RoleLimitD,
    RoleLimitIdle
  } hds_dpd_bin_role_e;

  typedef struct packed {
    logic           component;  // 0 for c, 1 for d
    hds_dpd_float_t step;
    logic           decides;    // the saturated step alone clamps the bin
  } hds_dpd_edge_t;

  // Targets of the block, and the model that searches for their sums
  hds_dpd_edge_t     edge_list  [      $];
  chandle            search;

  // Roles, targets and entries of the bins
  hds_dpd_bin_role_e bin_role   [Entries];
  hds_dpd_edge_t     bin_edge   [Entries];
  int                limit_sign [Entries];
  int                edge_table1[Entries];
  int                edge_table2[Entries];

  function automatic longint random_below(int bits);
    longint value = {$urandom, $urandom};
    return value & ((longint'(1) << bits) - 1);
  endfunction

  function automatic longint random_signed(int bits);
    return $urandom_range(0, 1) ? random_below(bits) : -random_below(bits);
  endfunction

  function automatic hds_dpd_float_t pass_number(bit sign, int exponent, int mant);
    hds_dpd_float_t value;
    value.sign = sign;
    value.exp  = ExpWidth'(exponent);
    value.mant = MantWidth'(mant);
    return value;
  endfunction

  // int() from its definition, rounding half away from zero
  function automatic longint pass_int(hds_dpd_float_t value);
    int     exponent = int'(value.exp);
    longint magnitude;
    if (value.mant == 0 || exponent < -1) return 0;
    if (exponent >= 17) begin
      magnitude = (exponent - 17 > 30) ? StepMax : longint'(value.mant) << (exponent - 17);
    end else begin
      magnitude = (longint'(value.mant) + (longint'(1) << (16 - exponent))) >>> (17 - exponent);
    end
    if (magnitude > StepMax) magnitude = StepMax;
    return value.sign ? -magnitude : magnitude;
  endfunction

  function automatic int pass_compare(hds_dpd_float_t a, hds_dpd_float_t b);
    int sign_a = (a.mant == 0) ? 0 : (a.sign ? -1 : 1);
    int sign_b = (b.mant == 0) ? 0 : (b.sign ? -1 : 1);
    int magnitude;
    if (sign_a != sign_b) return (sign_a < sign_b) ? -1 : 1;
    if (sign_a == 0) return 0;
    if (a.exp != b.exp) magnitude = (int'(a.exp) < int'(b.exp)) ? -1 : 1;
    else if (a.mant != b.mant) magnitude = (a.mant < b.mant) ? -1 : 1;
    else magnitude = 0;
    return sign_a * magnitude;
  endfunction

  function automatic string pass_text(hds_dpd_float_t value);
    return $sformatf("%s%0d * 2^(%0d - 17)", value.sign ? "-" : "", value.mant, int'(value.exp));
  endfunction

  function automatic void read_steps(chandle source, int bin, output hds_dpd_float_t c,
                                     output hds_dpd_float_t d);
    int c_sign, c_mant, c_exp, d_sign, d_mant, d_exp;
    hds_dpd_model_pass_steps(source, bin, c_sign, c_mant, c_exp, d_sign, d_mant, d_exp);
    c = pass_number(1'(c_sign), c_exp, c_mant);
    d = pass_number(1'(d_sign), d_exp, d_mant);
  endfunction

  // One bin's step in a pass of the search model
  function automatic hds_dpd_float_t search_step(int bin, bit component);
    int new_table1[Entries];
    int new_table2[Entries];
    hds_dpd_float_t c, d;
    hds_dpd_model_set_bin_sums(search, bin, bin_rc[bin], bin_rd[bin], bin_scc[bin], bin_sdd[bin],
                               bin_count[bin]);
    void'(model_pass(search, regs_adapt_settings, edge_table1, edge_table2, new_table1,
                     new_table2));
    read_steps(search, bin, c, d);
    return component ? d : c;
  endfunction

  function automatic void set_projection(int bin, bit component, longint value);
    if (component) bin_rd[bin] = value;
    else bin_rc[bin] = value;
  endfunction

  // The step grows with Rc (Rd for d), so a bisection finds the smallest sum
  // that reaches the target. The pass numbers can step over a mantissa, and
  // then new powers of the bin move the grid.
  function automatic bit place_edge(int bin, hds_dpd_edge_t target);
    longint low, high, middle;
    for (int attempt = 0; attempt < SearchAttempts; attempt++) begin
      low  = -BinSumMax;
      high = BinSumMax;
      while (low < high) begin
        middle = low + (high - low) / 2;
        set_projection(bin, target.component, middle);
        if (pass_compare(search_step(bin, target.component), target.step) >= 0) high = middle;
        else low = middle + 1;
      end
      set_projection(bin, target.component, low);
      if (search_step(bin, target.component) == target.step) return 1'b1;
      bin_scc[bin] = random_below($urandom_range(30, 39));
      bin_sdd[bin] = random_below($urandom_range(30, 39));
    end
    return 1'b0;
  endfunction

  function automatic void add_edge(bit component, bit sign, int exponent, int mant, bit decides);
    hds_dpd_edge_t target;
    target.component = component;
    target.step      = pass_number(sign, exponent, mant);
    target.decides   = decides;
    edge_list.push_back(target);
  endfunction

  // A mantissa that some delta x KS gives. Products of a delta mantissa below
  // 2^35 / KS skip about one result in five, and no sums reach those.
  function automatic int step_mantissa();
    longint product = longint'($urandom_range(MantTop, MantMax)) * StepMant;
    return int'((product >= (longint'(1) << 35)) ? product >> 18 : product >> 17);
  endfunction

  function automatic void list_edges();
    edge_list.delete();
    for (int component = 0; component < 2; component++) begin
      for (int sign = 0; sign < 2; sign++) begin
        add_edge(1'(component), 1'(sign), SaturateExp, MantTop, 1'b1);
        add_edge(1'(component), 1'(sign), SaturateExp, MantTop + 1, 1'b1);
        add_edge(1'(component), 1'(sign), SaturateExp, MantTop + $urandom_range(2, 15), 1'b1);
        add_edge(1'(component), 1'(sign), SaturateExp - 1, MantMax, 1'b0);
        add_edge(1'(component), 1'(sign), -2, MantMax, 1'b0);
        add_edge(1'(component), 1'(sign), 16, MantTop + 1, 1'b0);
      end
      add_edge(1'(component), 1'(component), SaturateExp, MantTop + $urandom_range(16, 4095), 1'b1);
      add_edge(1'(component), 1'(!component), SaturateExp, MantMax, 1'b0);
      add_edge(1'(component), 1'(component), SaturateExp + 1, step_mantissa(), 1'b0);
      add_edge(1'(component), 1'(!component), SaturateExp + 2, MantTop, 1'b0);
      add_edge(1'(component), 1'(component), -1, MantTop, 1'b0);
      add_edge(1'(component), 1'(!component), -1, MantMax, 1'b0);
      add_edge(1'(component), 1'(component), 16, MantMax, 1'b0);
      add_edge(1'(component), 1'(!component), 17, MantTop, 1'b0);
      add_edge(1'(component), 1'(component), 17, MantMax, 1'b0);
    end
  endfunction

  // Block sums of an accepted block, with E near 2^ref_exponent, into the
  // bench and both models. Returns a QMIN well below the block's quality.
  task automatic place_block(int ref_exponent, output int qmin);
    real share;
    real magnitude;
    int  quality;
    sum_ref_power = (longint'(1) << ref_exponent) + random_below(ref_exponent);
    sum_fb_power = (longint'(1) << 38) + random_below(39);
    magnitude = $sqrt((0.8 + 0.19 * $urandom_range(0, 1000) / 1000.0) * real'(sum_ref_power) *
                      real'(sum_fb_power));
    share = $urandom_range(0, 1000) / 1000.0;
    sum_corr_re = longint'(magnitude * share);
    sum_corr_im = longint'(magnitude * $sqrt(1.0 - share * share));
    if ($urandom_range(0, 1)) sum_corr_re = -sum_corr_re;
    if ($urandom_range(0, 1)) sum_corr_im = -sum_corr_im;
    hds_dpd_model_block(model);
    hds_dpd_model_set_block_sums(model, sum_corr_re, sum_corr_im, sum_ref_power, sum_fb_power);
    hds_dpd_model_set_block_sums(search, sum_corr_re, sum_corr_im, sum_ref_power, sum_fb_power);
    if (hds_dpd_model_decide(search, 0, quality) != 0) fail("placed block refused");
    qmin = $urandom_range(0, quality * 3 / 4);
  endtask

  function automatic void place_bins();
    for (int b = 0; b < Entries; b++) begin
      hds_dpd_model_set_bin_sums(model, b, bin_rc[b], bin_rd[b], bin_scc[b], bin_sdd[b],
                                 bin_count[b]);
      hds_dpd_model_set_bin_sums(search, b, bin_rc[b], bin_rd[b], bin_scc[b], bin_sdd[b],
                                 bin_count[b]);
    end
  endfunction

  // Entries c2 and d2, which must have the same parity
  function automatic void set_entries(int bin, longint common, longint differ);
    edge_table1[bin] = int'((common + differ) >>> 1);
    edge_table2[bin] = int'((common - differ) >>> 1);
  endfunction

  function automatic longint small_differ(longint common);
    longint differ = $signed($urandom_range(0, 400)) - 200;
    return ((common + differ) % 2 != 0) ? differ + 1 : differ;
  endfunction

  function automatic void clear_bin(int bin);
    bin_rc[bin]    = 0;
    bin_rd[bin]    = 0;
    bin_scc[bin]   = 0;
    bin_sdd[bin]   = 0;
    bin_count[bin] = 0;
  endfunction

  task automatic measuring_block();
    int qmin;
    place_block(44, qmin);
    for (int b = 0; b < Entries; b++) clear_bin(b);
    place_bins();
    regs_adapt_settings.swap_on_strobe = 1'b0;
    strobe_mode = 1'b0;
    run_block_sums(0, qmin);
  endtask

  // lambda * 2^m near 2^44 puts every target from X = -2 to X = 28 within the
  // range of Rc and Rd, with at least 18 bits of Rc at the low end
  task automatic edge_block(int limit);
    int     step_exp;
    int     kappa_exp;
    int     qmin;
    int     order         [Entries];
    int     pick;
    int     swap;
    int     b;
    int     sign;
    longint limit_value;
    longint common;
    longint differ;
    int     passes_before;
    string  target;

    step_exp = $urandom_range(0, 7);
    kappa_exp = $urandom_range(0, (step_exp + 1 > 7) ? 7 : step_exp + 1);
    regs_adapt_settings.step_exp = StepExpWidth'(step_exp);
    regs_adapt_settings.kappa_exp = KappaExpWidth'(kappa_exp);
    regs_adapt_settings.eta_exp = EtaExpWidth'($urandom_range(8, 15));
    regs_adapt_settings.limit = LimitWidth'(limit);
    regs_adapt_settings.swap_on_strobe = 1'($urandom_range(0, 1));
    strobe_mode = regs_adapt_settings.swap_on_strobe;
    regs_adapt_scalars.a1 = AmpWidth'($urandom_range(16'h3000, 16'h5000));
    regs_adapt_scalars.a2 = AmpWidth'(int'(regs_adapt_scalars.a1) + $urandom_range(0, 8192) - 4096);
    limit_value = longint'(512) * limit;
    place_block(50 - step_exp + kappa_exp, qmin);
    $display("edge block: m %0d, k_kappa %0d, k_eta %0d, limit %0d, E %0d", step_exp, kappa_exp,
             regs_adapt_settings.eta_exp, limit, sum_ref_power);

    // Bins in random order: edges, limits, then free bins
    list_edges();
    for (int n = 0; n < Entries; n++) order[n] = n;
    for (int n = Entries - 1; n > 0; n--) begin
      pick = $urandom_range(0, n);
      swap = order[n];
      order[n] = order[pick];
      order[pick] = swap;
    end
    for (int n = 0; n < Entries; n++) begin
      b = order[n];
      bin_role[b] = RoleFree;
      bin_rc[b] = random_signed(40);
      bin_rd[b] = random_signed(40);
      bin_scc[b] = random_below(44);
      bin_sdd[b] = random_below(44);
      bin_count[b] = $urandom_range(0, 1000);
      edge_table1[b] = $urandom_range(0, 1 << 21) - (1 << 20);
      edge_table2[b] = $urandom_range(0, 1 << 21) - (1 << 20);
      if ($urandom_range(0, 3) == 0) clear_bin(b);
      if (n < edge_list.size()) begin
        bin_role[b] = RoleEdge;
        bin_edge[b] = edge_list[n];
        bin_rc[b] = random_signed(24);
        bin_rd[b] = random_signed(24);
        bin_scc[b] = random_below(30);
        bin_sdd[b] = random_below(30);
        bin_count[b] = $urandom_range(1, 3);
        // Small entries keep the ridge term below Rc at the low edges
        if (int'(edge_list[n].step.exp) < SaturateExp - 1) begin
          edge_table1[b] = $urandom_range(0, 2048) - 1024;
          edge_table2[b] = $urandom_range(0, 2048) - 1024;
        end
      end else if (n < edge_list.size() + LimitBins) begin
        // Zero powers and count make the steps independent of the entries
        bin_role[b] = hds_dpd_bin_role_e'(int'(RoleLimitC) + n - edge_list.size());
        limit_sign[b] = $urandom_range(0, 1) ? 1 : -1;
        clear_bin(b);
        edge_table1[b] = 0;
        edge_table2[b] = 0;
      end
    end
    place_bins();

    // Edges
    for (b = 0; b < Entries; b++) begin
      if (bin_role[b] == RoleEdge && !place_edge(b, bin_edge[b])) begin
        target = pass_text(bin_edge[b].step);
        fail($sformatf("bin %0d: no sums give the step %s", b, target));
      end
    end

    // Limits met exactly, by a step from inside or by an idle entry
    for (b = 0; b < Entries; b++) begin
      sign = limit_sign[b];
      case (bin_role[b])
        RoleLimitC: begin
          bin_rc[b] = -sign * (random_below(40) | (longint'(1) << 30));
          common = sign * limit_value + pass_int(search_step(b, 1'b0));
          set_entries(b, common, small_differ(common));
        end
        RoleLimitD: begin
          bin_rd[b] = -sign * (random_below(40) | (longint'(1) << 30));
          differ = sign * limit_value + pass_int(search_step(b, 1'b1));
          common = small_differ(differ);
          set_entries(b, common, differ);
        end
        RoleLimitIdle: begin
          common = sign * limit_value;
          set_entries(b, common, small_differ(common));
        end
        default: ;
      endcase
    end
    place_bins();
    for (b = 0; b < Entries; b++) begin
      regs_apply_table1[regs_adapt_ctrl.ptr][b] = EntryWidth'(edge_table1[b]);
      regs_apply_table2[regs_adapt_ctrl.ptr][b] = EntryWidth'(edge_table2[b]);
    end

    passes_before = passes_checked;
    run_block_sums(0, qmin);
    if (passes_checked != passes_before + 1) begin
      fail("no pass checked on the edge block");
      return;
    end
    check_edges(limit_value);
  endtask

  // Every target from the steps of the pass just run, and the model's
  // entries and clamp count from int() of those steps
  task automatic check_edges(longint limit_value);
    hds_dpd_float_t c_step, d_step, own_step;
    longint common, differ, common_new, differ_new, own, other_new, low_bits;
    longint step_c, step_d;
    int    entry1;
    int    entry2;
    bit    bin_clamped;
    int    clamped;
    int    placed;
    int    saturated;
    int    limits;
    string steps;

    clamped   = 0;
    placed    = 0;
    saturated = 0;
    limits    = 0;
    for (int b = 0; b < Entries; b++) begin
      read_steps(model, b, c_step, d_step);
      common = longint'(edge_table1[b]) + edge_table2[b];
      differ = longint'(edge_table1[b]) - edge_table2[b];
      step_c = pass_int(c_step);
      step_d = pass_int(d_step);
      common_new = common - step_c;
      differ_new = differ - step_d;
      bin_clamped = common_new > limit_value || common_new < -limit_value ||
          differ_new > limit_value || differ_new < -limit_value;
      if (bin_clamped) clamped++;
      if (common_new > limit_value) common_new = limit_value;
      if (common_new < -limit_value) common_new = -limit_value;
      if (differ_new > limit_value) differ_new = limit_value;
      if (differ_new < -limit_value) differ_new = -limit_value;
      entry1 = int'(hds_dpd_entry_t'((common_new + differ_new) >>> 1));
      entry2 = int'(hds_dpd_entry_t'((common_new - differ_new) >>> 1));
      if (entry1 != model_table1[b] || entry2 != model_table2[b]) begin
        steps = {pass_text(c_step), " and ", pass_text(d_step)};
        fail($sformatf(
             "bin %0d: entries %0d %0d from the steps %s, model %0d %0d",
             b,
             entry1,
             entry2,
             steps,
             model_table1[b],
             model_table2[b]
             ));
      end

      case (bin_role[b])
        RoleEdge: begin
          own_step = bin_edge[b].component ? d_step : c_step;
          if (own_step != bin_edge[b].step) begin
            steps = {pass_text(own_step), ", target ", pass_text(bin_edge[b].step)};
            fail($sformatf("bin %0d: step %s", b, steps));
          end else begin
            placed++;
          end
          // The step's bits below 2^26 alone would leave the bin inside
          if (bin_edge[b].decides) begin
            own       = bin_edge[b].component ? differ : common;
            other_new = bin_edge[b].component ? common - step_c : differ - step_d;
            low_bits  = (longint'(own_step.mant) << (int'(own_step.exp) - 17)) & StepMax;
            if (!bin_clamped || other_new > limit_value || other_new < -limit_value ||
                (own < 0 ? -own : own) + low_bits > limit_value) begin
              fail($sformatf("bin %0d: clamp not decided by the saturated step", b));
            end else begin
              saturated++;
            end
          end
        end
        RoleLimitC, RoleLimitD: begin
          own       = (bin_role[b] == RoleLimitC) ? common - step_c : differ - step_d;
          other_new = (bin_role[b] == RoleLimitC) ? differ - step_d : common - step_c;
          if (own != limit_sign[b] * limit_value || (step_c == 0 && step_d == 0) ||
              other_new > limit_value || other_new < -limit_value) begin
            steps = $sformatf("c2 %0d - %0d, d2 %0d - %0d", common, step_c, differ, step_d);
            fail($sformatf("bin %0d: %s off the limit", b, steps));
          end else begin
            limits++;
          end
        end
        RoleLimitIdle: begin
          if (common != limit_sign[b] * limit_value || step_c != 0 || step_d != 0 ||
              differ > limit_value || differ < -limit_value) begin
            fail($sformatf("bin %0d: c2 %0d, d2 %0d off the limit", b, common, differ));
          end else begin
            limits++;
          end
        end
        default: ;
      endcase
    end
    if (clamped != model_clamped) begin
      fail($sformatf("%0d bins clamped from the steps, model %0d", clamped, model_clamped));
    end
    $display("edges %0d of %0d, clamps by saturation %0d, limits met %0d, bins clamped %0d",
             placed, edge_list.size(), saturated, limits, clamped);
  endtask

  task automatic test_step_edge(int blocks);
    search = hds_dpd_model_new();
    measuring_block();
    if (measuring) begin
      fail("measuring block refused");
      return;
    end
    for (int n = 0; n < blocks; n++) begin
      edge_block((n == 0) ? 32767 : $urandom_range(16384, 32766));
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
      "random": test_random(40, 1'b0, 1'b0);
      "restart": test_random(40, 1'b1, 1'b0);
      "strobe": test_random(20, 1'b0, 1'b1);
      "step_edge": test_step_edge(2);
      default: fail($sformatf("unknown test %s", test));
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
