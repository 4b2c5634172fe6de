// ============================================================================
// hds_asin_checker.sv : assertions bound to hds_asin
// ============================================================================

module hds_asin_checker
  import hds_pkg::*;
#(
    parameter int unsigned Iterations = 18,
    parameter int unsigned AngleWidth = 21,
    parameter int unsigned HalfWidth  = 5 * PathWidth + AngleWidth + 4,
    parameter int unsigned StateWidth = 3 * PathWidth + AngleWidth + 2
) (
    input logic                               clk,
    input logic                               rst_n,
    input hds_arg_asin_t                      arg_asin_slot,
    input hds_branch_bank_t  [           1:0] regs_asin_branch_bank,
    input hds_asin_combine_t                  asin_combine_slot,
    input hds_side_t                          side_s               [1:AsinLatency-1],
    input logic              [ HalfWidth-1:0] cordic1_half         [ 1:Iterations-1],
    input logic              [ HalfWidth-1:0] cordic2_half         [ 1:Iterations-1],
    input logic              [StateWidth-1:0] cordic1_state        [ 1:Iterations-1],
    input logic              [StateWidth-1:0] cordic2_state        [ 1:Iterations-1]
);

  // --------------------------------------------------------------------------
  // Bounds
  // --------------------------------------------------------------------------
  localparam int unsigned Branches = 2;
  localparam int unsigned SettleCycles = AsinLatency;

  // floor(2^20 / sqrt(2))
  localparam logic [ArgWidth-1:0] ArgMax = 20'd741455;

  // 2.75 at weight 2^-17, above the CORDIC gain of 2.712
  localparam logic signed [PathWidth-1:0] VectorMax = 20'sd360448;
  localparam logic signed [PathWidth-1:0] VectorMin = -VectorMax;

  // 1.92 at weight 2^-19, above 741455 * 2^-20 times the gain
  localparam logic [PathWidth-1:0] TargetMax = 20'd1006633;

  typedef logic [PhaseWidth-1:0] phase_t;

  // A slot at a limit is forced, and its arguments are not used.
  logic computed_s[1:AsinLatency-1];

  for (genvar stage = 1; stage < AsinLatency; stage++) begin : g_computed
    assign computed_s[stage] = side_s[stage].live && !side_s[stage].upper && !side_s[stage].lower;
  end

  function automatic logic in_range(logic signed [PathWidth-1:0] value);
    return value <= VectorMax && value >= VectorMin;
  endfunction

  // Layout of the CORDIC stage registers
  typedef logic signed [PathWidth-1:0] vector_t;

  typedef struct packed {
    vector_t              x;
    vector_t              y;
    logic [PathWidth-1:0] target;
    logic [AngleWidth:0]  angle;
    logic                 flip;
  } state_t;

  typedef struct packed {
    vector_t              x_up;
    vector_t              y_up;
    vector_t              x_down;
    vector_t              y_down;
    logic                 up;
    logic                 turn;
    logic [PathWidth-1:0] target;
    logic [AngleWidth:0]  angle;
    logic                 flip;
  } half_t;

  half_t  half_s [Branches][1:Iterations-1];
  state_t state_s[Branches][1:Iterations-1];

  assign half_s[0]  = cordic1_half;
  assign half_s[1]  = cordic2_half;
  assign state_s[0] = cordic1_state;
  assign state_s[1] = cordic2_state;

  // --------------------------------------------------------------------------
  // Reference delay line
  // --------------------------------------------------------------------------
  typedef struct packed {
    hds_side_t             side;
    logic [ThetaWidth-1:0] theta;
    logic                  matched;
  } entry_t;

  entry_t       entry_d;
  entry_t       entry_s      [1:AsinLatency];
  logic         in_computed;
  logic         in_matched;
  logic   [7:0] settle_count;
  logic         settled;

  assign in_computed = arg_asin_slot.side.live && !arg_asin_slot.side.upper &&
      !arg_asin_slot.side.lower;
  assign in_matched = arg_asin_slot.arg[0] == arg_asin_slot.arg[1] &&
      arg_asin_slot.sine_mode[0] == arg_asin_slot.sine_mode[1] &&
      arg_asin_slot.negative[0] == arg_asin_slot.negative[1];

  assign entry_d = '{
          side: arg_asin_slot.side,
          theta: arg_asin_slot.theta,
          matched: in_computed && in_matched
      };

  always_ff @(posedge clk) begin
    entry_s[1] <= entry_d;
    for (int unsigned stage = 2; stage <= AsinLatency; stage++) begin
      entry_s[stage] <= entry_s[stage-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_count <= '0;
    end else if (!settled) begin
      settle_count <= settle_count + 8'd1;
    end
  end

  assign settled = (settle_count >= 8'(SettleCycles));

  // --------------------------------------------------------------------------
  // Argument bound
  // --------------------------------------------------------------------------
  for (genvar k = 0; k < Branches; k++) begin : g_argument
    a_argument_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_computed |-> arg_asin_slot.arg[k] <= ArgMax)
    else begin
      hds_sva_pkg::failed();
      $error("hds_asin: branch %0d argument %0d above 1/sqrt(2)", k + 1, arg_asin_slot.arg[k]);
    end
  end

  // --------------------------------------------------------------------------
  // No CORDIC overflow
  // --------------------------------------------------------------------------

  // Iteration i leaves its first half after stage 2i - 1 and its state after
  // stage 2i, where the next iteration starts.
  for (genvar k = 0; k < Branches; k++) begin : g_range
    for (genvar i = 1; i < Iterations; i++) begin : g_iteration
      a_half_range :
      assert property (@(posedge clk) disable iff (!rst_n) computed_s[2*i-1] |-> in_range(
          half_s[k][i].x_up
      ) && in_range(
          half_s[k][i].y_up
      ) && in_range(
          half_s[k][i].x_down
      ) && in_range(
          half_s[k][i].y_down
      ) && half_s[k][i].target <= TargetMax)
      else begin
        hds_sva_pkg::failed();
        $error("hds_asin: branch %0d out of range in iteration %0d", k + 1, i);
      end

      if (i > 1) begin : g_state
        a_state_range :
        assert property (@(posedge clk) disable iff (!rst_n) computed_s[2*i-2] |-> in_range(
            state_s[k][i].x
        ) && in_range(
            state_s[k][i].y
        ))
        else begin
          hds_sva_pkg::failed();
          $error("hds_asin: branch %0d out of range after iteration %0d", k + 1, i - 1);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Direction
  // --------------------------------------------------------------------------
  // The CORDIC compares on 19 bits. Check it against 4 y < t on 22 bits.
  for (genvar k = 0; k < Branches; k++) begin : g_direction
    for (genvar i = 1; i < Iterations; i++) begin : g_iteration
      logic signed [PathWidth+1:0] y_scaled;
      logic signed [PathWidth+1:0] target_wide;
      logic                        up_expected;
      logic                        up_expected_q;

      assign y_scaled = $signed({state_s[k][i].y, 2'b00});
      assign target_wide = $signed({2'b00, state_s[k][i].target});
      assign up_expected = y_scaled < target_wide && !state_s[k][i].x[PathWidth-1];

      always_ff @(posedge clk) begin
        up_expected_q <= up_expected;
      end

      a_direction :
      assert property (@(posedge clk) disable iff (!rst_n)
          computed_s[2*i-1] |-> half_s[k][i].up == up_expected_q)
      else begin
        hds_sva_pkg::failed();
        $error("hds_asin: branch %0d direction wrong in iteration %0d", k + 1, i);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sideband and latency
  // --------------------------------------------------------------------------
  a_side_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(asin_combine_slot.side))
  else begin
    hds_sva_pkg::failed();
    $error("hds_asin: unknown sideband at the output");
  end

  a_valid_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      asin_combine_slot.side.valid |-> asin_combine_slot.side.live)
  else begin
    hds_sva_pkg::failed();
    $error("hds_asin: valid slot that is not live");
  end

  a_side_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled |-> asin_combine_slot.side == entry_s[AsinLatency].side)
  else begin
    hds_sva_pkg::failed();
    $error("hds_asin: sideband not delayed by %0d cycles", AsinLatency);
  end

  a_theta_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && asin_combine_slot.side.live |->
      asin_combine_slot.theta == entry_s[AsinLatency].theta)
  else begin
    hds_sva_pkg::failed();
    $error("hds_asin: theta not delayed by %0d cycles", AsinLatency);
  end

  // Identical operands must leave as identical angles in the same slot.
  a_branch_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && entry_s[AsinLatency].matched |->
      asin_combine_slot.alpha1 == asin_combine_slot.alpha2)
  else begin
    hds_sva_pkg::failed();
    $error("hds_asin: matched branches left with different angles");
  end

  // --------------------------------------------------------------------------
  // Forced angles
  // --------------------------------------------------------------------------
  logic signed [DiffWidth-1:0] out_diff;
  logic                        out_upper;
  logic                        out_lower;
  phase_t                      lower_alpha1;
  phase_t                      lower_alpha2;

  assign out_diff = regs_asin_branch_bank[asin_combine_slot.side.branch_tag].diff;
  assign out_upper = asin_combine_slot.side.live && asin_combine_slot.side.upper;
  assign out_lower = asin_combine_slot.side.live && !asin_combine_slot.side.upper &&
      asin_combine_slot.side.lower;

  always_comb begin
    if (out_diff == '0) begin
      lower_alpha1 = 16'h4000;
      lower_alpha2 = 16'h4000;
    end else if (out_diff < 0) begin
      lower_alpha1 = 16'h8000;
      lower_alpha2 = 16'h0000;
    end else begin
      lower_alpha1 = 16'h0000;
      lower_alpha2 = 16'h8000;
    end
  end

  a_upper_forced :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_upper |-> asin_combine_slot.alpha1 == '0 && asin_combine_slot.alpha2 == '0)
  else begin
    hds_sva_pkg::failed();
    $error("hds_asin: upper limit angles not forced");
  end

  a_lower_forced :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_lower |-> asin_combine_slot.alpha1 == lower_alpha1 &&
      asin_combine_slot.alpha2 == lower_alpha2)
  else begin
    hds_sva_pkg::failed();
    $error("hds_asin: lower limit angles not forced");
  end

endmodule

bind hds_asin hds_asin_checker u_checker (
    .*,
    .cordic1_half (g_branch[0].u_cordic.half_s),
    .cordic2_half (g_branch[1].u_cordic.half_s),
    .cordic1_state(g_branch[0].u_cordic.state_s),
    .cordic2_state(g_branch[1].u_cordic.state_s)
);
