// ============================================================================
// hds_dpd_reg_map.svh : register map of the predistorter
// ============================================================================

// ----------------------------------------------------------------------------
// Addresses
// ----------------------------------------------------------------------------
localparam bit [11:0] RegId          = 12'h000;
localparam bit [11:0] RegVersion     = 12'h004;
localparam bit [11:0] RegBuild       = 12'h008;
localparam bit [11:0] RegCtrl        = 12'h010;
localparam bit [11:0] RegStatus      = 12'h014;
localparam bit [11:0] RegIntEn       = 12'h018;
localparam bit [11:0] RegBankStatus  = 12'h01C;
localparam bit [11:0] RegDelay       = 12'h020;
localparam bit [11:0] RegBlock       = 12'h024;
localparam bit [11:0] RegLimit       = 12'h028;
localparam bit [11:0] RegQmin        = 12'h02C;
localparam bit [11:0] RegRefuseCount = 12'h030;
localparam bit [11:0] RegUpdateCount = 12'h034;
localparam bit [11:0] RegClampCount  = 12'h038;
localparam bit [11:0] RegLastQuality = 12'h03C;
localparam bit [11:0] RegLastPass    = 12'h040;
localparam bit [11:0] RegScalarShadow = 12'h080;  // a1, a2, o1, o2 at + 4 k
localparam bit [11:0] RegScalarActive = 12'h0C0;
localparam bit [11:0] RegT1Shadow    = 12'h100;  // + 4 b
localparam bit [11:0] RegT2Shadow    = 12'h200;
localparam bit [11:0] RegT1Active    = 12'h300;
localparam bit [11:0] RegT2Active    = 12'h400;

// ----------------------------------------------------------------------------
// Fields and reset values
// ----------------------------------------------------------------------------
localparam bit [31:0] IdValue      = 32'h4844_4450;
localparam bit [31:0] VersionValue = 32'h0001_0000;
localparam bit [31:0] BlockReset   = 32'h0602_010C;
localparam bit [31:0] LimitReset   = 32'h0000_2000;
localparam bit [31:0] QminReset    = 32'h0000_E666;
localparam int unsigned AmpReset   = 16'h4000;

localparam bit [31:0] CtrlEnable   = 32'h01;
localparam bit [31:0] CtrlAdapt    = 32'h02;
localparam bit [31:0] CtrlSwapMode = 32'h04;
localparam bit [31:0] CtrlArm      = 32'h10;
localparam bit [31:0] CtrlDisarm   = 32'h20;

localparam int unsigned StRefused = 0;
localparam int unsigned StLimited = 1;
localparam int unsigned StSwapped = 2;
localparam int unsigned StMissed  = 3;

localparam int unsigned BankPtr    = 0;
localparam int unsigned BankClosed = 1;
localparam int unsigned BankArmed  = 2;
localparam int unsigned BankBusy   = 3;
localparam bit [31:0]   BankStateMask = 32'h70;

// BANK_STATUS.STATE
localparam int StOff     = 0;
localparam int StMeasure = 1;
localparam int StCollect = 2;
localparam int StDecide  = 3;
localparam int StPass    = 4;
localparam int StWait    = 5;

// LAST_PASS.REASON
localparam int ReasonNone    = 0;
localparam int ReasonEnergy  = 1;
localparam int ReasonQuality = 2;

// ----------------------------------------------------------------------------
// Timing of the specification, in edges
// ----------------------------------------------------------------------------
localparam int unsigned Entries      = 64;
localparam int unsigned DecisionEdges = 256;
localparam int unsigned ClosureEdges = 4;
localparam int unsigned PassMaxEdges = 11776;
localparam int unsigned LatencyMax   = 40;
localparam int unsigned StateLateEdges = 8;

// Plant variants of the plant model
localparam int PlantHarsh  = 0;
localparam int PlantMirror = 1;
localparam int PlantLinear = 2;
localparam int PlantZero   = 3;

// Registers that read_status reads
localparam bit [11:0] StatusRegs[17] = '{
  RegId, RegVersion, RegBuild, RegCtrl, RegStatus, RegIntEn, RegBankStatus, RegDelay, RegBlock,
  RegLimit, RegQmin, RegRefuseCount, RegUpdateCount, RegClampCount, RegLastQuality,
  RegLastPass, RegScalarActive
};
