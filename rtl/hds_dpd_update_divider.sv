// ============================================================================
// hds_dpd_update_divider.sv : non-restoring pass number divider
// ============================================================================

module hds_dpd_update_divider
  import hds_dpd_pkg::*;
  import hds_dpd_update_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            pass_divider_flush,
    input  hds_dpd_issue_t  pass_divider_issue,
    output hds_dpd_result_t divider_pass_result,
    output logic            divider_pass_busy
);

  localparam int unsigned QuotientWidth = MantWidth + 1;  // Q in (2^17, 2^19)
  localparam int unsigned RemWidth = MantWidth + 2;  // 2R, signed
  localparam int unsigned CountWidth = 5;
  localparam logic [MantWidth-1:0] MantOnes = '1;
  localparam logic [ThresholdWidth-1:0] ThresholdNever = {1'b1, (ThresholdWidth - 1)'(0)};

  localparam logic signed [ShiftWidth-1:0] DistanceMax = ShiftWidth'(QuotientWidth);
  localparam logic signed [ShiftWidth-1:0] ScaleNever = ShiftWidth'(MantWidth - 1);
  localparam logic signed [ShiftWidth-1:0] MantPlaces = ShiftWidth'(MantWidth);

  // Only the operation, the destination and the pass numbers are read here
  /* verilator lint_off UNUSEDSIGNAL */
  hds_dpd_issue_t issue;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           take;

  assign issue = pass_divider_issue;
  assign take = issue.valid && (issue.op == OpDiv || issue.op == OpThreshold) &&
      !pass_divider_flush;

  // --------------------------------------------------------------------------
  // Set-up
  // --------------------------------------------------------------------------
  // The threshold divides the successor of a, one unit in its last place
  // above it, so the successor's mantissa is renormalized when it carries.
  logic                         threshold;
  logic                         carry_out;
  logic        [ MantWidth-1:0] numerator;
  logic        [ MantWidth-1:0] numerator_next;
  logic signed [  ExpWidth-1:0] exp_diff;
  logic signed [  ExpWidth-1:0] exp_down;
  logic signed [ShiftWidth-1:0] scale_low;
  logic signed [ShiftWidth-1:0] scale_high;

  assign threshold = issue.op == OpThreshold;
  assign carry_out = issue.float_a.mant == MantOnes;
  assign numerator_next = issue.float_a.mant + 1'b1;
  assign exp_diff = issue.float_a.exp - issue.float_b.exp;
  assign exp_down = issue.float_a.exp - issue.float_b.exp - ExpWidth'(1);
  assign scale_low = ShiftWidth'(issue.float_a.exp) - ShiftWidth'(issue.float_b.exp) +
      ShiftWidth'(16);
  assign scale_high = ShiftWidth'(issue.float_a.exp) - ShiftWidth'(issue.float_b.exp) +
      ShiftWidth'(17);

  always_comb begin
    numerator = issue.float_a.mant;
    if (threshold) begin
      numerator = carry_out ? {1'b1, (MantWidth - 1)'(0)} : numerator_next;
    end
  end

  logic                            busy_q;
  logic                            first_q;
  logic        [   CountWidth-1:0] count_q;
  logic                            threshold_q;
  logic        [RegIndexWidth-1:0] dst_q;
  logic                            zero_q;
  logic                            sign_q;
  logic        [    MantWidth-1:0] numerator_q;
  logic        [    MantWidth-1:0] divisor_q;
  logic        [     RemWidth-1:0] neg_divisor_q;
  logic signed [     ExpWidth-1:0] exp_q;
  logic signed [     ExpWidth-1:0] exp_down_q;
  logic signed [   ShiftWidth-1:0] scale_q;  // K
  logic signed [   ShiftWidth-1:0] distance_q;  // 18 - K
  logic        [     RemWidth-1:0] rem_q;
  logic        [QuotientWidth-1:0] quotient_q;
  logic                            last;

  assign last = busy_q && count_q == CountWidth'(QuotientWidth);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q  <= 1'b0;
      first_q <= 1'b0;
      count_q <= '0;
    end else if (pass_divider_flush) begin
      busy_q  <= 1'b0;
      first_q <= 1'b0;
      count_q <= '0;
    end else if (take) begin
      busy_q  <= 1'b1;
      first_q <= 1'b1;
      count_q <= '0;
    end else if (last) begin
      busy_q <= 1'b0;
    end else if (busy_q) begin
      first_q <= 1'b0;
      count_q <= count_q + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // One quotient bit a cycle
  // --------------------------------------------------------------------------
  logic [RemWidth-1:0] operand;
  logic [RemWidth-1:0] rem_next;

  assign operand = first_q ? RemWidth'(numerator_q) : {rem_q[RemWidth-2:0], 1'b0};
  assign rem_next = (first_q || !rem_q[RemWidth-1]) ? operand - RemWidth'(divisor_q) :
      operand + RemWidth'(divisor_q);

  always_ff @(posedge clk) begin
    if (take) begin
      threshold_q   <= threshold;
      dst_q         <= issue.dst;
      zero_q        <= float_zero(issue.float_a.mant);
      sign_q        <= issue.float_a.sign ^ issue.float_b.sign;
      numerator_q   <= numerator;
      divisor_q     <= issue.float_b.mant;
      neg_divisor_q <= -RemWidth'(issue.float_b.mant);
      exp_q         <= exp_diff;
      exp_down_q    <= exp_down;
      scale_q       <= (threshold && carry_out) ? scale_high : scale_low;
      quotient_q    <= '0;
    end else if (busy_q && !last) begin
      rem_q      <= rem_next;
      quotient_q <= {quotient_q[QuotientWidth-2:0], !rem_next[RemWidth-1]};
      if (first_q) begin
        distance_q <= MantPlaces - scale_q;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Result
  // --------------------------------------------------------------------------
  hds_dpd_float_t                      quotient_float;
  logic                                sticky;
  logic           [ThresholdWidth-1:0] kept;
  logic           [ QuotientWidth-1:0] dropped_mask;
  logic                                inexact;
  logic           [ThresholdWidth-1:0] bound;

  always_comb begin
    quotient_float = '0;
    if (!zero_q) begin
      quotient_float.sign = sign_q;
      if (quotient_q[QuotientWidth-1]) begin
        quotient_float.mant = quotient_q[QuotientWidth-1:1];
        quotient_float.exp  = exp_q;
      end else begin
        quotient_float.mant = quotient_q[MantWidth-1:0];
        quotient_float.exp  = exp_down_q;
      end
    end
  end

  // Threshold: ceil(successor * 2^16 / b) from Q = floor(N * 2^18 / D)
  assign sticky = rem_q != '0 && rem_q != neg_divisor_q;

  always_comb begin
    kept = '0;
    dropped_mask = '1;
    if (distance_q < DistanceMax) begin
      kept = ThresholdWidth'(quotient_q >> distance_q[4:0]);
      dropped_mask = ~({QuotientWidth{1'b1}} << distance_q[4:0]);
    end
  end

  assign inexact = sticky || (quotient_q & dropped_mask) != '0;

  always_comb begin
    if (scale_q >= ScaleNever) begin
      bound = ThresholdNever;
    end else begin
      bound = kept + ThresholdWidth'(inexact);
    end
  end

  // Busy also in the cycle that takes an operation, so that a second divide
  // cannot issue into the operand register behind it
  assign divider_pass_busy = busy_q || take;
  assign divider_pass_result = '{
          valid: last && !pass_divider_flush,
          dst: dst_q,
          data: threshold_q ? WordWidth'(bound) : WordWidth'(quotient_float)
      };

endmodule
