// ============================================================================
// hds_regs_pkg.sv : register map and internal types of hds_regs
// ============================================================================

package hds_regs_pkg;

  import hds_pkg::*;

  // --------------------------------------------------------------------------
  // Identification
  // --------------------------------------------------------------------------
  localparam logic [ApbDataWidth-1:0] IdValue = 32'h4844_5343;  // "HDSC"
  localparam logic [ApbDataWidth-1:0] VersionValue = 32'h0001_0000;

  // --------------------------------------------------------------------------
  // Byte addresses
  // --------------------------------------------------------------------------
  localparam logic [ApbAddrWidth-1:0] AddrId = 12'h000;
  localparam logic [ApbAddrWidth-1:0] AddrVersion = 12'h004;
  localparam logic [ApbAddrWidth-1:0] AddrBuild = 12'h008;
  localparam logic [ApbAddrWidth-1:0] AddrCtrl = 12'h010;
  localparam logic [ApbAddrWidth-1:0] AddrStatus = 12'h014;
  localparam logic [ApbAddrWidth-1:0] AddrIntEn = 12'h018;
  localparam logic [ApbAddrWidth-1:0] AddrBankStatus = 12'h01C;
  localparam logic [ApbAddrWidth-1:0] AddrGainShadow = 12'h020;
  localparam logic [ApbAddrWidth-1:0] AddrGainActive = 12'h024;
  localparam logic [ApbAddrWidth-1:0] AddrA1Shadow = 12'h030;
  localparam logic [ApbAddrWidth-1:0] AddrA2Shadow = 12'h034;
  localparam logic [ApbAddrWidth-1:0] AddrOffset1Shadow = 12'h038;
  localparam logic [ApbAddrWidth-1:0] AddrOffset2Shadow = 12'h03C;
  localparam logic [ApbAddrWidth-1:0] AddrA1Active = 12'h040;
  localparam logic [ApbAddrWidth-1:0] AddrA2Active = 12'h044;
  localparam logic [ApbAddrWidth-1:0] AddrOffset1Active = 12'h048;
  localparam logic [ApbAddrWidth-1:0] AddrOffset2Active = 12'h04C;
  localparam logic [ApbAddrWidth-1:0] AddrCalCfg = 12'h060;
  localparam logic [ApbAddrWidth-1:0] AddrCalQmin = 12'h064;
  localparam logic [ApbAddrWidth-1:0] AddrCalNom = 12'h068;
  localparam logic [ApbAddrWidth-1:0] AddrCalQuality = 12'h070;
  localparam logic [ApbAddrWidth-1:0] AddrCalGain1 = 12'h074;
  localparam logic [ApbAddrWidth-1:0] AddrCalGain2 = 12'h078;
  localparam logic [ApbAddrWidth-1:0] AddrCalCount = 12'h07C;
  localparam logic [ApbAddrWidth-1:0] AddrSumFirst = 12'h080;  // R11 LO
  localparam logic [ApbAddrWidth-1:0] AddrSumLast = 12'h0C4;  // Eyy HI

  // --------------------------------------------------------------------------
  // Decoded register
  // --------------------------------------------------------------------------
  // A register is named by its word, paddr[7:2], so the decode is the address
  // itself. The block sums fill the words from SumWordFirst to SumWordLast.
  localparam int unsigned WordLsb = 2;
  localparam int unsigned WordWidth = 6;

  typedef enum logic [WordWidth-1:0] {
    RegId            = AddrId[WordLsb+:WordWidth],
    RegVersion       = AddrVersion[WordLsb+:WordWidth],
    RegBuild         = AddrBuild[WordLsb+:WordWidth],
    RegCtrl          = AddrCtrl[WordLsb+:WordWidth],
    RegStatus        = AddrStatus[WordLsb+:WordWidth],
    RegIntEn         = AddrIntEn[WordLsb+:WordWidth],
    RegBankStatus    = AddrBankStatus[WordLsb+:WordWidth],
    RegGainShadow    = AddrGainShadow[WordLsb+:WordWidth],
    RegGainActive    = AddrGainActive[WordLsb+:WordWidth],
    RegA1Shadow      = AddrA1Shadow[WordLsb+:WordWidth],
    RegA2Shadow      = AddrA2Shadow[WordLsb+:WordWidth],
    RegOffset1Shadow = AddrOffset1Shadow[WordLsb+:WordWidth],
    RegOffset2Shadow = AddrOffset2Shadow[WordLsb+:WordWidth],
    RegA1Active      = AddrA1Active[WordLsb+:WordWidth],
    RegA2Active      = AddrA2Active[WordLsb+:WordWidth],
    RegOffset1Active = AddrOffset1Active[WordLsb+:WordWidth],
    RegOffset2Active = AddrOffset2Active[WordLsb+:WordWidth],
    RegCalCfg        = AddrCalCfg[WordLsb+:WordWidth],
    RegCalQmin       = AddrCalQmin[WordLsb+:WordWidth],
    RegCalNom        = AddrCalNom[WordLsb+:WordWidth],
    RegCalQuality    = AddrCalQuality[WordLsb+:WordWidth],
    RegCalGain1      = AddrCalGain1[WordLsb+:WordWidth],
    RegCalGain2      = AddrCalGain2[WordLsb+:WordWidth],
    RegCalCount      = AddrCalCount[WordLsb+:WordWidth]
  } hds_regs_reg_e;

  localparam logic [WordWidth-1:0] SumWordFirst = AddrSumFirst[WordLsb+:WordWidth];
  localparam logic [WordWidth-1:0] SumWordLast = AddrSumLast[WordLsb+:WordWidth];

  // --------------------------------------------------------------------------
  // Register fields
  // --------------------------------------------------------------------------
  localparam int unsigned StatusWidth = 9;

  typedef struct packed {
    logic cal_overrun;
    logic cal_refuse;
    logic cal_accept;
    logic missed;
    logic swap_done;
    logic lower;
    logic upper;
    logic saturated;
    logic underflow;
  } hds_regs_status_t;

  typedef struct packed {
    logic cal_pending;
    logic armed;
    logic branch_ready;
    logic preparing;
    logic branch_closed;
    logic gain_closed;
    logic branch_ptr;
    logic gain_ptr;
  } hds_regs_bank_status_t;

  localparam int unsigned CtrlEnableBit = 0;
  localparam int unsigned CtrlCalEnBit = 1;
  localparam int unsigned CtrlArmBit = 2;
  localparam int unsigned CtrlDisarmBit = 3;

  localparam int unsigned CoeffWidth = 16;
  localparam int unsigned StepLsb = 8;

  localparam logic [DelayWidth-1:0] ResetDelay = '0;
  localparam logic [StepWidth-1:0] ResetStep = 3'd1;
  localparam logic [15:0] ResetQmin = 16'hFD71;  // 0.99
  localparam logic [AmpWidth-1:0] ResetNominal = 16'h4000;  // 0.5

  // --------------------------------------------------------------------------
  // APB transfer captured in the setup phase
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                  write;
    hds_regs_reg_e         target;
    logic [1:0]            strobe;
    logic [CoeffWidth-1:0] data;
  } hds_regs_access_t;

  // --------------------------------------------------------------------------
  // Bank write from the APB side
  // --------------------------------------------------------------------------
  typedef enum logic [2:0] {
    FieldNone,
    FieldGain,
    FieldA1,
    FieldA2,
    FieldOffset1,
    FieldOffset2
  } hds_regs_field_e;

  typedef struct packed {
    hds_regs_field_e       field;
    logic [CoeffWidth-1:0] value;
  } hds_regs_bank_write_t;

  // --------------------------------------------------------------------------
  // Derived branch constants from the preparation sequencer
  // --------------------------------------------------------------------------
  localparam int unsigned QuotientWidth = RecipWidth;
  localparam int unsigned DivisorWidth = AmpWidth + 1;

  typedef struct packed {
    logic [LimitWidth-1:0]       upper;
    logic [LimitWidth-1:0]       lower;
    logic signed [DiffWidth-1:0] diff;
    logic [RecipWidth-1:0]       recip1;
    logic [ShiftWidth-1:0]       recip1_shift;
    logic [RecipWidth-1:0]       recip2;
    logic [ShiftWidth-1:0]       recip2_shift;
  } hds_regs_derived_t;

  // Total divide steps for both reciprocals
  localparam int unsigned PrepDivideSteps = 2 * QuotientWidth;

endpackage
