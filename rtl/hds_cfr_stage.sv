// ============================================================================
// hds_cfr_stage.sv : one peak-cancellation stage
// ============================================================================

module hds_cfr_stage
  import hds_cfr_pkg::*;
#(
    parameter int unsigned Cpgs       = 8,
    parameter int unsigned HalfLength = 32
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  hds_cfr_slot_t                                          prev_stage_slot,
    input  hds_cfr_stage_cfg_t   [1:0]                             regs_stage_cfg,
    input  logic                 [1:0][HalfLength:0][TapWidth-1:0] regs_stage_pulse,
    output hds_cfr_slot_t                                          stage_next_slot,
    output hds_cfr_stage_event_t                                   stage_regs_event
);

  // --------------------------------------------------------------------------
  // Widths and formats
  // --------------------------------------------------------------------------
  localparam int unsigned DiffWidth = RoundWidth + 1;
  localparam int unsigned LowWidth = SampleWidth;
  localparam int unsigned HighWidth = DiffWidth - LowWidth;

  localparam logic signed [DiffWidth-1:0] DiffMax = DiffWidth'(SampleMax);
  localparam logic signed [DiffWidth-1:0] DiffMin = -DiffWidth'(SampleMax);

  typedef logic signed [SampleWidth-1:0] sample_t;
  typedef logic signed [RoundWidth-1:0] corr_t;
  typedef logic signed [DiffWidth-1:0] diff_t;

  // Low segment of x - r and what the high segment needs
  typedef struct packed {
    logic                 carry;
    logic [LowWidth-1:0]  low;
    logic                 sample_sign;
    logic [HighWidth-1:0] corr_high;
  } low_t;

  typedef struct packed {
    low_t i;
    low_t q;
  } low_pair_t;

  typedef struct packed {
    diff_t i;
    diff_t q;
  } diff_pair_t;

  typedef struct packed {
    sample_t i;
    sample_t q;
  } sample_pair_t;

  typedef struct packed {
    logic    limited;
    sample_t value;
  } limited_t;

  // --------------------------------------------------------------------------
  // Arithmetic
  // --------------------------------------------------------------------------
  // x + ~r + 1 over the low 16 bits
  function automatic low_t subtract_low(sample_t sample, corr_t corr);
    logic [SampleWidth-1:0] sample_bits;
    logic [  DiffWidth-1:0] corr_bits;
    low_t                   result;
    sample_bits = $unsigned(sample);
    corr_bits = $unsigned(DiffWidth'(corr));
    {result.carry, result.low} = {1'b0, sample_bits} + {1'b0, ~corr_bits[LowWidth-1:0]} +
        (LowWidth + 1)'(1'b1);
    result.sample_sign = sample_bits[SampleWidth-1];
    result.corr_high = corr_bits[DiffWidth-1:LowWidth];
    return result;
  endfunction

  function automatic diff_t subtract_high(low_t segment);
    logic [HighWidth-1:0] high;
    high = {HighWidth{segment.sample_sign}} + ~segment.corr_high + HighWidth'(segment.carry);
    return $signed({high, segment.low});
  endfunction

  // Symmetric limit to +-32767
  function automatic limited_t limit(diff_t diff);
    limited_t result;
    if (diff > DiffMax) begin
      result.limited = 1'b1;
      result.value   = SampleMax;
    end else if (diff < DiffMin) begin
      result.limited = 1'b1;
      result.value   = -SampleMax;
    end else begin
      result.limited = 1'b0;
      result.value   = $signed(diff[SampleWidth-1:0]);
    end
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Interconnect
  // --------------------------------------------------------------------------
  hds_cfr_peak_t detect_cancel_peak;
  hds_cfr_side_t delay_cancel_side;
  hds_cfr_slot_t delay_stage_slot;
  corr_t         cancel_stage_corr_i;
  corr_t         cancel_stage_corr_q;
  logic          cancel_stage_hit;
  logic          cancel_stage_peak;
  logic          cancel_stage_skipped;

  // --------------------------------------------------------------------------
  // Detection, cancellation and delay line
  // --------------------------------------------------------------------------
  hds_cfr_detect u_detect (
      .clk               (clk),
      .rst_n             (rst_n),
      .stage_detect_slot (prev_stage_slot),
      .regs_detect_cfg   (regs_stage_cfg),
      .detect_cancel_peak(detect_cancel_peak)
  );

  hds_cfr_cancel #(
      .Cpgs      (Cpgs),
      .HalfLength(HalfLength)
  ) u_cancel (
      .clk                 (clk),
      .rst_n               (rst_n),
      .detect_cancel_peak  (detect_cancel_peak),
      .regs_cancel_pulse   (regs_stage_pulse),
      .stage_cancel_side   (delay_cancel_side),
      .cancel_stage_corr_i (cancel_stage_corr_i),
      .cancel_stage_corr_q (cancel_stage_corr_q),
      .cancel_stage_hit    (cancel_stage_hit),
      .cancel_stage_peak   (cancel_stage_peak),
      .cancel_stage_skipped(cancel_stage_skipped)
  );

  hds_cfr_delay #(
      .HalfLength(HalfLength)
  ) u_delay (
      .clk              (clk),
      .rst_n            (rst_n),
      .stage_delay_slot (prev_stage_slot),
      .delay_cancel_side(delay_cancel_side),
      .delay_stage_slot (delay_stage_slot)
  );

  // --------------------------------------------------------------------------
  // Subtract 1: low segment
  // --------------------------------------------------------------------------
  // A slot without a tap subtracts zero and skips the limit, so it leaves
  // with its own data, -32768 included.
  logic          tapped;
  corr_t         corr_i;
  corr_t         corr_q;
  hds_cfr_side_t side_s1;
  logic          tapped_s1;
  low_pair_t     low_s1;

  assign tapped = delay_stage_slot.side.valid && cancel_stage_hit;
  assign corr_i = tapped ? cancel_stage_corr_i : corr_t'(0);
  assign corr_q = tapped ? cancel_stage_corr_q : corr_t'(0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_s1   <= '0;
      tapped_s1 <= 1'b0;
    end else begin
      side_s1   <= delay_stage_slot.side;
      tapped_s1 <= tapped;
    end
  end

  always_ff @(posedge clk) begin
    low_s1.i <= subtract_low(delay_stage_slot.i, corr_i);
    low_s1.q <= subtract_low(delay_stage_slot.q, corr_q);
  end

  // --------------------------------------------------------------------------
  // Subtract 2: high segment
  // --------------------------------------------------------------------------
  hds_cfr_side_t side_s2;
  logic          tapped_s2;
  diff_pair_t    diff_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_s2   <= '0;
      tapped_s2 <= 1'b0;
    end else begin
      side_s2   <= side_s1;
      tapped_s2 <= tapped_s1;
    end
  end

  always_ff @(posedge clk) begin
    diff_s2.i <= subtract_high(low_s1.i);
    diff_s2.q <= subtract_high(low_s1.q);
  end

  // --------------------------------------------------------------------------
  // Subtract 3: limit, output register
  // --------------------------------------------------------------------------
  limited_t      limit_i;
  limited_t      limit_q;
  hds_cfr_side_t side_s3;
  sample_pair_t  sample_s3;

  assign limit_i = limit(diff_s2.i);
  assign limit_q = limit(diff_s2.q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_s3 <= '0;
    end else begin
      side_s3 <= side_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (tapped_s2) begin
      sample_s3.i <= limit_i.value;
      sample_s3.q <= limit_q.value;
    end else begin
      sample_s3.i <= $signed(diff_s2.i[SampleWidth-1:0]);
      sample_s3.q <= $signed(diff_s2.q[SampleWidth-1:0]);
    end
  end

  assign stage_next_slot.side       = side_s3;
  assign stage_next_slot.i          = sample_s3.i;
  assign stage_next_slot.q          = sample_s3.q;

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  assign stage_regs_event.peak      = cancel_stage_peak;
  assign stage_regs_event.skipped   = cancel_stage_skipped;
  assign stage_regs_event.saturated = tapped_s2 && (limit_i.limited || limit_q.limited);

endmodule
