// ============================================================================
// hds_cfr_detect.sv : magnitude, peak test and correction scalar
// ============================================================================

module hds_cfr_detect
  import hds_cfr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input hds_cfr_slot_t            stage_detect_slot,
    input hds_cfr_stage_cfg_t [1:0] regs_detect_cfg,

    output hds_cfr_peak_t detect_cancel_peak
);

  // --------------------------------------------------------------------------
  // Widths and constants
  // --------------------------------------------------------------------------
  localparam int unsigned MagnitudePathWidth = PathWidth - 1;  // x_18 is never negative
  localparam int unsigned GainSplit = GainWidth / 2;
  localparam int unsigned PartialWidth = MagWidth + GainSplit;
  localparam int unsigned ScaleWidth = MagWidth + GainWidth;
  localparam int unsigned MagnitudeDrop = GainWidth;  // A = x_18 * gain / 2^18
  localparam int unsigned ScalarDrop = GainWidth - 1;  // u_0 = e * gain / 2^17

  localparam logic [GainSplit-1:0] GainLow = InverseGain[GainSplit-1:0];
  localparam logic [GainSplit-1:0] GainHigh = InverseGain[GainWidth-1:GainSplit];

  // Register stages
  localparam int unsigned VectorLast = 1 + DirectionCount;  // x_18, flip and directions
  localparam int unsigned MagnitudeStage = VectorLast + 2;
  localparam int unsigned TestStage = MagnitudeStage + 2;
  localparam int unsigned ScalarStage = TestStage + 2;
  localparam int unsigned OutStage = ScalarStage + 1 + DirectionCount;

  if (OutStage != DetectLatency) begin : g_bad_latency
    $error("hds_cfr_detect: %0d stages built, DetectLatency is %0d", OutStage, DetectLatency);
  end

  typedef struct packed {
    logic [PartialWidth-1:0] low;
    logic [PartialWidth-1:0] high;
  } partial_t;

  // Angle of the sample, from the vectoring to the rotation
  typedef struct packed {
    logic                      flip;
    logic [DirectionCount-1:0] direction;
  } angle_t;

  typedef struct packed {
    logic                  peak;
    logic                  tag;
    logic [EpochWidth-1:0] epoch;
  } record_side_t;

  // --------------------------------------------------------------------------
  // Arithmetic
  // --------------------------------------------------------------------------
  function automatic partial_t scale_partial(logic [MagWidth-1:0] value);
    partial_t partial;
    partial.low  = PartialWidth'(value) * PartialWidth'(GainLow);
    partial.high = PartialWidth'(value) * PartialWidth'(GainHigh);
    return partial;
  endfunction

  // Final add of the product with the rounding half of the dropped bits
  function automatic logic [ScaleWidth-1:0] scale_sum(partial_t partial, int unsigned drop);
    return (ScaleWidth'(partial.high) << GainSplit) + ScaleWidth'(partial.low)
        + (ScaleWidth'(1'b1) << (drop - 1));
  endfunction

  // --------------------------------------------------------------------------
  // Sideband
  // --------------------------------------------------------------------------
  hds_cfr_side_t side_s    [     1:TestStage-1];
  logic          valid_s23;
  record_side_t  record_s  [TestStage:OutStage];
  logic          peak_test;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_s[1] <= '0;
    end else begin
      side_s[1] <= stage_detect_slot.side;
    end
  end

  for (genvar stage = 2; stage < TestStage; stage++) begin : g_side
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        side_s[stage] <= '0;
      end else begin
        side_s[stage] <= side_s[stage-1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s23           <= 1'b0;
      record_s[TestStage] <= '0;
    end else begin
      valid_s23                 <= side_s[TestStage-1].valid;
      record_s[TestStage].peak  <= peak_test;
      record_s[TestStage].tag   <= side_s[TestStage-1].tag;
      record_s[TestStage].epoch <= side_s[TestStage-1].epoch;
    end
  end

  for (genvar stage = TestStage + 1; stage <= OutStage; stage++) begin : g_record
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        record_s[stage] <= '0;
      end else begin
        record_s[stage] <= record_s[stage-1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stages 1 to 19: quadrant step and vectoring
  // --------------------------------------------------------------------------
  logic   [MagnitudePathWidth-1:0] vector_detect_x;
  logic                            vector_detect_flip;
  logic   [    DirectionCount-1:0] vector_detect_direction;
  angle_t                          angle_s                 [VectorLast+1:ScalarStage];

  hds_cfr_vector u_vector (
      .clk                    (clk),
      .detect_vector_i        (stage_detect_slot.i),
      .detect_vector_q        (stage_detect_slot.q),
      .vector_detect_x        (vector_detect_x),
      .vector_detect_flip     (vector_detect_flip),
      .vector_detect_direction(vector_detect_direction)
  );

  always_ff @(posedge clk) begin
    angle_s[VectorLast+1] <= '{flip: vector_detect_flip, direction: vector_detect_direction};
  end

  for (genvar stage = VectorLast + 2; stage <= ScalarStage; stage++) begin : g_angle
    always_ff @(posedge clk) begin
      angle_s[stage] <= angle_s[stage-1];
    end
  end

  // --------------------------------------------------------------------------
  // Stages 20 and 21: magnitude A
  // --------------------------------------------------------------------------
  // Only the bits from 2^18 up are kept, the lower ones reach A through the carry.
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [ScaleWidth-1:0] magnitude_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  partial_t                  magnitude_partial_s20;
  logic     [  MagWidth-1:0] magnitude_s           [MagnitudeStage:MagnitudeStage+1];

  always_ff @(posedge clk) begin
    magnitude_partial_s20 <= scale_partial(vector_detect_x);
  end

  assign magnitude_sum = scale_sum(magnitude_partial_s20, MagnitudeDrop);

  always_ff @(posedge clk) begin
    magnitude_s[MagnitudeStage]   <= magnitude_sum[MagnitudeDrop+:MagWidth];
    magnitude_s[MagnitudeStage+1] <= magnitude_s[MagnitudeStage];
  end

  // --------------------------------------------------------------------------
  // Stage 23: peak test and excess e = A - 4T
  // --------------------------------------------------------------------------
  // Slot n is tested while slot n + 1 holds stage 21 and slot n - 1 stage 23.
  // The test of slot n - 1 already compared A(n - 1) > A(n), so slot n reuses
  // that bit for its left neighbour instead of keeping A(n - 1).
  hds_cfr_side_t                     side_this;
  hds_cfr_stage_cfg_t                cfg_this;
  logic               [MagWidth-1:0] magnitude_next;
  logic               [MagWidth-1:0] magnitude_this;
  logic               [MagWidth-1:0] four_threshold;
  logic                              next_counts;
  logic                              previous_counts;
  logic                              above_threshold;
  logic                              above_next;
  logic                              above_next_s23;  // A(n) > A(n + 1) of the slot in stage 23
  logic               [MagWidth-1:0] excess_s23;

  assign side_this = side_s[TestStage-1];
  assign cfg_this = regs_detect_cfg[side_this.tag];
  assign magnitude_next = magnitude_s[MagnitudeStage];
  assign magnitude_this = magnitude_s[MagnitudeStage+1];
  assign four_threshold = MagWidth'({cfg_this.threshold, 2'b00});

  assign next_counts     = side_s[MagnitudeStage].valid
      && (side_s[MagnitudeStage].epoch == side_this.epoch);
  assign previous_counts = valid_s23 && (record_s[TestStage].epoch == side_this.epoch);

  assign above_threshold = magnitude_this > four_threshold;
  assign above_next = magnitude_this > magnitude_next;

  // A neighbour that does not count is zero, and A(n) > 4T already covers A(n) > 0.
  assign peak_test = side_this.valid && cfg_this.enable && above_threshold
      && (!next_counts || above_next) && (!previous_counts || !above_next_s23);

  always_ff @(posedge clk) begin
    above_next_s23 <= above_next;
    excess_s23     <= magnitude_this - four_threshold;
  end

  // --------------------------------------------------------------------------
  // Stages 24 and 25: u_0 = e / K
  // --------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [ScaleWidth-1:0] scalar_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  partial_t                     scalar_partial_s24;
  logic signed [ PathWidth-1:0] scalar_s25;

  always_ff @(posedge clk) begin
    scalar_partial_s24 <= scale_partial(excess_s23);
  end

  assign scalar_sum = scale_sum(scalar_partial_s24, ScalarDrop);

  always_ff @(posedge clk) begin
    scalar_s25 <= $signed(scalar_sum[ScalarDrop+:PathWidth]);
  end

  // --------------------------------------------------------------------------
  // Stages 26 to 44: rotation and flip
  // --------------------------------------------------------------------------
  logic signed [CorrWidth-1:0] rotate_detect_c_i;
  logic signed [CorrWidth-1:0] rotate_detect_c_q;

  hds_cfr_rotate u_rotate (
      .clk                    (clk),
      .detect_rotate_u        (scalar_s25),
      .detect_rotate_flip     (angle_s[ScalarStage].flip),
      .detect_rotate_direction(angle_s[ScalarStage].direction),
      .rotate_detect_c_i      (rotate_detect_c_i),
      .rotate_detect_c_q      (rotate_detect_c_q)
  );

  assign detect_cancel_peak.peak  = record_s[OutStage].peak;
  assign detect_cancel_peak.tag   = record_s[OutStage].tag;
  assign detect_cancel_peak.epoch = record_s[OutStage].epoch;
  assign detect_cancel_peak.c_i   = rotate_detect_c_i;
  assign detect_cancel_peak.c_q   = rotate_detect_c_q;

endmodule
