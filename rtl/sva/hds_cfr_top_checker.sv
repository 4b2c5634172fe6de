// ============================================================================
// hds_cfr_top_checker.sv : assertions bound to hds_cfr_top
// ============================================================================

module hds_cfr_top_checker
  import hds_cfr_pkg::*;
#(
    parameter int unsigned STAGES      = 2,
    parameter int unsigned HALF_LENGTH = 32
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic          [31:0] s_axis_tdata,
    input logic                 s_axis_tvalid,
    input logic                 s_axis_tready,
    input logic          [31:0] m_axis_tdata,
    input logic                 m_axis_tvalid,
    input logic                 m_axis_tready,
    input logic                 regs_top_enable,
    input logic                 regs_top_ptr,
    input logic                 top_regs_underflow,
    input logic                 top_regs_overflow,
    input hds_cfr_slot_t        cascade_slot      [STAGES+1]
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam int unsigned Latency = engine_latency(STAGES, HALF_LENGTH);
  localparam int unsigned SettleWidth = $clog2(Latency + 1);
  localparam int unsigned EpochSettle = 2;

  // --------------------------------------------------------------------------
  // Reference state
  // --------------------------------------------------------------------------
  hds_cfr_slot_t                   input_slot;
  hds_cfr_slot_t                   arrive_slot;
  logic                            accept;
  logic                            seen;
  logic                            accept_s     [1:Latency];
  logic          [SettleWidth-1:0] settle_count;
  logic                            settled;
  logic                            first_seen;
  logic          [SettleWidth-1:0] first_age;

  assign input_slot  = cascade_slot[0];
  assign arrive_slot = cascade_slot[STAGES];
  assign accept      = s_axis_tvalid && s_axis_tready;

  // A beat accepted since the enable last rose
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen <= 1'b0;
    end else begin
      seen <= regs_top_enable && (seen || accept);
    end
  end

  always_ff @(posedge clk) begin
    accept_s[1] <= accept;
    for (int unsigned stage = 2; stage <= Latency; stage++) begin
      accept_s[stage] <= accept_s[stage-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_count <= '0;
    end else if (!settled) begin
      settle_count <= settle_count + 1'b1;
    end
  end

  assign settled = (settle_count == SettleWidth'(Latency));

  // Edges since the first beat accepted after reset, up to the latency
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_seen <= 1'b0;
      first_age  <= '0;
    end else if (!first_seen) begin
      first_seen <= accept;
      first_age  <= SettleWidth'(accept);
    end else if (first_age != SettleWidth'(Latency)) begin
      first_age <= first_age + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Input port
  // --------------------------------------------------------------------------
  a_ready_enable :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tready == regs_top_enable)
  else begin
    hds_sva_pkg::failed();
    $error("hds_cfr_top: s_axis_tready differs from ENABLE");
  end

  // Sampled on the falling edge, after the first rising edge of a reset from
  // power-up has cleared the enable register.
  a_ready_reset :
  assert property (@(negedge clk) !rst_n |-> !s_axis_tready)
  else begin
    hds_sva_pkg::failed();
    $error("hds_cfr_top: s_axis_tready high in reset");
  end

  a_input_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(s_axis_tvalid))
  else begin
    hds_sva_pkg::failed();
    $error("hds_cfr_top: unknown s_axis_tvalid");
  end

  a_input_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !$isunknown(s_axis_tdata))
  else begin
    hds_sva_pkg::failed();
    $error("hds_cfr_top: unknown data in an accepted beat");
  end

  a_underflow_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      top_regs_underflow == (regs_top_enable && seen && !s_axis_tvalid))
  else begin
    hds_sva_pkg::failed();
    $error("hds_cfr_top: underflow event differs from its rule");
  end

  // --------------------------------------------------------------------------
  // Input register
  // --------------------------------------------------------------------------
  a_slot_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      (settle_count != '0)
      |-> input_slot.side.valid == $past(
      accept
  ) && input_slot.side.tag == $past(
      regs_top_ptr
  ))
  else begin
    hds_sva_pkg::failed();
    $error("hds_cfr_top: input slot valid or tag differs from the accepted beat");
  end

  a_slot_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      (settle_count != '0) && input_slot.side.valid
      |-> {input_slot.q, input_slot.i} == $past(
      s_axis_tdata
  ))
  else begin
    hds_sva_pkg::failed();
    $error("hds_cfr_top: input slot data differs from the accepted beat");
  end

  a_slot_gap_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      (settle_count != '0) && !input_slot.side.valid
      |-> input_slot.i == '0 && input_slot.q == '0)
  else begin
    hds_sva_pkg::failed();
    $error("hds_cfr_top: gap slot with data at the input register");
  end

  // The epoch of the entering slots moves by one at the edge after a rise of
  // ENABLE and stays put otherwise. After reset it is zero.
  a_epoch_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      (settle_count == '0) |-> input_slot.side.epoch == '0)
  else begin
    hds_sva_pkg::failed();
    $error("hds_cfr_top: epoch not zero after reset");
  end

  a_epoch_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      (settle_count >= SettleWidth'(EpochSettle))
      |-> input_slot.side.epoch == $past(
      input_slot.side.epoch
  ) + EpochWidth'($past(
      regs_top_enable
  ) && !$past(
      regs_top_enable, 2
  )))
  else begin
    hds_sva_pkg::failed();
    $error("hds_cfr_top: epoch changed without a rise of ENABLE");
  end

  // --------------------------------------------------------------------------
  // Latency
  // --------------------------------------------------------------------------
  a_arrive_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      (settle_count >= SettleWidth'(Latency - 1))
      |-> arrive_slot.side.valid == accept_s[Latency-1])
  else begin
    hds_sva_pkg::failed();
    $error("hds_cfr_top: slot reaches the output register off %0d cycles", Latency - 1);
  end

  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) settled && $past(
      !m_axis_tvalid || m_axis_tready
  ) |-> m_axis_tvalid == accept_s[Latency])
  else begin
    hds_sva_pkg::failed();
    $error("hds_cfr_top: m_axis_tvalid not delayed by %0d cycles", Latency);
  end

  a_fill_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> first_seen && first_age == SettleWidth'(Latency))
  else begin
    hds_sva_pkg::failed();
    $error("hds_cfr_top: output valid within %0d cycles of the first beat after reset", Latency);
  end

  // --------------------------------------------------------------------------
  // Output port and hold register
  // --------------------------------------------------------------------------
  a_valid_reset :
  assert property (@(negedge clk) !rst_n |-> !m_axis_tvalid)
  else begin
    hds_sva_pkg::failed();
    $error("hds_cfr_top: m_axis_tvalid high in reset");
  end

  a_output_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      m_axis_tvalid
  ) && (!m_axis_tvalid || !$isunknown(
      m_axis_tdata
  )))
  else begin
    hds_sva_pkg::failed();
    $error("hds_cfr_top: unknown output beat");
  end

  a_output_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ))
  else begin
    hds_sva_pkg::failed();
    $error("hds_cfr_top: held beat withdrawn or changed before acceptance");
  end

  a_output_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!m_axis_tvalid || m_axis_tready) && arrive_slot.side.valid
      |=> m_axis_tvalid && m_axis_tdata == $past(
      {arrive_slot.q, arrive_slot.i}
  ))
  else begin
    hds_sva_pkg::failed();
    $error("hds_cfr_top: arriving beat not loaded into the free output register");
  end

  a_output_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!m_axis_tvalid || m_axis_tready) && !arrive_slot.side.valid |=> !m_axis_tvalid)
  else begin
    hds_sva_pkg::failed();
    $error("hds_cfr_top: gap slot presented at the output");
  end

  a_overflow_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      top_regs_overflow == (m_axis_tvalid && !m_axis_tready && arrive_slot.side.valid))
  else begin
    hds_sva_pkg::failed();
    $error("hds_cfr_top: overflow event differs from a valid slot at a full held output");
  end

endmodule

bind hds_cfr_top hds_cfr_top_checker #(
    .STAGES     (STAGES),
    .HALF_LENGTH(HALF_LENGTH)
) u_checker (.*);
