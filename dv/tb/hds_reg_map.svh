// ============================================================================
// hds_reg_map.svh : register addresses and fields of the register map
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
localparam bit [11:0] RegGainShadow    = 12'h020;
localparam bit [11:0] RegGainActive    = 12'h024;
localparam bit [11:0] RegA1Shadow      = 12'h030;
localparam bit [11:0] RegA2Shadow      = 12'h034;
localparam bit [11:0] RegOffset1Shadow = 12'h038;
localparam bit [11:0] RegOffset2Shadow = 12'h03C;
localparam bit [11:0] RegA1Active      = 12'h040;
localparam bit [11:0] RegA2Active      = 12'h044;
localparam bit [11:0] RegOffset1Active = 12'h048;
localparam bit [11:0] RegOffset2Active = 12'h04C;
localparam bit [11:0] RegCalCfg        = 12'h060;
localparam bit [11:0] RegCalQmin       = 12'h064;
localparam bit [11:0] RegCalNom        = 12'h068;
localparam bit [11:0] RegCalQuality    = 12'h070;
localparam bit [11:0] RegCalGain1      = 12'h074;
localparam bit [11:0] RegCalGain2      = 12'h078;
localparam bit [11:0] RegCalCount      = 12'h07C;
localparam bit [11:0] RegSumFirst      = 12'h080;
localparam bit [11:0] RegSumLast       = 12'h0C4;

// ----------------------------------------------------------------------------
// Fields
// ----------------------------------------------------------------------------
localparam bit [31:0] IdValue          = 32'h4844_5343;
localparam bit [31:0] VersionValue     = 32'h0001_0000;

localparam bit [31:0] CtrlEnable       = 32'h1;
localparam bit [31:0] CtrlCalEn        = 32'h2;
localparam bit [31:0] CtrlArm          = 32'h4;
localparam bit [31:0] CtrlDisarm       = 32'h8;

localparam int unsigned StUnderflow    = 0;
localparam int unsigned StSaturated    = 1;
localparam int unsigned StUpper        = 2;
localparam int unsigned StLower        = 3;
localparam int unsigned StSwapDone     = 4;
localparam int unsigned StMissed       = 5;
localparam int unsigned StCalAccept    = 6;
localparam int unsigned StCalRefuse    = 7;
localparam int unsigned StCalOverrun   = 8;
localparam bit [8:0]    StatusCalMask  = 9'h1C0;

localparam int unsigned BankGainPtr      = 0;
localparam int unsigned BankBranchPtr    = 1;
localparam int unsigned BankGainClosed   = 2;
localparam int unsigned BankBranchClosed = 3;
localparam int unsigned BankPreparing    = 4;
localparam int unsigned BankBranchReady  = 5;
localparam int unsigned BankArmed        = 6;
localparam int unsigned BankCalPending   = 7;

localparam bit [15:0] ResetGain        = 16'h4000;
localparam bit [15:0] ResetAmplitude   = 16'h4000;
localparam bit [15:0] ResetCalQmin     = 16'hFD71;
localparam bit [15:0] ResetCalNom      = 16'h4000;

// ----------------------------------------------------------------------------
// Timing of the register unit, in edges
// ----------------------------------------------------------------------------
localparam longint unsigned PrepareEdges = 50;  // a1 or a2 landing to the store

// Status events of slots, counted from the edge at which the slot entered:
// saturation leaves the input unit after four stages, and the limit flags
// leave the polar unit 24 stages later; each is sampled one edge after that.
localparam longint unsigned SaturatedEventEdges = 4;
localparam longint unsigned LimitEventEdges     = 28;
localparam longint unsigned UnderflowEventEdges = 1;

// Calibration results are not predicted here; after calibration is disabled
// its events are allowed for this many edges (a solve and the block end).
localparam longint unsigned CalSettleEdges = 1200;

function automatic string sum_register_name(int index);
  case (index)
    0:       return "R11";
    1:       return "R22";
    2:       return "R12_RE";
    3:       return "R12_IM";
    4:       return "P1_RE";
    5:       return "P1_IM";
    6:       return "P2_RE";
    7:       return "P2_IM";
    default: return "EYY";
  endcase
endfunction

function automatic string reg_name(bit [11:0] addr);
  case (addr)
    RegId:            return "ID";
    RegVersion:       return "VERSION";
    RegBuild:         return "BUILD";
    RegCtrl:          return "CTRL";
    RegStatus:        return "STATUS";
    RegIntEn:         return "INT_EN";
    RegBankStatus:    return "BANK_STATUS";
    RegGainShadow:    return "GAIN_SHADOW";
    RegGainActive:    return "GAIN_ACTIVE";
    RegA1Shadow:      return "A1_SHADOW";
    RegA2Shadow:      return "A2_SHADOW";
    RegOffset1Shadow: return "OFFSET1_SHADOW";
    RegOffset2Shadow: return "OFFSET2_SHADOW";
    RegA1Active:      return "A1_ACTIVE";
    RegA2Active:      return "A2_ACTIVE";
    RegOffset1Active: return "OFFSET1_ACTIVE";
    RegOffset2Active: return "OFFSET2_ACTIVE";
    RegCalCfg:        return "CAL_CFG";
    RegCalQmin:       return "CAL_QMIN";
    RegCalNom:        return "CAL_NOM";
    RegCalQuality:    return "CAL_QUALITY";
    RegCalGain1:      return "CAL_GAIN1";
    RegCalGain2:      return "CAL_GAIN2";
    RegCalCount:      return "CAL_COUNT";
    default: begin
      if (addr >= RegSumFirst && addr <= RegSumLast && addr[1:0] == 2'b00) begin
        return $sformatf("SUM_%s_%s", sum_register_name(int'((addr - RegSumFirst) >> 3)),
                         addr[2] ? "HI" : "LO");
      end
      return $sformatf("0x%03h", addr);
    end
  endcase
endfunction

// Bit mask of the byte lanes that a write strobes
function automatic bit [31:0] lane_mask(bit [3:0] strb);
  return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
endfunction

// ----------------------------------------------------------------------------
// Outcomes of an APB access phase
// ----------------------------------------------------------------------------
localparam int ApbErrorNone     = 0;
localparam int ApbErrorUnmapped = 1;
localparam int ApbErrorReadOnly = 2;
localparam int ApbErrorZero     = 3;
localparam int ApbErrorCalOwned = 4;
localparam int ApbErrorNoCal    = 5;
localparam int ApbHeld          = 6;

// ----------------------------------------------------------------------------
// Kinds of swap and reset, for coverage
// ----------------------------------------------------------------------------
localparam int SwapGainOnly        = 0;
localparam int SwapBoth            = 1;
localparam int SwapCommit          = 2;
localparam int SwapMissed          = 3;
localparam int SwapMissedPreparing = 4;
localparam int ResetIdle           = 0;
localparam int ResetTraffic        = 1;
