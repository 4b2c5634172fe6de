// ============================================================================
// hds_dpd_fb_if.sv : feedback stream from the observation receiver
// ============================================================================

interface hds_dpd_fb_if (
  input logic clk
);
  timeunit 1ns;
  timeprecision 1ps;

  logic [31:0] tdata;
  logic        tvalid;
  logic        tready;

endinterface
