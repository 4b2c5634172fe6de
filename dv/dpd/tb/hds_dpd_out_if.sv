// ============================================================================
// hds_dpd_out_if.sv : corrected outputs and interrupt of the predistorter
// ============================================================================

interface hds_dpd_out_if (
  input logic clk
);
  timeunit 1ns;
  timeprecision 1ps;

  logic               out_valid;
  logic        [15:0] out_phase1;
  logic        [15:0] out_phase2;
  logic signed [13:0] out_i1;
  logic signed [13:0] out_q1;
  logic signed [13:0] out_i2;
  logic signed [13:0] out_q2;
  logic               irq;

endinterface
