// ============================================================================
// hds_arg_root.sv : non-restoring square root, one bit per stage
// ============================================================================

module hds_arg_root #(
    parameter int unsigned RootWidth = 20
) (
    input  logic                   clk,
    input  logic [2*RootWidth-1:0] radicand,
    output logic [  RootWidth-1:0] root
);

  localparam int unsigned RadicandWidth = 2 * RootWidth;
  localparam int unsigned RemainderWidth = RootWidth + 2;
  localparam int unsigned PairWidth = 2;
  localparam int unsigned UpperWidth = RemainderWidth - PairWidth;

  typedef logic [RemainderWidth-1:0] remainder_t;
  typedef logic [UpperWidth-1:0] upper_t;

  localparam logic [PairWidth:0] PairOffset = 3;

  remainder_t                     remainder_s[1:RootWidth-1];
  logic       [RadicandWidth-1:0] radicand_s [1:RootWidth-1];
  logic       [    RootWidth-1:0] root_s     [  1:RootWidth];

  for (genvar stage = 1; stage <= RootWidth; stage++) begin : g_stage
    remainder_t                     remainder_in;
    logic       [RadicandWidth-1:0] radicand_in;
    logic       [    RootWidth-1:0] root_in;
    logic       [    PairWidth-1:0] pair;
    logic                           negative;
    logic       [      PairWidth:0] pair_sum;
    upper_t                         operand;
    upper_t                         upper_next;
    remainder_t                     remainder_next;

    if (stage == 1) begin : g_first
      assign remainder_in = '0;
      assign radicand_in  = radicand;
      assign root_in      = '0;
    end else begin : g_next
      assign remainder_in = remainder_s[stage-1];
      assign radicand_in  = radicand_s[stage-1];
      assign root_in      = root_s[stage-1];
    end

    // Add 4q + 3 after a negative remainder, subtract 4q + 1 otherwise.
    // Both leave pair + 3 in the two low bits, so only the upper bits form a
    // carry chain, of RootWidth bits with the sign at its top.
    assign negative = remainder_in[RemainderWidth-1];
    assign pair = PairWidth'(radicand_in >> (RadicandWidth - PairWidth));
    assign pair_sum = {1'b0, pair} + PairOffset;
    assign operand = negative ? upper_t'(root_in) : ~upper_t'(root_in);
    assign upper_next = remainder_in[UpperWidth-1:0] + operand + upper_t'(pair_sum[PairWidth]);
    assign remainder_next = {upper_next, pair_sum[PairWidth-1:0]};

    always_ff @(posedge clk) begin
      root_s[stage] <= RootWidth'({root_in, !remainder_next[RemainderWidth-1]});
    end

    // The last stage keeps only its root bit.
    if (stage < RootWidth) begin : g_carry
      always_ff @(posedge clk) begin
        remainder_s[stage] <= remainder_next;
        radicand_s[stage]  <= radicand_in << 2;
      end
    end
  end

  assign root = root_s[RootWidth];

endmodule
