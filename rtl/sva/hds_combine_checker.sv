// ============================================================================
// hds_combine_checker.sv : assertions bound to hds_combine
// ============================================================================

module hds_combine_checker
  import hds_pkg::*;
#(
    parameter bit CARTESIAN = 1'b1
) (
    input logic                    clk,
    input logic                    rst_n,
    input hds_asin_combine_t       asin_combine_slot,
    input hds_branch_bank_t  [1:0] regs_combine_branch_bank,
    input hds_branch_out_t         combine_out_branch,
    input logic              [1:0] control_s               [1:combine_latency(CARTESIAN)-1]
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam int unsigned Latency = combine_latency(CARTESIAN);
  localparam int unsigned ControlStages = Latency - 1;
  localparam int unsigned ControlLive = 1;
  localparam int unsigned ControlValid = 0;
  localparam int unsigned ThetaRound = ThetaWidth - PhaseWidth;
  localparam int unsigned PowerWidth = 2 * CartWidth + 1;

  // 8000 * 10^(-+0.01 / 20) is 7990.8 and 8009.2
  localparam logic [PowerWidth-1:0] PowerMin = PowerWidth'(7991 * 7991);
  localparam logic [PowerWidth-1:0] PowerMax = PowerWidth'(8009 * 8009);

  // Phase words at least this far inside a quadrant must show its signs.
  localparam logic [PhaseWidth-3:0] QuadrantMargin = 14'd256;

  typedef logic [PhaseWidth-1:0] phase_t;
  typedef logic signed [CartWidth-1:0] cart_t;

  localparam cart_t IdleQ = CARTESIAN ? cart_t'(CartAmp) : '0;

  localparam hds_branch_out_t IdleOut = '{
      valid: 1'b0,
      phase1: IdlePhase1,
      phase2: IdlePhase2,
      i1: '0,
      q1: IdleQ,
      i2: '0,
      q2: -IdleQ
  };

  function automatic logic [PowerWidth-1:0] power(cart_t i, cart_t q);
    logic signed [PowerWidth-1:0] wide_i;
    logic signed [PowerWidth-1:0] wide_q;
    wide_i = PowerWidth'(i);
    wide_q = PowerWidth'(q);
    return $unsigned(wide_i * wide_i + wide_q * wide_q);
  endfunction

  // I and Q signs against the quadrant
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
  // Reference delay line
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic   live;
    logic   valid;
    phase_t phase_sum;
  } entry_t;

  entry_t       entry_d;
  entry_t       entry_s      [1:Latency];
  logic         in_tag;
  phase_t       theta16;
  phase_t       offset_sum;
  logic   [7:0] settle_count;
  logic         settled;

  assign in_tag = asin_combine_slot.side.branch_tag;
  assign offset_sum = regs_combine_branch_bank[in_tag].offset1 +
      regs_combine_branch_bank[in_tag].offset2;
  assign theta16    = asin_combine_slot.theta[ThetaWidth-1:ThetaRound] +
      phase_t'(asin_combine_slot.theta[ThetaRound-1]);

  // phase1 + phase2 of the slot, whatever the angles and offsets
  assign entry_d = '{
          live: asin_combine_slot.side.live,
          valid: asin_combine_slot.side.valid,
          phase_sum:
          (
          theta16 << 1
          ) +
          asin_combine_slot.alpha1
          -
          asin_combine_slot.alpha2
          +
          offset_sum
      };

  always_ff @(posedge clk) begin
    entry_s[1] <= entry_d;
    for (int unsigned stage = 2; stage <= Latency; stage++) begin
      entry_s[stage] <= entry_s[stage-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_count <= '0;
    end else if (!settled) begin
      settle_count <= settle_count + 8'd1;
    end
  end

  assign settled = (settle_count >= 8'(Latency));

  // --------------------------------------------------------------------------
  // Valid, live and the idle pair
  // --------------------------------------------------------------------------
  a_input_valid_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      asin_combine_slot.side.valid |-> asin_combine_slot.side.live)
  else begin
    hds_sva_pkg::failed();
    $error("hds_combine: valid slot that is not live");
  end

  for (genvar stage = 1; stage <= ControlStages; stage++) begin : g_stage
    a_stage_valid_live :
    assert property (@(posedge clk) disable iff (!rst_n)
        control_s[stage][ControlValid] |-> control_s[stage][ControlLive])
    else begin
      hds_sva_pkg::failed();
      $error("hds_combine: stage %0d holds a valid slot that is not live", stage);
    end
  end

  a_output_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(combine_out_branch))
  else begin
    hds_sva_pkg::failed();
    $error("hds_combine: unknown output");
  end

  a_fill_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !settled |-> combine_out_branch == IdleOut)
  else begin
    hds_sva_pkg::failed();
    $error("hds_combine: output not idle after reset");
  end

  a_idle_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && !entry_s[Latency].live |-> combine_out_branch == IdleOut)
  else begin
    hds_sva_pkg::failed();
    $error("hds_combine: slot not live left without the idle pair");
  end

  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled |-> combine_out_branch.valid == (entry_s[Latency].live && entry_s[Latency].valid))
  else begin
    hds_sva_pkg::failed();
    $error("hds_combine: valid not delayed by %0d cycles", Latency);
  end

  // Both branches of one slot leave together and match theta, angles and offsets.
  a_branch_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && entry_s[Latency].live |->
      phase_t'(combine_out_branch.phase1 + combine_out_branch.phase2) ==
      entry_s[Latency].phase_sum)
  else begin
    hds_sva_pkg::failed();
    $error("hds_combine: phase1 + phase2 differs from its slot");
  end

  // --------------------------------------------------------------------------
  // Cartesian outputs
  // --------------------------------------------------------------------------
  if (CARTESIAN) begin : g_cartesian
    // A rotator word that wrapped would leave the amplitude far from 8000, so
    // these also stand for the rotators' overflow check.
    a_amplitude1 :
    assert property (@(posedge clk) disable iff (!rst_n) power(
        combine_out_branch.i1, combine_out_branch.q1
    ) inside {[PowerMin : PowerMax]})
    else begin
      hds_sva_pkg::failed();
      $error("hds_combine: branch 1 amplitude out of range");
    end

    a_amplitude2 :
    assert property (@(posedge clk) disable iff (!rst_n) power(
        combine_out_branch.i2, combine_out_branch.q2
    ) inside {[PowerMin : PowerMax]})
    else begin
      hds_sva_pkg::failed();
      $error("hds_combine: branch 2 amplitude out of range");
    end

    a_quadrant1 :
    assert property (@(posedge clk) disable iff (!rst_n) quadrant_ok(
        combine_out_branch.phase1, combine_out_branch.i1, combine_out_branch.q1
    ))
    else begin
      hds_sva_pkg::failed();
      $error("hds_combine: branch 1 I/Q not in the quadrant of its phase word");
    end

    a_quadrant2 :
    assert property (@(posedge clk) disable iff (!rst_n) quadrant_ok(
        combine_out_branch.phase2, combine_out_branch.i2, combine_out_branch.q2
    ))
    else begin
      hds_sva_pkg::failed();
      $error("hds_combine: branch 2 I/Q not in the quadrant of its phase word");
    end
  end else begin : g_phase_only
    a_cartesian_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        combine_out_branch.i1 == '0 && combine_out_branch.q1 == '0 &&
        combine_out_branch.i2 == '0 && combine_out_branch.q2 == '0)
    else begin
      hds_sva_pkg::failed();
      $error("hds_combine: Cartesian outputs not zero in the phase-only build");
    end
  end

endmodule

bind hds_combine hds_combine_checker #(.CARTESIAN(CARTESIAN)) u_checker (.*);
