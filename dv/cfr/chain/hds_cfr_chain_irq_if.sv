// ============================================================================
// hds_cfr_chain_irq_if.sv : interrupt of the engine
// ============================================================================

interface hds_cfr_chain_irq_if (
  input logic clk
);
  timeunit 1ns;
  timeprecision 1ps;

  logic irq;

endinterface
