// ============================================================================
// hds_cfr_chain_pkg.sv : crest-factor engine ahead of the separator
// ============================================================================

package hds_cfr_chain_pkg;
  timeunit 1ns;
  timeprecision 1ps;

  import hds_env_pkg::*;

  // --------------------------------------------------------------------------
  // Bit-exact model of the engine
  // --------------------------------------------------------------------------
  import "DPI-C" function void hds_cfr_model_init(
    input int stages, input int cpgs, input int half_length);
  import "DPI-C" function void hds_cfr_model_set_stage(
    input int copy, input int stage, input int enable, input int threshold);
  import "DPI-C" function void hds_cfr_model_set_tap(input int copy, input int k, input int tap);
  import "DPI-C" function int hds_cfr_model_push(
    input int valid, input int tag, input int epoch, input int i, input int q,
    output int out_valid, output int out_i, output int out_q, output int out_events);
  import "DPI-C" function int hds_cfr_model_delay();
  import "DPI-C" function int hds_cfr_model_peaks(input int stage);
  import "DPI-C" function int hds_cfr_model_skips(input int stage);

  // --------------------------------------------------------------------------
  // Default build of the engine
  // --------------------------------------------------------------------------
  localparam int unsigned     CfrStages        = 2;
  localparam int unsigned     CfrCpgs          = 8;
  localparam int unsigned     CfrHalfLength    = 32;
  localparam longint unsigned CfrStageLatency  = 57 + CfrHalfLength;
  localparam longint unsigned CfrLatency       = 2 + CfrStages * CfrStageLatency;
  localparam longint unsigned CfrClosureEdges  = CfrLatency + CfrHalfLength + 2;
  localparam longint unsigned CfrPeakEventEdge = 45;  // peak test to its count, within a stage
  localparam int unsigned     CfrMaxStages     = 3;

  // Model event bits, per stage
  localparam int unsigned CfrEventPeak      = 0;
  localparam int unsigned CfrEventSkipped   = 1;
  localparam int unsigned CfrEventSaturated = 2;

  // --------------------------------------------------------------------------
  // Register map of the engine
  // --------------------------------------------------------------------------
  localparam bit [11:0] CfrRegId            = 12'h000;
  localparam bit [11:0] CfrRegVersion       = 12'h004;
  localparam bit [11:0] CfrRegBuild         = 12'h008;
  localparam bit [11:0] CfrRegCtrl          = 12'h010;
  localparam bit [11:0] CfrRegStatus        = 12'h014;
  localparam bit [11:0] CfrRegIntEn         = 12'h018;
  localparam bit [11:0] CfrRegBankStatus    = 12'h01C;
  localparam bit [11:0] CfrRegOverflowCount = 12'h020;
  localparam bit [11:0] CfrRegStageCount    = 12'h030;
  localparam bit [11:0] CfrRegStageShadow   = 12'h040;
  localparam bit [11:0] CfrRegStageActive   = 12'h050;
  localparam bit [11:0] CfrRegPulseShadow   = 12'h100;
  localparam bit [11:0] CfrRegPulseActive   = 12'h200;

  localparam bit [31:0] CfrIdValue          = 32'h4844_4346;
  localparam bit [31:0] CfrVersionValue     = 32'h0001_0000;
  localparam bit [31:0] CfrBuildValue       = {16'(CfrLatency), 2'b00, 6'(CfrHalfLength),
                                               4'(CfrCpgs), 2'b00, 2'(CfrStages)};

  localparam bit [31:0] CfrCtrlEnable       = 32'h1;
  localparam bit [31:0] CfrCtrlArm          = 32'h4;
  localparam bit [31:0] CfrCtrlDisarm       = 32'h8;

  localparam int unsigned CfrStUnderflow    = 0;
  localparam int unsigned CfrStSaturated    = 1;
  localparam int unsigned CfrStSkipped      = 2;
  localparam int unsigned CfrStOverflow     = 3;
  localparam int unsigned CfrStSwapDone     = 4;
  localparam int unsigned CfrStMissed       = 5;
  localparam bit [5:0]    CfrStatusMask     = 6'h3F;

  localparam int unsigned CfrBankPtr        = 0;
  localparam int unsigned CfrBankClosed     = 1;
  localparam int unsigned CfrBankArmed      = 2;

  localparam bit [15:0]   CfrResetThreshold = 16'hFFFF;
  localparam bit [15:0]   CfrUnitTap        = 16'h4000;

  function automatic bit [11:0] cfr_stage_addr(bit [11:0] base, int unsigned stage);
    return base + 12'(4 * stage);
  endfunction

  function automatic bit [11:0] cfr_pulse_addr(bit [11:0] base, int unsigned k);
    return base + 12'(4 * k);
  endfunction

  `include "hds_cfr_chain_cycle.svh"
  `include "hds_cfr_chain_regs.svh"
  `include "hds_cfr_chain_scoreboard.svh"
  `include "hds_cfr_chain_env.svh"
  `include "hds_cfr_chain_tests.svh"

endpackage
