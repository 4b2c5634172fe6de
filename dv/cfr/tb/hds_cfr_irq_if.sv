// ============================================================================
// hds_cfr_irq_if.sv : interrupt output of the engine
// ============================================================================

interface hds_cfr_irq_if (
  input logic clk
);
  timeunit 1ns;
  timeprecision 1ps;

  logic irq;

endinterface
