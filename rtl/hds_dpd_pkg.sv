// ============================================================================
// hds_dpd_pkg.sv : adaptive predistorter formats, structs and constants
// ============================================================================

package hds_dpd_pkg;

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam int unsigned PhaseWidth = 16;  // turns, phase words and offsets
  localparam int unsigned CartWidth = 14;  // signed Cartesian output and unit vectors
  localparam int unsigned AmpWidth = 16;  // UQ1.15 branch amplitude
  localparam int unsigned FeedbackWidth = 16;  // signed feedback I and Q

  localparam int unsigned Entries = 64;
  localparam int unsigned IndexWidth = 6;  // entry index, top bits of the outphasing
  localparam int unsigned FractionWidth = PhaseWidth - IndexWidth;  // interpolation fraction
  localparam int unsigned EntryWidth = 24;  // signed table entry, phase LSB
  localparam int unsigned EntryFraction = 8;  // fraction bits of an entry
  localparam int unsigned SumWidth = EntryWidth + 1;  // c2 = T1 + T2 and d2 = T1 - T2

  // Per pair
  localparam int unsigned RefWidth = 18;  // x rails, signed
  localparam int unsigned BranchWidth = 17;  // p1 and p2 rails, signed
  localparam int unsigned SensWidth = 18;  // s_c and s_d rails, signed
  localparam int unsigned ErrorWidth = 20;  // e rails, signed, saturated
  localparam int unsigned GainWidth = 19;  // gain inverse mantissas, signed
  localparam int unsigned GainShiftWidth = 6;  // gain inverse shift, 0 to 47
  localparam int unsigned ProjWidth = 39;  // Re(s* e) of one pair, signed
  localparam int unsigned PowerWidth = 33;  // |s|^2 of one pair, unsigned

  // Per bin and per block, wide enough for 2^16 pairs
  localparam int unsigned BinProjWidth = 56;  // Rc and Rd, signed
  localparam int unsigned BinPowerWidth = 50;  // Scc and Sdd, unsigned
  localparam int unsigned BinCountWidth = 17;  // n
  localparam int unsigned CorrWidth = 51;  // C rails, signed
  localparam int unsigned RefPowerWidth = 52;  // E, unsigned
  localparam int unsigned FbPowerWidth = 48;  // Y, unsigned

  // Pass arithmetic
  localparam int unsigned MantWidth = 18;  // magnitude, top bit set unless zero
  localparam int unsigned ExpWidth = 10;  // signed exponent
  localparam int unsigned StepSatWidth = 26;  // float to integer saturates below 2^26

  // Settings and registers
  localparam int unsigned DelayWidth = 8;
  localparam int unsigned BlockLog2Width = 5;
  localparam int unsigned StepExpWidth = 3;  // m
  localparam int unsigned KappaExpWidth = 3;  // kappa = 2^-k
  localparam int unsigned EtaExpWidth = 4;  // eta = 2^-k
  localparam int unsigned LimitWidth = 15;  // clamp limit, phase LSB
  localparam int unsigned QminWidth = 16;  // UQ0.16
  localparam int unsigned QualityWidth = 16;  // UQ0.16
  localparam int unsigned ClampCountWidth = 7;  // bins clamped by one pass, 0 to 64
  localparam int unsigned CounterWidth = 16;  // wrapping event counters
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam logic [CartWidth-1:0] CartAmp = 14'd8000;
  localparam logic [PhaseWidth-1:0] IdlePhase1 = 16'h4000;
  localparam logic [PhaseWidth-1:0] IdlePhase2 = 16'hC000;

  localparam int unsigned BlockLog2Min = 12;
  localparam int unsigned BlockLog2Max = 16;

  // Reset set of a bank copy and reset settings
  localparam logic [AmpWidth-1:0] ResetAmp = 16'h4000;  // 0.5
  localparam logic [BlockLog2Width-1:0] ResetBlockLog2 = 5'd12;
  localparam logic [StepExpWidth-1:0] ResetStepExp = 3'd1;  // mu = 1/2
  localparam logic [KappaExpWidth-1:0] ResetKappaExp = 3'd2;  // kappa = 1/4
  localparam logic [EtaExpWidth-1:0] ResetEtaExp = 4'd6;  // eta = 1/64
  localparam logic [LimitWidth-1:0] ResetLimit = 15'd8192;  // 45 degrees
  localparam logic [QminWidth-1:0] ResetQmin = 16'd58982;  // 0.90

  // Pass constants as mantissa and exponent, value = mant * 2^(exp - 17)
  localparam logic [MantWidth-1:0] RadianMant = 18'd205887;  // pi / 2^24
  localparam int RadianExp = -23;
  localparam logic [MantWidth-1:0] StepMant = 18'd166886;  // 2^24 / pi
  localparam int StepExp = 22;
  localparam int unsigned BranchPower = 15625;  // 8000^2 / 2^28 = 15625 * 2^-16
  localparam int BranchPowerExp = -16;

  // --------------------------------------------------------------------------
  // Timing, in edges
  // --------------------------------------------------------------------------
  // A slot enters at edge k (input register). Its corrected phases are held
  // at edge k + ApplyLatency, and it is presented at the outputs at edge
  // k + path_latency(CARTESIAN).
  localparam int unsigned ApplyLatency = 11;
  localparam int unsigned RotatorLatency = 19;
  localparam int unsigned MaxLatency = 40;

  // Swap decided at edge s: pointer changes at s + 1, reload at s + ClosureEdges
  localparam int unsigned ClosureEdges = 4;

  // Block tests decided at the last pair's edge n_L plus DecisionEdges
  localparam int unsigned DecisionEdges = 256;

  // hds_dpd_capture reports a full block in the cycle after edge n_L + FullLag,
  // and every block sum and bin sum is final by edge n_L + SettleEdges
  localparam int unsigned FullLag = 4;
  localparam int unsigned SettleEdges = 96;

  // A bin read presented at edge t is answered by a register loaded at edge
  // t + BinReadLatency
  localparam int unsigned BinReadLatency = 4;

  // hds_dpd_apply holds a slot's table entries in a register loaded no later
  // than edge k + TableReadEdge, for a slot that entered at edge k
  localparam int unsigned TableReadEdge = 2;

  // Pass swap or arm at most PassMaxEdges after the last pair's edge
  localparam int unsigned PassMaxEdges = 11776;

  function automatic int unsigned path_latency(bit cartesian);
    return ApplyLatency + 1 + (cartesian ? RotatorLatency : 0);
  endfunction

  // --------------------------------------------------------------------------
  // Correction path
  // --------------------------------------------------------------------------
  typedef logic signed [EntryWidth-1:0] hds_dpd_entry_t;
  typedef hds_dpd_entry_t [Entries-1:0] hds_dpd_table_t;

  // Slot from the input register into hds_dpd_apply
  typedef struct packed {
    logic                  live;    // entered after reset
    logic                  valid;   // in_valid was high
    logic                  enable;  // correction on
    logic                  ptr;     // bank copy that corrects it
    logic [PhaseWidth-1:0] phase1;
    logic [PhaseWidth-1:0] phase2;
  } hds_dpd_slot_t;

  // Slot out of hds_dpd_apply, ApplyLatency edges later
  typedef struct packed {
    logic                  live;
    logic                  valid;
    logic                  ptr;
    logic [PhaseWidth-1:0] phase1;     // as it entered
    logic [PhaseWidth-1:0] phase2;
    logic [PhaseWidth-1:0] corrected1;
    logic [PhaseWidth-1:0] corrected2;
  } hds_dpd_corrected_t;

  // Record of a presented sample, written into the alignment line at the
  // edge at which the outputs take it
  typedef struct packed {
    logic                  valid;
    logic                  ptr;
    logic [PhaseWidth-1:0] phase1;
    logic [PhaseWidth-1:0] phase2;
    logic [PhaseWidth-1:0] corrected1;
    logic [PhaseWidth-1:0] corrected2;
  } hds_dpd_record_t;

  // --------------------------------------------------------------------------
  // Bank
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [AmpWidth-1:0]   a1;
    logic [AmpWidth-1:0]   a2;
    logic [PhaseWidth-1:0] o1;
    logic [PhaseWidth-1:0] o2;
  } hds_dpd_scalars_t;

  localparam hds_dpd_scalars_t ResetScalars = '{a1: ResetAmp, a2: ResetAmp, o1: '0, o2: '0};

  // Settings that the adaptation reads
  typedef struct packed {
    logic                      swap_on_strobe;
    logic [DelayWidth-1:0]     delay;
    logic [BlockLog2Width-1:0] block_log2;
    logic [StepExpWidth-1:0]   step_exp;
    logic [KappaExpWidth-1:0]  kappa_exp;
    logic [EtaExpWidth-1:0]    eta_exp;
    logic [LimitWidth-1:0]     limit;
    logic [QminWidth-1:0]      qmin;
  } hds_dpd_settings_t;

  // --------------------------------------------------------------------------
  // Estimator
  // --------------------------------------------------------------------------
  // Gain inverse h = (re + j im) * 2^-shift, applied to the feedback
  typedef struct packed {
    logic signed [GainWidth-1:0] re;
    logic signed [GainWidth-1:0] im;
    logic [GainShiftWidth-1:0]   shift;
  } hds_dpd_gain_t;

  // Contribution of one counted pair to its bin
  typedef struct packed {
    logic                        valid;
    logic [IndexWidth-1:0]       bin;
    logic signed [ProjWidth-1:0] rc;   // Re(s_c* e)
    logic signed [ProjWidth-1:0] rd;   // Re(s_d* e)
    logic [PowerWidth-1:0]       scc;  // |s_c|^2
    logic [PowerWidth-1:0]       sdd;  // |s_d|^2
  } hds_dpd_contrib_t;

  // Bin sums as the pass reads them
  typedef struct packed {
    logic signed [BinProjWidth-1:0] rc;
    logic signed [BinProjWidth-1:0] rd;
    logic [BinPowerWidth-1:0]       scc;
    logic [BinPowerWidth-1:0]       sdd;
    logic [BinCountWidth-1:0]       count;
  } hds_dpd_bin_t;

  // Block sums
  typedef struct packed {
    logic signed [CorrWidth-1:0] corr_re;  // C = sum conj(x) y
    logic signed [CorrWidth-1:0] corr_im;
    logic [RefPowerWidth-1:0]    ref_power;  // E = sum |x|^2
    logic [FbPowerWidth-1:0]     fb_power;   // Y = sum |y|^2
  } hds_dpd_block_t;

  // Adaptation control from hds_dpd_update to hds_dpd_capture. block_start is
  // high in the cycle after a decision edge D whose block ends without an
  // update, so that the next block takes the pairs formed after edge D.
  typedef struct packed {
    logic          block_start;
    hds_dpd_gain_t gain;
  } hds_dpd_capture_ctrl_t;

  // Block state from hds_dpd_capture to hds_dpd_update. full is a one-cycle
  // pulse after edge n_L + FullLag, and sums holds the block sums from edge
  // n_L + SettleEdges until the next block opens.
  typedef struct packed {
    logic           full;
    hds_dpd_block_t sums;
  } hds_dpd_capture_status_t;

  // Bin contributions from hds_dpd_capture to hds_dpd_accum. clear is high in
  // the cycle in which a block opens, ahead of its first contribution.
  typedef struct packed {
    logic             clear;
    hds_dpd_contrib_t contrib;
  } hds_dpd_accum_feed_t;

  // Pass reading the bin sums
  typedef struct packed {
    logic                  read;
    logic [IndexWidth-1:0] bin;
  } hds_dpd_bin_read_t;

  // --------------------------------------------------------------------------
  // Pass and bank
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    ReasonNone    = 2'd0,
    ReasonEnergy  = 2'd1,
    ReasonQuality = 2'd2
  } hds_dpd_reason_e;

  typedef enum logic [2:0] {
    StateOff      = 3'd0,  // adaptation disabled
    StateMeasure  = 3'd1,  // collecting a measuring block
    StateCollect  = 3'd2,  // collecting a block for an update
    StateDecide   = 3'd3,  // block complete, tests pending
    StatePass     = 3'd4,  // per-bin pass writing the shadow
    StateWait     = 3'd5   // update armed, waiting for the frame strobe
  } hds_dpd_state_e;

  // Requests and events from hds_dpd_update to hds_dpd_regs. Each pulse is
  // high in the cycle that ends at the edge of its event: write at the edge
  // that writes the entry, swap at the swap's decision edge s, arm at the
  // edge that arms, decided at the decision edge, pass_done with the last
  // write. busy is high from the cycle after the decision edge of an update
  // block through the cycle of its swap or arm.
  typedef struct packed {
    logic                      write;       // shadow entry write
    logic [IndexWidth-1:0]     bin;
    hds_dpd_entry_t            table1;
    hds_dpd_entry_t            table2;
    logic                      busy;        // pass owns the shadow tables
    logic                      swap;        // pulse: swap now, end of pass
    logic                      arm;         // pulse: arm for the frame strobe
    logic                      decided;     // pulse: block tests decided
    logic                      refused;     // with decided
    hds_dpd_reason_e           reason;      // with refused
    logic [QualityWidth-1:0]   quality;     // with decided
    logic                      pass_done;   // pulse: every entry written
    logic [ClampCountWidth-1:0] clamped;    // with pass_done
    hds_dpd_state_e            state;
  } hds_dpd_update_regs_t;

  // Control from hds_dpd_regs to the adaptation. Each pulse is a register set
  // at the edge of its event and high for the one cycle after it: restart at
  // the restart edge r, published at the pointer edge s + 1, discarded at the
  // edge of the DISARM write. active falls at the edge of a stop.
  typedef struct packed {
    logic active;     // ENABLE and ADAPT
    logic restart;
    logic published;  // the pass's update was swapped in
    logic discarded;  // the waiting update was disarmed and dropped
    logic ptr;        // PTR, the active copy
  } hds_dpd_regs_ctrl_t;

  // --------------------------------------------------------------------------
  // Pass arithmetic
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                       sign;
    logic signed [ExpWidth-1:0] exp;
    logic [MantWidth-1:0]       mant;
  } hds_dpd_float_t;

endpackage
