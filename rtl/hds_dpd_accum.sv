// ============================================================================
// hds_dpd_accum.sv : per-bin sums, read-modify-write with forwarding
// ============================================================================

module hds_dpd_accum
  import hds_dpd_pkg::*;
#(
    parameter int unsigned Bins          = Entries,
    parameter int unsigned ProjSumWidth  = BinProjWidth,
    parameter int unsigned PowerSumWidth = BinPowerWidth,
    parameter int unsigned CountSumWidth = BinCountWidth,
    parameter int unsigned SegmentWidth  = 20
) (
    input  logic                clk,
    input  logic                rst_n,
    input  hds_dpd_accum_feed_t capture_accum_feed,
    input  hds_dpd_bin_read_t   update_accum_read,
    output hds_dpd_bin_t        accum_update_bin
);

  // --------------------------------------------------------------------------
  // Word layout
  // --------------------------------------------------------------------------
  // Each sum is held in segments of at most SegmentWidth bits. The carry out
  // of a segment is stored beside it and added into the next segment by the
  // following update of the bin, so no add ever spans two segments. The value
  // of a field is its segments plus its pending carries, modulo 2^width.
  localparam int unsigned BinWidth = $clog2(Bins);
  localparam int unsigned Fields = 5;
  localparam int unsigned FieldRc = 0;
  localparam int unsigned FieldRd = 1;
  localparam int unsigned FieldScc = 2;
  localparam int unsigned FieldSdd = 3;
  localparam int unsigned FieldCount = 4;
  localparam int unsigned FieldWidth[Fields] = '{
      ProjSumWidth,
      ProjSumWidth,
      PowerSumWidth,
      PowerSumWidth,
      CountSumWidth
  };

  // A read makes one pass in the update stage and two more on its way out
  localparam int unsigned MaxSegments = 4;
  localparam int unsigned AdderRows = 3;

  function automatic int unsigned segments(int unsigned width);
    return (width + SegmentWidth - 1) / SegmentWidth;
  endfunction

  function automatic int unsigned value_offset(int unsigned field);
    int unsigned offset = 0;
    for (int unsigned f = 0; f < field; f++) offset += FieldWidth[f];
    return offset;
  endfunction

  function automatic int unsigned carry_offset(int unsigned field);
    int unsigned offset = 0;
    for (int unsigned f = 0; f < field; f++) offset += segments(FieldWidth[f]) - 1;
    return offset;
  endfunction

  function automatic int unsigned most_segments();
    int unsigned most = 0;
    for (int unsigned f = 0; f < Fields; f++) begin
      if (segments(FieldWidth[f]) > most) most = segments(FieldWidth[f]);
    end
    return most;
  endfunction

  localparam int unsigned ValueBits = value_offset(Fields);
  localparam int unsigned CarryBits = carry_offset(Fields);

  if (Bins < 2 || Bins > Entries || (1 << BinWidth) != Bins) begin : g_bad_bins
    $error("hds_dpd_accum: %0d bins, a power of two from 2 to %0d supported", Bins, Entries);
  end

  if (most_segments() > MaxSegments || CarryBits == 0) begin : g_bad_segments
    $error("hds_dpd_accum: segment width %0d gives no carry or too many segments", SegmentWidth);
  end

  typedef logic [BinWidth-1:0] bin_t;
  typedef logic [ValueBits-1:0] value_t;

  typedef struct packed {
    logic [CarryBits-1:0] carry;
    value_t               value;
  } word_t;

  // --------------------------------------------------------------------------
  // Request and touched mask
  // --------------------------------------------------------------------------
  // A pass read runs down the update pipeline as a contribution of zero that
  // writes nothing, so it picks up every update in flight ahead of it. The
  // bin sums have one writer and one reader, and a read in the cycle of a
  // contribution is dropped.
  logic              update_in;
  logic              read_in;
  bin_t              bin_in;
  logic   [Bins-1:0] touched_q;
  logic              fresh_in;
  value_t            contribution_in;

  assign update_in = capture_accum_feed.contrib.valid;
  assign read_in = update_accum_read.read && !update_in;
  assign bin_in    = update_in ? capture_accum_feed.contrib.bin[BinWidth-1:0] :
                                 update_accum_read.bin[BinWidth-1:0];

  // A clear takes effect ahead of a contribution in the same cycle, which then
  // opens the new block
  assign fresh_in = capture_accum_feed.clear || !touched_q[bin_in];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      touched_q <= '0;
    end else if (capture_accum_feed.clear) begin
      touched_q <= update_in ? Bins'(1) << bin_in : '0;
    end else if (update_in) begin
      touched_q[bin_in] <= 1'b1;
    end
  end

  always_comb begin
    contribution_in = '0;
    if (update_in) begin
      contribution_in[value_offset(FieldRc)+:ProjSumWidth] =
          $unsigned(ProjSumWidth'(capture_accum_feed.contrib.rc));
      contribution_in[value_offset(FieldRd)+:ProjSumWidth] =
          $unsigned(ProjSumWidth'(capture_accum_feed.contrib.rd));
      contribution_in[value_offset(FieldScc)+:PowerSumWidth] =
          PowerSumWidth'(capture_accum_feed.contrib.scc);
      contribution_in[value_offset(FieldSdd)+:PowerSumWidth] =
          PowerSumWidth'(capture_accum_feed.contrib.sdd);
      contribution_in[value_offset(FieldCount)+:CountSumWidth] = CountSumWidth'(1);
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: RAM read
  // --------------------------------------------------------------------------
  logic   update_s1;
  logic   read_s1;
  logic   fresh_s1;
  bin_t   bin_s1;
  value_t contribution_s1;
  word_t  ram_word_s1;
  logic   update_s3;
  bin_t   bin_s3;
  word_t  word_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_s1 <= 1'b0;
      read_s1   <= 1'b0;
      fresh_s1  <= 1'b0;
    end else begin
      update_s1 <= update_in;
      read_s1   <= read_in;
      fresh_s1  <= fresh_in;
    end
  end

  always_ff @(posedge clk) begin
    if (update_in || read_in) begin
      bin_s1          <= bin_in;
      contribution_s1 <= contribution_in;
    end
  end

  hds_ram_2p #(
      .Depth(Bins),
      .Width($bits(word_t))
  ) u_ram (
      .clk          (clk),
      .write_enable (update_s3),
      .write_address(bin_s3),
      .write_data   (word_s3),
      .read_enable  (update_in || read_in),
      .read_address (bin_in),
      .read_data    (ram_word_s1)
  );

  // --------------------------------------------------------------------------
  // Stage 2: RAM word registered, forwarding match
  // --------------------------------------------------------------------------
  // The macro's read port is slow, so its word is registered before any logic.
  // Three updates ahead are then in flight when the add starts, and the
  // newest of them that hits the same bin is taken in place of the RAM word.
  // near: one ahead, its result in word_s3, not yet written.
  // middle: two ahead, in word_s4, written after this read.
  // far: three ahead, in word_s5, written at the edge of this read, for which
  // the RAM returns an undefined word.
  logic   update_s2;
  logic   read_s2;
  logic   fresh_s2;
  logic   near_s2;
  logic   middle_s2;
  logic   far_s2;
  bin_t   bin_s2;
  value_t contribution_s2;
  word_t  ram_word_s2;
  logic   update_s4;
  bin_t   bin_s4;
  word_t  word_s4;
  word_t  word_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_s2 <= 1'b0;
      read_s2   <= 1'b0;
      fresh_s2  <= 1'b0;
      near_s2   <= 1'b0;
      middle_s2 <= 1'b0;
      far_s2    <= 1'b0;
    end else begin
      update_s2 <= update_s1;
      read_s2   <= read_s1;
      fresh_s2  <= fresh_s1;
      near_s2   <= update_s2 && (bin_s2 == bin_s1);
      middle_s2 <= update_s3 && (bin_s3 == bin_s1);
      far_s2    <= update_s4 && (bin_s4 == bin_s1);
    end
  end

  always_ff @(posedge clk) begin
    if (update_s1 || read_s1) begin
      bin_s2          <= bin_s1;
      contribution_s2 <= contribution_s1;
    end
  end

  // Loaded at every edge, so that no enable mux sits behind the read port.
  // The macro holds its output while the port is idle.
  always_ff @(posedge clk) begin
    ram_word_s2 <= ram_word_s1;
  end

  // --------------------------------------------------------------------------
  // Adder rows
  // --------------------------------------------------------------------------
  // Row 0 adds the contribution to the bin's word, rows 1 and 2 add the
  // pending carries of a read's word. Every segment of a row is one add of at
  // most SegmentWidth bits with the carry of the segment below as carry-in,
  // and the top segment's carry is dropped.
  word_t  row_base  [AdderRows];
  value_t row_addend[AdderRows];
  word_t  row_sum   [AdderRows];
  word_t  resolved_s4;

  always_comb begin
    if (fresh_s2) begin
      row_base[0] = '0;
    end else if (near_s2) begin
      row_base[0] = word_s3;
    end else if (middle_s2) begin
      row_base[0] = word_s4;
    end else if (far_s2) begin
      row_base[0] = word_s5;
    end else begin
      row_base[0] = ram_word_s2;
    end
  end

  assign row_addend[0] = contribution_s2;
  assign row_base[1]   = word_s3;
  assign row_addend[1] = '0;
  assign row_base[2]   = resolved_s4;
  assign row_addend[2] = '0;

  for (genvar row = 0; row < AdderRows; row++) begin : g_row
    for (genvar field = 0; field < Fields; field++) begin : g_field
      localparam int unsigned Width = FieldWidth[field];
      localparam int unsigned Segments = segments(Width);
      localparam int unsigned ValueBase = value_offset(field);
      localparam int unsigned CarryBase = carry_offset(field);

      for (genvar segment = 0; segment < Segments; segment++) begin : g_segment
        localparam int unsigned Low = segment * SegmentWidth;
        localparam int unsigned Size = (segment == Segments - 1) ? Width - Low : SegmentWidth;

        logic carry_in;

        // The top segment's carry is dropped, as the sums are modulo 2^width
        /* verilator lint_off UNUSEDSIGNAL */
        logic [Size:0] total;
        /* verilator lint_on UNUSEDSIGNAL */

        if (segment == 0) begin : g_first
          assign carry_in = 1'b0;
        end else begin : g_upper
          assign carry_in = row_base[row].carry[CarryBase+segment-1];
        end

        assign total = {1'b0, row_base[row].value[ValueBase+Low+:Size]} +
            {1'b0, row_addend[row][ValueBase+Low+:Size]} + (Size + 1)'(carry_in);
        assign row_sum[row].value[ValueBase+Low+:Size] = total[Size-1:0];

        if (segment < Segments - 1) begin : g_carry
          assign row_sum[row].carry[CarryBase+segment] = total[Size];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: updated word, written at the next edge
  // --------------------------------------------------------------------------
  logic read_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_s3 <= 1'b0;
      read_s3   <= 1'b0;
    end else begin
      update_s3 <= update_s2;
      read_s3   <= read_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (update_s2 || read_s2) begin
      bin_s3  <= bin_s2;
      word_s3 <= row_sum[0];
    end
  end

  // Stages 4 and 5: the words written at the last edge and the one before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_s4 <= 1'b0;
    end else begin
      update_s4 <= update_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (update_s3) begin
      bin_s4  <= bin_s3;
      word_s4 <= word_s3;
    end
    if (update_s4) begin
      word_s5 <= word_s4;
    end
  end

  // --------------------------------------------------------------------------
  // Read carries and result
  // --------------------------------------------------------------------------
  logic read_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s4 <= 1'b0;
    end else begin
      read_s4 <= read_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (read_s3) begin
      resolved_s4 <= row_sum[1];
    end
  end

  // Every carry is zero after row 2, so the result takes the value alone.
  // Each field is sign or zero extended to the port width. The concatenation
  // is wider than the port, so the cast always truncates.
  value_t                     resolved;
  logic   [ ProjSumWidth-1:0] rc_s4;
  logic   [ ProjSumWidth-1:0] rd_s4;
  logic   [PowerSumWidth-1:0] scc_s4;
  logic   [PowerSumWidth-1:0] sdd_s4;
  logic   [CountSumWidth-1:0] count_s4;

  assign resolved = row_sum[2].value;
  assign rc_s4    = resolved[value_offset(FieldRc)+:ProjSumWidth];
  assign rd_s4    = resolved[value_offset(FieldRd)+:ProjSumWidth];
  assign scc_s4   = resolved[value_offset(FieldScc)+:PowerSumWidth];
  assign sdd_s4   = resolved[value_offset(FieldSdd)+:PowerSumWidth];
  assign count_s4 = resolved[value_offset(FieldCount)+:CountSumWidth];

  always_ff @(posedge clk) begin
    if (read_s4) begin
      accum_update_bin.rc <= $signed(BinProjWidth'({{BinProjWidth{rc_s4[ProjSumWidth-1]}}, rc_s4}));
      accum_update_bin.rd <= $signed(BinProjWidth'({{BinProjWidth{rd_s4[ProjSumWidth-1]}}, rd_s4}));
      accum_update_bin.scc <= BinPowerWidth'({{BinPowerWidth{1'b0}}, scc_s4});
      accum_update_bin.sdd <= BinPowerWidth'({{BinPowerWidth{1'b0}}, sdd_s4});
      accum_update_bin.count <= BinCountWidth'({{BinCountWidth{1'b0}}, count_s4});
    end
  end

endmodule
