// ============================================================================
// hds_cfr_vector.sv : quadrant step and vectoring CORDIC of the detector
// ============================================================================

module hds_cfr_vector
  import hds_cfr_pkg::*;
(
    input logic clk,

    input logic signed [SampleWidth-1:0] detect_vector_i,
    input logic signed [SampleWidth-1:0] detect_vector_q,

    output logic [     PathWidth-2:0] vector_detect_x,         // x_18, quarter LSB, never negative
    output logic                      vector_detect_flip,
    output logic [DirectionCount-1:0] vector_detect_direction  // d_i in bit i
);

  // --------------------------------------------------------------------------
  // Formats
  // --------------------------------------------------------------------------
  localparam int unsigned Iterations = DirectionCount;
  localparam int unsigned QuarterShift = 2;

  typedef logic signed [PathWidth-1:0] path_t;

  // --------------------------------------------------------------------------
  // Arithmetic
  // --------------------------------------------------------------------------

  // base + rsh(term, shift) or base - rsh(term, shift), the rounding bit as carry-in
  function automatic path_t add_rounded(path_t base, path_t term, int unsigned shift,
                                        logic subtract);
    logic [PathWidth-1:0] partial;
    logic [PathWidth-1:0] shifted;
    logic [PathWidth-1:0] sum;
    logic                 round;
    if (shift == 0) begin
      shifted = $unsigned(term);
      round   = 1'b0;
    end else begin
      partial = $unsigned(term >>> (shift - 1));
      shifted = {partial[PathWidth-1], partial[PathWidth-1:1]};
      round   = partial[0];
    end
    sum = $unsigned(base) + (shifted ^ {PathWidth{subtract}}) + PathWidth'(round ^ subtract);
    return $signed(sum);
  endfunction

  // --------------------------------------------------------------------------
  // Stage 1: quadrant step
  // --------------------------------------------------------------------------
  path_t x_s[Iterations];  // x_i, register stage i + 1
  path_t y_s[Iterations];
  logic flip_s[Iterations+1];
  logic [PathWidth-2:0] last_x_s;  // x_18, register stage 19
  path_t quarter_i;
  path_t quarter_q;

  assign quarter_i = path_t'(detect_vector_i) <<< QuarterShift;
  assign quarter_q = path_t'(detect_vector_q) <<< QuarterShift;

  always_ff @(posedge clk) begin
    x_s[0]    <= detect_vector_i[SampleWidth-1] ? -quarter_i : quarter_i;
    y_s[0]    <= detect_vector_i[SampleWidth-1] ? -quarter_q : quarter_q;
    flip_s[0] <= detect_vector_i[SampleWidth-1];
  end

  // --------------------------------------------------------------------------
  // Stages 2 to 19: iterations 0 to 17
  // --------------------------------------------------------------------------
  // Each stage adds the direction of its own iteration to those before it.
  for (genvar i = 0; i < Iterations; i++) begin : g_iteration
    logic       up;
    logic [i:0] direction;

    assign up = !y_s[i][PathWidth-1];

    always_ff @(posedge clk) begin
      flip_s[i+1] <= flip_s[i];
    end

    if (i == 0) begin : g_first
      always_ff @(posedge clk) begin
        direction <= up;
      end
    end else begin : g_next
      always_ff @(posedge clk) begin
        direction <= {up, g_iteration[i-1].direction};
      end
    end

    // x only grows from x_0 >= 0 and stays below 2^19, and y_18 has no reader.
    if (i < Iterations - 1) begin : g_path
      always_ff @(posedge clk) begin
        x_s[i+1] <= add_rounded(x_s[i], y_s[i], i, !up);
        y_s[i+1] <= add_rounded(y_s[i], x_s[i], i, up);
      end
    end else begin : g_last
      always_ff @(posedge clk) begin
        last_x_s <= (PathWidth - 1)'($unsigned(add_rounded(x_s[i], y_s[i], i, !up)));
      end
    end
  end

  assign vector_detect_x         = last_x_s;
  assign vector_detect_flip      = flip_s[Iterations];
  assign vector_detect_direction = g_iteration[Iterations-1].direction;

endmodule
