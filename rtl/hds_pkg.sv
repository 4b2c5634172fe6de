// ============================================================================
// hds_pkg.sv : Honeydew-SCS formats, structs and constants
// ============================================================================

package hds_pkg;

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam int unsigned SampleWidth = 16;  // Q1.15 input I and Q
  localparam int unsigned GainWidth = 16;  // UQ2.14 input gain
  localparam int unsigned AmpWidth = 16;  // UQ1.15 branch amplitude
  localparam int unsigned PhaseWidth = 16;  // turns, output phase words and offsets
  localparam int unsigned ThetaWidth = 18;  // turns, phase out of hds_polar
  localparam int unsigned CartWidth = 14;  // signed Cartesian output
  localparam int unsigned PathWidth = 20;  // CORDIC datapath
  localparam int unsigned MagWidth = 18;  // normalized envelope mantissa
  localparam int unsigned ShiftWidth = 5;  // normalization shift count
  localparam int unsigned EnergyWidth = 32;  // clamped squared envelope
  localparam int unsigned LimitWidth = 34;  // S and T
  localparam int unsigned DiffWidth = 34;  // D, signed
  localparam int unsigned RecipWidth = 24;  // mantissa of c1 and c2
  localparam int unsigned ArgWidth = 20;  // UQ0.20 arcsine argument
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;
  localparam int unsigned DelayWidth = 8;  // feedback alignment delay
  localparam int unsigned StepWidth = 3;  // calibration step exponent k

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam logic signed [SampleWidth-1:0] SampleMax = 16'sd32767;
  localparam logic [CartWidth-1:0] CartAmp = 14'd8000;
  localparam logic [PhaseWidth-1:0] IdlePhase1 = 16'h4000;
  localparam logic [PhaseWidth-1:0] IdlePhase2 = 16'hC000;

  // Reset bank: unity gain, a1 = a2 = 0.5, zero offsets
  localparam logic [GainWidth-1:0] ResetGain = 16'h4000;
  localparam logic [AmpWidth-1:0] ResetAmp = 16'h4000;
  localparam logic [LimitWidth-1:0] ResetUpper = 34'h4000_0000;  // (a1 + a2)^2
  localparam logic [LimitWidth-1:0] ResetLower = 34'h0;  // (a1 - a2)^2
  localparam logic signed [DiffWidth-1:0] ResetDiff = 34'sh0;  // a1^2 - a2^2
  localparam logic [RecipWidth-1:0] ResetRecip = 24'hFFFFFF;  // floor((2^40 - 1) / 2^16)
  localparam logic [ShiftWidth-1:0] ResetRecipShift = 5'd1;  // 2 * 16384 << 1 = 2^16

  // --------------------------------------------------------------------------
  // Per-slot sideband
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic live;        // slot entered after reset
    logic valid;       // an input beat was accepted into the slot
    logic idle;        // idle slot, carries I = Q = 0
    logic gain_tag;    // gain bank copy in use
    logic branch_tag;  // branch bank copy in use
    logic saturated;   // input gain saturated in this slot
    logic upper;       // envelope clamped at a1 + a2
    logic lower;       // envelope clamped at |a1 - a2|
    logic zero;        // post-gain sample is exactly zero
  } hds_side_t;

  // --------------------------------------------------------------------------
  // Coefficient banks
  // --------------------------------------------------------------------------
  typedef struct packed {logic [GainWidth-1:0] gain;} hds_gain_bank_t;

  // c_k = recip_k * 2^recip_shift_k * 2^-40, recip_k = floor((2^40 - 1) / (2 a_k << recip_shift_k))
  typedef struct packed {
    logic [AmpWidth-1:0]         a1;
    logic [AmpWidth-1:0]         a2;
    logic [PhaseWidth-1:0]       offset1;
    logic [PhaseWidth-1:0]       offset2;
    logic [LimitWidth-1:0]       upper;
    logic [LimitWidth-1:0]       lower;
    logic signed [DiffWidth-1:0] diff;
    logic [RecipWidth-1:0]       recip1;
    logic [ShiftWidth-1:0]       recip1_shift;
    logic [RecipWidth-1:0]       recip2;
    logic [ShiftWidth-1:0]       recip2_shift;
  } hds_branch_bank_t;

  localparam hds_gain_bank_t ResetGainBank = '{gain: ResetGain};

  localparam hds_branch_bank_t ResetBranchBank = '{
      a1: ResetAmp,
      a2: ResetAmp,
      offset1: '0,
      offset2: '0,
      upper: ResetUpper,
      lower: ResetLower,
      diff: ResetDiff,
      recip1: ResetRecip,
      recip1_shift: ResetRecipShift,
      recip2: ResetRecip,
      recip2_shift: ResetRecipShift
  };

  // --------------------------------------------------------------------------
  // Sample path interfaces
  // --------------------------------------------------------------------------
  typedef struct packed {
    hds_side_t                     side;
    logic signed [SampleWidth-1:0] i;
    logic signed [SampleWidth-1:0] q;
  } hds_in_polar_t;

  typedef struct packed {
    hds_side_t              side;
    logic [ThetaWidth-1:0]  theta;
    logic [MagWidth-1:0]    mag;     // r * 2^shift, rounded
    logic [ShiftWidth-1:0]  shift;
    logic [EnergyWidth-1:0] energy;  // I^2 + Q^2, clamped to [T, S]
  } hds_polar_arg_t;

  typedef struct packed {
    hds_side_t                side;
    logic [ThetaWidth-1:0]    theta;
    logic [1:0]               sine_mode;  // bit k-1: argument is sin(alpha_k)
    logic [1:0]               negative;   // bit k-1: cos(alpha_k) < 0
    logic [1:0][ArgWidth-1:0] arg;        // UQ0.20, never above 1/sqrt(2)
  } hds_arg_asin_t;

  typedef struct packed {
    hds_side_t             side;
    logic [ThetaWidth-1:0] theta;
    logic [PhaseWidth-1:0] alpha1;
    logic [PhaseWidth-1:0] alpha2;
  } hds_asin_combine_t;

  typedef struct packed {
    logic                        valid;
    logic [PhaseWidth-1:0]       phase1;
    logic [PhaseWidth-1:0]       phase2;
    logic signed [CartWidth-1:0] i1;
    logic signed [CartWidth-1:0] q1;
    logic signed [CartWidth-1:0] i2;
    logic signed [CartWidth-1:0] q2;
  } hds_branch_out_t;

  // --------------------------------------------------------------------------
  // Calibration interfaces
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                  enable;
    logic [DelayWidth-1:0] delay;
    logic [StepWidth-1:0]  step;
    logic [15:0]           min_quality;  // UQ0.16
    logic [AmpWidth-1:0]   nominal;      // UQ1.15 mean branch amplitude
  } hds_cal_config_t;

  typedef struct packed {
    logic [AmpWidth-1:0]   a1;
    logic [AmpWidth-1:0]   a2;
    logic [PhaseWidth-1:0] offset1;
    logic [PhaseWidth-1:0] offset2;
  } hds_cal_update_t;

  typedef enum logic [1:0] {
    RefuseNone    = 2'd0,
    RefuseQuality = 2'd1,
    RefuseSingular = 2'd2,
    RefuseEnergy  = 2'd3
  } hds_refuse_e;

  typedef struct packed {
    logic [15:0] quality;      // UQ0.16 fit quality of the last solved block
    logic [15:0] gain1_mag;
    logic [15:0] gain2_mag;
    logic [15:0] gain1_angle;  // turns
    logic [15:0] gain2_angle;  // turns
    logic [15:0] accepted;
    logic [15:0] refused;
    hds_refuse_e reason;       // of the last refusal
  } hds_cal_result_t;

  typedef struct packed {
    logic accepted;
    logic refused;
    logic overrun;
  } hds_cal_event_t;

  localparam int unsigned SumWidth = 48;

  // Correlation sums of the last completed block
  typedef struct packed {
    logic [SumWidth-1:0] r11;
    logic [SumWidth-1:0] r22;
    logic [SumWidth-1:0] r12_re;
    logic [SumWidth-1:0] r12_im;
    logic [SumWidth-1:0] p1_re;
    logic [SumWidth-1:0] p1_im;
    logic [SumWidth-1:0] p2_re;
    logic [SumWidth-1:0] p2_im;
    logic [SumWidth-1:0] eyy;
  } hds_cal_sums_t;

  // --------------------------------------------------------------------------
  // Latency, in register stages from the input pins to the output pins
  // --------------------------------------------------------------------------
  localparam int unsigned InLatency = 4;
  localparam int unsigned PolarLatency = 24;
  localparam int unsigned ArgLatency = 32;
  localparam int unsigned AsinLatency = 37;
  localparam int unsigned CombinePhaseLatency = 3;
  localparam int unsigned CombineCartesianLatency = 22;
  localparam int unsigned MaxLatency = 128;

  function automatic int unsigned combine_latency(bit cartesian);
    return cartesian ? CombineCartesianLatency : CombinePhaseLatency;
  endfunction

  function automatic int unsigned path_latency(bit cartesian);
    return InLatency + PolarLatency + ArgLatency + AsinLatency + combine_latency(cartesian);
  endfunction

endpackage
