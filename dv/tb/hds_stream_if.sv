// ============================================================================
// hds_stream_if.sv : AXI4-Stream beat port, sample and feedback
// ============================================================================

interface hds_stream_if (
  input logic clk
);
  timeunit 1ns;
  timeprecision 1ps;

  logic [31:0] tdata;
  logic        tvalid;
  logic        tready;

endinterface
