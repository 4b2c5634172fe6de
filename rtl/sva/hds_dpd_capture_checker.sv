// ============================================================================
// hds_dpd_capture_checker.sv : assertions bound to hds_dpd_capture
// ============================================================================

module hds_dpd_capture_checker
  import hds_dpd_pkg::*;
#(
    parameter int unsigned CountEdge   = 3,   // pair count seen at n + CountEdge
    parameter int unsigned FeedEdge    = 32,  // contribution seen at n + FeedEdge
    parameter int unsigned SettleGuard = 4    // carries settled after the last term
) (
    input logic                    clk,
    input logic                    rst_n,
    input hds_dpd_record_t         top_capture_record,
    input logic                    top_capture_fb_valid,
    input hds_dpd_regs_ctrl_t      regs_adapt_ctrl,
    // Only the delay, the block length and the block start are read
    /* verilator lint_off UNUSEDSIGNAL */
    input hds_dpd_settings_t       regs_adapt_settings,
    input hds_dpd_capture_ctrl_t   update_capture_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input hds_dpd_accum_feed_t     capture_accum_feed,
    input hds_dpd_capture_status_t capture_update_status,
    input logic                    counted,
    input hds_dpd_record_t         record_s2
);

  // --------------------------------------------------------------------------
  // Reference state, from the ports
  // --------------------------------------------------------------------------
  localparam int unsigned HistoryWidth = 9;
  localparam int unsigned HistoryDepth = 1 << HistoryWidth;
  localparam int unsigned EdgeWidth = 48;
  localparam int unsigned CountPipe = CountEdge;
  localparam int unsigned FeedPipe = FeedEdge - CountEdge;
  localparam int unsigned FullPipe = FullLag + 1 - CountEdge;

  typedef logic [EdgeWidth-1:0] edge_t;

  typedef struct packed {
    logic                  beat;
    logic                  exists;
    logic                  ptr;
    logic [DelayWidth-1:0] delay;
    edge_t                 edge_number;
  } pair_info_t;

  logic                             open_now;
  logic                             flush_now;
  edge_t                            edge_q;
  edge_t                            restart_edge_q;
  logic                             restarted_q;
  edge_t                            restart_edge;
  logic                             restarted;
  hds_dpd_record_t                  history           [HistoryDepth];
  pair_info_t                       pair_info;
  pair_info_t                       pair_s            [   CountPipe];
  hds_dpd_record_t                  expected_record;
  edge_t                            open_age_q;
  int unsigned                      count_q;
  int unsigned                      limit_q;
  logic                             last_pair;
  logic                             full_s            [    FullPipe];
  logic                             feed_s            [    FeedPipe];
  logic            [IndexWidth-1:0] bin_s             [    FeedPipe];
  logic            [IndexWidth-1:0] record_bin;
  logic            [PhaseWidth-1:0] record_outphasing;
  int unsigned                      quiet_q;
  logic                             in_flight;

  assign open_now = regs_adapt_ctrl.active && (regs_adapt_ctrl.restart ||
      regs_adapt_ctrl.published || regs_adapt_ctrl.discarded || update_capture_ctrl.block_start);
  assign flush_now = open_now || !regs_adapt_ctrl.active;

  // The pair formed at this edge: edge_q + 1. A restart pulse in this cycle
  // names the edge before as r.
  assign restarted = restarted_q || (regs_adapt_ctrl.active && regs_adapt_ctrl.restart);
  assign restart_edge = (regs_adapt_ctrl.active && regs_adapt_ctrl.restart) ? edge_q :
      restart_edge_q;

  always_comb begin
    pair_info.beat = top_capture_fb_valid;
    pair_info.ptr = regs_adapt_ctrl.ptr;
    pair_info.delay = regs_adapt_settings.delay;
    pair_info.edge_number = edge_q + 1'b1;
    pair_info.exists = restarted &&
        (edge_q + 1'b1 > restart_edge + EdgeWidth'(regs_adapt_settings.delay));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_q         <= '0;
      restart_edge_q <= '0;
      restarted_q    <= 1'b0;
    end else begin
      edge_q         <= edge_q + 1'b1;
      restart_edge_q <= restart_edge;
      restarted_q    <= restarted;
    end
  end

  // Record presented at edge m, held here from edge m + 1
  always_ff @(posedge clk) begin
    history[edge_q[HistoryWidth-1:0]] <= top_capture_record;
  end

  always_ff @(posedge clk) begin
    pair_s[0] <= pair_info;
    for (int unsigned stage = 1; stage < CountPipe; stage++) begin
      pair_s[stage] <= pair_s[stage-1];
    end
  end

  // Only the line's span of the record's edge picks the entry
  /* verilator lint_off UNUSEDSIGNAL */
  edge_t record_edge;
  /* verilator lint_on UNUSEDSIGNAL */

  assign record_edge = pair_s[CountPipe-1].edge_number - EdgeWidth'(pair_s[CountPipe-1].delay);
  assign expected_record = history[record_edge[HistoryWidth-1:0]];

  // Pair count of the block, from its opening edge
  assign last_pair = counted && !open_now && (count_q + 1 == limit_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_age_q <= '0;
      count_q    <= 0;
      limit_q    <= 0;
    end else if (open_now) begin
      open_age_q <= EdgeWidth'(1);
      count_q    <= 0;
      limit_q    <= 1 << regs_adapt_settings.block_log2;
    end else begin
      open_age_q <= open_age_q + 1'b1;
      if (counted) begin
        count_q <= count_q + 1;
      end
    end
  end

  // Outcomes of each pair, dropped by a flush like the block they belong to
  assign record_outphasing = record_s2.phase1 - record_s2.phase2;
  assign record_bin = record_outphasing[PhaseWidth-1-:IndexWidth] +
      IndexWidth'(record_outphasing[FractionWidth-1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < FullPipe; stage++) begin
        full_s[stage] <= 1'b0;
      end
      for (int unsigned stage = 0; stage < FeedPipe; stage++) begin
        feed_s[stage] <= 1'b0;
      end
    end else begin
      full_s[0] <= last_pair && !flush_now;
      for (int unsigned stage = 1; stage < FullPipe; stage++) begin
        full_s[stage] <= full_s[stage-1] && !flush_now;
      end
      feed_s[0] <= counted && !flush_now;
      for (int unsigned stage = 1; stage < FeedPipe; stage++) begin
        feed_s[stage] <= feed_s[stage-1] && !flush_now;
      end
    end
  end

  always_ff @(posedge clk) begin
    bin_s[0] <= record_bin;
    for (int unsigned stage = 1; stage < FeedPipe; stage++) begin
      bin_s[stage] <= bin_s[stage-1];
    end
  end

  // Cycles since the last term could have reached the block sums
  always_comb begin
    in_flight = counted;
    for (int unsigned stage = 0; stage < FeedPipe - 1; stage++) begin
      in_flight = in_flight || feed_s[stage];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= 0;
    end else if (in_flight || open_now) begin
      quiet_q <= 0;
    end else if (quiet_q < SettleGuard) begin
      quiet_q <= quiet_q + 1;
    end
  end

  // --------------------------------------------------------------------------
  // Pairing, fill and pointer rules
  // --------------------------------------------------------------------------
  a_pair_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      counted && !open_now |-> pair_s[CountPipe-1].beat)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_pair_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      counted && !open_now |-> record_s2 == expected_record)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_pair_known :
  assert property (@(posedge clk) disable iff (!rst_n) counted |-> !$isunknown(
      record_s2.valid
  ) && !$isunknown(
      record_s2.ptr
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_fill_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      counted && !open_now |-> pair_s[CountPipe-1].exists)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_pointer :
  assert property (@(posedge clk) disable iff (!rst_n)
      counted && !open_now |-> record_s2.valid && record_s2.ptr == pair_s[CountPipe-1].ptr)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // --------------------------------------------------------------------------
  // Block
  // --------------------------------------------------------------------------
  a_after_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      counted && !open_now |-> open_age_q >= EdgeWidth'(CountEdge))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_block_size :
  assert property (@(posedge clk) disable iff (!rst_n) counted && !open_now |-> count_q < limit_q)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_full_lag :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_update_status.full == full_s[FullPipe-1])
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_sums_held :
  assert property (@(posedge clk) disable iff (!rst_n) quiet_q >= SettleGuard |=> $stable(
      capture_update_status.sums
  ) || $past(
      open_now
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // --------------------------------------------------------------------------
  // Contributions
  // --------------------------------------------------------------------------
  a_one_contribution :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_accum_feed.contrib.valid == feed_s[FeedPipe-1])
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_contribution_bin :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_accum_feed.contrib.valid |-> capture_accum_feed.contrib.bin == bin_s[FeedPipe-1])
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_clear_at_open :
  assert property (@(posedge clk) disable iff (!rst_n) open_now |=> capture_accum_feed.clear)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_clear_only_at_open :
  assert property (@(posedge clk) disable iff (!rst_n) capture_accum_feed.clear |-> $past(open_now))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_clear_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_accum_feed.clear |-> !capture_accum_feed.contrib.valid)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_contribution_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_accum_feed.contrib.valid |-> open_age_q >= EdgeWidth'(FeedEdge))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

endmodule

bind hds_dpd_capture hds_dpd_capture_checker u_checker (.*);
