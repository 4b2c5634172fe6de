// ============================================================================
// hds_in_formal_checker.sv : proved input unit properties, for simulation
// ============================================================================

module hds_in_formal_checker
  import hds_pkg::*;
(
    // The checker reads only the sideband of the slot
    /* verilator lint_off UNUSEDSIGNAL */
    input logic          clk,
    input logic          rst_n,
    input logic          s_axis_tvalid,
    input logic          s_axis_tready,
    input logic          regs_in_enable,
    input logic          in_regs_saturated,
    input hds_in_polar_t in_polar_slot
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned CountWidth = 8;

  // ==========================================================================
  // Beats accepted and slots handed on
  // ==========================================================================
  logic                  accept;
  logic [ InLatency-1:0] accept_line_q;
  logic [CountWidth-1:0] settled_q;
  logic [CountWidth-1:0] in_flight;
  logic [CountWidth-1:0] line_count;

  assign accept = s_axis_tvalid && s_axis_tready;

  hds_in_reference u_reference (
      .clk          (clk),
      .rst_n        (rst_n),
      .accept       (accept),
      .slot_valid   (in_polar_slot.side.valid),
      .accept_line_q(accept_line_q),
      .settled_q    (settled_q),
      .in_flight    (in_flight),
      .line_count   (line_count)
  );

  // ==========================================================================
  // Properties
  // ==========================================================================
  // Every accepted beat leaves once, InLatency edges later
  a_beats_balance :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_flight == line_count && in_flight <= CountWidth'(InLatency))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_beat_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_polar_slot.side.valid == accept_line_q[InLatency-1])
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_no_extra_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_polar_slot.side.valid |-> in_flight != '0)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // Slots from before the first edge after reset carry nothing
  a_live_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_polar_slot.side.live == (settled_q == CountWidth'(InLatency)))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_dead_slot_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      !in_polar_slot.side.live |-> in_polar_slot.side == '0)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_saturated_output :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_regs_saturated == in_polar_slot.side.saturated)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_ready_follows_enable :
  assert property (@(posedge clk) s_axis_tready == regs_in_enable)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

endmodule

bind hds_in hds_in_formal_checker u_formal_checker (.*);
