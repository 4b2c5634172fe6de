// ============================================================================
// hds_sys_if.sv : clock and reset of the testbench
// ============================================================================

interface hds_sys_if (
  input logic clk
);
  timeunit 1ns;
  timeprecision 1ps;

  logic rst_n;

endinterface
