// ============================================================================
// hds_dpd_capture_sum.sv : block sum in segments with pending carries
// ============================================================================

module hds_dpd_capture_sum #(
    parameter int unsigned Width     = 52,
    parameter int unsigned TermWidth = 36,
    parameter bit          Signed    = 1'b0
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 sum_clear,
    input  logic                 sum_add,
    input  logic [TermWidth-1:0] sum_term,
    output logic [    Width-1:0] sum_total
);

  localparam int unsigned SegmentWidth = 20;
  localparam int unsigned Segments = (Width + SegmentWidth - 1) / SegmentWidth;
  localparam int unsigned PaddedWidth = Segments * SegmentWidth;

  if (TermWidth > Width || Segments < 2) begin : g_bad_width
    $error("hds_dpd_capture_sum: %0d-bit term into a %0d-bit sum", TermWidth, Width);
  end

  // --------------------------------------------------------------------------
  // Term
  // --------------------------------------------------------------------------
  // A cycle without a term adds zero, which lets the pending carries settle.
  // The padding above the sum's width wraps away.
  logic [PaddedWidth-1:0] term;

  always_comb begin
    term = '0;
    if (sum_add) begin
      term = Signed ? $unsigned(PaddedWidth'($signed(sum_term))) : PaddedWidth'(sum_term);
    end
  end

  // --------------------------------------------------------------------------
  // Segments
  // --------------------------------------------------------------------------
  // Each segment adds its slice of the term and the carry that the segment
  // below left in the previous cycle. The sum is the segments plus the
  // pending carries, and it reads plain once Segments - 1 cycles pass
  // without a term.
  logic [PaddedWidth-1:0] segment_q;
  logic [   Segments-2:0] carry_q;

  for (genvar index = 0; index < Segments; index++) begin : g_segment
    logic [SegmentWidth-1:0] segment;
    logic [SegmentWidth-1:0] slice;
    // The top segment's carry wraps away
    /* verilator lint_off UNUSEDSIGNAL */
    logic [  SegmentWidth:0] total;
    /* verilator lint_on UNUSEDSIGNAL */

    assign segment = segment_q[index*SegmentWidth+:SegmentWidth];
    assign slice   = term[index*SegmentWidth+:SegmentWidth];

    if (index == 0) begin : g_first
      assign total = {1'b0, segment} + {1'b0, slice};
    end else begin : g_next
      assign total = {1'b0, segment} + {1'b0, slice} + (SegmentWidth + 1)'(carry_q[index-1]);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        segment_q[index*SegmentWidth+:SegmentWidth] <= '0;
      end else if (sum_clear) begin
        segment_q[index*SegmentWidth+:SegmentWidth] <= '0;
      end else begin
        segment_q[index*SegmentWidth+:SegmentWidth] <= total[SegmentWidth-1:0];
      end
    end

    if (index < Segments - 1) begin : g_carry
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          carry_q[index] <= 1'b0;
        end else if (sum_clear) begin
          carry_q[index] <= 1'b0;
        end else begin
          carry_q[index] <= total[SegmentWidth];
        end
      end
    end
  end

  assign sum_total = segment_q[Width-1:0];

endmodule
