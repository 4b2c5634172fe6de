// ============================================================================
// hds_cal_count_formal.sv : formal harness of the calibration block counters
// ============================================================================

module hds_cal_count_formal
  import hds_pkg::*;
  import hds_cal_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic             [      31:0] fb_axis_tdata,
    input logic                          fb_axis_tvalid,
    input hds_branch_out_t               combine_cal_branch,
    input hds_branch_bank_t [       1:0] regs_cal_branch_bank,
    input hds_cal_config_t               regs_cal_config,
    input logic                          regs_cal_branch_ptr,
    input logic                          regs_cal_update_ready
);

  localparam int unsigned CountWidth = 16;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  // The job cuts the alignment, correlator, solver and update units, so their
  // outputs are free at every edge and every sequence of outcomes is tried
  logic            fb_axis_tready;
  hds_cal_update_t cal_regs_update;
  logic            cal_regs_update_valid;
  hds_cal_result_t cal_regs_result;
  hds_cal_event_t  cal_regs_event;
  hds_cal_sums_t   cal_regs_sums;

  hds_cal u_cal (
      .clk                  (clk),
      .rst_n                (rst_n),
      .fb_axis_tdata        (fb_axis_tdata),
      .fb_axis_tvalid       (fb_axis_tvalid),
      .fb_axis_tready       (fb_axis_tready),
      .combine_cal_branch   (combine_cal_branch),
      .regs_cal_branch_bank (regs_cal_branch_bank),
      .regs_cal_config      (regs_cal_config),
      .regs_cal_branch_ptr  (regs_cal_branch_ptr),
      .cal_regs_update      (cal_regs_update),
      .cal_regs_update_valid(cal_regs_update_valid),
      .regs_cal_update_ready(regs_cal_update_ready),
      .cal_regs_result      (cal_regs_result),
      .cal_regs_event       (cal_regs_event),
      .cal_regs_sums        (cal_regs_sums)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The proof starts in reset, which the initial value of this flag forces
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
  end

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
  // One count per event, modulo 2^16
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      assert (cal_regs_result.accepted == accepted_expected);
      assert (cal_regs_result.refused == refused_expected);
    end else begin
      assert (cal_regs_result.accepted == '0 && cal_regs_result.refused == '0);
      assert (cal_regs_event == '0);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always_comb begin
    cover (rst_n && cal_regs_event.accepted && cal_regs_result.accepted == CountWidth'(2));
    cover (rst_n && cal_regs_event.refused && cal_regs_result.refused == CountWidth'(2));
    cover (rst_n && cal_regs_event.refused && cal_regs_result.accepted != '0);
  end

endmodule
