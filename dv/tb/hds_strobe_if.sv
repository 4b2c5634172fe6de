// ============================================================================
// hds_strobe_if.sv : frame strobe input
// ============================================================================

interface hds_strobe_if (
  input logic clk
);
  timeunit 1ns;
  timeprecision 1ps;

  logic frame_strobe;

endinterface
