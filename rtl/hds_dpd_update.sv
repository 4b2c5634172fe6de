// ============================================================================
// hds_dpd_update.sv : adaptation state, block decision and table pass
// ============================================================================

module hds_dpd_update
  import hds_dpd_pkg::*;
  import hds_dpd_update_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  hds_dpd_regs_ctrl_t            regs_adapt_ctrl,
    // The delay, the block length and the offsets are read by the capture unit
    /* verilator lint_off UNUSEDSIGNAL */
    input  hds_dpd_settings_t             regs_adapt_settings,
    input  hds_dpd_scalars_t              regs_adapt_scalars,
    /* verilator lint_on UNUSEDSIGNAL */
    input  hds_dpd_table_t          [1:0] regs_apply_table1,
    input  hds_dpd_table_t          [1:0] regs_apply_table2,
    input  hds_dpd_capture_status_t       capture_update_status,
    input  hds_dpd_bin_t                  accum_update_bin,
    output hds_dpd_capture_ctrl_t         update_capture_ctrl,
    output hds_dpd_bin_read_t             update_accum_read,
    output hds_dpd_update_regs_t          update_regs_req
);

  localparam int unsigned EdgeWidth = 9;
  localparam logic [EdgeWidth-1:0] FullEdge = EdgeWidth'(FullLag + 2);  // edge after the sample
  localparam logic [EdgeWidth-1:0] SettleEdge = EdgeWidth'(SettleEdges);
  localparam logic [EdgeWidth-1:0] DecideEdge = EdgeWidth'(DecisionEdges);
  localparam logic [QualityWidth-1:0] QualityMax = '1;

  // ==========================================================================
  // Adaptation state
  // ==========================================================================
  hds_dpd_state_e                      state_q;
  logic                                measuring_q;  // the block under test measures
  logic           [     EdgeWidth-1:0] edge_q;  // edge that ends this cycle, from n_L
  logic                                busy_q;
  logic                                finish_q;  // swap or arm cycle
  logic                                block_start_q;
  logic                                pass_start_q;
  hds_dpd_gain_t                       gain_q;
  logic                                flush;
  logic                                full;
  logic                                decide_cycle;
  logic                                refused;
  logic                                energy_fail_q;
  logic                                quality_fail;
  logic           [  QualityWidth-1:0] quality_q;
  logic           [ThresholdWidth-1:0] threshold_q;
  hds_dpd_gain_t                       gain_next_q;
  logic                                pass_finished;

  assign flush = !regs_adapt_ctrl.active || regs_adapt_ctrl.restart;
  assign full = capture_update_status.full && (state_q == StateMeasure || state_q == StateCollect);
  assign decide_cycle = state_q == StateDecide && edge_q == DecideEdge;
  assign quality_fail = ThresholdWidth'(regs_adapt_settings.qmin) >= threshold_q;
  assign refused = energy_fail_q || quality_fail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= StateOff;
      measuring_q   <= 1'b0;
      edge_q        <= '0;
      busy_q        <= 1'b0;
      finish_q      <= 1'b0;
      block_start_q <= 1'b0;
      pass_start_q  <= 1'b0;
      gain_q        <= '0;
    end else begin
      block_start_q <= 1'b0;
      pass_start_q  <= 1'b0;
      finish_q      <= 1'b0;
      if (state_q == StateDecide) begin
        edge_q <= edge_q + 1'b1;
      end
      if (!regs_adapt_ctrl.active) begin
        state_q <= StateOff;
        busy_q  <= 1'b0;
        gain_q  <= '0;
      end else if (regs_adapt_ctrl.restart) begin
        state_q <= StateMeasure;
        busy_q  <= 1'b0;
        gain_q  <= '0;
      end else begin
        case (state_q)
          StateMeasure, StateCollect: begin
            if (full) begin
              state_q     <= StateDecide;
              measuring_q <= state_q == StateMeasure;
              edge_q      <= FullEdge;
            end
          end
          StateDecide: begin
            if (decide_cycle) begin
              if (refused) begin
                block_start_q <= 1'b1;
                state_q       <= measuring_q ? StateMeasure : StateCollect;
              end else begin
                gain_q <= gain_next_q;
                if (measuring_q) begin
                  block_start_q <= 1'b1;
                  state_q       <= StateCollect;
                end else begin
                  pass_start_q <= 1'b1;
                  busy_q       <= 1'b1;
                  state_q      <= StatePass;
                end
              end
            end
          end
          StatePass: begin
            if (pass_finished) begin
              finish_q <= 1'b1;
            end
            if (finish_q) begin
              busy_q  <= 1'b0;
              state_q <= regs_adapt_settings.swap_on_strobe ? StateWait : StateCollect;
            end
          end
          StateWait: begin
            if (regs_adapt_ctrl.published || regs_adapt_ctrl.discarded) begin
              state_q <= StateCollect;
            end
          end
          StateOff: begin
            state_q <= StateOff;
          end
          default: begin
            state_q <= StateOff;
          end
        endcase
      end
    end
  end

  // ==========================================================================
  // Settings at the decision edge
  // ==========================================================================
  logic        [ StepExpWidth-1:0] step_exp_q;
  logic        [KappaExpWidth-1:0] kappa_exp_q;
  logic        [  EtaExpWidth-1:0] eta_exp_q;
  logic signed [    WordWidth-1:0] limit_q;
  logic signed [    WordWidth-1:0] neg_limit_q;
  logic signed [     LimitWidth:0] neg_limit;

  assign neg_limit = -signed'((LimitWidth + 1)'(regs_adapt_settings.limit));

  always_ff @(posedge clk) begin
    if (decide_cycle) begin
      step_exp_q  <= regs_adapt_settings.step_exp;
      kappa_exp_q <= regs_adapt_settings.kappa_exp;
      eta_exp_q   <= regs_adapt_settings.eta_exp;
      limit_q     <= signed'(WordWidth'({regs_adapt_settings.limit, 9'b0}));
      neg_limit_q <= WordWidth'(signed'({neg_limit, 9'b0}));
    end
  end

  // ==========================================================================
  // Tests and pass
  // ==========================================================================
  logic                                 pass_decided;
  logic           [ ThresholdWidth-1:0] pass_threshold;
  logic           [      WordWidth-1:0] pass_quality;
  hds_dpd_float_t                       pass_gain_re;
  hds_dpd_float_t                       pass_gain_im;
  logic                                 pass_write;
  logic           [     IndexWidth-1:0] pass_bin;
  hds_dpd_entry_t                       pass_table1;
  hds_dpd_entry_t                       pass_table2;
  logic                                 pass_done;
  logic           [ClampCountWidth-1:0] pass_clamped;
  logic                                 tests_start;

  assign tests_start = state_q == StateDecide && edge_q == SettleEdge && !flush;

  hds_dpd_update_pass u_pass (
      .clk                  (clk),
      .rst_n                (rst_n),
      .update_pass_flush    (flush),
      .update_pass_decide   (tests_start),
      .update_pass_start    (pass_start_q),
      .update_pass_sums     (capture_update_status.sums),
      .update_pass_table1   (regs_apply_table1[regs_adapt_ctrl.ptr]),
      .update_pass_table2   (regs_apply_table2[regs_adapt_ctrl.ptr]),
      .update_pass_amp1     (regs_adapt_scalars.a1),
      .update_pass_amp2     (regs_adapt_scalars.a2),
      .update_pass_step_exp (step_exp_q),
      .update_pass_kappa_exp(kappa_exp_q),
      .update_pass_eta_exp  (eta_exp_q),
      .update_pass_limit    (limit_q),
      .update_pass_neg_limit(neg_limit_q),
      .accum_update_bin     (accum_update_bin),
      .update_accum_read    (update_accum_read),
      .pass_update_decided  (pass_decided),
      .pass_update_threshold(pass_threshold),
      .pass_update_quality  (pass_quality),
      .pass_update_gain_re  (pass_gain_re),
      .pass_update_gain_im  (pass_gain_im),
      .pass_update_write    (pass_write),
      .pass_update_bin      (pass_bin),
      .pass_update_table1   (pass_table1),
      .pass_update_table2   (pass_table2),
      .pass_update_done     (pass_done),
      .pass_update_clamped  (pass_clamped),
      .pass_update_finished (pass_finished)
  );

  // ==========================================================================
  // Test results and gain inverse
  // ==========================================================================
  // Energy
  logic energy_fail;

  assign energy_fail = capture_update_status.sums.ref_power == '0 ||
      capture_update_status.sums.fb_power == '0 ||
      (capture_update_status.sums.corr_re == '0 && capture_update_status.sums.corr_im == '0);

  // Alignment, first cycle: the larger exponent and each distance from it.
  // Every difference is formed in parallel and the sign of one selects.
  localparam logic signed [ShiftWidth-1:0] MantTop = ShiftWidth'(MantWidth - 1);
  localparam logic signed [ShiftWidth-1:0] MantPlaces = ShiftWidth'(MantWidth);

  logic                         align_q;
  logic                         align_re_sign_q;
  logic                         align_im_sign_q;
  logic        [ MantWidth-1:0] align_re_mant_q;
  logic        [ MantWidth-1:0] align_im_mant_q;
  logic signed [ShiftWidth-1:0] align_diff;  // X_re - X_im
  logic signed [ShiftWidth-1:0] align_diff_back;  // X_im - X_re
  logic signed [ShiftWidth-1:0] align_shift_re;
  logic signed [ShiftWidth-1:0] align_shift_im;
  logic signed [ShiftWidth-1:0] align_shift_re_q;
  logic signed [ShiftWidth-1:0] align_shift_im_q;
  logic signed [ShiftWidth-1:0] align_gain_shift_q;
  logic                         re_leads;

  assign align_diff = ShiftWidth'(pass_gain_re.exp) - ShiftWidth'(pass_gain_im.exp);
  assign align_diff_back = ShiftWidth'(pass_gain_im.exp) - ShiftWidth'(pass_gain_re.exp);
  assign align_shift_re = MantTop - ShiftWidth'(pass_gain_re.exp);
  assign align_shift_im = MantTop - ShiftWidth'(pass_gain_im.exp);
  assign re_leads = float_zero(
      pass_gain_im.mant
  ) || (!float_zero(
      pass_gain_re.mant
  ) && !align_diff[ShiftWidth-1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_q <= 1'b0;
    end else begin
      align_q <= pass_decided && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (pass_decided) begin
      align_re_sign_q <= pass_gain_re.sign;
      align_im_sign_q <= pass_gain_im.sign;
      align_re_mant_q <= pass_gain_re.mant;
      align_im_mant_q <= pass_gain_im.mant;
      align_shift_re_q <= re_leads ? ShiftWidth'(0) : align_diff_back;
      align_shift_im_q <= re_leads ? align_diff : ShiftWidth'(0);
      align_gain_shift_q <= re_leads ? align_shift_re : align_shift_im;
      energy_fail_q <= energy_fail;
      threshold_q <= pass_threshold;
      quality_q          <= (pass_quality[WordWidth-1:QualityWidth] != '0) ? QualityMax :
          pass_quality[QualityWidth-1:0];
    end
  end

  // Alignment, second cycle: mantissas to the larger exponent, shift limited.
  // A negative distance belongs to a zero value only, and gives zero.
  function automatic logic signed [GainWidth-1:0] aligned(logic sign, logic [MantWidth-1:0] mant,
                                                          logic signed [ShiftWidth-1:0] distance);
    logic        [MantWidth-1:0] kept;
    logic signed [GainWidth-1:0] magnitude;
    kept = (distance[ShiftWidth-1] || distance >= MantPlaces) ? '0 : mant >> distance[4:0];
    magnitude = signed'(GainWidth'(kept));
    return sign ? -magnitude : magnitude;
  endfunction

  localparam logic signed [ShiftWidth-1:0] GainShiftMax = ShiftWidth'(47);

  always_ff @(posedge clk) begin
    if (align_q) begin
      gain_next_q.re <= aligned(align_re_sign_q, align_re_mant_q, align_shift_re_q);
      gain_next_q.im <= aligned(!align_im_sign_q, align_im_mant_q, align_shift_im_q);
      if (align_gain_shift_q[ShiftWidth-1]) begin
        gain_next_q.shift <= '0;
      end else if (align_gain_shift_q > GainShiftMax) begin
        gain_next_q.shift <= GainShiftMax[GainShiftWidth-1:0];
      end else begin
        gain_next_q.shift <= align_gain_shift_q[GainShiftWidth-1:0];
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign update_capture_ctrl = '{block_start: block_start_q, gain: gain_q};

  always_comb begin
    update_regs_req = '0;
    update_regs_req.write = pass_write;
    update_regs_req.bin = pass_bin;
    update_regs_req.table1 = pass_table1;
    update_regs_req.table2 = pass_table2;
    update_regs_req.busy = busy_q;
    update_regs_req.swap = finish_q && !regs_adapt_settings.swap_on_strobe && !flush;
    update_regs_req.arm = finish_q && regs_adapt_settings.swap_on_strobe && !flush;
    update_regs_req.decided = decide_cycle && !flush;
    update_regs_req.refused = decide_cycle && !flush && refused;
    update_regs_req.reason   = !(decide_cycle && refused) ? ReasonNone :
        (energy_fail_q ? ReasonEnergy : ReasonQuality);
    update_regs_req.quality = energy_fail_q ? '0 : quality_q;
    update_regs_req.pass_done = pass_done;
    update_regs_req.clamped = pass_clamped;
    update_regs_req.state = state_q;
  end

endmodule
