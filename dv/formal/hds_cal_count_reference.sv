// ============================================================================
// hds_cal_count_reference.sv : calibration block counter model
// ============================================================================

module hds_cal_count_reference
  import hds_pkg::*;
#(
    localparam int unsigned CountWidth = 16
) (
    input  logic                  clk,
    input  logic                  rst_n,
    // The overrun pulse is not counted
    /* verilator lint_off UNUSEDSIGNAL */
    input  hds_cal_event_t        cal_regs_event,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [CountWidth-1:0] accepted_expected,
    output logic [CountWidth-1:0] refused_expected
);

  // ==========================================================================
  // Events seen before this cycle, modulo 2^16
  // ==========================================================================
  logic [CountWidth-1:0] accepted_q;
  logic [CountWidth-1:0] refused_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_q <= '0;
      refused_q  <= '0;
    end else begin
      accepted_q <= accepted_expected;
      refused_q  <= refused_expected;
    end
  end

  // A counter moves at the outcome edge, the edge that also sets its pulse
  assign accepted_expected = accepted_q + CountWidth'(cal_regs_event.accepted);
  assign refused_expected  = refused_q + CountWidth'(cal_regs_event.refused);

endmodule
