// ============================================================================
// hds_combine.sv : branch phase words, rotators and output register
// ============================================================================

module hds_combine
  import hds_pkg::*;
#(
    parameter bit CARTESIAN = 1'b1
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  hds_asin_combine_t       asin_combine_slot,
    input  hds_branch_bank_t  [1:0] regs_combine_branch_bank,
    output hds_branch_out_t         combine_out_branch
);

  // --------------------------------------------------------------------------
  // Formats and stages
  // --------------------------------------------------------------------------
  localparam int unsigned Branches = 2;
  localparam int unsigned ThetaRound = ThetaWidth - PhaseWidth;
  localparam int unsigned PhaseStages = 2;
  localparam int unsigned RotatorLatency = 19;
  localparam int unsigned BalanceStages = CARTESIAN ? RotatorLatency : 0;
  localparam int unsigned Latency = PhaseStages + BalanceStages + 1;
  localparam int unsigned LastStage = PhaseStages + BalanceStages;

  typedef logic [PhaseWidth-1:0] phase_t;
  typedef logic signed [CartWidth-1:0] cart_t;

  typedef struct packed {
    logic live;
    logic valid;
  } control_t;

  typedef struct packed {
    phase_t phase1;
    phase_t phase2;
  } phases_t;

  localparam cart_t IdleQ = CARTESIAN ? cart_t'(CartAmp) : '0;

  localparam hds_branch_out_t IdleOut = '{
      valid: 1'b0,
      phase1: IdlePhase1,
      phase2: IdlePhase2,
      i1: '0,
      q1: IdleQ,
      i2: '0,
      q2: -IdleQ
  };

  if (Latency != combine_latency(CARTESIAN)) begin : g_bad_latency
    $error(
        "hds_combine: %0d stages built, the package gives %0d", Latency, combine_latency(CARTESIAN)
    );
  end

  // --------------------------------------------------------------------------
  // Stage 1: theta rounding and angle sums
  // --------------------------------------------------------------------------
  logic     branch_tag;
  phase_t   offset1;
  phase_t   offset2;
  control_t control_s  [1:LastStage];
  phases_t  phases_s   [1:LastStage];
  phase_t   theta_s1;
  phase_t   sum1_s1;
  phase_t   sum2_s1;

  assign branch_tag = asin_combine_slot.side.branch_tag;
  assign offset1    = regs_combine_branch_bank[branch_tag].offset1;
  assign offset2    = regs_combine_branch_bank[branch_tag].offset2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_s[1] <= '0;
    end else begin
      control_s[1] <= '{live: asin_combine_slot.side.live, valid: asin_combine_slot.side.valid};
    end
  end

  always_ff @(posedge clk) begin
    theta_s1 <= asin_combine_slot.theta[ThetaWidth-1:ThetaRound] +
        phase_t'(asin_combine_slot.theta[ThetaRound-1]);
    sum1_s1 <= asin_combine_slot.alpha1 + offset1;
    sum2_s1 <= offset2 - asin_combine_slot.alpha2;
  end

  // --------------------------------------------------------------------------
  // Stage 2: phase words
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_s[2] <= '0;
    end else begin
      control_s[2] <= control_s[1];
    end
  end

  always_ff @(posedge clk) begin
    phases_s[2].phase1 <= theta_s1 + sum1_s1;
    phases_s[2].phase2 <= theta_s1 + sum2_s1;
  end

  // --------------------------------------------------------------------------
  // Delay beside the rotators
  // --------------------------------------------------------------------------
  for (genvar stage = PhaseStages + 1; stage <= LastStage; stage++) begin : g_delay
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        control_s[stage] <= '0;
      end else begin
        control_s[stage] <= control_s[stage-1];
      end
    end

    always_ff @(posedge clk) begin
      phases_s[stage] <= phases_s[stage-1];
    end
  end

  // --------------------------------------------------------------------------
  // Rotators
  // --------------------------------------------------------------------------
  cart_t cart_i[Branches];
  cart_t cart_q[Branches];

  if (CARTESIAN) begin : g_rotator
    hds_combine_rotator u_rotator1 (
        .clk                  (clk),
        .combine_rotator_phase(phases_s[PhaseStages].phase1),
        .rotator_combine_i    (cart_i[0]),
        .rotator_combine_q    (cart_q[0])
    );

    hds_combine_rotator u_rotator2 (
        .clk                  (clk),
        .combine_rotator_phase(phases_s[PhaseStages].phase2),
        .rotator_combine_i    (cart_i[1]),
        .rotator_combine_q    (cart_q[1])
    );
  end else begin : g_no_rotator
    for (genvar k = 0; k < Branches; k++) begin : g_zero
      assign cart_i[k] = '0;
      assign cart_q[k] = '0;
    end
  end

  // --------------------------------------------------------------------------
  // Output register
  // --------------------------------------------------------------------------
  hds_branch_out_t out_d;
  hds_branch_out_t out_q;

  always_comb begin
    out_d = IdleOut;
    if (control_s[LastStage].live) begin
      out_d = '{
          valid: control_s[LastStage].valid,
          phase1: phases_s[LastStage].phase1,
          phase2: phases_s[LastStage].phase2,
          i1: cart_i[0],
          q1: cart_q[0],
          i2: cart_i[1],
          q2: cart_q[1]
      };
    end
  end

  // Reset loads the idle pair, so the outputs are defined while rst_n is low.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_q <= IdleOut;
    end else begin
      out_q <= out_d;
    end
  end

  assign combine_out_branch = out_q;

endmodule
