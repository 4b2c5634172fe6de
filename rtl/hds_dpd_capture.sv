// ============================================================================
// hds_dpd_capture.sv : feedback pairing, block control and block sums
// ============================================================================

module hds_dpd_capture
  import hds_dpd_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  hds_dpd_record_t                top_capture_record,
    input  logic                           top_capture_fb_valid,
    input  logic                    [31:0] top_capture_fb_data,
    input  hds_dpd_regs_ctrl_t             regs_adapt_ctrl,
    // Only the delay and the block length are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  hds_dpd_settings_t              regs_adapt_settings,
    /* verilator lint_on UNUSEDSIGNAL */
    input  hds_dpd_scalars_t               regs_adapt_scalars,
    input  hds_dpd_capture_ctrl_t          update_capture_ctrl,
    output hds_dpd_accum_feed_t            capture_accum_feed,
    output hds_dpd_capture_status_t        capture_update_status
);

  // --------------------------------------------------------------------------
  // Stages
  // --------------------------------------------------------------------------
  // A stage number is the edge after the beat edge n at which the register
  // loads: the beat at n, the record of edge n - d at n + 2, the count at
  // n + 3, the block terms at n + 28, the bin contribution at n + 30 and the
  // feed register at n + 31.
  localparam int unsigned CountStage = 3;
  localparam int unsigned FullStage = CountStage + 1;
  localparam int unsigned BlockStage = 28;
  localparam int unsigned ContribStage = 30;
  localparam int unsigned CorrTermWidth = 34;
  localparam int unsigned RefTermWidth = 36;
  localparam int unsigned FbTermWidth = 32;

  if (FullStage != FullLag) begin : g_bad_full
    $error("hds_dpd_capture: full pulse at stage %0d, FullLag is %0d", FullStage, FullLag);
  end

  typedef logic [BinCountWidth-1:0] count_t;

  // --------------------------------------------------------------------------
  // Block control
  // --------------------------------------------------------------------------
  // A block opens in the cycle of a restart, publish, discard or block start
  // pulse, and takes the pairs formed from the next edge on. The same edge
  // drops every pair still in flight, which belongs to the block before, and
  // so does every edge while adaptation is stopped.
  logic open_event;
  logic flush;
  logic open_q;
  logic collecting;

  assign open_event = regs_adapt_ctrl.active && (regs_adapt_ctrl.restart ||
      regs_adapt_ctrl.published || regs_adapt_ctrl.discarded || update_capture_ctrl.block_start);
  assign flush = open_event || !regs_adapt_ctrl.active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else if (!regs_adapt_ctrl.active) begin
      open_q <= 1'b0;
    end else if (open_event) begin
      open_q <= 1'b1;
    end
  end

  assign collecting = regs_adapt_ctrl.active && (open_q || open_event);

  // --------------------------------------------------------------------------
  // Beat and record
  // --------------------------------------------------------------------------
  logic                             line_filled;
  logic                             live_s0;
  logic                             ptr_s0;
  logic            [DelayWidth-1:0] delay_s0;
  logic            [          31:0] feedback_s0;
  logic                             live_s1;
  logic                             ptr_s1;
  logic            [          31:0] feedback_s1;
  hds_dpd_record_t                  record_s1;
  logic                             live_s2;
  logic                             ptr_s2;
  logic            [          31:0] feedback_s2;
  hds_dpd_record_t                  record_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_s0 <= 1'b0;
      live_s1 <= 1'b0;
      live_s2 <= 1'b0;
    end else begin
      live_s0 <= top_capture_fb_valid && collecting && line_filled;
      live_s1 <= live_s0 && !flush;
      live_s2 <= live_s1 && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (top_capture_fb_valid) begin
      ptr_s0      <= regs_adapt_ctrl.ptr;
      delay_s0    <= regs_adapt_settings.delay;
      feedback_s0 <= top_capture_fb_data;
    end
  end

  always_ff @(posedge clk) begin
    ptr_s1      <= ptr_s0;
    feedback_s1 <= feedback_s0;
    ptr_s2      <= ptr_s1;
    feedback_s2 <= feedback_s1;
    record_s2   <= record_s1;
  end

  hds_dpd_capture_line u_line (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .top_capture_record    (top_capture_record),
      .capture_line_restart  (regs_adapt_ctrl.restart),
      .capture_line_delay    (regs_adapt_settings.delay),
      .capture_line_read_s0  (live_s0),
      .capture_line_delay_s0 (delay_s0),
      .line_capture_filled   (line_filled),
      .line_capture_record_s1(record_s1)
  );

  // --------------------------------------------------------------------------
  // Pair count
  // --------------------------------------------------------------------------
  // A pair counts when its record is a valid sample of the active copy and
  // the block still lacks pairs. L is taken as the block opens.
  logic   counted;
  logic   last;
  count_t count_q;
  count_t target_q;
  logic   complete_q;
  logic   last_s3;
  logic   full_s4;

  assign counted = live_s2 && record_s2.valid && (record_s2.ptr == ptr_s2) && !complete_q;
  assign last = counted && (count_q == target_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q    <= '0;
      target_q   <= '0;
      complete_q <= 1'b0;
    end else if (open_event) begin
      count_q    <= '0;
      target_q   <= (count_t'(1) << regs_adapt_settings.block_log2) - 1'b1;
      complete_q <= 1'b0;
    end else if (counted) begin
      count_q    <= count_q + 1'b1;
      complete_q <= last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_s3 <= 1'b0;
      full_s4 <= 1'b0;
    end else begin
      last_s3 <= last && !flush;
      full_s4 <= last_s3 && !flush;
    end
  end

  // Counted pairs on their way through the products
  logic [ContribStage:CountStage] counted_s;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counted_s <= '0;
    end else if (flush) begin
      counted_s <= '0;
    end else begin
      counted_s <= {counted_s[ContribStage-1:CountStage], counted};
    end
  end

  // --------------------------------------------------------------------------
  // Products
  // --------------------------------------------------------------------------
  logic        [   IndexWidth-1:0] bin_s30;
  logic signed [    ProjWidth-1:0] rc_s30;
  logic signed [    ProjWidth-1:0] rd_s30;
  logic        [   PowerWidth-1:0] scc_s30;
  logic        [   PowerWidth-1:0] sdd_s30;
  logic signed [CorrTermWidth-1:0] corr_re_s28;
  logic signed [CorrTermWidth-1:0] corr_im_s28;
  logic        [ RefTermWidth-1:0] ref_power_s28;
  logic        [  FbTermWidth-1:0] fb_power_s28;

  hds_dpd_capture_products u_products (
      .clk                           (clk),
      .capture_products_record_s2    (record_s2),
      .capture_products_feedback_s2  (feedback_s2),
      .regs_adapt_scalars            (regs_adapt_scalars),
      .capture_products_gain         (update_capture_ctrl.gain),
      .products_capture_bin_s30      (bin_s30),
      .products_capture_rc_s30       (rc_s30),
      .products_capture_rd_s30       (rd_s30),
      .products_capture_scc_s30      (scc_s30),
      .products_capture_sdd_s30      (sdd_s30),
      .products_capture_corr_re_s28  (corr_re_s28),
      .products_capture_corr_im_s28  (corr_im_s28),
      .products_capture_ref_power_s28(ref_power_s28),
      .products_capture_fb_power_s28 (fb_power_s28)
  );

  // --------------------------------------------------------------------------
  // Feed to the bin sums
  // --------------------------------------------------------------------------
  // The clear loads at the edge that opens the block, ahead of any of its
  // contributions. A cycle without a contribution carries zeros.
  hds_dpd_contrib_t contrib;

  always_comb begin
    contrib = '0;
    if (counted_s[ContribStage]) begin
      contrib = '{
          valid: 1'b1,
          bin: bin_s30,
          rc: rc_s30,
          rd: rd_s30,
          scc: scc_s30,
          sdd: sdd_s30
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_accum_feed <= '0;
    end else begin
      capture_accum_feed.clear   <= open_event;
      capture_accum_feed.contrib <= flush ? '0 : contrib;
    end
  end

  // --------------------------------------------------------------------------
  // Block sums
  // --------------------------------------------------------------------------
  hds_dpd_block_t                 sums;
  logic           [CorrWidth-1:0] corr_re_total;
  logic           [CorrWidth-1:0] corr_im_total;

  assign sums.corr_re = $signed(corr_re_total);
  assign sums.corr_im = $signed(corr_im_total);

  hds_dpd_capture_sum #(
      .Width    (CorrWidth),
      .TermWidth(CorrTermWidth),
      .Signed   (1'b1)
  ) u_corr_re (
      .clk      (clk),
      .rst_n    (rst_n),
      .sum_clear(open_event),
      .sum_add  (counted_s[BlockStage]),
      .sum_term ($unsigned(corr_re_s28)),
      .sum_total(corr_re_total)
  );

  hds_dpd_capture_sum #(
      .Width    (CorrWidth),
      .TermWidth(CorrTermWidth),
      .Signed   (1'b1)
  ) u_corr_im (
      .clk      (clk),
      .rst_n    (rst_n),
      .sum_clear(open_event),
      .sum_add  (counted_s[BlockStage]),
      .sum_term ($unsigned(corr_im_s28)),
      .sum_total(corr_im_total)
  );

  hds_dpd_capture_sum #(
      .Width    (RefPowerWidth),
      .TermWidth(RefTermWidth),
      .Signed   (1'b0)
  ) u_ref_power (
      .clk      (clk),
      .rst_n    (rst_n),
      .sum_clear(open_event),
      .sum_add  (counted_s[BlockStage]),
      .sum_term (ref_power_s28),
      .sum_total(sums.ref_power)
  );

  hds_dpd_capture_sum #(
      .Width    (FbPowerWidth),
      .TermWidth(FbTermWidth),
      .Signed   (1'b0)
  ) u_fb_power (
      .clk      (clk),
      .rst_n    (rst_n),
      .sum_clear(open_event),
      .sum_add  (counted_s[BlockStage]),
      .sum_term (fb_power_s28),
      .sum_total(sums.fb_power)
  );

  assign capture_update_status = '{full: full_s4, sums: sums};

endmodule
