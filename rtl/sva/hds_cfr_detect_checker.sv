// ============================================================================
// hds_cfr_detect_checker.sv : assertions bound to hds_cfr_detect
// ============================================================================

module hds_cfr_detect_checker
  import hds_cfr_pkg::*;
#(
    parameter int unsigned VectorLast     = 19,
    parameter int unsigned MagnitudeStage = 21,
    parameter int unsigned TestStage      = 23,
    parameter int unsigned ScalarStage    = 25,
    parameter int unsigned OutStage       = DetectLatency
) (
    input logic clk,
    input logic rst_n,
    input hds_cfr_slot_t stage_detect_slot,
    input hds_cfr_stage_cfg_t [1:0] regs_detect_cfg,
    input hds_cfr_peak_t detect_cancel_peak,
    input logic [PathWidth-2:0] vector_detect_x,
    input logic vector_detect_flip,
    input logic [DirectionCount-1:0] vector_detect_direction,
    input logic [MagWidth-1:0] magnitude_s[MagnitudeStage:MagnitudeStage+1],
    input logic peak_test,
    input logic [MagWidth-1:0] excess_s23,
    input logic signed [PathWidth-1:0] scalar_s25
);

  // --------------------------------------------------------------------------
  // Reference arithmetic, wide
  // --------------------------------------------------------------------------
  localparam int unsigned Iterations = DirectionCount;
  localparam longint PathHigh = longint'(1) <<< (PathWidth - 1);
  localparam longint MagnitudeMax = 185364;
  localparam longint Gain = longint'(InverseGain);

  typedef struct packed {
    logic                      fits;
    logic                      flip;
    logic [DirectionCount-1:0] direction;
    logic [PathWidth-2:0]      x;
    logic [MagWidth-1:0]       magnitude;
  } vector_ref_t;

  typedef struct packed {
    logic                        fits;
    logic signed [PathWidth-1:0] scalar;
    logic signed [CorrWidth-1:0] c_i;
    logic signed [CorrWidth-1:0] c_q;
  } rotate_ref_t;

  typedef struct packed {
    hds_cfr_side_t side;
    logic          enable;  // of the slot's copy in its test cycle
    logic          peak;
  } entry_side_t;

  function automatic logic in_path(longint value);
    return (value >= -PathHigh) && (value < PathHigh);
  endfunction

  function automatic longint rsh(longint value, int unsigned shift);
    if (shift == 0) begin
      return value;
    end
    return (value + (longint'(1) <<< (shift - 1))) >>> shift;
  endfunction

  function automatic vector_ref_t vector_reference(logic signed [SampleWidth-1:0] i,
                                                   logic signed [SampleWidth-1:0] q);
    vector_ref_t result;
    longint      x;
    longint      y;
    longint      x_next;
    longint      y_next;
    result.flip = i < 0;
    x = result.flip ? -4 * longint'(i) : 4 * longint'(i);
    y = result.flip ? -4 * longint'(q) : 4 * longint'(q);
    result.fits = in_path(x) && in_path(y);
    for (int unsigned k = 0; k < Iterations; k++) begin
      result.direction[k] = y >= 0;
      if (y >= 0) begin
        x_next = x + rsh(y, k);
        y_next = y - rsh(x, k);
      end else begin
        x_next = x - rsh(y, k);
        y_next = y + rsh(x, k);
      end
      x = x_next;
      y = y_next;
      result.fits = result.fits && in_path(x) && in_path(y);
    end
    result.fits = result.fits && (x >= 0);
    result.x = $unsigned((PathWidth - 1)'(x));
    result.magnitude = $unsigned(MagWidth'((x * Gain + (longint'(1) <<< 17)) >>> 18));
    return result;
  endfunction

  function automatic rotate_ref_t rotate_reference(longint excess, logic flip,
                                                   logic [DirectionCount-1:0] direction);
    rotate_ref_t result;
    longint      u;
    longint      v;
    longint      u_next;
    longint      v_next;
    u = (excess * Gain + (longint'(1) <<< 16)) >>> 17;
    v = 0;
    result.scalar = PathWidth'(u);
    result.fits = in_path(u);
    for (int unsigned k = 0; k < Iterations; k++) begin
      if (direction[k]) begin
        u_next = u - rsh(v, k);
        v_next = v + rsh(u, k);
      end else begin
        u_next = u + rsh(v, k);
        v_next = v - rsh(u, k);
      end
      u = u_next;
      v = v_next;
      result.fits = result.fits && in_path(u) && in_path(v);
    end
    if (flip) begin
      u = -u;
      v = -v;
    end
    result.fits = result.fits && in_path(u) && in_path(v);
    result.c_i  = CorrWidth'(u);
    result.c_q  = CorrWidth'(v);
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Reference pipeline
  // --------------------------------------------------------------------------
  // Slot state is reset like the unit's, so the checks hold from reset on.
  vector_ref_t        vector_in;
  entry_side_t        side_s             [        1:OutStage];
  vector_ref_t        vector_s           [       1:TestStage];
  rotate_ref_t        rotate_s           [TestStage:OutStage];
  hds_cfr_stage_cfg_t cfg_test;
  logic               next_counts;
  logic               previous_counts;
  longint             magnitude_this;
  longint             magnitude_next;
  longint             magnitude_previous;
  longint             four_threshold;
  logic               peak_rule;
  rotate_ref_t        rotate_test;

  assign vector_in = vector_reference(stage_detect_slot.i, stage_detect_slot.q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stage = 1; stage <= OutStage; stage++) begin
        side_s[stage] <= '0;
      end
    end else begin
      side_s[1] <= '{side: stage_detect_slot.side, enable: 1'b0, peak: 1'b0};
      for (int unsigned stage = 2; stage <= OutStage; stage++) begin
        side_s[stage] <= side_s[stage-1];
      end
      side_s[TestStage].enable <= cfg_test.enable;
      side_s[TestStage].peak   <= peak_rule;
    end
  end

  always_ff @(posedge clk) begin
    vector_s[1] <= vector_in;
    for (int unsigned stage = 2; stage <= TestStage; stage++) begin
      vector_s[stage] <= vector_s[stage-1];
    end
    rotate_s[TestStage] <= rotate_test;
    for (int unsigned stage = TestStage + 1; stage <= OutStage; stage++) begin
      rotate_s[stage] <= rotate_s[stage-1];
    end
  end

  // Peak test of the slot in stage TestStage - 1, straight from the rule
  assign cfg_test = regs_detect_cfg[side_s[TestStage-1].side.tag];
  assign next_counts = side_s[TestStage-2].side.valid
      && side_s[TestStage-2].side.epoch == side_s[TestStage-1].side.epoch;
  assign previous_counts = side_s[TestStage].side.valid
      && side_s[TestStage].side.epoch == side_s[TestStage-1].side.epoch;
  assign magnitude_this = longint'(vector_s[TestStage-1].magnitude);
  assign magnitude_next = next_counts ? longint'(vector_s[TestStage-2].magnitude) : 0;
  assign magnitude_previous = previous_counts ? longint'(vector_s[TestStage].magnitude) : 0;
  assign four_threshold = 4 * longint'(cfg_test.threshold);
  assign peak_rule = side_s[TestStage-1].side.valid && cfg_test.enable
      && magnitude_this > four_threshold && magnitude_this >= magnitude_previous
      && magnitude_this > magnitude_next;
  assign rotate_test = rotate_reference(
      magnitude_this - four_threshold, vector_s[TestStage-1].flip, vector_s[TestStage-1].direction
  );

  // --------------------------------------------------------------------------
  // Vectoring and magnitude
  // --------------------------------------------------------------------------
  a_vector_fits :
  assert property (@(posedge clk) disable iff (!rst_n) side_s[1].side.valid |-> vector_s[1].fits)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_vector_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      side_s[VectorLast].side.valid
      |-> vector_detect_x == vector_s[VectorLast].x
          && vector_detect_flip == vector_s[VectorLast].flip
          && vector_detect_direction == vector_s[VectorLast].direction)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_magnitude :
  assert property (@(posedge clk) disable iff (!rst_n)
      side_s[MagnitudeStage].side.valid
      |-> magnitude_s[MagnitudeStage] == vector_s[MagnitudeStage].magnitude
          && longint'(magnitude_s[MagnitudeStage]) <= MagnitudeMax)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // --------------------------------------------------------------------------
  // Peak test
  // --------------------------------------------------------------------------
  a_peak_valid_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      peak_test |-> side_s[TestStage-1].side.valid && cfg_test.enable)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_peak_rule :
  assert property (@(posedge clk) disable iff (!rst_n) peak_test == peak_rule)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_excess :
  assert property (@(posedge clk) disable iff (!rst_n)
      side_s[TestStage].peak
      |-> excess_s23 != '0 && longint'(excess_s23) <= MagnitudeMax)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_scalar :
  assert property (@(posedge clk) disable iff (!rst_n)
      side_s[ScalarStage].peak |-> scalar_s25 == rotate_s[ScalarStage].scalar)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // --------------------------------------------------------------------------
  // Peak record
  // --------------------------------------------------------------------------
  a_record_side :
  assert property (@(posedge clk) disable iff (!rst_n)
      detect_cancel_peak.tag == side_s[OutStage].side.tag
      && detect_cancel_peak.epoch == side_s[OutStage].side.epoch)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_record_peak :
  assert property (@(posedge clk) disable iff (!rst_n)
      detect_cancel_peak.peak == side_s[OutStage].peak)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_record_valid_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      detect_cancel_peak.peak |-> side_s[OutStage].side.valid && side_s[OutStage].enable)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_record_neighbours :
  assert property (@(posedge clk) disable iff (!rst_n) detect_cancel_peak.peak && $past(
      detect_cancel_peak.peak
  ) |-> detect_cancel_peak.epoch != $past(
      detect_cancel_peak.epoch
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_rotate_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      side_s[OutStage].peak |-> rotate_s[OutStage].fits)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_correction :
  assert property (@(posedge clk) disable iff (!rst_n)
      detect_cancel_peak.peak
      |-> detect_cancel_peak.c_i == rotate_s[OutStage].c_i
          && detect_cancel_peak.c_q == rotate_s[OutStage].c_q)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

endmodule

bind hds_cfr_detect hds_cfr_detect_checker u_checker (.*);
