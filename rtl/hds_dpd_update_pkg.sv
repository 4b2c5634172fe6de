// ============================================================================
// hds_dpd_update_pkg.sv : micro-operations of the adaptation pass
// ============================================================================

// The phase-only build has no adaptation unit, so nothing there reads this
// package.
// verilog_format: off
`pragma diagnostic ignore="-Wunused-package-parameter"
`pragma diagnostic ignore="-Wunused-package-subroutine"
`pragma diagnostic ignore="-Wunused-package-typedef"
// verilog_format: on

package hds_dpd_update_pkg;

  import hds_dpd_pkg::*;

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam int unsigned WordWidth = 29;  // register file word, float or integer
  localparam int unsigned IntWidth = 56;  // widest integer that converts to a float
  localparam int unsigned RegCount = 32;
  localparam int unsigned RegIndexWidth = 5;
  localparam int unsigned SourceWidth = 6;  // register index, or an external value
  localparam int unsigned ShiftWidth = ExpWidth + 1;  // exponent arithmetic with headroom
  localparam int unsigned ThresholdWidth = 18;  // quality threshold, 2^17 never refuses
  localparam int unsigned MagWidth = StepSatWidth;  // int() magnitude
  localparam int unsigned PcWidth = 7;

  // --------------------------------------------------------------------------
  // Operations
  // --------------------------------------------------------------------------
  typedef enum logic [3:0] {
    OpEnd       = 4'd0,   // program done once nothing is pending
    OpConvert   = 4'd1,   // integer to pass number
    OpScale     = 4'd2,   // times 2^k
    OpMul       = 4'd3,
    OpAdd       = 4'd4,
    OpSub       = 4'd5,
    OpDiv       = 4'd6,
    OpThreshold = 4'd7,   // smallest QMIN that refuses
    OpInt       = 4'd8,   // int(), zero when gated by a determinant not above zero
    OpIntAdd    = 4'd9,
    OpIntSub    = 4'd10,
    OpClamp     = 4'd11,  // limit to [-512 Lc, 512 Lc]
    OpWrite     = 4'd12   // shadow entries of the bin
  } hds_dpd_op_e;

  // Scale amounts
  typedef enum logic [2:0] {
    ScaleEta    = 3'd0,  // -(k_eta + 1)
    ScaleKappa  = 3'd1,  // -(k_kappa + 6)
    ScaleStep   = 3'd2,  // -m
    ScaleUp16   = 3'd3,  // +16
    ScaleDown16 = 3'd4   // -16
  } hds_dpd_scale_e;

  // Sources above the register file
  localparam logic [SourceWidth-1:0] SrcRefPower = 6'd32;
  localparam logic [SourceWidth-1:0] SrcFbPower = 6'd33;
  localparam logic [SourceWidth-1:0] SrcCorrRe = 6'd34;
  localparam logic [SourceWidth-1:0] SrcCorrIm = 6'd35;
  localparam logic [SourceWidth-1:0] SrcBinRc = 6'd36;
  localparam logic [SourceWidth-1:0] SrcBinRd = 6'd37;
  localparam logic [SourceWidth-1:0] SrcBinScc = 6'd38;
  localparam logic [SourceWidth-1:0] SrcBinSdd = 6'd39;
  localparam logic [SourceWidth-1:0] SrcBinCount = 6'd40;
  localparam logic [SourceWidth-1:0] SrcEntry1 = 6'd41;
  localparam logic [SourceWidth-1:0] SrcEntry2 = 6'd42;
  localparam logic [SourceWidth-1:0] SrcAmp1 = 6'd43;
  localparam logic [SourceWidth-1:0] SrcAmp2 = 6'd44;
  localparam logic [SourceWidth-1:0] SrcRadian = 6'd45;
  localparam logic [SourceWidth-1:0] SrcStep = 6'd46;
  localparam logic [SourceWidth-1:0] SrcBranchPower = 6'd47;
  localparam logic [SourceWidth-1:0] SrcNone = 6'd63;

  typedef struct packed {
    hds_dpd_op_e              op;
    logic [RegIndexWidth-1:0] dst;
    logic [SourceWidth-1:0]   src_a;
    logic [SourceWidth-1:0]   src_b;
    hds_dpd_scale_e           scale;
  } hds_dpd_instr_t;

  // One issued operation with its operands
  typedef struct packed {
    logic                         valid;
    hds_dpd_op_e                  op;
    logic [RegIndexWidth-1:0]     dst;
    logic signed [IntWidth-1:0]   int_a;
    logic signed [WordWidth-1:0]  int_b;
    hds_dpd_float_t               float_a;
    hds_dpd_float_t               float_b;
    logic signed [ShiftWidth-1:0] shift;
    logic                         gate;     // int(): result zero
  } hds_dpd_issue_t;

  // One result into the register file
  typedef struct packed {
    logic                     valid;
    logic [RegIndexWidth-1:0] dst;
    logic [WordWidth-1:0]     data;
  } hds_dpd_result_t;

  localparam int unsigned ResultPorts = 7;

  function automatic hds_dpd_float_t float_of(logic [WordWidth-1:0] word);
    return hds_dpd_float_t'(word);
  endfunction

  function automatic logic float_zero(logic [MantWidth-1:0] mant);
    return mant == '0;
  endfunction

endpackage
