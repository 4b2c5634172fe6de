// ============================================================================
// hds_in_reference.sv : input unit beat accounting model
// ============================================================================

module hds_in_reference
  import hds_pkg::*;
#(
    localparam int unsigned CountWidth = 8
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  accept,
    input  logic                  slot_valid,
    output logic [ InLatency-1:0] accept_line_q,
    output logic [CountWidth-1:0] settled_q,
    output logic [CountWidth-1:0] in_flight,
    output logic [CountWidth-1:0] line_count
);

  // ==========================================================================
  // Beats accepted and slots handed on
  // ==========================================================================
  logic [CountWidth-1:0] accepted_q;
  logic [CountWidth-1:0] left_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_line_q <= '0;
      settled_q     <= '0;
      accepted_q    <= '0;
      left_q        <= '0;
    end else begin
      accept_line_q <= {accept_line_q[InLatency-2:0], accept};
      if (settled_q != CountWidth'(InLatency)) begin
        settled_q <= settled_q + 1'b1;
      end
      accepted_q <= accepted_q + CountWidth'(accept);
      left_q     <= left_q + CountWidth'(slot_valid);
    end
  end

  assign in_flight = accepted_q - left_q;

  // Beats on their way through the pipeline
  always_comb begin
    line_count = '0;
    for (int unsigned stage = 0; stage < InLatency; stage++) begin
      line_count = line_count + CountWidth'(accept_line_q[stage]);
    end
  end

endmodule
