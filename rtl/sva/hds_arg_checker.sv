// ============================================================================
// hds_arg_checker.sv : assertions bound to hds_arg
// ============================================================================

module hds_arg_checker
  import hds_pkg::*;
#(
    parameter int unsigned QuotientWidth = 20,
    parameter int unsigned RootWidth     = 20
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input hds_polar_arg_t                       polar_arg_slot,
    input hds_branch_bank_t [              1:0] regs_arg_branch_bank,
    input hds_arg_asin_t                        arg_asin_slot,
    input logic             [   LimitWidth-1:0] upper_distance_s3,
    input logic             [   LimitWidth-1:0] lower_distance_s3,
    input logic             [  2*RootWidth-1:0] radicand_s7,
    input logic             [QuotientWidth-1:0] recip_s20,
    input logic             [    RootWidth-1:0] root_s27
);

  // --------------------------------------------------------------------------
  // Bounds
  // --------------------------------------------------------------------------
  localparam int unsigned Branches = 2;
  localparam int unsigned RecipStage = 20;
  localparam int unsigned RadicandStage = 7;
  localparam int unsigned RootStage = 27;
  localparam int unsigned RootStages = RootStage - RadicandStage;
  localparam int unsigned SettleCycles = ArgLatency + 1;
  localparam logic [ArgWidth-1:0] ArgMax = ArgWidth'(741455);  // floor(2^20 / sqrt(2))
  localparam int unsigned WideWidth = 48;
  localparam int unsigned DividendExp = 35;

  typedef logic [WideWidth-1:0] wide_t;

  localparam wide_t DividendTop = wide_t'(1) << DividendExp;
  localparam logic [MagWidth-1:0] DivisorMin = MagWidth'(32769);  // 2^15 + 1
  localparam logic [2*RootWidth-1:0] RadicandMin = (2 * RootWidth)'(1) << (2 * RootWidth - 2);

  // --------------------------------------------------------------------------
  // Delayed inputs and radicands
  // --------------------------------------------------------------------------
  hds_polar_arg_t                   input_s   [1:ArgLatency];
  logic           [2*RootWidth-1:0] radicand_s[1:RootStages];

  always_ff @(posedge clk) begin
    input_s[1]    <= polar_arg_slot;
    radicand_s[1] <= radicand_s7;
    for (int unsigned stage = 2; stage <= ArgLatency; stage++) begin
      input_s[stage] <= input_s[stage-1];
    end
    for (int unsigned stage = 2; stage <= RootStages; stage++) begin
      radicand_s[stage] <= radicand_s[stage-1];
    end
  end

  // Cycles since reset, so that no check looks back into reset
  logic [7:0] settle_count;
  logic       recip_settled;
  logic       root_settled;
  logic       settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_count <= '0;
    end else if (!settled) begin
      settle_count <= settle_count + 8'd1;
    end
  end

  assign recip_settled = settle_count > 8'(RecipStage);
  assign root_settled  = settle_count > 8'(RootStage);
  assign settled       = settle_count >= 8'(SettleCycles);

  // Output slot's bank copy
  logic signed [ DiffWidth-1:0] out_diff;
  logic        [RecipWidth-1:0] out_recip1;
  logic        [RecipWidth-1:0] out_recip2;
  logic        [ShiftWidth-1:0] out_recip1_shift;
  logic        [ShiftWidth-1:0] out_recip2_shift;
  logic                         at_upper;
  logic                         at_lower;
  logic                         computed;
  logic                         matched;

  assign out_diff = regs_arg_branch_bank[arg_asin_slot.side.branch_tag].diff;
  assign out_recip1 = regs_arg_branch_bank[arg_asin_slot.side.branch_tag].recip1;
  assign out_recip2 = regs_arg_branch_bank[arg_asin_slot.side.branch_tag].recip2;
  assign out_recip1_shift = regs_arg_branch_bank[arg_asin_slot.side.branch_tag].recip1_shift;
  assign out_recip2_shift = regs_arg_branch_bank[arg_asin_slot.side.branch_tag].recip2_shift;
  assign at_upper = arg_asin_slot.side.live && arg_asin_slot.side.upper;
  assign at_lower = arg_asin_slot.side.live && !arg_asin_slot.side.upper &&
      (arg_asin_slot.side.lower || arg_asin_slot.side.zero);
  assign computed = arg_asin_slot.side.live && !arg_asin_slot.side.upper &&
      !arg_asin_slot.side.lower && !arg_asin_slot.side.zero;
  assign matched = out_diff == '0 && out_recip1 == out_recip2 &&
      out_recip1_shift == out_recip2_shift;

  // Operands of the range checks
  logic [MagWidth-1:0] recip_mag;
  logic [2*RootWidth-1:0] root_radicand;
  wide_t recip_low;
  wide_t recip_high;
  wide_t root_low;
  wide_t root_high;
  logic recip_known;
  logic distance_known;
  logic root_known;
  logic side_known;
  logic output_known;

  assign recip_mag      = input_s[RecipStage].mag;
  assign root_radicand  = radicand_s[RootStages];
  assign recip_low      = wide_t'(recip_s20) * wide_t'(recip_mag);
  assign recip_high     = (wide_t'(recip_s20) + wide_t'(1)) * wide_t'(recip_mag);
  assign root_low       = wide_t'(root_s27) * wide_t'(root_s27);
  assign root_high      = (wide_t'(root_s27) + wide_t'(1)) * (wide_t'(root_s27) + wide_t'(1));

  // Data registers are not reset, so a check looks only at known operands.
  assign recip_known    = !$isunknown(recip_mag);
  assign distance_known = !$isunknown({upper_distance_s3, lower_distance_s3});
  assign root_known     = !$isunknown(root_radicand);
  assign side_known     = !$isunknown(input_s[ArgLatency].side);
  assign output_known   = !$isunknown(arg_asin_slot);

  // --------------------------------------------------------------------------
  // Argument bound and known outputs
  // --------------------------------------------------------------------------
  for (genvar k = 0; k < Branches; k++) begin : g_branch
    a_arg_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        arg_asin_slot.side.live |-> arg_asin_slot.arg[k] <= ArgMax)
    else begin
      hds_sva_pkg::failed();
      $error("hds_arg: branch %0d argument above 741455", k + 1);
    end

    c_cosine_mode :
    cover property (@(posedge clk) disable iff (!rst_n)
        computed && !arg_asin_slot.sine_mode[k] && arg_asin_slot.arg[k] != '0);

    c_sine_mode :
    cover property (@(posedge clk) disable iff (!rst_n)
        computed && arg_asin_slot.sine_mode[k] && arg_asin_slot.arg[k] != '0);

    c_negative :
    cover property (@(posedge clk) disable iff (!rst_n) computed && arg_asin_slot.negative[k]);

    c_clamped :
    cover property (@(posedge clk) disable iff (!rst_n) computed && arg_asin_slot.arg[k] == ArgMax);
  end

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) arg_asin_slot.side.live |-> output_known)
  else begin
    hds_sva_pkg::failed();
    $error("hds_arg: unknown field in a live slot");
  end

  // --------------------------------------------------------------------------
  // Divider and square root ranges
  // --------------------------------------------------------------------------
  a_recip_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      recip_settled && recip_known && recip_mag >= DivisorMin |->
      recip_low <= DividendTop && recip_high > DividendTop)
  else begin
    hds_sva_pkg::failed();
    $error("hds_arg: reciprocal is not floor(2^35 / mag)");
  end

  a_radicand_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      distance_known && upper_distance_s3 != '0 && lower_distance_s3 != '0 |->
      ##(RadicandStage - 3) radicand_s7 >= RadicandMin)
  else begin
    hds_sva_pkg::failed();
    $error("hds_arg: radicand below 2^38 for non-zero distances");
  end

  a_root_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      root_settled && root_known |->
      root_low <= wide_t'(root_radicand) && root_high > wide_t'(root_radicand))
  else begin
    hds_sva_pkg::failed();
    $error("hds_arg: root is not floor(sqrt(radicand))");
  end

  // --------------------------------------------------------------------------
  // Sideband, theta and limit slots
  // --------------------------------------------------------------------------
  a_side_through :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && side_known |-> arg_asin_slot.side == input_s[ArgLatency].side)
  else begin
    hds_sva_pkg::failed();
    $error("hds_arg: sideband changed on the way through");
  end

  a_theta_through :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && arg_asin_slot.side.live |-> arg_asin_slot.theta == input_s[ArgLatency].theta)
  else begin
    hds_sva_pkg::failed();
    $error("hds_arg: theta changed on the way through");
  end

  a_upper_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      at_upper |-> arg_asin_slot.arg == '0 && arg_asin_slot.sine_mode == 2'b11 &&
      arg_asin_slot.negative == 2'b00)
  else begin
    hds_sva_pkg::failed();
    $error("hds_arg: upper-limit slot not at angles 0 and 0");
  end

  a_lower_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      at_lower |-> arg_asin_slot.arg == '0 &&
      arg_asin_slot.sine_mode == (out_diff == '0 ? 2'b00 : 2'b11) &&
      arg_asin_slot.negative[0] == out_diff[DiffWidth-1] &&
      arg_asin_slot.negative[1] == (!out_diff[DiffWidth-1] && out_diff != '0))
  else begin
    hds_sva_pkg::failed();
    $error("hds_arg: lower-limit slot not at its limit angles");
  end

  a_matched_branches :
  assert property (@(posedge clk) disable iff (!rst_n)
      computed && matched |-> arg_asin_slot.arg[0] == arg_asin_slot.arg[1] &&
      arg_asin_slot.sine_mode[0] == arg_asin_slot.sine_mode[1] &&
      arg_asin_slot.negative[0] == arg_asin_slot.negative[1])
  else begin
    hds_sva_pkg::failed();
    $error("hds_arg: matched branches left with different fields");
  end

endmodule

bind hds_arg hds_arg_checker u_checker (.*);
