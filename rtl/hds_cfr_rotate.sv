// ============================================================================
// hds_cfr_rotate.sv : rotation of the correction scalar by the sample angle
// ============================================================================

module hds_cfr_rotate
  import hds_cfr_pkg::*;
(
    input logic clk,

    input logic signed [     PathWidth-1:0] detect_rotate_u,         // u_0, eighth LSB
    input logic                             detect_rotate_flip,
    input logic        [DirectionCount-1:0] detect_rotate_direction, // d_i in bit i

    output logic signed [CorrWidth-1:0] rotate_detect_c_i,
    output logic signed [CorrWidth-1:0] rotate_detect_c_q
);

  // --------------------------------------------------------------------------
  // Formats
  // --------------------------------------------------------------------------
  localparam int unsigned Iterations = DirectionCount;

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
  // Stages 1 to 18: iterations 0 to 17
  // --------------------------------------------------------------------------
  path_t u_s   [1:Iterations];  // u_i, register stage i
  path_t v_s   [1:Iterations];
  logic  flip_s[1:Iterations];

  // Each stage drops the direction of its own iteration from those it carries.
  for (genvar i = 0; i < Iterations; i++) begin : g_iteration
    path_t previous_u;
    path_t previous_v;
    logic  previous_flip;
    logic  up;

    if (i == 0) begin : g_first
      assign previous_u    = detect_rotate_u;
      assign previous_v    = '0;
      assign previous_flip = detect_rotate_flip;
      assign up            = detect_rotate_direction[0];
    end else begin : g_next
      assign previous_u    = u_s[i];
      assign previous_v    = v_s[i];
      assign previous_flip = flip_s[i];
      assign up            = g_iteration[i-1].g_carry.direction[i];
    end

    if (i < Iterations - 1) begin : g_carry
      logic [Iterations-1:i+1] direction;

      if (i == 0) begin : g_carry_first
        always_ff @(posedge clk) begin
          direction <= detect_rotate_direction[Iterations-1:1];
        end
      end else begin : g_carry_next
        always_ff @(posedge clk) begin
          direction <= g_iteration[i-1].g_carry.direction[Iterations-1:i+1];
        end
      end
    end

    always_ff @(posedge clk) begin
      u_s[i+1]    <= add_rounded(previous_u, previous_v, i, up);
      v_s[i+1]    <= add_rounded(previous_v, previous_u, i, !up);
      flip_s[i+1] <= previous_flip;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 19: flip back into the left half plane
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    rotate_detect_c_i <= flip_s[Iterations] ? -u_s[Iterations] : u_s[Iterations];
    rotate_detect_c_q <= flip_s[Iterations] ? -v_s[Iterations] : v_s[Iterations];
  end

endmodule
