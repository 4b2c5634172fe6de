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
  // Reachability
  // ==========================================================================
  localparam int unsigned BinWidth = $clog2(Bins);

  logic                update;
  logic [BinWidth-1:0] bin;
  logic [         1:0] update_q;
  logic [BinWidth-1:0] bin_q    [2];
  logic                near;
  logic                far;

  assign update = rst_n && capture_accum_feed.contrib.valid;
  assign bin    = capture_accum_feed.contrib.bin[BinWidth-1:0];
  assign near   = update && update_q[0] && (bin == bin_q[0]);
  assign far    = update && update_q[1] && (bin == bin_q[1]) && !near;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_q <= '0;
    end else begin
      update_q <= {update_q[0], update};
    end
  end

  always_ff @(posedge clk) begin
    bin_q[0] <= bin;
    bin_q[1] <= bin_q[0];
  end

  // Updates of one bin one and two edges apart, a read of negative sums, a
  // clear with updates in flight, and a read of an untouched bin beside a
  // touched one
  always_comb begin
    cover (near);
    cover (far);
    cover (expected_valid && (accum_update_bin.rc == '1) && (accum_update_bin.rd == '1));
    cover (rst_n && capture_accum_feed.clear && update_q[0] && update_q[1]);
    cover (rst_n && update_accum_read.read && !update && (touched != '0) &&
           !touched[update_accum_read.bin[BinWidth-1:0]]);
  end

endmodule
