// ============================================================================
// hds_cfr_pkg.sv : crest-factor reduction engine formats and structs
// ============================================================================

package hds_cfr_pkg;

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam int unsigned SampleWidth = 16;  // signed I and Q, input LSB
  localparam int unsigned ThresholdWidth = 16;  // unsigned, input LSB
  localparam int unsigned TapWidth = 16;  // signed Q2.14 pulse tap
  localparam int unsigned EpochWidth = 4;  // rises of the enable, wrapping
  localparam int unsigned PathWidth = 20;  // CORDIC datapath
  localparam int unsigned DirectionCount = 18;  // CORDIC iterations
  localparam int unsigned GainWidth = 18;  // UQ0.18 inverse CORDIC gain
  localparam int unsigned MagWidth = 19;  // A, unsigned, 2 fraction bits
  localparam int unsigned CorrWidth = 20;  // c, signed, 3 fraction bits
  localparam int unsigned ProductWidth = 36;  // c * p, signed, 17 fraction bits
  localparam int unsigned SumWidth = 40;  // sum of products, signed, 17 fraction bits
  localparam int unsigned SumFraction = 17;
  localparam int unsigned RoundWidth = SumWidth - SumFraction;  // rounded sum, signed
  localparam int unsigned CountWidth = 16;  // wrapping event counters
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;

  localparam int unsigned MaxStages = 3;
  localparam int unsigned MaxCpgs = 8;
  localparam int unsigned MaxHalfLength = 32;

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam logic [GainWidth-1:0] InverseGain = 18'd159188;  // round(2^18 / K18)
  localparam logic signed [SampleWidth-1:0] SampleMax = 16'sd32767;
  localparam logic signed [TapWidth-1:0] UnitTap = 16'sh4000;  // 1.0 in Q2.14
  localparam logic [ThresholdWidth-1:0] ResetThreshold = 16'hFFFF;

  // --------------------------------------------------------------------------
  // Slots
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                  valid;  // a beat was accepted into the slot
    logic                  tag;    // bank copy named by the slot
    logic [EpochWidth-1:0] epoch;
  } hds_cfr_side_t;

  // A slot that is not valid carries zero data
  typedef struct packed {
    hds_cfr_side_t                 side;
    logic signed [SampleWidth-1:0] i;
    logic signed [SampleWidth-1:0] q;
  } hds_cfr_slot_t;

  // Peak and correction scalar of one slot, from detection to cancellation
  typedef struct packed {
    logic                        peak;
    logic                        tag;
    logic [EpochWidth-1:0]       epoch;
    logic signed [CorrWidth-1:0] c_i;  // 3 fraction bits
    logic signed [CorrWidth-1:0] c_q;
  } hds_cfr_peak_t;

  // --------------------------------------------------------------------------
  // Coefficient bank
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                      enable;
    logic [ThresholdWidth-1:0] threshold;
  } hds_cfr_stage_cfg_t;

  localparam hds_cfr_stage_cfg_t ResetStageCfg = '{enable: 1'b0, threshold: ResetThreshold};

  // Per-stage events, each high for one cycle
  typedef struct packed {
    logic peak;       // a peak was detected (allocated or skipped)
    logic skipped;    // no CPG was free for it
    logic saturated;  // a valid slot was limited at the subtract
  } hds_cfr_stage_event_t;

  // --------------------------------------------------------------------------
  // Latency, in register stages
  // --------------------------------------------------------------------------
  // Cycle 0 is the cycle in which a slot is presented at a stage's input.
  // The peak record of slot n is presented to the canceller in cycle
  // DetectLatency. The CPG that takes it holds tap index j (slot n - M + j)
  // in cycle DetectLatency + 1 + j. The side of slot m is presented to the
  // canceller in cycle land_cycle(M) after m's own cycle 0, and the rounded
  // correction of slot m in cycle land_cycle(M) + SumLatency.
  localparam int unsigned DetectLatency = 44;
  localparam int unsigned SumLatency = 9;
  localparam int unsigned SubtractLatency = 3;
  localparam int unsigned MaxStageLatency = 100;

  function automatic int unsigned land_cycle(int unsigned half_length);
    return DetectLatency + 1 + half_length;
  endfunction

  function automatic int unsigned stage_latency(int unsigned half_length);
    return land_cycle(half_length) + SumLatency + SubtractLatency;
  endfunction

  // Input register, the stages and the output register
  function automatic int unsigned engine_latency(int unsigned stages, int unsigned half_length);
    return 2 + stages * stage_latency(half_length);
  endfunction

  // Closure of the old copy after a swap decided at edge s: reload at s + closure_edges
  function automatic int unsigned closure_edges(int unsigned stages, int unsigned half_length);
    return engine_latency(stages, half_length) + half_length + 2;
  endfunction

endpackage
