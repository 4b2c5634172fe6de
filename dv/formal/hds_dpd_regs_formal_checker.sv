// ============================================================================
// hds_dpd_regs_formal_checker.sv : proved predistorter bank properties, for simulation
// ============================================================================

// The reference model has outputs that only the formal harness reads, waived
// for slang in this module only
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wempty-output-connection"
// verilog_format: on

module hds_dpd_regs_formal_checker
  import hds_dpd_pkg::*;
#(
    parameter bit          Adapt        = 1'b1,
    parameter int unsigned TableEntries = Entries
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    psel,
    input logic                                    penable,
    input logic                                    pwrite,
    input logic                 [ApbAddrWidth-1:0] paddr,
    input logic                 [ApbDataWidth-1:0] pwdata,
    input logic                 [             3:0] pstrb,
    input logic                                    pready,
    input logic                 [ApbDataWidth-1:0] prdata,
    input logic                                    pslverr,
    input logic                                    frame_strobe,
    input logic                                    irq,
    input hds_dpd_table_t       [             1:0] regs_apply_table1,
    input hds_dpd_table_t       [             1:0] regs_apply_table2,
    input logic                                    regs_top_enable,
    input hds_dpd_regs_ctrl_t                      regs_adapt_ctrl,
    input hds_dpd_scalars_t                        regs_adapt_scalars,
    input hds_dpd_update_regs_t                    update_regs_req,
    input hds_dpd_scalars_t     [             1:0] scalars
);

  localparam int unsigned ClosureCount = ClosureEdges;

  // ==========================================================================
  // Reference
  // ==========================================================================
  logic                                live;
  logic                                ptr_q;
  logic                                swap_q;
  logic                                closed_q;
  logic                                active;
  logic                                enable_q;
  logic                                shadow_target;
  logic                                table_target;
  logic                                expected_ready;
  logic                                expected_error;
  logic                                shadow_land;
  logic                                pass_land;
  logic                                decide;
  logic                                missed_set;
  logic                                reload_q;
  logic                                restart_q;
  logic                                published_q;
  logic                                discarded_q;
  logic                                read_check;
  logic             [ApbDataWidth-1:0] expected_rdata;
  logic                                expected_irq;
  hds_dpd_scalars_t [             1:0] expected_scalars;
  hds_dpd_table_t   [             1:0] table1_q;
  hds_dpd_table_t   [             1:0] table2_q;
  hds_dpd_table_t   [             1:0] expected_table1;
  hds_dpd_table_t   [             1:0] expected_table2;

  // The properties need only part of the model, so some outputs stay open
  /* verilator lint_off PINCONNECTEMPTY */
  hds_dpd_regs_reference #(
      .Adapt       (Adapt),
      .TableEntries(TableEntries)
  ) u_reference (
      .clk              (clk),
      .rst_n            (rst_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pready           (pready),
      .frame_strobe     (frame_strobe),
      .update_regs_req  (update_regs_req),
      .regs_apply_table1(regs_apply_table1),
      .regs_apply_table2(regs_apply_table2),
      .regs_scalars     (scalars),
      .live             (live),
      .ptr_q            (ptr_q),
      .swap_q           (swap_q),
      .closed_q         (closed_q),
      .armed_q          (),
      .active           (active),
      .enable_q         (enable_q),
      .shadow_target    (shadow_target),
      .table_target     (table_target),
      .expected_ready   (expected_ready),
      .expected_error   (expected_error),
      .shadow_land      (shadow_land),
      .table_land       (),
      .pass_land        (pass_land),
      .decide           (decide),
      .missed_set       (missed_set),
      .reload_q         (reload_q),
      .restart_q        (restart_q),
      .published_q      (published_q),
      .discarded_q      (discarded_q),
      .read_check       (read_check),
      .expected_rdata   (expected_rdata),
      .expected_irq     (expected_irq),
      .expected_scalars (expected_scalars),
      .table1_q         (table1_q),
      .table2_q         (table2_q),
      .expected_table1  (expected_table1),
      .expected_table2  (expected_table2)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  logic                  access;
  logic                  shadow_write;
  logic                  ptr_prev_q;
  logic                  swap_prev_q;
  logic                  active_prev_q;
  logic                  flip;
  logic                  shadow_is_active;
  logic                  active_kept;
  logic                  pass_owned;
  logic                  pass_prev_q;
  logic [IndexWidth-1:0] pass_bin_q;

  assign access       = psel && penable;
  assign shadow_write = access && pwrite && shadow_target;

  // Pointer change at the last edge, and a swap decided at the one before
  always_ff @(posedge clk) begin
    ptr_prev_q    <= regs_adapt_ctrl.ptr;
    swap_prev_q   <= swap_q;
    active_prev_q <= regs_adapt_ctrl.active;
    pass_prev_q   <= pass_land;
    pass_bin_q    <= update_regs_req.bin;
  end

  assign flip = live && (regs_adapt_ctrl.ptr != ptr_prev_q);
  assign shadow_is_active =
      (regs_apply_table1[!regs_adapt_ctrl.ptr] == regs_apply_table1[regs_adapt_ctrl.ptr]) &&
      (regs_apply_table2[!regs_adapt_ctrl.ptr] == regs_apply_table2[regs_adapt_ctrl.ptr]);

  // A copy that is active before or after an edge keeps its contents there
  always_comb begin
    active_kept = 1'b1;
    for (int unsigned copy = 0; copy < 2; copy++) begin
      if ((regs_adapt_ctrl.ptr == copy[0]) || (ptr_prev_q == copy[0])) begin
        active_kept = active_kept && (regs_apply_table1[copy] == table1_q[copy]) &&
            (regs_apply_table2[copy] == table2_q[copy]);
      end
    end
  end

  // While adaptation is active, outside a reload only the bin of a pass write
  // changes in the shadow tables
  always_comb begin
    pass_owned = 1'b1;
    for (int unsigned entry = 0; entry < TableEntries; entry++) begin
      if (!(pass_prev_q && (32'(pass_bin_q) == entry))) begin
        pass_owned = pass_owned &&
            (regs_apply_table1[!ptr_prev_q][entry] == table1_q[!ptr_prev_q][entry]) &&
            (regs_apply_table2[!ptr_prev_q][entry] == table2_q[!ptr_prev_q][entry]);
      end
    end
  end

  // ==========================================================================
  // Reset
  // ==========================================================================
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
  assert property (@(posedge clk) disable iff (!rst_n) regs_adapt_ctrl.ptr == ptr_q)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_ctrl_model :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_adapt_ctrl.active == active && regs_adapt_ctrl.restart == restart_q &&
      regs_adapt_ctrl.published == published_q && regs_adapt_ctrl.discarded == discarded_q &&
      regs_top_enable == enable_q)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_scalars_model :
  assert property (@(posedge clk) disable iff (!rst_n)
      scalars == expected_scalars && regs_adapt_scalars == scalars[ptr_q])
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_tables_model :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_apply_table1 == expected_table1 && regs_apply_table2 == expected_table2)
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

  a_register_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_check |-> prdata == expected_rdata)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // ==========================================================================
  // Bank rules
  // ==========================================================================
  a_active_kept :
  assert property (@(posedge clk) disable iff (!rst_n) live |-> active_kept)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_active_scalars_kept :
  assert property (@(posedge clk) disable iff (!rst_n) live && !flip |-> $stable(
      regs_adapt_scalars
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // The pointer changes at s + 1 exactly for a swap decided at s
  a_swap_exact :
  assert property (@(posedge clk) disable iff (!rst_n) live |-> flip == swap_prev_q)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_swap_gap :
  assert property (@(posedge clk) disable iff (!rst_n) flip |=> !flip [* ClosureCount])
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_missed_no_swap :
  assert property (@(posedge clk) disable iff (!rst_n) missed_set |-> ##2 !flip)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_reload_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      reload_q |-> shadow_is_active && scalars[0] == scalars[1])
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_held_write :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_write && closed_q |-> !pready)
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

  a_table_write_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && pready && pwrite && table_target && regs_adapt_ctrl.active |-> pslverr)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_pass_owns_shadow :
  assert property (@(posedge clk) disable iff (!rst_n)
      live && active_prev_q && !reload_q |-> pass_owned)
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
  cover property (@(posedge clk) disable iff (!rst_n) reload_q && regs_apply_table1 != table1_q);

  c_pass_write :
  cover property (@(posedge clk) disable iff (!rst_n) pass_land && decide);

  c_shadow_write :
  cover property (@(posedge clk) disable iff (!rst_n) shadow_land);

endmodule

// verilog_format: off
`pragma diagnostic pop
// verilog_format: on

bind hds_dpd_regs hds_dpd_regs_formal_checker #(
    .Adapt       (Adapt),
    .TableEntries(TableEntries)
) u_formal_checker (.*);
