// ============================================================================
// hds_out_if.sv : branch outputs and interrupt
// ============================================================================

interface hds_out_if (
  input logic clk
);
  timeunit 1ns;
  timeprecision 1ps;

  logic        out_valid;
  logic [15:0] out_phase1;
  logic [15:0] out_phase2;
  logic [13:0] out_i1;
  logic [13:0] out_q1;
  logic [13:0] out_i2;
  logic [13:0] out_q2;
  logic        irq;

endinterface
