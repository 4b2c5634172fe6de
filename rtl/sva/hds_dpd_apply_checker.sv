// ============================================================================
// hds_dpd_apply_checker.sv : assertions bound to hds_dpd_apply
// ============================================================================

module hds_dpd_apply_checker
  import hds_dpd_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input hds_dpd_slot_t            top_apply_slot,
    input hds_dpd_table_t     [1:0] regs_apply_table1,
    input hds_dpd_table_t     [1:0] regs_apply_table2,
    input hds_dpd_corrected_t       apply_top_slot
);

  // --------------------------------------------------------------------------
  // Reference interpolation
  // --------------------------------------------------------------------------
  localparam int unsigned RoundShift = FractionWidth + EntryFraction;

  typedef logic [PhaseWidth-1:0] phase_t;

  // acc = T[i] * 2^10 + f * (T[j] - T[i]), rounded once to the phase LSB
  function automatic phase_t correction(hds_dpd_table_t entries, phase_t delta);
    logic   [IndexWidth-1:0] index;
    logic   [IndexWidth-1:0] next;
    longint                  fraction;
    longint                  base;
    longint                  acc;
    index    = delta[PhaseWidth-1-:IndexWidth];
    next     = index + 1'b1;
    fraction = longint'(delta[FractionWidth-1:0]);
    base     = longint'(entries[index]);
    acc      = base * (longint'(1) << FractionWidth) + fraction * (longint'(entries[next]) - base);
    return phase_t'((acc + (longint'(1) << (RoundShift - 1))) >>> RoundShift);
  endfunction

  // --------------------------------------------------------------------------
  // Expected slots
  // --------------------------------------------------------------------------
  // The expected words use the tables as they stand in the cycle after the
  // slot enters. The copy that a slot names holds still until after its
  // entries are read, so this is the value the unit must use.
  typedef struct packed {
    logic live;
    logic valid;
  } control_t;

  typedef struct packed {
    logic   enable;
    logic   ptr;
    phase_t phase1;
    phase_t phase2;
    phase_t corrected1;
    phase_t corrected2;
  } expect_t;

  control_t control_s[1:ApplyLatency];
  expect_t expect_d;
  expect_t expect_s[1:ApplyLatency];
  phase_t slot_delta;

  assign slot_delta = top_apply_slot.phase1 - top_apply_slot.phase2;

  always_comb begin
    expect_d = '{
        enable: top_apply_slot.enable,
        ptr: top_apply_slot.ptr,
        phase1: top_apply_slot.phase1,
        phase2: top_apply_slot.phase2,
        corrected1: top_apply_slot.phase1,
        corrected2: top_apply_slot.phase2
    };
    if (top_apply_slot.enable) begin
      expect_d.corrected1 = top_apply_slot.phase1 +
          correction(regs_apply_table1[top_apply_slot.ptr], slot_delta);
      expect_d.corrected2 = top_apply_slot.phase2 +
          correction(regs_apply_table2[top_apply_slot.ptr], slot_delta);
    end
  end

  // Cleared by reset, so the slots in flight at reset are expected to vanish
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stage = 1; stage <= ApplyLatency; stage++) begin
        control_s[stage] <= '0;
      end
    end else begin
      control_s[1] <= '{live: top_apply_slot.live, valid: top_apply_slot.valid};
      for (int unsigned stage = 2; stage <= ApplyLatency; stage++) begin
        control_s[stage] <= control_s[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    expect_s[1] <= expect_d;
    for (int unsigned stage = 2; stage <= ApplyLatency; stage++) begin
      expect_s[stage] <= expect_s[stage-1];
    end
  end

  control_t arrive_control;
  expect_t  arrive;

  assign arrive_control = control_s[ApplyLatency];
  assign arrive = expect_s[ApplyLatency];

  // --------------------------------------------------------------------------
  // Input slot
  // --------------------------------------------------------------------------
  a_input_valid_live :
  assert property (@(posedge clk) disable iff (!rst_n) top_apply_slot.valid |-> top_apply_slot.live)
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_apply: valid slot that is not live");
  end

  a_input_known :
  assert property (@(posedge clk) disable iff (!rst_n) top_apply_slot.live |-> !$isunknown(
      top_apply_slot
  ))
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_apply: unknown field in a live input slot");
  end

  // --------------------------------------------------------------------------
  // Latency and slot fields
  // --------------------------------------------------------------------------
  a_control_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply_top_slot.live == arrive_control.live &&
      apply_top_slot.valid == arrive_control.valid)
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_apply: live or valid not delayed by %0d cycles", ApplyLatency);
  end

  a_slot_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      arrive_control.live
      |-> apply_top_slot.ptr == arrive.ptr && apply_top_slot.phase1 == arrive.phase1 &&
      apply_top_slot.phase2 == arrive.phase2)
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_apply: pointer or phase words differ from the slot that entered");
  end

  a_output_known :
  assert property (@(posedge clk) disable iff (!rst_n) arrive_control.live |-> !$isunknown(
      apply_top_slot
  ))
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_apply: unknown field in a live output slot");
  end

  // --------------------------------------------------------------------------
  // Corrected phase words
  // --------------------------------------------------------------------------
  a_disabled_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      arrive_control.live && !arrive.enable
      |-> apply_top_slot.corrected1 == arrive.phase1 &&
      apply_top_slot.corrected2 == arrive.phase2)
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_apply: disabled slot not passed bit for bit");
  end

  a_corrected1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      arrive_control.live |-> apply_top_slot.corrected1 == arrive.corrected1)
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_apply: branch 1 corrected to %h, expected %h",
           $sampled(apply_top_slot.corrected1), $sampled(arrive.corrected1));
  end

  a_corrected2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      arrive_control.live |-> apply_top_slot.corrected2 == arrive.corrected2)
  else begin
    hds_sva_pkg::failed();
    $error("hds_dpd_apply: branch 2 corrected to %h, expected %h",
           $sampled(apply_top_slot.corrected2), $sampled(arrive.corrected2));
  end

endmodule

bind hds_dpd_apply hds_dpd_apply_checker u_checker (.*);
