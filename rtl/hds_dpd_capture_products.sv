// ============================================================================
// hds_dpd_capture_products.sv : reference, error and products of each pair
// ============================================================================

module hds_dpd_capture_products
  import hds_dpd_pkg::*;
#(
    localparam int unsigned CorrTermWidth = 34,  // c rails, signed
    localparam int unsigned RefTermWidth  = 36,  // ex, unsigned
    localparam int unsigned FbTermWidth   = 32   // ey, unsigned
) (
    input  logic                                   clk,
    // The valid and pointer bits were used by the count
    /* verilator lint_off UNUSEDSIGNAL */
    input  hds_dpd_record_t                        capture_products_record_s2,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             [2*FeedbackWidth-1:0] capture_products_feedback_s2,
    input  hds_dpd_scalars_t                       regs_adapt_scalars,
    input  hds_dpd_gain_t                          capture_products_gain,
    output logic             [     IndexWidth-1:0] products_capture_bin_s30,
    output logic signed      [      ProjWidth-1:0] products_capture_rc_s30,
    output logic signed      [      ProjWidth-1:0] products_capture_rd_s30,
    output logic             [     PowerWidth-1:0] products_capture_scc_s30,
    output logic             [     PowerWidth-1:0] products_capture_sdd_s30,
    output logic signed      [  CorrTermWidth-1:0] products_capture_corr_re_s28,
    output logic signed      [  CorrTermWidth-1:0] products_capture_corr_im_s28,
    output logic             [   RefTermWidth-1:0] products_capture_ref_power_s28,
    output logic             [    FbTermWidth-1:0] products_capture_fb_power_s28
);

  // --------------------------------------------------------------------------
  // Stages and formats
  // --------------------------------------------------------------------------
  // A stage number is the edge after the pair's beat edge at which the
  // register loads. Each product takes three stages from its operands.
  localparam int unsigned RotateStage = 3;
  localparam int unsigned UnitStage = RotateStage + RotatorLatency;
  localparam int unsigned DotLatency = 3;
  localparam int unsigned RefStage = UnitStage + DotLatency;
  localparam int unsigned GainStage = RefStage - DotLatency - 1;
  localparam int unsigned ErrorStage = RefStage + 2;
  localparam int unsigned ContribStage = ErrorStage + DotLatency;
  localparam int unsigned BinStage = RotateStage + 1;

  localparam int unsigned AmpSignedWidth = AmpWidth + 1;
  localparam int unsigned RoundShift = 14;
  localparam int unsigned RefFullWidth = 32;
  localparam int unsigned BranchFullWidth = 31;
  localparam int unsigned GainFullWidth = 36;
  localparam int unsigned PowerFullWidth = PowerWidth + 1;
  localparam int unsigned CorrFullWidth = CorrTermWidth;
  localparam int unsigned RefPowerFullWidth = RefTermWidth + 1;
  localparam int unsigned FbPowerFullWidth = FbTermWidth + 1;
  localparam int unsigned ClampWidth = ErrorWidth + 2;
  localparam int unsigned DiffWidth = ErrorWidth + 3;
  localparam int unsigned ShiftZero = GainFullWidth - 1;

  localparam logic [RoundShift-1:0] RoundBias = {1'b1, {(RoundShift - 1) {1'b0}}};
  localparam logic signed [ErrorWidth-1:0] ErrorMax = $signed({1'b0, {(ErrorWidth - 1) {1'b1}}});
  localparam logic signed [ErrorWidth-1:0] ErrorMin = $signed({1'b1, {(ErrorWidth - 1) {1'b0}}});
  localparam logic signed [ClampWidth-1:0] ClampMax = $signed({1'b0, {(ClampWidth - 1) {1'b1}}});
  localparam logic signed [ClampWidth-1:0] ClampMin = $signed({1'b1, {(ClampWidth - 1) {1'b0}}});

  typedef logic signed [CartWidth-1:0] cart_t;
  typedef logic signed [FeedbackWidth-1:0] feedback_t;
  typedef logic signed [RefWidth-1:0] ref_t;
  typedef logic signed [BranchWidth-1:0] branch_t;
  typedef logic signed [SensWidth-1:0] sens_t;
  typedef logic signed [ErrorWidth-1:0] error_t;

  typedef struct packed {
    feedback_t q;
    feedback_t i;
  } feedback_pair_t;

  // --------------------------------------------------------------------------
  // Phases into the rotators
  // --------------------------------------------------------------------------
  logic [PhaseWidth-1:0] reference1_s3;
  logic [PhaseWidth-1:0] reference2_s3;
  logic [PhaseWidth-1:0] sent1_s3;
  logic [PhaseWidth-1:0] sent2_s3;
  logic [PhaseWidth-1:0] outphasing_s3;

  always_ff @(posedge clk) begin
    reference1_s3 <= capture_products_record_s2.phase1 - regs_adapt_scalars.o1;
    reference2_s3 <= capture_products_record_s2.phase2 - regs_adapt_scalars.o2;
    sent1_s3      <= capture_products_record_s2.corrected1;
    sent2_s3      <= capture_products_record_s2.corrected2;
    outphasing_s3 <= capture_products_record_s2.phase1 - capture_products_record_s2.phase2;
  end

  // Unit vectors u1, u2, v1 and v2
  cart_t unit_i_s22[4];
  cart_t unit_q_s22[4];
  logic [PhaseWidth-1:0] unit_phase_s3[4];

  assign unit_phase_s3[0] = reference1_s3;
  assign unit_phase_s3[1] = reference2_s3;
  assign unit_phase_s3[2] = sent1_s3;
  assign unit_phase_s3[3] = sent2_s3;

  for (genvar unit = 0; unit < 4; unit++) begin : g_rotator
    hds_combine_rotator u_rotator (
        .clk                  (clk),
        .combine_rotator_phase(unit_phase_s3[unit]),
        .rotator_combine_i    (unit_i_s22[unit]),
        .rotator_combine_q    (unit_q_s22[unit])
    );
  end

  // --------------------------------------------------------------------------
  // Bin
  // --------------------------------------------------------------------------
  // The nearest entry: the top six bits of the outphasing plus its half-entry
  // bit
  logic [IndexWidth-1:0] bin_s[BinStage:ContribStage];

  always_ff @(posedge clk) begin
    bin_s[BinStage] <= outphasing_s3[PhaseWidth-1-:IndexWidth] +
        IndexWidth'(outphasing_s3[FractionWidth-1]);
    for (int unsigned stage = BinStage + 1; stage <= ContribStage; stage++) begin
      bin_s[stage] <= bin_s[stage-1];
    end
  end

  assign products_capture_bin_s30 = bin_s[ContribStage];

  // --------------------------------------------------------------------------
  // Feedback
  // --------------------------------------------------------------------------
  feedback_pair_t feedback_s[3:RefStage];

  always_ff @(posedge clk) begin
    feedback_s[3] <= capture_products_feedback_s2;
    for (int unsigned stage = 4; stage <= RefStage; stage++) begin
      feedback_s[stage] <= feedback_s[stage-1];
    end
  end

  // --------------------------------------------------------------------------
  // Reference x and sent branches p1, p2
  // --------------------------------------------------------------------------
  logic    [AmpSignedWidth-1:0] amp1;
  logic    [AmpSignedWidth-1:0] amp2;
  ref_t                         ref_i_s25;
  ref_t                         ref_q_s25;
  branch_t                      branch_i_s25[2];
  branch_t                      branch_q_s25[2];

  assign amp1 = {1'b0, regs_adapt_scalars.a1};
  assign amp2 = {1'b0, regs_adapt_scalars.a2};

  hds_dpd_capture_dot #(
      .AWidth   (AmpSignedWidth),
      .BWidth   (CartWidth),
      .Terms    (2),
      .FullWidth(RefFullWidth),
      .Drop     (RoundShift),
      .OutWidth (RefWidth)
  ) u_ref_i (
      .clk       (clk),
      .dot_a     ({amp2, amp1}),
      .dot_b     ({unit_i_s22[1], unit_i_s22[0]}),
      .dot_bias  (RefFullWidth'(RoundBias)),
      .dot_result(ref_i_s25)
  );

  hds_dpd_capture_dot #(
      .AWidth   (AmpSignedWidth),
      .BWidth   (CartWidth),
      .Terms    (2),
      .FullWidth(RefFullWidth),
      .Drop     (RoundShift),
      .OutWidth (RefWidth)
  ) u_ref_q (
      .clk       (clk),
      .dot_a     ({amp2, amp1}),
      .dot_b     ({unit_q_s22[1], unit_q_s22[0]}),
      .dot_bias  (RefFullWidth'(RoundBias)),
      .dot_result(ref_q_s25)
  );

  for (genvar branch = 0; branch < 2; branch++) begin : g_branch
    hds_dpd_capture_dot #(
        .AWidth   (AmpSignedWidth),
        .BWidth   (CartWidth),
        .Terms    (1),
        .FullWidth(BranchFullWidth),
        .Drop     (RoundShift),
        .OutWidth (BranchWidth)
    ) u_branch_i (
        .clk       (clk),
        .dot_a     ((branch == 0) ? amp1 : amp2),
        .dot_b     ($unsigned(unit_i_s22[2+branch])),
        .dot_bias  (BranchFullWidth'(RoundBias)),
        .dot_result(branch_i_s25[branch])
    );

    hds_dpd_capture_dot #(
        .AWidth   (AmpSignedWidth),
        .BWidth   (CartWidth),
        .Terms    (1),
        .FullWidth(BranchFullWidth),
        .Drop     (RoundShift),
        .OutWidth (BranchWidth)
    ) u_branch_q (
        .clk       (clk),
        .dot_a     ((branch == 0) ? amp1 : amp2),
        .dot_b     ($unsigned(unit_q_s22[2+branch])),
        .dot_bias  (BranchFullWidth'(RoundBias)),
        .dot_result(branch_q_s25[branch])
    );
  end

  // --------------------------------------------------------------------------
  // Sensitivities s_c = j(p1 + p2) and s_d = j(p1 - p2)
  // --------------------------------------------------------------------------
  // The I rail of s_c negates a sum. Both complements and the two ones that
  // finish them meet in one three-input add.
  sens_t common_i_s26;
  sens_t common_q_s26;
  sens_t diff_i_s26;
  sens_t diff_q_s26;
  sens_t common_i_s27;
  sens_t common_q_s27;
  sens_t diff_i_s27;
  sens_t diff_q_s27;

  always_ff @(posedge clk) begin
    common_i_s26 <= ~sens_t'(branch_q_s25[0]) + ~sens_t'(branch_q_s25[1]) + sens_t'(2);
    common_q_s26 <= sens_t'(branch_i_s25[0]) + sens_t'(branch_i_s25[1]);
    diff_i_s26   <= sens_t'(branch_q_s25[1]) - sens_t'(branch_q_s25[0]);
    diff_q_s26   <= sens_t'(branch_i_s25[0]) - sens_t'(branch_i_s25[1]);
  end

  always_ff @(posedge clk) begin
    common_i_s27 <= common_i_s26;
    common_q_s27 <= common_q_s26;
    diff_i_s27   <= diff_i_s26;
    diff_q_s27   <= diff_q_s26;
  end

  // --------------------------------------------------------------------------
  // Gain-corrected feedback h y with its rounding bias
  // --------------------------------------------------------------------------
  // rnd_sh adds 2^(sh - 1) in the tree. From sh = 35 on the rounded value is
  // zero for every g, so the shift stage returns zero there.
  hds_dpd_gain_t                      gain_s21;
  logic          [ GainFullWidth-1:0] gain_bias;
  logic          [GainShiftWidth-1:0] shift_s      [GainStage+1:RefStage-1];
  logic signed   [ GainFullWidth-1:0] scaled_i_s24;
  logic signed   [ GainFullWidth-1:0] scaled_q_s24;

  always_ff @(posedge clk) begin
    gain_s21 <= capture_products_gain;
  end

  always_comb begin
    gain_bias = '0;
    if (gain_s21.shift != '0 && gain_s21.shift < GainShiftWidth'(ShiftZero)) begin
      gain_bias[gain_s21.shift-1'b1] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    shift_s[GainStage+1] <= gain_s21.shift;
    for (int unsigned stage = GainStage + 2; stage <= RefStage - 1; stage++) begin
      shift_s[stage] <= shift_s[stage-1];
    end
  end

  hds_dpd_capture_dot #(
      .AWidth   (GainWidth),
      .BWidth   (FeedbackWidth),
      .Terms    (2),
      .Subtract (1'b1),
      .FullWidth(GainFullWidth),
      .Drop     (0),
      .OutWidth (GainFullWidth)
  ) u_scaled_i (
      .clk       (clk),
      .dot_a     ({gain_s21.im, gain_s21.re}),
      .dot_b     ({feedback_s[GainStage].q, feedback_s[GainStage].i}),
      .dot_bias  (gain_bias),
      .dot_result(scaled_i_s24)
  );

  hds_dpd_capture_dot #(
      .AWidth   (GainWidth),
      .BWidth   (FeedbackWidth),
      .Terms    (2),
      .FullWidth(GainFullWidth),
      .Drop     (0),
      .OutWidth (GainFullWidth)
  ) u_scaled_q (
      .clk       (clk),
      .dot_a     ({gain_s21.im, gain_s21.re}),
      .dot_b     ({feedback_s[GainStage].i, feedback_s[GainStage].q}),
      .dot_bias  (gain_bias),
      .dot_result(scaled_q_s24)
  );

  // Shift and clamp to 22 bits. |x| < 2^17, so a clamped value saturates e
  // exactly where the unclamped one does.
  function automatic logic signed [ClampWidth-1:0] shift_clamp(
      logic signed [GainFullWidth-1:0] scaled, logic [GainShiftWidth-1:0] shift);
    logic signed [GainFullWidth-1:0] shifted;
    logic                            fits;
    shifted = scaled >>> shift;
    fits = (shifted[GainFullWidth-1:ClampWidth-1] == '0) ||
        (shifted[GainFullWidth-1:ClampWidth-1] == '1);
    if (shift >= GainShiftWidth'(ShiftZero)) begin
      return '0;
    end else if (fits) begin
      return $signed(shifted[ClampWidth-1:0]);
    end else if (shifted[GainFullWidth-1]) begin
      return ClampMin;
    end
    return ClampMax;
  endfunction

  logic signed [ClampWidth-1:0] rounded_i_s25;
  logic signed [ClampWidth-1:0] rounded_q_s25;

  always_ff @(posedge clk) begin
    rounded_i_s25 <= shift_clamp(scaled_i_s24, shift_s[RefStage-1]);
    rounded_q_s25 <= shift_clamp(scaled_q_s24, shift_s[RefStage-1]);
  end

  // --------------------------------------------------------------------------
  // Error e = sat_20(rnd_sh(h y) - x)
  // --------------------------------------------------------------------------
  // The 23-bit difference is added in a 20-bit low segment and a 3-bit high
  // segment one stage later.
  localparam int unsigned LowWidth = ErrorWidth;
  localparam int unsigned HighWidth = DiffWidth - LowWidth;

  error_t error_i_s27;
  error_t error_q_s27;

  for (genvar rail = 0; rail < 2; rail++) begin : g_error
    logic signed [ClampWidth-1:0] rounded;
    ref_t                         reference;
    logic        [ DiffWidth-1:0] minuend;
    logic        [ DiffWidth-1:0] subtrahend;
    logic        [    LowWidth:0] low_total;
    logic        [  LowWidth-1:0] low_s26;
    logic                         low_carry_s26;
    logic        [ HighWidth-1:0] high_minuend_s26;
    logic        [ HighWidth-1:0] high_subtrahend_s26;
    logic        [ HighWidth-1:0] high;
    logic        [ DiffWidth-1:0] difference;
    error_t                       error_s27;

    assign rounded = (rail == 0) ? rounded_i_s25 : rounded_q_s25;
    assign reference = (rail == 0) ? ref_i_s25 : ref_q_s25;
    assign minuend = $unsigned(DiffWidth'(rounded));
    assign subtrahend = ~$unsigned(DiffWidth'(reference));
    assign low_total = {1'b0, minuend[LowWidth-1:0]} + {1'b0, subtrahend[LowWidth-1:0]} +
        (LowWidth + 1)'(1'b1);

    always_ff @(posedge clk) begin
      low_s26             <= low_total[LowWidth-1:0];
      low_carry_s26       <= low_total[LowWidth];
      high_minuend_s26    <= minuend[DiffWidth-1:LowWidth];
      high_subtrahend_s26 <= subtrahend[DiffWidth-1:LowWidth];
    end

    assign high = high_minuend_s26 + high_subtrahend_s26 + HighWidth'(low_carry_s26);
    assign difference = {high, low_s26};

    always_ff @(posedge clk) begin
      if (difference[DiffWidth-1:ErrorWidth-1] == '0 ||
          difference[DiffWidth-1:ErrorWidth-1] == '1) begin
        error_s27 <= $signed(difference[ErrorWidth-1:0]);
      end else if (difference[DiffWidth-1]) begin
        error_s27 <= ErrorMin;
      end else begin
        error_s27 <= ErrorMax;
      end
    end

    if (rail == 0) begin : g_i
      assign error_i_s27 = error_s27;
    end else begin : g_q
      assign error_q_s27 = error_s27;
    end
  end

  // --------------------------------------------------------------------------
  // Bin contribution
  // --------------------------------------------------------------------------
  // rc = Re(s_c* e), rd = Re(s_d* e), scc = |s_c|^2, sdd = |s_d|^2
  logic signed [PowerWidth-1:0] common_power_s30;
  logic signed [PowerWidth-1:0] diff_power_s30;

  hds_dpd_capture_dot #(
      .AWidth   (ErrorWidth),
      .BWidth   (SensWidth),
      .Terms    (2),
      .FullWidth(ProjWidth),
      .Drop     (0),
      .OutWidth (ProjWidth)
  ) u_common_proj (
      .clk       (clk),
      .dot_a     ({error_q_s27, error_i_s27}),
      .dot_b     ({common_q_s27, common_i_s27}),
      .dot_bias  ('0),
      .dot_result(products_capture_rc_s30)
  );

  hds_dpd_capture_dot #(
      .AWidth   (ErrorWidth),
      .BWidth   (SensWidth),
      .Terms    (2),
      .FullWidth(ProjWidth),
      .Drop     (0),
      .OutWidth (ProjWidth)
  ) u_diff_proj (
      .clk       (clk),
      .dot_a     ({error_q_s27, error_i_s27}),
      .dot_b     ({diff_q_s27, diff_i_s27}),
      .dot_bias  ('0),
      .dot_result(products_capture_rd_s30)
  );

  hds_dpd_capture_dot #(
      .AWidth   (SensWidth),
      .BWidth   (SensWidth),
      .Terms    (2),
      .FullWidth(PowerFullWidth),
      .Drop     (0),
      .OutWidth (PowerWidth)
  ) u_common_power (
      .clk       (clk),
      .dot_a     ({common_q_s27, common_i_s27}),
      .dot_b     ({common_q_s27, common_i_s27}),
      .dot_bias  ('0),
      .dot_result(common_power_s30)
  );

  hds_dpd_capture_dot #(
      .AWidth   (SensWidth),
      .BWidth   (SensWidth),
      .Terms    (2),
      .FullWidth(PowerFullWidth),
      .Drop     (0),
      .OutWidth (PowerWidth)
  ) u_diff_power (
      .clk       (clk),
      .dot_a     ({diff_q_s27, diff_i_s27}),
      .dot_b     ({diff_q_s27, diff_i_s27}),
      .dot_bias  ('0),
      .dot_result(diff_power_s30)
  );

  assign products_capture_scc_s30 = $unsigned(common_power_s30);
  assign products_capture_sdd_s30 = $unsigned(diff_power_s30);

  // --------------------------------------------------------------------------
  // Block terms
  // --------------------------------------------------------------------------
  // c = conj(x) y, ex = |x|^2, ey = |y|^2
  logic signed [RefTermWidth-1:0] ref_power_s28;
  logic signed [ FbTermWidth-1:0] fb_power_s28;

  assign products_capture_ref_power_s28 = $unsigned(ref_power_s28);
  assign products_capture_fb_power_s28  = $unsigned(fb_power_s28);

  hds_dpd_capture_dot #(
      .AWidth   (RefWidth),
      .BWidth   (FeedbackWidth),
      .Terms    (2),
      .FullWidth(CorrFullWidth),
      .Drop     (0),
      .OutWidth (CorrTermWidth)
  ) u_corr_re (
      .clk       (clk),
      .dot_a     ({ref_q_s25, ref_i_s25}),
      .dot_b     ({feedback_s[RefStage].q, feedback_s[RefStage].i}),
      .dot_bias  ('0),
      .dot_result(products_capture_corr_re_s28)
  );

  hds_dpd_capture_dot #(
      .AWidth   (RefWidth),
      .BWidth   (FeedbackWidth),
      .Terms    (2),
      .Subtract (1'b1),
      .FullWidth(CorrFullWidth),
      .Drop     (0),
      .OutWidth (CorrTermWidth)
  ) u_corr_im (
      .clk       (clk),
      .dot_a     ({ref_q_s25, ref_i_s25}),
      .dot_b     ({feedback_s[RefStage].i, feedback_s[RefStage].q}),
      .dot_bias  ('0),
      .dot_result(products_capture_corr_im_s28)
  );

  hds_dpd_capture_dot #(
      .AWidth   (RefWidth),
      .BWidth   (RefWidth),
      .Terms    (2),
      .FullWidth(RefPowerFullWidth),
      .Drop     (0),
      .OutWidth (RefTermWidth)
  ) u_ref_power (
      .clk       (clk),
      .dot_a     ({ref_q_s25, ref_i_s25}),
      .dot_b     ({ref_q_s25, ref_i_s25}),
      .dot_bias  ('0),
      .dot_result(ref_power_s28)
  );

  hds_dpd_capture_dot #(
      .AWidth   (FeedbackWidth),
      .BWidth   (FeedbackWidth),
      .Terms    (2),
      .FullWidth(FbPowerFullWidth),
      .Drop     (0),
      .OutWidth (FbTermWidth)
  ) u_fb_power (
      .clk       (clk),
      .dot_a     ({feedback_s[RefStage].q, feedback_s[RefStage].i}),
      .dot_b     ({feedback_s[RefStage].q, feedback_s[RefStage].i}),
      .dot_bias  ('0),
      .dot_result(fb_power_s28)
  );

endmodule
