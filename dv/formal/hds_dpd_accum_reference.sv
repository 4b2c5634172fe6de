// ============================================================================
// hds_dpd_accum_reference.sv : plain per-bin sums and read results
// ============================================================================

module hds_dpd_accum_reference
  import hds_dpd_pkg::*;
#(
    parameter int unsigned Bins          = Entries,
    parameter int unsigned ProjSumWidth  = BinProjWidth,
    parameter int unsigned PowerSumWidth = BinPowerWidth,
    parameter int unsigned CountSumWidth = BinCountWidth
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  hds_dpd_accum_feed_t            capture_accum_feed,
    input  hds_dpd_bin_read_t              update_accum_read,
    output logic                [Bins-1:0] touched,
    output logic                           expected_valid,
    output hds_dpd_bin_t                   expected_bin
);

  localparam int unsigned BinWidth = $clog2(Bins);
  localparam int unsigned Stages = BinReadLatency + 1;

  typedef logic [BinWidth-1:0] bin_t;

  // --------------------------------------------------------------------------
  // Sums since the last clear or reset
  // --------------------------------------------------------------------------
  // A clear empties every bin ahead of a contribution in the same cycle
  logic                               contribute;
  bin_t                               bin;
  logic [Bins-1:0][ ProjSumWidth-1:0] rc_q;
  logic [Bins-1:0][ ProjSumWidth-1:0] rd_q;
  logic [Bins-1:0][PowerSumWidth-1:0] scc_q;
  logic [Bins-1:0][PowerSumWidth-1:0] sdd_q;
  logic [Bins-1:0][CountSumWidth-1:0] count_q;
  logic [Bins-1:0]                    touched_q;

  assign contribute = capture_accum_feed.contrib.valid;
  assign bin        = capture_accum_feed.contrib.bin[BinWidth-1:0];
  assign touched    = touched_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_q      <= '0;
      rd_q      <= '0;
      scc_q     <= '0;
      sdd_q     <= '0;
      count_q   <= '0;
      touched_q <= '0;
    end else begin
      for (int unsigned index = 0; index < Bins; index++) begin
        if (capture_accum_feed.clear) begin
          rc_q[index]      <= '0;
          rd_q[index]      <= '0;
          scc_q[index]     <= '0;
          sdd_q[index]     <= '0;
          count_q[index]   <= '0;
          touched_q[index] <= 1'b0;
        end
        if (contribute && (bin == BinWidth'(index))) begin
          rc_q[index] <= (capture_accum_feed.clear ? '0 : rc_q[index]) + $unsigned(
              ProjSumWidth'(capture_accum_feed.contrib.rc)
          );
          rd_q[index] <= (capture_accum_feed.clear ? '0 : rd_q[index]) + $unsigned(
              ProjSumWidth'(capture_accum_feed.contrib.rd)
          );
          scc_q[index] <= (capture_accum_feed.clear ? '0 : scc_q[index]) +
              PowerSumWidth'(capture_accum_feed.contrib.scc);
          sdd_q[index] <= (capture_accum_feed.clear ? '0 : sdd_q[index]) +
              PowerSumWidth'(capture_accum_feed.contrib.sdd);
          count_q[index] <= (capture_accum_feed.clear ? '0 : count_q[index]) + 1'b1;
          touched_q[index] <= 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read results
  // --------------------------------------------------------------------------
  // A read at edge t returns the sums of the contributions before edge t and
  // is due in the cycle after edge t + BinReadLatency. A read in the cycle of
  // a contribution is not served.
  typedef struct packed {
    logic [ProjSumWidth-1:0]  rc;
    logic [ProjSumWidth-1:0]  rd;
    logic [PowerSumWidth-1:0] scc;
    logic [PowerSumWidth-1:0] sdd;
    logic [CountSumWidth-1:0] count;
  } sums_t;

  logic  [Stages-1:0] valid_q;
  sums_t              result_q  [Stages];
  sums_t              result_in;
  sums_t              result;
  bin_t               read_bin;
  logic               read;

  assign read     = update_accum_read.read && !contribute;
  assign read_bin = update_accum_read.bin[BinWidth-1:0];

  always_comb begin
    result_in = '0;
    if (!capture_accum_feed.clear) begin
      result_in.rc    = rc_q[read_bin];
      result_in.rd    = rd_q[read_bin];
      result_in.scc   = scc_q[read_bin];
      result_in.sdd   = sdd_q[read_bin];
      result_in.count = count_q[read_bin];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], read};
    end
  end

  always_ff @(posedge clk) begin
    result_q[0] <= result_in;
    for (int unsigned stage = 1; stage < Stages; stage++) begin
      result_q[stage] <= result_q[stage-1];
    end
  end

  // Sign or zero extension to the port widths. The concatenation is wider
  // than the port, so the cast always truncates.
  assign result = result_q[Stages-1];
  assign expected_valid = valid_q[Stages-1];
  assign expected_bin.rc = $signed(
      BinProjWidth'({{BinProjWidth{result.rc[ProjSumWidth-1]}}, result.rc})
  );
  assign expected_bin.rd = $signed(
      BinProjWidth'({{BinProjWidth{result.rd[ProjSumWidth-1]}}, result.rd})
  );
  assign expected_bin.scc = BinPowerWidth'({{BinPowerWidth{1'b0}}, result.scc});
  assign expected_bin.sdd = BinPowerWidth'({{BinPowerWidth{1'b0}}, result.sdd});
  assign expected_bin.count = BinCountWidth'({{BinCountWidth{1'b0}}, result.count});

endmodule
