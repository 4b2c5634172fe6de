// ============================================================================
// hds_dpd_accum_formal.sv : formal harness of the bin sums
// ============================================================================

module hds_dpd_accum_formal
  import hds_dpd_pkg::*;
#(
    parameter int unsigned Bins          = 4,
    parameter int unsigned ProjSumWidth  = 3,
    parameter int unsigned PowerSumWidth = 2,
    parameter int unsigned CountSumWidth = 1,
    parameter int unsigned SegmentWidth  = 1
) (
    input logic                clk,
    input logic                rst_n,
    input hds_dpd_accum_feed_t capture_accum_feed,
    input hds_dpd_bin_read_t   update_accum_read
);

  localparam int unsigned BinWidth = $clog2(Bins);

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  hds_dpd_bin_t accum_update_bin;

  hds_dpd_accum #(
      .Bins         (Bins),
      .ProjSumWidth (ProjSumWidth),
      .PowerSumWidth(PowerSumWidth),
      .CountSumWidth(CountSumWidth),
      .SegmentWidth (SegmentWidth)
  ) u_accum (
      .clk               (clk),
      .rst_n             (rst_n),
      .capture_accum_feed(capture_accum_feed),
      .update_accum_read (update_accum_read),
      .accum_update_bin  (accum_update_bin)
  );

  // ==========================================================================
  // Reference
  // ==========================================================================
  logic         [Bins-1:0] touched;
  logic                    expected_valid;
  hds_dpd_bin_t            expected_bin;

  hds_dpd_accum_reference #(
      .Bins         (Bins),
      .ProjSumWidth (ProjSumWidth),
      .PowerSumWidth(PowerSumWidth),
      .CountSumWidth(CountSumWidth)
  ) u_reference (
      .clk               (clk),
      .rst_n             (rst_n),
      .capture_accum_feed(capture_accum_feed),
      .update_accum_read (update_accum_read),
      .touched           (touched),
      .expected_valid    (expected_valid),
      .expected_bin      (expected_bin)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The proof starts in reset, which the initial value of this flag forces.
  // Contributions, clears, reads and resets are otherwise free at every edge,
  // and the RAM, the data registers and the RAM's undefined read in the cycle
  // of a write to the same word are free too.
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
  end

  // ==========================================================================
  // Read results
  // ==========================================================================
  hds_dpd_bin_t bin_prev_q;

  always_ff @(posedge clk) begin
    bin_prev_q <= accum_update_bin;
  end

  always_comb begin
    // A reset in the cycle after a load hides the reference's valid bit, so
    // nothing is checked in reset
    if (!first_q && rst_n) begin
      // A read returns the plain sum of its bin since the clear or reset, with
      // no update lost or counted twice, and zero for a bin not touched since
      if (expected_valid) begin
        assert (accum_update_bin == expected_bin);
      end

      // The result register loads only BinReadLatency edges after a read
      if (!expected_valid) begin
        assert (accum_update_bin == bin_prev_q);
      end
    end
  end

  // ==========================================================================
  // Invariants
  // ==========================================================================
  // The touched mask, zero reference sums for an untouched bin and, for every
  // touched bin, the sums that the unit holds for it: the word in stage 3 or
  // else the RAM word, with the contributions of stages 2 and 1 added in
  // order, each from zero when it opens the bin.
  // These tie the RAM to the reference, so that k-induction closes the proof.
  // The layout of a word is that of the unit: fields from the LSB, each in
  // segments, and the pending carries above the values.
  localparam int unsigned Fields = 5;
  localparam int unsigned FieldWidth[Fields] = '{
      ProjSumWidth,
      ProjSumWidth,
      PowerSumWidth,
      PowerSumWidth,
      CountSumWidth
  };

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

  localparam int unsigned ValueBits = value_offset(Fields);
  localparam int unsigned WordBits = ValueBits + carry_offset(Fields);

  typedef logic [WordBits-1:0] word_t;

  always_comb begin
    if (!first_q && rst_n) begin
      assert (u_accum.touched_q == touched);
    end
  end

  for (genvar index = 0; index < Bins; index++) begin : g_bin
    localparam logic [BinWidth-1:0] Bin = BinWidth'(index);

    logic  stage3;
    logic  stage2;
    logic  stage1;
    word_t stored;

    assign stage3 = u_accum.update_s3 && (u_accum.bin_s3 == Bin);
    assign stage2 = u_accum.update_s2 && (u_accum.bin_s2 == Bin);
    assign stage1 = u_accum.update_s1 && (u_accum.bin_s1 == Bin);
    assign stored = stage3 ? u_accum.word_s3 : u_accum.u_ram.memory[index];

    for (genvar field = 0; field < Fields; field++) begin : g_field
      localparam int unsigned Width = FieldWidth[field];
      localparam int unsigned Segments = segments(Width);
      localparam int unsigned ValueBase = value_offset(field);
      localparam int unsigned CarryBase = ValueBits + carry_offset(field);
      localparam logic [Width-1:0] One = 1;

      logic [Width-1:0] held;
      logic [Width-1:0] after2;
      logic [Width-1:0] after1;
      logic [Width-1:0] expected;

      if (field == 0) begin : g_rc
        assign expected = u_reference.rc_q[index];
      end else if (field == 1) begin : g_rd
        assign expected = u_reference.rd_q[index];
      end else if (field == 2) begin : g_scc
        assign expected = u_reference.scc_q[index];
      end else if (field == 3) begin : g_sdd
        assign expected = u_reference.sdd_q[index];
      end else begin : g_count
        assign expected = u_reference.count_q[index];
      end

      // Value of the stored word, its pending carries included
      always_comb begin
        held = stored[ValueBase+:Width];
        for (int unsigned segment = 0; segment + 1 < Segments; segment++) begin
          if (stored[CarryBase+segment]) begin
            held = held + (One << ((segment + 1) * SegmentWidth));
          end
        end
      end

      assign after2 = !stage2 ? held :
          (u_accum.fresh_s2 ? '0 : held) + u_accum.contribution_s2[ValueBase+:Width];
      assign after1 = !stage1 ? after2 :
          (u_accum.fresh_s1 ? '0 : after2) + u_accum.contribution_s1[ValueBase+:Width];

      always_comb begin
        if (!first_q && rst_n) begin
          if (touched[index]) begin
            assert (after1 == expected);
          end else begin
            assert (expected == '0);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  localparam int unsigned Ahead = 3;

  logic                update;
  logic [BinWidth-1:0] bin;
  logic [   Ahead-1:0] update_q;
  logic [BinWidth-1:0] bin_q    [Ahead];
  logic [   Ahead-1:0] same;

  assign update = rst_n && capture_accum_feed.contrib.valid;
  assign bin    = capture_accum_feed.contrib.bin[BinWidth-1:0];

  // Updates of the same bin one, two and three edges ahead, with none of that
  // bin in between
  always_comb begin
    for (int unsigned k = 0; k < Ahead; k++) begin
      same[k] = update && update_q[k] && (bin == bin_q[k]);
      for (int unsigned j = 0; j < k; j++) begin
        if (update_q[j] && (bin == bin_q[j])) same[k] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_q <= '0;
    end else begin
      update_q <= {update_q[Ahead-2:0], update};
    end
  end

  always_ff @(posedge clk) begin
    bin_q[0] <= bin;
    for (int unsigned k = 1; k < Ahead; k++) bin_q[k] <= bin_q[k-1];
  end

  // Each forwarding distance, a read of negative sums, a clear with updates
  // in flight, and a read of an untouched bin beside a touched one
  always_comb begin
    cover (same[0]);
    cover (same[1]);
    cover (same[2]);
    cover (expected_valid && (accum_update_bin.rc == '1) && (accum_update_bin.rd == '1));
    cover (rst_n && capture_accum_feed.clear && update_q[0] && update_q[1]);
    cover (rst_n && update_accum_read.read && !update && (touched != '0) &&
           !touched[update_accum_read.bin[BinWidth-1:0]]);
  end

endmodule
