// ============================================================================
// hds_arg_divider.sv : non-restoring reciprocal, one bit per stage
// ============================================================================

module hds_arg_divider #(
    parameter int unsigned DivisorWidth   = 18,
    parameter int unsigned RemainderWidth = 20,
    parameter int unsigned QuotientWidth  = 20,
    parameter int unsigned DividendExp    = 15
) (
    input  logic                     clk,
    input  logic [ DivisorWidth-1:0] divisor,
    output logic [QuotientWidth-1:0] quotient
);

  typedef logic [RemainderWidth-1:0] remainder_t;

  localparam remainder_t Dividend = remainder_t'(1) << DividendExp;

  remainder_t                     remainder_s[1:QuotientWidth-1];
  logic       [ DivisorWidth-1:0] divisor_s  [1:QuotientWidth-1];
  logic       [QuotientWidth-1:0] quotient_s [  1:QuotientWidth];

  for (genvar stage = 1; stage <= QuotientWidth; stage++) begin : g_stage
    remainder_t                     remainder_in;
    logic       [ DivisorWidth-1:0] divisor_in;
    logic       [QuotientWidth-1:0] quotient_in;
    logic                           negative;
    remainder_t                     operand;
    remainder_t                     remainder_next;

    if (stage == 1) begin : g_first
      assign remainder_in = Dividend;
      assign divisor_in   = divisor;
      assign quotient_in  = '0;
    end else begin : g_next
      assign remainder_in = remainder_s[stage-1];
      assign divisor_in   = divisor_s[stage-1];
      assign quotient_in  = quotient_s[stage-1];
    end

    // Add the divisor after a negative remainder, subtract it otherwise
    assign negative = remainder_in[RemainderWidth-1];
    assign operand = negative ? remainder_t'(divisor_in) : ~remainder_t'(divisor_in);
    assign remainder_next = (remainder_in << 1) + operand + remainder_t'(!negative);

    always_ff @(posedge clk) begin
      quotient_s[stage] <= QuotientWidth'({quotient_in, !remainder_next[RemainderWidth-1]});
    end

    // The last stage keeps only its quotient bit.
    if (stage < QuotientWidth) begin : g_carry
      always_ff @(posedge clk) begin
        remainder_s[stage] <= remainder_next;
        divisor_s[stage]   <= divisor_in;
      end
    end
  end

  assign quotient = quotient_s[QuotientWidth];

endmodule
