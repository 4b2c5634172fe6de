// ============================================================================
// hds_cal_count_formal_checker.sv : proved block counter properties
// ============================================================================

module hds_cal_count_formal_checker
  import hds_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    // The checker reads only the two counters of the results
    /* verilator lint_off UNUSEDSIGNAL */
    input hds_cal_result_t cal_regs_result,
    /* verilator lint_on UNUSEDSIGNAL */
    input hds_cal_event_t  cal_regs_event
);

  localparam int unsigned CountWidth = 16;

  // ==========================================================================
  // Reference counters of the event pulses
  // ==========================================================================
  logic [CountWidth-1:0] accepted_expected;
  logic [CountWidth-1:0] refused_expected;

  hds_cal_count_reference u_reference (
      .clk              (clk),
      .rst_n            (rst_n),
      .cal_regs_event   (cal_regs_event),
      .accepted_expected(accepted_expected),
      .refused_expected (refused_expected)
  );

  // ==========================================================================
  // Properties
  // ==========================================================================
  // Each counter moves by one at the edge that sets its pulse, and wraps
  a_accepted_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      cal_regs_result.accepted == accepted_expected)
  else begin
    hds_sva_pkg::failed();
    $error("hds_cal: ACCEPTED %0d, %0d accepted events", cal_regs_result.accepted,
           accepted_expected);
  end

  a_refused_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      cal_regs_result.refused == refused_expected)
  else begin
    hds_sva_pkg::failed();
    $error("hds_cal: REFUSED %0d, %0d refused events", cal_regs_result.refused,
           refused_expected);
  end

  a_counts_reset :
  assert property (@(posedge clk)
      !rst_n |-> cal_regs_result.accepted == '0 && cal_regs_result.refused == '0)
  else begin
    hds_sva_pkg::failed();
    $error("hds_cal: block counters not cleared in reset");
  end

endmodule

bind hds_cal hds_cal_count_formal_checker u_count_checker (.*);
