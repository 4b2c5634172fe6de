// ============================================================================
// hds_arg_delay.sv : data delay line without reset
// ============================================================================

module hds_arg_delay #(
    parameter int unsigned Width = 1,
    parameter int unsigned Depth = 1
) (
    input  logic             clk,
    input  logic [Width-1:0] data_in,
    output logic [Width-1:0] data_out
);

  logic [Width-1:0] data_s[1:Depth];

  always_ff @(posedge clk) begin
    data_s[1] <= data_in;
  end

  for (genvar stage = 2; stage <= Depth; stage++) begin : g_stage
    always_ff @(posedge clk) begin
      data_s[stage] <= data_s[stage-1];
    end
  end

  assign data_out = data_s[Depth];

endmodule
