// ============================================================================
// hds_regs_formal_checker.sv : proved register unit properties, for simulation
// ============================================================================

// The reference model has outputs that only the formal harness reads, waived
// for slang in this module only
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wempty-output-connection"
// verilog_format: on

module hds_regs_formal_checker
  import hds_pkg::*;
  import hds_regs_pkg::*;
#(
    parameter bit          CAL     = 1'b1,
    parameter int unsigned LATENCY = 119
) (
    // The checker reads only some fields of the structs
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     psel,
    input logic                                     penable,
    input logic                                     pwrite,
    input logic                  [ApbAddrWidth-1:0] paddr,
    input logic                  [ApbDataWidth-1:0] pwdata,
    input logic                  [             3:0] pstrb,
    input logic                                     pready,
    input logic                                     pslverr,
    input logic                                     frame_strobe,
    input logic                                     regs_in_gain_ptr,
    input logic                                     regs_in_branch_ptr,
    input hds_gain_bank_t        [             1:0] regs_path_gain_bank,
    input hds_branch_bank_t      [             1:0] regs_path_branch_bank,
    input hds_cal_config_t                          regs_cal_config,
    input logic                                     cal_regs_update_valid,
    input logic                                     regs_cal_update_ready,
    input hds_regs_bank_status_t                    bank_status,
    input hds_regs_bank_write_t                     bank_write,
    input hds_regs_status_t                         status_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  // ==========================================================================
  // Timing of the register section
  // ==========================================================================
  localparam int unsigned AgeWidth = 8;
  localparam int unsigned PrepEdges = 50;
  localparam int unsigned ReloadAge = LATENCY + 1;
  localparam int unsigned OpenAge = LATENCY + 2;
  localparam int unsigned SwapGap = LATENCY + 3;
  localparam int unsigned WriteWaitMax = LATENCY + 2;
  localparam int unsigned ReadyWaitMax = LATENCY + 52;

  localparam logic [ApbAddrWidth-1:0] GainShadowAddr = 12'h020;
  localparam logic [ApbAddrWidth-1:0] A1ShadowAddr = 12'h030;
  localparam logic [ApbAddrWidth-1:0] A2ShadowAddr = 12'h034;
  localparam logic [ApbAddrWidth-1:0] Offset1ShadowAddr = 12'h038;
  localparam logic [ApbAddrWidth-1:0] Offset2ShadowAddr = 12'h03C;

  // ==========================================================================
  // Reference timing
  // ==========================================================================
  hds_gain_bank_t                    gain_shadow;
  hds_gain_bank_t                    gain_active;
  hds_branch_bank_t                  branch_shadow;
  hds_branch_bank_t                  branch_active;

  logic                              check;
  logic                              write_land;
  logic                              gain_land;
  logic                              a1_land;
  logic                              a2_land;
  logic                              offset1_land;
  logic                              offset2_land;
  logic                              cal_en_next;
  logic                              cal_en_change_land;
  logic                              update_land;
  logic                              strobe_armed;
  logic             [CoeffWidth-1:0] written;
  logic                              cal_en_q;
  logic                              gain_flip;
  logic                              branch_flip;
  logic                              cal_en_change;
  logic             [  AgeWidth-1:0] gain_age;
  logic             [  AgeWidth-1:0] branch_age;
  logic                              gain_reload;
  logic                              branch_reload;
  logic             [  AgeWidth-1:0] prep_left_q;
  logic                              pending_q;
  logic                              commit_land;
  logic                              prep_store;
  logic             [  AgeWidth-1:0] write_wait_q;
  logic             [  AgeWidth-1:0] ready_wait_q;
  logic                              armed_model_q;
  logic                              gain_decided_q;
  logic                              branch_decided_q;
  logic                              gain_decide;
  logic                              branch_decide;
  logic                              missed_set;

  assign gain_shadow   = regs_path_gain_bank[!regs_in_gain_ptr];
  assign gain_active   = regs_path_gain_bank[regs_in_gain_ptr];
  assign branch_shadow = regs_path_branch_bank[!regs_in_branch_ptr];
  assign branch_active = regs_path_branch_bank[regs_in_branch_ptr];

  // The properties need only part of the model, so some outputs stay open
  /* verilator lint_off PINCONNECTEMPTY */
  hds_regs_reference #(
      .LATENCY(LATENCY)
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
      .pslverr           (pslverr),
      .frame_strobe      (frame_strobe),
      .armed             (bank_status.armed),
      .gain_ptr          (regs_in_gain_ptr),
      .branch_ptr        (regs_in_branch_ptr),
      .gain_shadow       (gain_shadow),
      .branch_shadow     (branch_shadow),
      .cal_en            (regs_cal_config.enable),
      .update_valid      (cal_regs_update_valid),
      .update_ready      (regs_cal_update_ready),
      .check             (check),
      .write_land        (write_land),
      .gain_land         (gain_land),
      .a1_land           (a1_land),
      .a2_land           (a2_land),
      .offset1_land      (offset1_land),
      .offset2_land      (offset2_land),
      .arm_land          (),
      .disarm_land       (),
      .cal_en_next       (cal_en_next),
      .cal_en_change_land(cal_en_change_land),
      .update_land       (update_land),
      .strobe_armed      (strobe_armed),
      .written           (written),
      .gain_ptr_q        (),
      .branch_ptr_q      (),
      .cal_en_q          (cal_en_q),
      .gain_flip         (gain_flip),
      .branch_flip       (branch_flip),
      .cal_en_change     (cal_en_change),
      .gain_age_q        (),
      .branch_age_q      (),
      .gain_age          (gain_age),
      .branch_age        (branch_age),
      .gain_reload       (gain_reload),
      .branch_reload     (branch_reload),
      .prep_left_q       (prep_left_q),
      .pending_q         (pending_q),
      .commit_land       (commit_land),
      .prep_store        (prep_store),
      .write_wait_q      (write_wait_q),
      .ready_wait_q      (ready_wait_q),
      .armed_model_q     (armed_model_q),
      .gain_decided_q    (gain_decided_q),
      .branch_decided_q  (branch_decided_q),
      .gain_decide       (gain_decide),
      .branch_decide     (branch_decide),
      .missed_set        (missed_set)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Swap decisions of the datasheet table
  // ==========================================================================
  a_armed_model :
  assert property (@(posedge clk) disable iff (!rst_n) bank_status.armed == armed_model_q)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_gain_swap_table :
  assert property (@(posedge clk) disable iff (!rst_n) gain_decide |-> ##2 gain_flip)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_branch_swap_table :
  assert property (@(posedge clk) disable iff (!rst_n) branch_decide |-> ##2 branch_flip)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_gain_swap_decided :
  assert property (@(posedge clk) disable iff (!rst_n) gain_flip |-> $past(gain_decided_q))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_branch_swap_decided :
  assert property (@(posedge clk) disable iff (!rst_n) branch_flip |-> $past(branch_decided_q))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_missed_status :
  assert property (@(posedge clk) disable iff (!rst_n) missed_set |=> status_q.missed)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_missed_cause :
  assert property (@(posedge clk) disable iff (!rst_n) check && $rose(
      status_q.missed
  ) |-> $past(
      missed_set
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_swap_done_status :
  assert property (@(posedge clk) disable iff (!rst_n) gain_flip |-> status_q.swap_done)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_swap_done_cause :
  assert property (@(posedge clk) disable iff (!rst_n) check && $rose(
      status_q.swap_done
  ) |-> gain_flip)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // ==========================================================================
  // Swaps
  // ==========================================================================
  a_gain_swap_gap :
  assert property (@(posedge clk) disable iff (!rst_n) gain_flip |=> !gain_flip [* SwapGap - 1])
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_branch_swap_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      branch_flip |=> !branch_flip [* SwapGap - 1])
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_gain_reload_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      gain_flip |-> ##(ReloadAge) gain_shadow == gain_active)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_branch_reload_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      branch_flip |-> ##(ReloadAge) branch_shadow == branch_active)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_branch_swap_cause :
  assert property (@(posedge clk) disable iff (!rst_n) branch_flip && $past(
      check
  ) |-> $past(
      (strobe_armed && !cal_en_next) || commit_land, 2
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_armed_cleared_by_swap :
  assert property (@(posedge clk) disable iff (!rst_n) gain_flip |-> !$past(bank_status.armed))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // ==========================================================================
  // Calibration updates
  // ==========================================================================
  // A kept update commits 51 edges after its handshake unless CAL_EN changes
  a_update_commits :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_land ##1 !cal_en_change_land [* PrepEdges] |-> ##2 branch_flip)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_commit_cause :
  assert property (@(posedge clk) disable iff (!rst_n) branch_flip && cal_en_q && $past(
      check
  ) |-> $past(
      commit_land, 2
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_pending_model :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_status.cal_pending == pending_q && (!pending_q || regs_cal_config.enable))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_preparing_model :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_status.preparing == (prep_left_q != '0))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_update_ready_rule :
  assert property (@(posedge clk) disable iff (!rst_n) check |-> regs_cal_update_ready == (CAL &&
      regs_cal_config.enable && !bank_status.branch_closed && !pending_q))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_update_ready_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_cal_update_ready |-> branch_age >= AgeWidth'(ReloadAge) ##1 !branch_flip)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_update_ready_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_cal_config.enable && !regs_cal_update_ready |-> ready_wait_q < AgeWidth'(ReadyWaitMax))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // ==========================================================================
  // APB writes to the shadows
  // ==========================================================================
  a_gain_write_lands :
  assert property (@(posedge clk) disable iff (!rst_n) gain_land |=> !gain_flip && $past(
      written
  ) == gain_shadow.gain && gain_age >= AgeWidth'(OpenAge))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_a1_write_lands :
  assert property (@(posedge clk) disable iff (!rst_n) a1_land |=> !branch_flip && $past(
      written
  ) == branch_shadow.a1 && branch_age >= AgeWidth'(OpenAge))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_a2_write_lands :
  assert property (@(posedge clk) disable iff (!rst_n) a2_land |=> !branch_flip && $past(
      written
  ) == branch_shadow.a2 && branch_age >= AgeWidth'(OpenAge))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_offset1_write_lands :
  assert property (@(posedge clk) disable iff (!rst_n) offset1_land |=> !branch_flip && $past(
      written
  ) == branch_shadow.offset1 && branch_age >= AgeWidth'(OpenAge))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_offset2_write_lands :
  assert property (@(posedge clk) disable iff (!rst_n) offset2_land |=> !branch_flip && $past(
      written
  ) == branch_shadow.offset2 && branch_age >= AgeWidth'(OpenAge))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_branch_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      a1_land || a2_land || offset1_land || offset2_land |-> !regs_cal_config.enable)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_bank_write_completes :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_write.field != FieldNone |-> write_land)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_write_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pready |-> write_wait_q < AgeWidth'(WriteWaitMax))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // Shadow writes end in error only as the error table gives
  logic shadow_write_done;

  assign shadow_write_done = psel && penable && pready && pwrite;

  a_gain_write_no_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_write_done && paddr == GainShadowAddr |-> !pslverr)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_offset_write_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_write_done && (paddr == Offset1ShadowAddr || paddr == Offset2ShadowAddr)
      |-> pslverr == regs_cal_config.enable)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_amplitude_write_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_write_done && (paddr == A1ShadowAddr || paddr == A2ShadowAddr)
      |-> pslverr == (regs_cal_config.enable || written == '0))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // Shadow contents change only where something lands in them
  a_gain_shadow_source :
  assert property (@(posedge clk) disable iff (!rst_n) check && !gain_flip && $changed(
      gain_shadow
  ) |-> $past(
      gain_land
  ) || gain_reload)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_branch_fields_source :
  assert property (@(posedge clk) disable iff (!rst_n) check && !branch_flip && $changed(
      {branch_shadow.a1, branch_shadow.a2, branch_shadow.offset1, branch_shadow.offset2}
  ) |-> $past(
      a1_land || a2_land || offset1_land || offset2_land || update_land
  ) || branch_reload)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_branch_derived_source :
  assert property (@(posedge clk) disable iff (!rst_n) check && !branch_flip && $changed(
      {branch_shadow.upper, branch_shadow.lower, branch_shadow.diff, branch_shadow.recip1,
       branch_shadow.recip1_shift, branch_shadow.recip2, branch_shadow.recip2_shift}
  ) |-> $past(
      prep_store
  ) || branch_reload)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_enable_reload :
  assert property (@(posedge clk) disable iff (!rst_n)
      cal_en_change && branch_age >= AgeWidth'(OpenAge) |-> branch_shadow == branch_active)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

endmodule

// verilog_format: off
`pragma diagnostic pop
// verilog_format: on

bind hds_regs hds_regs_formal_checker #(
    .CAL    (CAL),
    .LATENCY(LATENCY)
) u_formal_checker (.*);
