// ============================================================================
// hds_ram_2p.sv : two-port RAM wrapper, one write and one read port
// ============================================================================

module hds_ram_2p #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk,
    input  logic                 write_enable,
    input  logic [AddrWidth-1:0] write_address,
    input  logic [    Width-1:0] write_data,
    input  logic                 read_enable,
    input  logic [AddrWidth-1:0] read_address,
    output logic [    Width-1:0] read_data
);

`ifdef SYNTHESIS

  // Arrays up to this size are built of registers, larger ones of macros
  localparam int unsigned RegisterBits = 4096;

  if (Depth * Width <= RegisterBits) begin : g_registers

    // ------------------------------------------------------------------------
    // Register array
    // ------------------------------------------------------------------------
    logic [Width-1:0] memory [Depth];
    logic [Width-1:0] read_q;

    always_ff @(posedge clk) begin
      if (write_enable) begin
        memory[write_address] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_q <= memory[read_address];
      end
    end

    assign read_data = read_q;

  end else if (Depth == 64) begin : g_macros_64

    // --------------------------------------------------------------------------
    // IHP SG13G2 macros, 64 words of 32 bits side by side
    // --------------------------------------------------------------------------
    localparam int unsigned MacroWidth = 32;
    localparam int unsigned Macros = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned PaddedWidth = Macros * MacroWidth;

    logic [PaddedWidth-1:0] write_padded;
    logic [PaddedWidth-1:0] read_padded;

    assign write_padded = PaddedWidth'(write_data);
    assign read_data    = read_padded[Width-1:0];

    // Port A writes and port B reads, with the _DLY pins tied high. This
    // macro has no bit mask and no BIST ports.
    for (genvar macro = 0; macro < Macros; macro++) begin : g_macro
      RM_IHPSG13_2P_64x32_c2 u_macro (
          .A_CLK (clk),
          .A_MEN (write_enable),
          .A_WEN (write_enable),
          .A_REN (1'b0),
          .A_ADDR(write_address),
          .A_DIN (write_padded[macro*MacroWidth+:MacroWidth]),
          .A_DLY (1'b1),
          .A_DOUT(),
          .B_CLK (clk),
          .B_MEN (read_enable),
          .B_WEN (1'b0),
          .B_REN (read_enable),
          .B_ADDR(read_address),
          .B_DIN ({MacroWidth{1'b0}}),
          .B_DLY (1'b1),
          .B_DOUT(read_padded[macro*MacroWidth+:MacroWidth])
      );
    end

  end else begin : g_macros

    // --------------------------------------------------------------------------
    // IHP SG13G2 macros, 256 words of 32 bits side by side
    // --------------------------------------------------------------------------
    localparam int unsigned MacroDepth = 256;
    localparam int unsigned MacroWidth = 32;
    localparam int unsigned MacroAddrWidth = 8;
    localparam int unsigned Macros = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned PaddedWidth = Macros * MacroWidth;

    if (Depth != MacroDepth) begin : g_bad_depth
      $error("hds_ram_2p: depth %0d has no macro mapping", Depth);
    end

    logic [PaddedWidth-1:0] write_padded;
    logic [PaddedWidth-1:0] read_padded;

    assign write_padded = PaddedWidth'(write_data);
    assign read_data    = read_padded[Width-1:0];

    // Port A writes and port B reads. The _DLY pins are tied high as the
    // macro documentation requires, and the BIST ports are idle.
    for (genvar macro = 0; macro < Macros; macro++) begin : g_macro
      RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (write_enable),
          .A_WEN      (write_enable),
          .A_REN      (1'b0),
          .A_ADDR     (write_address),
          .A_DIN      (write_padded[macro*MacroWidth+:MacroWidth]),
          .A_DLY      (1'b1),
          .A_DOUT     (),
          .A_BM       ({MacroWidth{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({MacroAddrWidth{1'b0}}),
          .A_BIST_DIN ({MacroWidth{1'b0}}),
          .A_BIST_BM  ({MacroWidth{1'b0}}),
          .B_CLK      (clk),
          .B_MEN      (read_enable),
          .B_WEN      (1'b0),
          .B_REN      (read_enable),
          .B_ADDR     (read_address),
          .B_DIN      ({MacroWidth{1'b0}}),
          .B_DLY      (1'b1),
          .B_DOUT     (read_padded[macro*MacroWidth+:MacroWidth]),
          .B_BM       ({MacroWidth{1'b0}}),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR({MacroAddrWidth{1'b0}}),
          .B_BIST_DIN ({MacroWidth{1'b0}}),
          .B_BIST_BM  ({MacroWidth{1'b0}})
      );
    end

  end

`else

  // --------------------------------------------------------------------------
  // Behavioral model
  // --------------------------------------------------------------------------
  // Like the macro, the array is not reset and the read register holds its
  // value while the read port is idle. A read of the word being written in
  // the same cycle is not defined for the macro, so the model returns X.
  logic [Width-1:0] memory [Depth];
  logic [Width-1:0] read_q;

  always_ff @(posedge clk) begin
    if (write_enable) begin
      memory[write_address] <= write_data;
    end
  end

  always_ff @(posedge clk) begin
    if (read_enable) begin
      if (write_enable && (write_address == read_address)) begin
        read_q <= 'x;
      end else begin
        read_q <= memory[read_address];
      end
    end
  end

  assign read_data = read_q;

`endif

endmodule
