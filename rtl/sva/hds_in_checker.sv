// ============================================================================
// hds_in_checker.sv : assertions bound to hds_in
// ============================================================================

module hds_in_checker
  import hds_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          s_axis_tvalid,
    input logic          s_axis_tready,
    input logic          regs_in_enable,
    input logic          regs_in_gain_ptr,
    input logic          regs_in_branch_ptr,
    input logic          in_regs_underflow,
    input logic          in_regs_saturated,
    input hds_in_polar_t in_polar_slot,
    input hds_side_t     side_s1
);

  localparam logic signed [SampleWidth-1:0] SampleLimit = 16'sh8000;  // -32768

  // --------------------------------------------------------------------------
  // Reference state
  // --------------------------------------------------------------------------
  logic       accept;
  logic       seen;
  logic [2:0] settled;  // edges since reset, up to InLatency

  assign accept = s_axis_tvalid && s_axis_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen <= 1'b0;
    end else begin
      seen <= regs_in_enable && (seen || accept);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled <= '0;
    end else if (settled != 3'(InLatency)) begin
      settled <= settled + 3'd1;
    end
  end

  // --------------------------------------------------------------------------
  // Ready
  // --------------------------------------------------------------------------
  a_ready_enable :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tready == regs_in_enable)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // Sampled on the falling edge, after the first rising edge of a reset from power-up has
  // cleared the enable register.
  a_ready_reset :
  assert property (@(negedge clk) !rst_n |-> !s_axis_tready)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // --------------------------------------------------------------------------
  // Underflow pulses
  // --------------------------------------------------------------------------
  a_underflow_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      (settled != '0) |-> in_regs_underflow == $past(
      regs_in_enable && seen && !s_axis_tvalid
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_underflow_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_regs_underflow |-> side_s1.idle && side_s1.live)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // --------------------------------------------------------------------------
  // Slot entry
  // --------------------------------------------------------------------------
  a_live_entry :
  assert property (@(posedge clk) disable iff (!rst_n) (settled != '0) |-> side_s1.live)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_valid_entry :
  assert property (@(posedge clk) disable iff (!rst_n) (settled != '0) |-> side_s1.valid == $past(
      accept
  ) && side_s1.idle == !side_s1.valid && !side_s1.saturated && !side_s1.upper && !side_s1.lower &&
      !side_s1.zero)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_tag_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      (settled != '0) |-> side_s1.gain_tag == $past(
      regs_in_gain_ptr
  ) && side_s1.branch_tag == $past(
      regs_in_branch_ptr
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      (settled == 3'(InLatency)) |-> in_polar_slot.side.live
                                     && in_polar_slot.side.valid == $past(
      accept, InLatency
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_tag_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      (settled == 3'(InLatency))
      |-> in_polar_slot.side.gain_tag == $past(
      regs_in_gain_ptr, InLatency
  ) && in_polar_slot.side.branch_tag == $past(
      regs_in_branch_ptr, InLatency
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // --------------------------------------------------------------------------
  // Sideband of the slot handed on
  // --------------------------------------------------------------------------
  a_valid_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_polar_slot.side.valid |-> in_polar_slot.side.live)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_idle_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_polar_slot.side.live |-> in_polar_slot.side.idle == !in_polar_slot.side.valid)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_polar_slot.side.live && in_polar_slot.side.idle
      |-> in_polar_slot.i == '0 && in_polar_slot.q == '0)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_flags_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      !in_polar_slot.side.upper && !in_polar_slot.side.lower && !in_polar_slot.side.zero)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_saturated_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_polar_slot.side.saturated |-> in_polar_slot.side.valid)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_saturated_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_regs_saturated == (in_polar_slot.side.saturated && in_polar_slot.side.valid))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_symmetric :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_polar_slot.side.live |-> in_polar_slot.i != SampleLimit && in_polar_slot.q != SampleLimit)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

endmodule

bind hds_in hds_in_checker u_checker (.*);
