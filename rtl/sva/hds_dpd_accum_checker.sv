// ============================================================================
// hds_dpd_accum_checker.sv : assertions bound to hds_dpd_accum
// ============================================================================

module hds_dpd_accum_checker
  import hds_dpd_pkg::*;
#(
    parameter int unsigned Bins          = Entries,
    parameter int unsigned ProjSumWidth  = BinProjWidth,
    parameter int unsigned PowerSumWidth = BinPowerWidth,
    parameter int unsigned CountSumWidth = BinCountWidth
) (
    input logic                           clk,
    input logic                           rst_n,
    input hds_dpd_accum_feed_t            capture_accum_feed,
    input hds_dpd_bin_read_t              update_accum_read,
    input hds_dpd_bin_t                   accum_update_bin,
    input logic                [Bins-1:0] touched_q
);

  // --------------------------------------------------------------------------
  // Shadow sums
  // --------------------------------------------------------------------------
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

  // --------------------------------------------------------------------------
  // Read results, also proved
  // --------------------------------------------------------------------------
  // Every read returns the plain sums of its bin since the clear or reset:
  // no update is lost or counted twice, and an untouched bin reads as zero
  a_read_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      expected_valid |-> accum_update_bin == expected_bin)
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_accum: read result %h, shadow sums %h", accum_update_bin, expected_bin);
  end

  // The result register loads only BinReadLatency edges after a read
  a_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !expected_valid |-> accum_update_bin === $past(
      accum_update_bin
  ))
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_accum: result register changed with no read due");
  end

  // --------------------------------------------------------------------------
  // Touched mask
  // --------------------------------------------------------------------------
  // From the second edge in reset, since the first may see the state from
  // before the reset
  a_touched_reset :
  assert property (@(posedge clk) !rst_n && $past(!rst_n) |-> touched_q == '0)
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_accum: touched mask %h in reset", touched_q);
  end

  a_touched_mask :
  assert property (@(posedge clk) disable iff (!rst_n) touched_q == touched)
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_accum: touched mask %h, bins contributed since the clear %h", touched_q,
           touched);
  end

  // After a clear at most the bin of a contribution in the same cycle is set
  a_touched_clear :
  assert property (@(posedge clk) disable iff (!rst_n) capture_accum_feed.clear |=> $countones(
      touched_q
  ) <= 1)
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_accum: touched mask %h after a clear", touched_q);
  end

  // --------------------------------------------------------------------------
  // Interface
  // --------------------------------------------------------------------------
  // The pass reads only while no contribution arrives
  a_read_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_accum_read.read |-> !capture_accum_feed.contrib.valid)
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_accum: pass read of bin %0d in the cycle of a contribution",
           update_accum_read.bin);
  end

  // --------------------------------------------------------------------------
  // Reachability
  // --------------------------------------------------------------------------
  c_same_bin_run :
  cover property (@(posedge clk) disable iff (!rst_n)
      capture_accum_feed.contrib.valid ##1 capture_accum_feed.contrib.valid
      && capture_accum_feed.contrib.bin == $past(
      capture_accum_feed.contrib.bin
  ) ##1 capture_accum_feed.contrib.valid && capture_accum_feed.contrib.bin == $past(
      capture_accum_feed.contrib.bin
  ));

  c_alternate_bins :
  cover property (@(posedge clk) disable iff (!rst_n)
      capture_accum_feed.contrib.valid ##1 capture_accum_feed.contrib.valid
      && capture_accum_feed.contrib.bin != $past(
      capture_accum_feed.contrib.bin
  ) ##1 capture_accum_feed.contrib.valid && capture_accum_feed.contrib.bin == $past(
      capture_accum_feed.contrib.bin, 2
  ));

  c_clear_in_block :
  cover property (@(posedge clk) disable iff (!rst_n)
      capture_accum_feed.contrib.valid ##1 capture_accum_feed.clear);

  c_read_untouched :
  cover property (@(posedge clk) disable iff (!rst_n)
      update_accum_read.read && !touched[update_accum_read.bin[$clog2(
      Bins
  )-1:0]]);

endmodule

bind hds_dpd_accum hds_dpd_accum_checker #(
    .Bins         (Bins),
    .ProjSumWidth (ProjSumWidth),
    .PowerSumWidth(PowerSumWidth),
    .CountSumWidth(CountSumWidth)
) u_checker (.*);
