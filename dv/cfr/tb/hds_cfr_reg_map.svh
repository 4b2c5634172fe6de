// ============================================================================
// hds_cfr_reg_map.svh : register map of the crest-factor reduction engine
// ============================================================================

// ----------------------------------------------------------------------------
// Addresses
// ----------------------------------------------------------------------------
localparam bit [11:0] RegId            = 12'h000;
localparam bit [11:0] RegVersion       = 12'h004;
localparam bit [11:0] RegBuild         = 12'h008;
localparam bit [11:0] RegCtrl          = 12'h010;
localparam bit [11:0] RegStatus        = 12'h014;
localparam bit [11:0] RegIntEn         = 12'h018;
localparam bit [11:0] RegBankStatus    = 12'h01C;
localparam bit [11:0] RegOverflowCount = 12'h020;
localparam bit [11:0] RegStageCount    = 12'h030;  // + 4 (s - 1)
localparam bit [11:0] RegStageShadow   = 12'h040;
localparam bit [11:0] RegStageActive   = 12'h050;
localparam bit [11:0] RegPulseShadow   = 12'h100;  // + 4 k
localparam bit [11:0] RegPulseActive   = 12'h200;

// ----------------------------------------------------------------------------
// Fields
// ----------------------------------------------------------------------------
localparam bit [31:0] IdValue      = 32'h4844_4346;
localparam bit [31:0] VersionValue = 32'h0001_0000;

localparam bit [31:0] CtrlEnable = 32'h1;
localparam bit [31:0] CtrlArm    = 32'h4;
localparam bit [31:0] CtrlDisarm = 32'h8;

localparam int unsigned StUnderflow = 0;
localparam int unsigned StSaturated = 1;
localparam int unsigned StSkipped   = 2;
localparam int unsigned StOverflow  = 3;
localparam int unsigned StSwapDone  = 4;
localparam int unsigned StMissed    = 5;
localparam int unsigned StatusBits  = 6;
localparam bit [5:0]    StatusMask  = 6'h3F;

localparam int unsigned BankPtr    = 0;
localparam int unsigned BankClosed = 1;
localparam int unsigned BankArmed  = 2;

localparam int unsigned StageEnableBit = 16;
localparam bit [15:0]   ResetThreshold = 16'hFFFF;
localparam bit [15:0]   UnitTap        = 16'h4000;

// ----------------------------------------------------------------------------
// Build limits and timing of the specification, in edges
// ----------------------------------------------------------------------------
localparam int unsigned MaxStages          = 3;
localparam int unsigned MaxHalfLength      = 32;
localparam int unsigned StageBaseLatency   = 57;   // L_S = 57 + M
localparam int unsigned MaxStageLatency    = 100;
localparam int unsigned PeakEventEdges     = 45;   // accept edge to the stage's peak count
localparam int unsigned EpochCount         = 16;

// Model events of one slot, bit 3 * stage + event
localparam int unsigned EventPeak      = 0;
localparam int unsigned EventSkipped   = 1;
localparam int unsigned EventSaturated = 2;

// ----------------------------------------------------------------------------
// Outcomes of an APB access phase
// ----------------------------------------------------------------------------
localparam int ApbOk       = 0;
localparam int ApbUnmapped = 1;
localparam int ApbReadOnly = 2;
localparam int ApbHeld     = 3;

// Kinds of register, from the address
localparam int KindUnmapped     = 0;
localparam int KindId           = 1;
localparam int KindVersion      = 2;
localparam int KindBuild        = 3;
localparam int KindCtrl         = 4;
localparam int KindStatus       = 5;
localparam int KindIntEn        = 6;
localparam int KindBankStatus   = 7;
localparam int KindOverflow     = 8;
localparam int KindStageCount   = 9;
localparam int KindStageShadow  = 10;
localparam int KindStageActive  = 11;
localparam int KindPulseShadow  = 12;
localparam int KindPulseActive  = 13;

// Bit mask of the byte lanes that a write strobes
function automatic bit [31:0] lane_mask(bit [3:0] strb);
  return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
endfunction

function automatic bit [11:0] stage_count_addr(int stage);
  return RegStageCount + 12'(4 * stage);
endfunction

function automatic bit [11:0] stage_shadow_addr(int stage);
  return RegStageShadow + 12'(4 * stage);
endfunction

function automatic bit [11:0] stage_active_addr(int stage);
  return RegStageActive + 12'(4 * stage);
endfunction

function automatic bit [11:0] pulse_shadow_addr(int k);
  return RegPulseShadow + 12'(4 * k);
endfunction

function automatic bit [11:0] pulse_active_addr(int k);
  return RegPulseActive + 12'(4 * k);
endfunction
