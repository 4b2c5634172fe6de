// ============================================================================
// hds_arg_mult.sv : unsigned multiply over two stages
// ============================================================================

module hds_arg_mult #(
    parameter int unsigned AWidth   = 16,
    parameter int unsigned BWidth   = 16,
    parameter int unsigned APieces  = 2,
    parameter int unsigned BPieces  = 2,
    parameter int unsigned Drop     = 0,
    parameter int unsigned OutWidth = 32
) (
    input  logic                clk,
    input  logic [  AWidth-1:0] a,
    input  logic [  BWidth-1:0] b,
    output logic [OutWidth-1:0] product
);

  localparam int unsigned APieceWidth = (AWidth + APieces - 1) / APieces;
  localparam int unsigned BPieceWidth = (BWidth + BPieces - 1) / BPieces;
  localparam int unsigned PartialWidth = APieceWidth + BPieceWidth;
  localparam int unsigned FullWidth = AWidth + BWidth;

  if (Drop + OutWidth > FullWidth) begin : g_bad_width
    $error(
        "hds_arg_mult: bits %0d to %0d lie beyond the %0d-bit product",
        Drop,
        Drop + OutWidth - 1,
        FullWidth
    );
  end

  logic [APieces*APieceWidth-1:0] a_wide;
  logic [BPieces*BPieceWidth-1:0] b_wide;
  logic [       PartialWidth-1:0] partial_q    [APieces][BPieces];
  logic [          FullWidth-1:0] full_product;

  always_comb begin
    a_wide = '0;
    b_wide = '0;
    a_wide[AWidth-1:0] = a;
    b_wide[BWidth-1:0] = b;
  end

  // Partial products of the operand pieces, which keep the carry chain behind
  // each product short
  for (genvar i = 0; i < APieces; i++) begin : g_a_piece
    for (genvar j = 0; j < BPieces; j++) begin : g_b_piece
      always_ff @(posedge clk) begin
        partial_q[i][j] <= PartialWidth'(a_wide[i*APieceWidth+:APieceWidth]) *
            PartialWidth'(b_wide[j*BPieceWidth+:BPieceWidth]);
      end
    end
  end

  // Final add
  always_comb begin
    full_product = '0;
    for (int unsigned i = 0; i < APieces; i++) begin
      for (int unsigned j = 0; j < BPieces; j++) begin
        full_product = full_product +
            (FullWidth'(partial_q[i][j]) << (i * APieceWidth + j * BPieceWidth));
      end
    end
  end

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
