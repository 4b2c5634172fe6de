// ============================================================================
// hds_dpd_top_checker.sv : assertions bound to hds_dpd_top
// ============================================================================

module hds_dpd_top_checker
  import hds_dpd_pkg::*;
#(
    parameter bit CARTESIAN = 1'b1,
    parameter bit ADAPT     = 1'b1
) (
    // The checker reads only some fields of the structs
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                clk,
    input logic                                rst_n,
    input logic                                in_valid,
    input logic               [PhaseWidth-1:0] in_phase1,
    input logic               [PhaseWidth-1:0] in_phase2,
    input logic                                out_valid,
    input logic               [PhaseWidth-1:0] out_phase1,
    input logic               [PhaseWidth-1:0] out_phase2,
    input logic signed        [ CartWidth-1:0] out_i1,
    input logic signed        [ CartWidth-1:0] out_q1,
    input logic signed        [ CartWidth-1:0] out_i2,
    input logic signed        [ CartWidth-1:0] out_q2,
    input logic               [          31:0] fb_axis_tdata,
    input logic                                fb_axis_tvalid,
    input logic                                fb_axis_tready,
    input logic                                regs_top_enable,
    input hds_dpd_regs_ctrl_t                  regs_adapt_ctrl,
    input hds_dpd_slot_t                       top_apply_slot,
    input hds_dpd_corrected_t                  apply_top_slot,
    input hds_dpd_record_t                     top_capture_record,
    input logic                                top_capture_fb_valid
    /* verilator lint_on UNUSEDSIGNAL */
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam int unsigned Latency = path_latency(CARTESIAN);
  localparam int unsigned AlignEdges = Latency - ApplyLatency;
  localparam int unsigned AgeWidth = $clog2(Latency + 2);
  localparam int unsigned CartPowerWidth = 2 * CartWidth + 1;

  // 8000 * 10^(-+0.01 / 20) is 7990.8 and 8009.2
  localparam logic [CartPowerWidth-1:0] PowerMin = CartPowerWidth'(7991 * 7991);
  localparam logic [CartPowerWidth-1:0] PowerMax = CartPowerWidth'(8009 * 8009);

  // Phase words at least this far inside a quadrant must show its signs
  localparam logic [PhaseWidth-3:0] QuadrantMargin = 14'd256;

  typedef logic [PhaseWidth-1:0] phase_t;
  typedef logic signed [CartWidth-1:0] cart_t;

  localparam cart_t IdleQ = CARTESIAN ? cart_t'(CartAmp) : '0;

  function automatic logic [CartPowerWidth-1:0] power(cart_t i, cart_t q);
    logic signed [CartPowerWidth-1:0] wide_i;
    logic signed [CartPowerWidth-1:0] wide_q;
    wide_i = CartPowerWidth'(i);
    wide_q = CartPowerWidth'(q);
    return $unsigned(wide_i * wide_i + wide_q * wide_q);
  endfunction

  function automatic logic quadrant_ok(phase_t phase, cart_t i, cart_t q);
    logic [PhaseWidth-3:0] position;
    position = phase[PhaseWidth-3:0];
    if (position < QuadrantMargin || position > ~QuadrantMargin) begin
      return 1'b1;
    end
    case (phase[PhaseWidth-1-:2])
      2'd0:    return i > 0 && q > 0;
      2'd1:    return i < 0 && q > 0;
      2'd2:    return i < 0 && q < 0;
      default: return i > 0 && q < 0;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Entered slots
  // --------------------------------------------------------------------------
  // entered_s[n] holds what the input port offered n edges ago. live and
  // valid are cleared by reset, so nothing from before a reset is expected.
  typedef struct packed {
    logic live;
    logic valid;
  } control_t;

  typedef struct packed {
    logic   enable;
    logic   ptr;
    phase_t phase1;
    phase_t phase2;
  } entered_t;

  control_t                control_s  [1:Latency+1];
  entered_t                entered_s  [1:Latency+1];
  logic                    first_seen;
  logic     [AgeWidth-1:0] first_age;
  logic     [AgeWidth-1:0] reset_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stage = 1; stage <= Latency + 1; stage++) begin
        control_s[stage] <= '0;
      end
    end else begin
      control_s[1] <= '{live: 1'b1, valid: in_valid};
      for (int unsigned stage = 2; stage <= Latency + 1; stage++) begin
        control_s[stage] <= control_s[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    entered_s[1] <= '{
        enable: regs_top_enable,
        ptr: regs_adapt_ctrl.ptr,
        phase1: in_phase1,
        phase2: in_phase2
    };
    for (int unsigned stage = 2; stage <= Latency + 1; stage++) begin
      entered_s[stage] <= entered_s[stage-1];
    end
  end

  // Edges since the first valid sample after reset, up to the latency
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_seen <= 1'b0;
      first_age  <= '0;
    end else if (!first_seen) begin
      first_seen <= in_valid;
    end else if (first_age != AgeWidth'(Latency)) begin
      first_age <= first_age + 1'b1;
    end
  end

  // Edges since reset, up to one past the latency
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_age <= '0;
    end else if (reset_age != AgeWidth'(Latency + 1)) begin
      reset_age <= reset_age + 1'b1;
    end
  end

  // Only the record checks of the default build read the pointer
  /* verilator lint_off UNUSEDSIGNAL */
  control_t presented_control;
  entered_t presented;
  /* verilator lint_on UNUSEDSIGNAL */

  assign presented_control = control_s[Latency+1];
  assign presented         = entered_s[Latency+1];

  // Corrected words and valid of the apply unit, delayed to the outputs
  typedef struct packed {
    logic   valid;
    phase_t corrected1;
    phase_t corrected2;
  } applied_t;

  applied_t applied_s[1:AlignEdges];

  always_ff @(posedge clk) begin
    applied_s[1] <= '{
        valid: apply_top_slot.valid,
        corrected1: apply_top_slot.corrected1,
        corrected2: apply_top_slot.corrected2
    };
    for (int unsigned stage = 2; stage <= AlignEdges; stage++) begin
      applied_s[stage] <= applied_s[stage-1];
    end
  end

  // --------------------------------------------------------------------------
  // Input register
  // --------------------------------------------------------------------------
  a_slot_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_age != '0
      |-> top_apply_slot.live && top_apply_slot.valid == control_s[1].valid &&
      top_apply_slot.enable == entered_s[1].enable && top_apply_slot.ptr == entered_s[1].ptr &&
      top_apply_slot.phase1 == entered_s[1].phase1 && top_apply_slot.phase2 == entered_s[1].phase2)
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_top: input slot differs from the port and the enable and pointer");
  end

  a_slot_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_age == '0 |-> !top_apply_slot.live && !top_apply_slot.valid)
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_top: live or valid slot in the input register after reset");
  end

  a_input_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(in_valid))
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_top: unknown in_valid");
  end

  // --------------------------------------------------------------------------
  // Latency, gaps and the idle pair
  // --------------------------------------------------------------------------
  // Each slot leaves exactly Latency edges after it entered, with its own
  // in_valid, so gaps keep their positions. This also keeps out_valid low
  // through the first Latency edges after reset unless a sample entered.
  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == presented_control.valid)
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_top: out_valid not in_valid of %0d edges before", Latency);
  end

  a_fill_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> first_seen && first_age == AgeWidth'(Latency))
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_top: output valid within %0d edges of the first sample after reset", Latency);
  end

  a_idle_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      !presented_control.live
      |-> !out_valid && out_phase1 == IdlePhase1 && out_phase2 == IdlePhase2 &&
      out_i1 == '0 && out_q1 == IdleQ && out_i2 == '0 && out_q2 == -IdleQ)
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_top: outputs other than the idle pair before the first live slot");
  end

  // Sampled on the falling edge, after the reset has loaded the registers
  a_reset_outputs :
  assert property (@(negedge clk) !rst_n
      |-> !out_valid && out_phase1 == IdlePhase1 && out_phase2 == IdlePhase2 &&
      out_i1 == '0 && out_q1 == IdleQ && out_i2 == '0 && out_q2 == -IdleQ)
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_top: outputs other than the idle pair in reset");
  end

  a_output_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {out_valid, out_phase1, out_phase2, out_i1, out_q1, out_i2, out_q2}
  ))
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_top: unknown output");
  end

  // --------------------------------------------------------------------------
  // Both branches of one slot
  // --------------------------------------------------------------------------
  a_branch_alignment :
  assert property (@(posedge clk) disable iff (!rst_n)
      presented_control.live
      |-> out_valid == applied_s[AlignEdges].valid &&
      out_phase1 == applied_s[AlignEdges].corrected1 &&
      out_phase2 == applied_s[AlignEdges].corrected2)
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_top: branches not presented with their slot's corrected words");
  end

  a_disabled_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      presented_control.live && !presented.enable
      |-> out_phase1 == presented.phase1 && out_phase2 == presented.phase2)
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_top: slot entered with ENABLE clear left changed");
  end

  if (CARTESIAN) begin : g_cartesian
    a_amplitude1 :
    assert property (@(posedge clk) disable iff (!rst_n) power(
        out_i1, out_q1
    ) inside {[PowerMin : PowerMax]})
    else begin
      hds_sva_pkg::failed();
      $error("hds_dpd_top: branch 1 amplitude out of range");
    end

    a_amplitude2 :
    assert property (@(posedge clk) disable iff (!rst_n) power(
        out_i2, out_q2
    ) inside {[PowerMin : PowerMax]})
    else begin
      hds_sva_pkg::failed();
      $error("hds_dpd_top: branch 2 amplitude out of range");
    end

    // I/Q in the quadrant of the phase word beside it, so both branches and
    // their I/Q leave in one cycle
    a_quadrant1 :
    assert property (@(posedge clk) disable iff (!rst_n) quadrant_ok(out_phase1, out_i1, out_q1))
    else begin
      hds_sva_pkg::failed();
      $error("hds_dpd_top: branch 1 I/Q not in the quadrant of its phase word");
    end

    a_quadrant2 :
    assert property (@(posedge clk) disable iff (!rst_n) quadrant_ok(out_phase2, out_i2, out_q2))
    else begin
      hds_sva_pkg::failed();
      $error("hds_dpd_top: branch 2 I/Q not in the quadrant of its phase word");
    end
  end else begin : g_phase_only
    a_cartesian_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_i1 == '0 && out_q1 == '0 && out_i2 == '0 && out_q2 == '0)
    else begin
      hds_sva_pkg::failed();
      $error("hds_dpd_top: Cartesian outputs not zero in the phase build");
    end
  end

  // --------------------------------------------------------------------------
  // Feedback port
  // --------------------------------------------------------------------------
  a_ready_reset :
  assert property (@(negedge clk) !rst_n |-> !fb_axis_tready)
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_top: fb_axis_tready high in reset");
  end

  a_feedback_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(fb_axis_tvalid))
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_top: unknown fb_axis_tvalid");
  end

  a_feedback_data_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      fb_axis_tvalid && fb_axis_tready |-> !$isunknown(
      fb_axis_tdata
  ))
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_top: unknown data in an accepted feedback beat");
  end

  if (ADAPT) begin : g_adaptation
    a_ready_first_edge :
    assert property (@(posedge clk) disable iff (!rst_n) reset_age == '0 |-> !fb_axis_tready)
    else begin
      hds_sva_pkg::failed();
      $error("hds_dpd_top: fb_axis_tready high at the first edge after reset");
    end

    a_ready_after_first_edge :
    assert property (@(posedge clk) disable iff (!rst_n) reset_age != '0 |-> fb_axis_tready)
    else begin
      hds_sva_pkg::failed();
      $error("hds_dpd_top: fb_axis_tready low after the first edge after reset");
    end

    // ------------------------------------------------------------------------
    // Record and accepted beats toward the estimator
    // ------------------------------------------------------------------------
    a_accepted_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
        top_capture_fb_valid == (fb_axis_tvalid && fb_axis_tready))
    else begin
      hds_sva_pkg::failed();
      $error("hds_dpd_top: feedback beat to the estimator differs from the handshake");
    end

    a_record_valid :
    assert property (@(posedge clk) disable iff (!rst_n) top_capture_record.valid == out_valid)
    else begin
      hds_sva_pkg::failed();
      $error("hds_dpd_top: record valid differs from out_valid");
    end

    a_record_fields :
    assert property (@(posedge clk) disable iff (!rst_n)
        presented_control.live
        |-> top_capture_record.ptr == presented.ptr &&
        top_capture_record.phase1 == presented.phase1 &&
        top_capture_record.phase2 == presented.phase2 &&
        top_capture_record.corrected1 == out_phase1 &&
        top_capture_record.corrected2 == out_phase2)
    else begin
      hds_sva_pkg::failed();
      $error("hds_dpd_top: record differs from the presented sample");
    end
  end else begin : g_no_adapt
    a_ready_low :
    assert property (@(posedge clk) !fb_axis_tready)
    else begin
      hds_sva_pkg::failed();
      $error("hds_dpd_top: fb_axis_tready high in a build without adaptation");
    end
  end

endmodule

bind hds_dpd_top hds_dpd_top_checker #(
    .CARTESIAN(CARTESIAN),
    .ADAPT    (ADAPT)
) u_checker (.*);
