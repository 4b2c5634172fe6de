// ============================================================================
// hds_dpd_in_if.sv : phase word input of the predistorter
// ============================================================================

interface hds_dpd_in_if (
  input logic clk
);
  timeunit 1ns;
  timeprecision 1ps;

  logic        in_valid;
  logic [15:0] in_phase1;
  logic [15:0] in_phase2;

endinterface
