// ============================================================================
// hds_cfr_regs_formal_checker.sv : proved coefficient bank properties, for simulation
// ============================================================================

// The reference model has outputs that only the formal harness reads, waived
// for slang in this module only
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wempty-output-connection"
// verilog_format: on

module hds_cfr_regs_formal_checker
  import hds_cfr_pkg::*;
#(
    parameter int unsigned Stages       = 2,
    parameter int unsigned HalfLength   = 32,
    parameter int unsigned ClosureEdges = closure_edges(Stages, HalfLength)
) (
    input logic                                                                clk,
    input logic                                                                rst_n,
    input logic                                                                psel,
    input logic                                                                penable,
    input logic                                                                pwrite,
    input logic                 [ApbAddrWidth-1:0]                             paddr,
    input logic                 [ApbDataWidth-1:0]                             pwdata,
    input logic                 [             3:0]                             pstrb,
    input logic                                                                pready,
    input logic                 [ApbDataWidth-1:0]                             prdata,
    input logic                                                                pslverr,
    input logic                                                                frame_strobe,
    input logic                                                                regs_top_enable,
    input logic                                                                regs_top_ptr,
    input hds_cfr_stage_cfg_t   [      Stages-1:0][         1:0]               regs_stage_cfg,
    input logic                 [             1:0][HalfLength:0][TapWidth-1:0] regs_stage_pulse,
    input logic                                                                top_regs_underflow,
    input logic                                                                top_regs_overflow,
    input hds_cfr_stage_event_t [      Stages-1:0]                             stage_regs_event,
    input logic                                                                irq
);

  localparam int unsigned SwapDoneFlag = 4;
  localparam int unsigned MissedFlag = 5;
  localparam int unsigned ArmedBit = 2;
  localparam logic [ApbAddrWidth-1:0] StatusAddr = 12'h014;
  localparam logic [ApbAddrWidth-1:0] BankStatusAddr = 12'h01C;

  // ==========================================================================
  // Reference
  // ==========================================================================
  logic                                                              live;
  logic                                                              ptr_q;
  logic                                                              swap_q;
  logic                                                              closed_q;
  logic                                                              enable_q;
  logic                                                              shadow_target;
  logic                                                              expected_ready;
  logic                                                              expected_error;
  logic                                                              arm_land;
  logic                                                              disarm_land;
  logic                                                              decide;
  logic                                                              missed_set;
  logic                                                              reload_q;
  logic                                                              read_check;
  logic               [ApbDataWidth-1:0]                             expected_rdata;
  logic                                                              expected_irq;
  hds_cfr_stage_cfg_t [      Stages-1:0][         1:0]               cfg_q;
  logic               [             1:0][HalfLength:0][TapWidth-1:0] pulse_q;
  hds_cfr_stage_cfg_t [      Stages-1:0][         1:0]               expected_cfg;
  logic               [             1:0][HalfLength:0][TapWidth-1:0] expected_pulse;

  // The properties need only part of the model, so some outputs stay open
  /* verilator lint_off PINCONNECTEMPTY */
  hds_cfr_regs_reference #(
      .Stages      (Stages),
      .HalfLength  (HalfLength),
      .ClosureEdges(ClosureEdges)
  ) u_reference (
      .clk               (clk),
      .rst_n             (rst_n),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pready            (pready),
      .frame_strobe      (frame_strobe),
      .top_regs_underflow(top_regs_underflow),
      .top_regs_overflow (top_regs_overflow),
      .stage_regs_event  (stage_regs_event),
      .regs_stage_cfg    (regs_stage_cfg),
      .regs_stage_pulse  (regs_stage_pulse),
      .live              (live),
      .ptr_q             (ptr_q),
      .swap_q            (swap_q),
      .closed_q          (closed_q),
      .armed_q           (),
      .enable_q          (enable_q),
      .shadow_target     (shadow_target),
      .expected_ready    (expected_ready),
      .expected_error    (expected_error),
      .shadow_land       (),
      .arm_land          (arm_land),
      .disarm_land       (disarm_land),
      .decide            (decide),
      .missed_set        (missed_set),
      .reload_q          (reload_q),
      .read_check        (read_check),
      .expected_rdata    (expected_rdata),
      .expected_irq      (expected_irq),
      .cfg_q             (cfg_q),
      .pulse_q           (pulse_q),
      .expected_cfg      (expected_cfg),
      .expected_pulse    (expected_pulse)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  logic access;
  logic setup_status;
  logic setup_bank_status;
  logic shadow_write;
  logic shadow_is_active;
  logic bank_still;
  logic ptr_prev_q;
  logic swap_prev_q;
  logic flip;

  assign access            = psel && penable;
  assign setup_status      = psel && !penable && !pwrite && (paddr == StatusAddr);
  assign setup_bank_status = psel && !penable && !pwrite && (paddr == BankStatusAddr);
  assign shadow_write      = access && pwrite && shadow_target;

  // Pointer change at the last edge, and a swap decided at the one before
  always_ff @(posedge clk) begin
    ptr_prev_q  <= regs_top_ptr;
    swap_prev_q <= swap_q;
  end

  assign flip       = live && (regs_top_ptr != ptr_prev_q);
  assign bank_still = (regs_stage_cfg == cfg_q) && (regs_stage_pulse == pulse_q);

  always_comb begin
    shadow_is_active = (regs_stage_pulse[!regs_top_ptr] == regs_stage_pulse[regs_top_ptr]);
    for (int unsigned stage = 0; stage < Stages; stage++) begin
      shadow_is_active = shadow_is_active &&
          (regs_stage_cfg[stage][!regs_top_ptr] == regs_stage_cfg[stage][regs_top_ptr]);
    end
  end

  // ==========================================================================
  // Reset
  // ==========================================================================
  // A bench may hold rst_n low from time zero without a falling edge, so the
  // outputs are checked from the second edge of a reset on
  a_reset_outputs :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !pready && !pslverr && !irq)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // ==========================================================================
  // Outputs against the reference
  // ==========================================================================
  a_ptr_model :
  assert property (@(posedge clk) disable iff (!rst_n) regs_top_ptr == ptr_q)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_enable_model :
  assert property (@(posedge clk) disable iff (!rst_n) regs_top_enable == enable_q)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_stage_cfg_model :
  assert property (@(posedge clk) disable iff (!rst_n) regs_stage_cfg == expected_cfg)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_pulse_model :
  assert property (@(posedge clk) disable iff (!rst_n) regs_stage_pulse == expected_pulse)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_irq_model :
  assert property (@(posedge clk) disable iff (!rst_n) irq == expected_irq)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_error_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      pslverr == (access && pready && expected_error))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_ready_rule :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> pready == expected_ready)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // Reads return the registers of the setup cycle: BANK_STATUS shows the
  // armed state and the closure, STATUS the SWAP_DONE and MISSED flags
  a_bank_status_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_check && paddr == BankStatusAddr |-> prdata == expected_rdata)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_status_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_check && paddr == StatusAddr |-> prdata == expected_rdata)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_register_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_check && paddr != BankStatusAddr && paddr != StatusAddr |-> prdata == expected_rdata)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // ==========================================================================
  // Active copy
  // ==========================================================================
  // A copy that is active before or after an edge keeps its contents there
  logic active_kept;

  always_comb begin
    active_kept = 1'b1;
    for (int unsigned copy = 0; copy < 2; copy++) begin
      if ((regs_top_ptr == copy[0]) || (ptr_prev_q == copy[0])) begin
        active_kept = active_kept && (regs_stage_pulse[copy] == pulse_q[copy]);
        for (int unsigned stage = 0; stage < Stages; stage++) begin
          active_kept = active_kept && (regs_stage_cfg[stage][copy] == cfg_q[stage][copy]);
        end
      end
    end
  end

  a_active_kept :
  assert property (@(posedge clk) disable iff (!rst_n) live |-> active_kept)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // ==========================================================================
  // Swaps
  // ==========================================================================
  // The pointer changes at s + 1 exactly for a strobe at s that was armed
  // with the bank open
  a_swap_exact :
  assert property (@(posedge clk) disable iff (!rst_n) live |-> flip == swap_prev_q)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_swap_decided :
  assert property (@(posedge clk) disable iff (!rst_n) decide |-> ##2 flip)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // SWAP_DONE at the pointer change and MISSED at the strobe, as a read of
  // STATUS set up right after that edge returns them
  a_swap_done_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide ##2 setup_status ##1 read_check |-> prdata[SwapDoneFlag])
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_missed_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      missed_set ##1 setup_status ##1 read_check |-> prdata[MissedFlag])
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // The armed state clears at a swap and stays at a missed strobe, as a read
  // of BANK_STATUS set up right after the strobe returns it
  a_swap_clears_armed :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide ##1 setup_bank_status ##1 read_check |-> !prdata[ArmedBit])
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_missed_stays_armed :
  assert property (@(posedge clk) disable iff (!rst_n)
      missed_set ##1 setup_bank_status ##1 read_check |-> prdata[ArmedBit])
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_swap_gap :
  assert property (@(posedge clk) disable iff (!rst_n) flip |=> !flip [* ClosureEdges])
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // DISARM at the strobe edge disarms it, ARM there arms it
  a_disarm_at_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_strobe && disarm_land && !arm_land |-> ##2 !flip)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_arm_at_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_strobe && arm_land && !closed_q |-> ##2 flip)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // ==========================================================================
  // Closure and reload
  // ==========================================================================
  // Closed from s to s + C: the bank keeps still, then the shadow holds the
  // new active copy
  a_closed_still :
  assert property (@(posedge clk) disable iff (!rst_n) decide |=> ##1 bank_still [* ClosureEdges - 1])
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_reload_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide |-> ##(ClosureEdges + 1) shadow_is_active)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // ==========================================================================
  // APB transfers
  // ==========================================================================
  a_held_write :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_write && closed_q |-> !pready)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // A held write completes in the first cycle with the bank open, which
  // follows the reload, and every shadow write lands at its completion
  a_held_write_completes :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_write && !pready ##1 !closed_q |-> pready)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_shadow_write_lands :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_write && pready |=> regs_stage_cfg == expected_cfg &&
      regs_stage_pulse == expected_pulse)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_read_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) access && !pwrite |-> pready)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  c_swap :
  cover property (@(posedge clk) disable iff (!rst_n) flip);

  c_missed :
  cover property (@(posedge clk) disable iff (!rst_n) missed_set);

  c_held_write_lands :
  cover property (@(posedge clk) disable iff (!rst_n) shadow_write && !pready ##1 pready);

  c_reload :
  cover property (@(posedge clk) disable iff (!rst_n) reload_q && regs_stage_pulse != pulse_q);

endmodule

// verilog_format: off
`pragma diagnostic pop
// verilog_format: on

bind hds_cfr_regs hds_cfr_regs_formal_checker #(
    .Stages      (Stages),
    .HalfLength  (HalfLength),
    .ClosureEdges(ClosureEdges)
) u_formal_checker (.*);
