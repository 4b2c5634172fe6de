// ============================================================================
// hds_arg_mult.sv : unsigned multiply over two stages
// ============================================================================

module hds_arg_mult #(
    parameter int unsigned AWidth   = 16,
    parameter int unsigned BWidth   = 16,
    parameter int unsigned Drop     = 0,
    parameter int unsigned OutWidth = 32
) (
    input  logic                clk,
    input  logic [  AWidth-1:0] a,
    input  logic [  BWidth-1:0] b,
    output logic [OutWidth-1:0] product
);

  localparam int unsigned LowWidth = BWidth / 2;
  localparam int unsigned HighWidth = BWidth - LowWidth;
  localparam int unsigned LowProductWidth = AWidth + LowWidth;
  localparam int unsigned HighProductWidth = AWidth + HighWidth;
  localparam int unsigned FullWidth = AWidth + BWidth;

  if (Drop + OutWidth > FullWidth) begin : g_bad_width
    $error(
        "hds_arg_mult: bits %0d to %0d lie beyond the %0d-bit product",
        Drop,
        Drop + OutWidth - 1,
        FullWidth
    );
  end

  logic [ LowProductWidth-1:0] low_product_q;
  logic [HighProductWidth-1:0] high_product_q;
  logic [       FullWidth-1:0] full_product;

  // Partial products
  always_ff @(posedge clk) begin
    low_product_q  <= LowProductWidth'(a) * LowProductWidth'(b[LowWidth-1:0]);
    high_product_q <= HighProductWidth'(a) * HighProductWidth'(b[BWidth-1:LowWidth]);
  end

  // Final add
  assign full_product = FullWidth'(low_product_q) + (FullWidth'(high_product_q) << LowWidth);

  if (Drop == 0 && OutWidth == FullWidth) begin : g_whole
    always_ff @(posedge clk) begin
      product <= full_product;
    end
  end else begin : g_part
    always_ff @(posedge clk) begin
      product <= OutWidth'(full_product >> Drop);
    end
  end

endmodule
