// ============================================================================
// hds_arg_add.sv : two-segment adder with a registered carry
// ============================================================================

module hds_arg_add #(
    parameter int unsigned Width    = 34,
    parameter int unsigned LowWidth = 17
) (
    input  logic             clk,
    input  logic [Width-1:0] a,
    input  logic [Width-1:0] b,
    input  logic             carry_in,
    output logic [Width-1:0] sum
);

  localparam int unsigned HighWidth = Width - LowWidth;
  localparam int unsigned LowSumWidth = LowWidth + 1;

  logic [LowSumWidth-1:0] low_sum;
  logic [   LowWidth-1:0] low_s1;
  logic                   carry_s1;
  logic [  HighWidth-1:0] a_high_s1;
  logic [  HighWidth-1:0] b_high_s1;

  // Low segment
  assign low_sum = LowSumWidth'(a[LowWidth-1:0]) + LowSumWidth'(b[LowWidth-1:0]) +
      LowSumWidth'(carry_in);

  always_ff @(posedge clk) begin
    low_s1    <= low_sum[LowWidth-1:0];
    carry_s1  <= low_sum[LowWidth];
    a_high_s1 <= a[Width-1:LowWidth];
    b_high_s1 <= b[Width-1:LowWidth];
  end

  // High segment
  always_ff @(posedge clk) begin
    sum[LowWidth-1:0]     <= low_s1;
    sum[Width-1:LowWidth] <= a_high_s1 + b_high_s1 + HighWidth'(carry_s1);
  end

endmodule
