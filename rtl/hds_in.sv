// ============================================================================
// hds_in.sv : sample input, gain, saturation and idle slots
// ============================================================================

module hds_in
  import hds_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [31:0] s_axis_tdata,
    input  logic        s_axis_tvalid,
    output logic        s_axis_tready,

    input logic                 regs_in_enable,
    input logic                 regs_in_gain_ptr,
    input logic                 regs_in_branch_ptr,
    input hds_gain_bank_t [1:0] regs_in_gain_bank,

    output logic          in_regs_underflow,
    output logic          in_regs_saturated,
    output hds_in_polar_t in_polar_slot
);

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam int unsigned ByteWidth = 8;
  localparam int unsigned PartialWidth = SampleWidth + ByteWidth + 1;
  localparam int unsigned ProductWidth = SampleWidth + GainWidth;
  localparam int unsigned GainFraction = 14;
  localparam int unsigned ScaledWidth = ProductWidth - GainFraction;
  localparam logic signed [ProductWidth-1:0] RoundHalf = 1 <<< (GainFraction - 1);

  localparam logic signed [ScaledWidth-1:0] ScaledMax = ScaledWidth'(SampleMax);
  localparam logic signed [ScaledWidth-1:0] ScaledMin = -ScaledWidth'(SampleMax);

  typedef struct packed {
    logic signed [SampleWidth-1:0] i;
    logic signed [SampleWidth-1:0] q;
  } sample_t;

  typedef struct packed {
    logic signed [PartialWidth-1:0] low;
    logic signed [PartialWidth-1:0] high;
  } partial_t;

  typedef struct packed {
    partial_t i;
    partial_t q;
  } partial_pair_t;

  // Rounded products, before the limit
  typedef struct packed {
    logic signed [ScaledWidth-1:0] i;
    logic signed [ScaledWidth-1:0] q;
  } product_pair_t;

  typedef struct packed {
    logic                          limited;
    logic signed [SampleWidth-1:0] value;
  } gained_t;

  // --------------------------------------------------------------------------
  // Arithmetic
  // --------------------------------------------------------------------------
  function automatic partial_t gain_partial(logic signed [SampleWidth-1:0] sample,
                                            logic [GainWidth-1:0] gain);
    partial_t partial;
    partial.low = PartialWidth'(sample) * PartialWidth'($signed({1'b0, gain[ByteWidth-1:0]}));
    partial.high = PartialWidth'(sample) *
        PartialWidth'($signed({1'b0, gain[GainWidth-1:ByteWidth]}));
    return partial;
  endfunction

  // The rounding constant rides in the multiply's own final add, so that stage 4 holds only
  // the limit compare and select.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic signed [ScaledWidth-1:0] gain_product(partial_t partial);
    logic signed [ProductWidth-1:0] product;
    product = (ProductWidth'(partial.high) <<< ByteWidth) + ProductWidth'(partial.low) + RoundHalf;
    return $signed(product[ProductWidth-1:GainFraction]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Symmetric limit of (p + 2^13) >> 14
  function automatic gained_t round_saturate(logic signed [ScaledWidth-1:0] scaled);
    gained_t gained;
    if (scaled > ScaledMax) begin
      gained.limited = 1'b1;
      gained.value   = SampleMax;
    end else if (scaled < ScaledMin) begin
      gained.limited = 1'b1;
      gained.value   = -SampleMax;
    end else begin
      gained.limited = 1'b0;
      gained.value   = $signed(scaled[SampleWidth-1:0]);
    end
    return gained;
  endfunction

  // --------------------------------------------------------------------------
  // Flow control and underflow
  // --------------------------------------------------------------------------
  logic accept;
  logic started;
  logic underflow;

  assign s_axis_tready = regs_in_enable;
  assign accept        = s_axis_tvalid && s_axis_tready;
  assign underflow     = regs_in_enable && started && !s_axis_tvalid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started           <= 1'b0;
      in_regs_underflow <= 1'b0;
    end else begin
      started           <= regs_in_enable && (started || accept);
      in_regs_underflow <= underflow;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: input register
  // --------------------------------------------------------------------------
  sample_t                   sample_s1;
  logic      [GainWidth-1:0] gain_s1;
  hds_side_t                 side_s1;

  // The gain is taken from the copy the pointer names as the slot enters, which is the copy its
  // tag names and cannot change while the slot is in flight.
  always_ff @(posedge clk) begin
    gain_s1 <= regs_in_gain_bank[regs_in_gain_ptr].gain;
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      sample_s1.i <= $signed(s_axis_tdata[SampleWidth-1:0]);
      sample_s1.q <= $signed(s_axis_tdata[2*SampleWidth-1:SampleWidth]);
    end else begin
      sample_s1 <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_s1 <= '0;
    end else begin
      side_s1            <= '0;
      side_s1.live       <= 1'b1;
      side_s1.valid      <= accept;
      side_s1.idle       <= !accept;
      side_s1.gain_tag   <= regs_in_gain_ptr;
      side_s1.branch_tag <= regs_in_branch_ptr;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: gain partial products
  // --------------------------------------------------------------------------
  partial_pair_t partial_s2;
  hds_side_t     side_s2;

  always_ff @(posedge clk) begin
    partial_s2.i <= gain_partial(sample_s1.i, gain_s1);
    partial_s2.q <= gain_partial(sample_s1.q, gain_s1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_s2 <= '0;
    end else begin
      side_s2 <= side_s1;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: rounded gain products
  // --------------------------------------------------------------------------
  product_pair_t product_s3;
  hds_side_t     side_s3;

  always_ff @(posedge clk) begin
    product_s3.i <= gain_product(partial_s2.i);
    product_s3.q <= gain_product(partial_s2.q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_s3 <= '0;
    end else begin
      side_s3 <= side_s2;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 4: saturate
  // --------------------------------------------------------------------------
  gained_t   gained_i;
  gained_t   gained_q;
  sample_t   sample_s4;
  hds_side_t side_s4;

  assign gained_i = round_saturate(product_s3.i);
  assign gained_q = round_saturate(product_s3.q);

  always_ff @(posedge clk) begin
    sample_s4.i <= gained_i.value;
    sample_s4.q <= gained_q.value;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_s4 <= '0;
    end else begin
      side_s4           <= side_s3;
      side_s4.saturated <= side_s3.valid && (gained_i.limited || gained_q.limited);
    end
  end

  assign in_polar_slot.side = side_s4;
  assign in_polar_slot.i    = sample_s4.i;
  assign in_polar_slot.q    = sample_s4.q;

  assign in_regs_saturated = side_s4.saturated;

endmodule
