// ============================================================================
// hds_asin.sv : branch angles from two arcsine CORDICs
// ============================================================================

module hds_asin
  import hds_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  hds_arg_asin_t           arg_asin_slot,
    input  hds_branch_bank_t  [1:0] regs_asin_branch_bank,
    output hds_asin_combine_t       asin_combine_slot
);

  // --------------------------------------------------------------------------
  // Formats and stages
  // --------------------------------------------------------------------------
  localparam int unsigned Branches = 2;
  localparam int unsigned AngleWidth = 21;
  localparam int unsigned RoundShift = AngleWidth - PhaseWidth;
  localparam int unsigned CordicStages = 35;
  localparam int unsigned RoundStage = CordicStages + 1;

  typedef logic [AngleWidth-1:0] angle_t;
  typedef logic [PhaseWidth-1:0] phase_t;

  localparam phase_t PhaseZero = phase_t'(0);
  localparam phase_t PhaseQuarter = phase_t'(1 << (PhaseWidth - 2));
  localparam phase_t PhaseHalf = phase_t'(1 << (PhaseWidth - 1));

  if (RoundStage + 1 != AsinLatency) begin : g_bad_latency
    $error("hds_asin: %0d stages built, AsinLatency is %0d", RoundStage + 1, AsinLatency);
  end

  // --------------------------------------------------------------------------
  // Sideband and theta delay
  // --------------------------------------------------------------------------
  hds_side_t                  side_s [1:RoundStage];
  logic      [ThetaWidth-1:0] theta_s[1:RoundStage];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_s[1] <= '0;
    end else begin
      side_s[1] <= arg_asin_slot.side;
    end
  end

  always_ff @(posedge clk) begin
    theta_s[1] <= arg_asin_slot.theta;
  end

  for (genvar stage = 2; stage <= RoundStage; stage++) begin : g_delay
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        side_s[stage] <= '0;
      end else begin
        side_s[stage] <= side_s[stage-1];
      end
    end

    always_ff @(posedge clk) begin
      theta_s[stage] <= theta_s[stage-1];
    end
  end

  // --------------------------------------------------------------------------
  // Arcsine CORDICs
  // --------------------------------------------------------------------------
  angle_t cordic_asin_angle[Branches];
  phase_t alpha_s          [Branches];

  for (genvar k = 0; k < Branches; k++) begin : g_branch
    phase_t alpha_d;

    hds_asin_cordic #(
        .AngleWidth(AngleWidth)
    ) u_cordic (
        .clk                  (clk),
        .asin_cordic_arg      (arg_asin_slot.arg[k]),
        .asin_cordic_sine_mode(arg_asin_slot.sine_mode[k]),
        .asin_cordic_negative (arg_asin_slot.negative[k]),
        .cordic_asin_angle    (cordic_asin_angle[k])
    );

    // Round to 16-bit turns
    assign alpha_d = cordic_asin_angle[k][AngleWidth-1:RoundShift] +
        phase_t'(cordic_asin_angle[k][RoundShift-1]);

    always_ff @(posedge clk) begin
      alpha_s[k] <= alpha_d;
    end
  end

  // --------------------------------------------------------------------------
  // Forced angles and output register
  // --------------------------------------------------------------------------
  logic signed [ DiffWidth-1:0] bank_diff;
  phase_t                       alpha1_d;
  phase_t                       alpha2_d;
  hds_side_t                    side_q;
  logic        [ThetaWidth-1:0] theta_q;
  phase_t                       alpha1_q;
  phase_t                       alpha2_q;

  assign bank_diff = regs_asin_branch_bank[side_s[RoundStage].branch_tag].diff;

  always_comb begin
    alpha1_d = alpha_s[0];
    alpha2_d = alpha_s[1];
    if (side_s[RoundStage].upper) begin
      alpha1_d = PhaseZero;
      alpha2_d = PhaseZero;
    end else if (side_s[RoundStage].lower) begin
      if (bank_diff == '0) begin
        alpha1_d = PhaseQuarter;
        alpha2_d = PhaseQuarter;
      end else if (bank_diff[DiffWidth-1]) begin
        alpha1_d = PhaseHalf;
        alpha2_d = PhaseZero;
      end else begin
        alpha1_d = PhaseZero;
        alpha2_d = PhaseHalf;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_q <= '0;
    end else begin
      side_q <= side_s[RoundStage];
    end
  end

  always_ff @(posedge clk) begin
    theta_q  <= theta_s[RoundStage];
    alpha1_q <= alpha1_d;
    alpha2_q <= alpha2_d;
  end

  assign asin_combine_slot = '{
          side: side_q,
          theta: theta_q,
          alpha1: alpha1_q,
          alpha2: alpha2_q
      };

endmodule
