// ============================================================================
// hds_polar_checker.sv : assertions bound to hds_polar
// ============================================================================

module hds_polar_checker
  import hds_pkg::*;
  import hds_cordic_pkg::*;
#(
    parameter int unsigned CordicFirst = 4,
    parameter int unsigned CordicLast  = 21,
    parameter int unsigned AngleFirst  = CordicFirst + 2,
    parameter int unsigned NormWidth   = 17
) (
    input logic                             clk,
    input logic                             rst_n,
    input hds_in_polar_t                    in_polar_slot,
    input hds_branch_bank_t [          1:0] regs_polar_branch_bank,
    input logic                             polar_regs_upper,
    input logic                             polar_regs_lower,
    input hds_polar_arg_t                   polar_arg_slot,
    input hds_side_t                        side_s                [        1:PolarLatency],
    input logic             [NormWidth-1:0] norm_x_s3,
    input logic             [NormWidth-1:0] norm_u_s3,
    input logic                             y_negative_s3,
    input logic signed      [PathWidth-1:0] cordic_x_s            [CordicFirst:CordicLast],
    input logic signed      [PathWidth-1:0] cordic_y_s            [CordicFirst:CordicLast],
    input logic signed      [PathWidth-1:0] cordic_angle_s        [ AngleFirst:CordicLast]
);

  // --------------------------------------------------------------------------
  // Bounds
  // --------------------------------------------------------------------------
  localparam int unsigned Iterations = CordicLast - CordicFirst + 1;
  localparam int unsigned YFraction = 2;
  localparam int unsigned NormTop = NormWidth - 1;
  localparam int unsigned WideWidth = PathWidth + 4;

  localparam logic signed [WideWidth-1:0] PathHigh = WideWidth'(1 << (PathWidth - 1));
  localparam logic signed [WideWidth-1:0] XMax = 305250;
  localparam logic signed [WideWidth-1:0] YMax = 524284;
  localparam logic signed [WideWidth-1:0] AngleMax = 329922;
  localparam logic [MagWidth-1:0] MagMin = 18'd65536;
  localparam logic [MagWidth-1:0] MagMax = 18'd185359;
  localparam logic [ShiftWidth-1:0] ShiftMax = 5'd16;

  typedef logic signed [WideWidth-1:0] wide_t;

  function automatic logic in_path(wide_t value);
    return (value >= -PathHigh) && (value < PathHigh);
  endfunction

  function automatic logic path_equal(logic signed [PathWidth-1:0] value, wide_t expected);
    return in_path(expected) && (value == PathWidth'(expected));
  endfunction

  function automatic logic [LimitWidth-1:0] square_sum(logic signed [SampleWidth-1:0] i,
                                                       logic signed [SampleWidth-1:0] q);
    logic signed [LimitWidth:0] wide_i;
    logic signed [LimitWidth:0] wide_q;
    wide_i = (LimitWidth + 1)'(i);
    wide_q = (LimitWidth + 1)'(q);
    return $unsigned(LimitWidth'(wide_i * wide_i + wide_q * wide_q));
  endfunction

  // Sideband fields that hds_polar passes through unchanged
  function automatic hds_side_t passed(hds_side_t side);
    hds_side_t result;
    result       = side;
    result.upper = 1'b0;
    result.lower = 1'b0;
    result.zero  = 1'b0;
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Reference state
  // --------------------------------------------------------------------------
  logic      [           4:0] settled;  // edges since reset, up to PolarLatency
  logic      [LimitWidth-1:0] energy_in;
  logic                       zero_in;
  hds_side_t                  side_out;
  logic      [LimitWidth-1:0] upper_out;
  logic      [LimitWidth-1:0] lower_out;

  // Slot as it entered, delayed by the latency
  typedef struct packed {
    hds_side_t             side;
    logic                  zero;
    logic [LimitWidth-1:0] energy;
  } entry_t;

  entry_t entry_s[1:PolarLatency];

  always_ff @(posedge clk) begin
    entry_s[1].side   <= passed(in_polar_slot.side);
    entry_s[1].zero   <= zero_in;
    entry_s[1].energy <= energy_in;
    for (int unsigned stage = 2; stage <= PolarLatency; stage++) begin
      entry_s[stage] <= entry_s[stage-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled <= '0;
    end else if (settled != 5'(PolarLatency)) begin
      settled <= settled + 5'd1;
    end
  end

  assign energy_in = square_sum(in_polar_slot.i, in_polar_slot.q);
  assign zero_in   = in_polar_slot.side.live && (in_polar_slot.i == '0) && (in_polar_slot.q == '0);
  assign side_out  = polar_arg_slot.side;
  assign upper_out = regs_polar_branch_bank[side_out.branch_tag].upper;
  assign lower_out = regs_polar_branch_bank[side_out.branch_tag].lower;

  // --------------------------------------------------------------------------
  // Normalized magnitude
  // --------------------------------------------------------------------------
  logic [NormWidth-1:0] norm_top;

  assign norm_top = norm_x_s3 | norm_u_s3;

  a_norm_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      side_s[3].live && !side_s[3].zero |-> norm_top[NormTop])
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_norm_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      side_s[3].live && side_s[3].zero |-> norm_top == '0)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // --------------------------------------------------------------------------
  // CORDIC paths, four bits wider
  // --------------------------------------------------------------------------
  wide_t first_x;
  wide_t first_y;
  wide_t expected_x_s[CordicFirst:CordicLast];
  wide_t expected_y_s[CordicFirst:CordicLast];

  assign first_x = $signed(WideWidth'(norm_x_s3) + WideWidth'(norm_u_s3));
  assign first_y = (y_negative_s3 ? $signed(
      WideWidth'(norm_x_s3) - WideWidth'(norm_u_s3)
  ) : $signed(
      WideWidth'(norm_u_s3) - WideWidth'(norm_x_s3)
  )) <<< YFraction;

  always_ff @(posedge clk) begin
    expected_x_s[CordicFirst] <= first_x;
    expected_y_s[CordicFirst] <= first_y;
  end

  a_first_iteration :
  assert property (@(posedge clk) disable iff (!rst_n) side_s[CordicFirst].live |-> path_equal(
      cordic_x_s[CordicFirst], expected_x_s[CordicFirst]
  ) && path_equal(
      cordic_y_s[CordicFirst], expected_y_s[CordicFirst]
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  for (genvar i = 1; i < Iterations; i++) begin : g_iteration
    localparam int unsigned Stage = CordicFirst + i;

    wide_t previous_x;
    wide_t previous_y;
    logic  positive;
    wide_t x_term;
    wide_t y_term;

    assign previous_x = WideWidth'(cordic_x_s[Stage-1]);
    assign previous_y = WideWidth'(cordic_y_s[Stage-1]);
    assign positive   = previous_y >= 0;
    assign y_term     = (previous_y + (WideWidth'(1) <<< (i + 1))) >>> (i + 2);
    if (i <= YFraction) begin : g_x_exact
      assign x_term = previous_x <<< (YFraction - i);
    end else begin : g_x_rounded
      assign x_term = (previous_x + (WideWidth'(1) <<< (i - 3))) >>> (i - 2);
    end

    always_ff @(posedge clk) begin
      expected_x_s[Stage] <= positive ? previous_x + y_term : previous_x - y_term;
      expected_y_s[Stage] <= positive ? previous_y - x_term : previous_y + x_term;
    end

    a_iteration :
    assert property (@(posedge clk) disable iff (!rst_n) side_s[Stage].live |-> path_equal(
        cordic_x_s[Stage], expected_x_s[Stage]
    ) && path_equal(
        cordic_y_s[Stage], expected_y_s[Stage]
    ))
    else begin
      hds_sva_pkg::failed();
      $error;
    end

    a_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        side_s[Stage].live
        |-> cordic_x_s[Stage] >= 0 && WideWidth'(cordic_x_s[Stage]) <= XMax
            && WideWidth'(cordic_y_s[Stage]) <= YMax && WideWidth'(cordic_y_s[Stage]) >= -YMax)
    else begin
      hds_sva_pkg::failed();
      $error;
    end

    if (i >= 2) begin : g_angle
      wide_t previous_angle;
      wide_t atan_term;
      wide_t expected_angle;

      if (Stage == AngleFirst) begin : g_angle_start
        assign previous_angle = '0;
      end else begin : g_angle_sum
        assign previous_angle = WideWidth'(cordic_angle_s[Stage-1]);
      end
      assign atan_term = WideWidth'($signed({1'b0, AtanTurns22[i]}));

      always_ff @(posedge clk) begin
        expected_angle <= positive ? previous_angle + atan_term : previous_angle - atan_term;
      end

      a_angle :
      assert property (@(posedge clk) disable iff (!rst_n) side_s[Stage].live |-> path_equal(
          cordic_angle_s[Stage], expected_angle
      ) && expected_angle <= AngleMax && expected_angle >= -AngleMax)
      else begin
        hds_sva_pkg::failed();
        $error;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Slot handed on
  // --------------------------------------------------------------------------
  a_mag_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      side_out.live && !side_out.zero
      |-> polar_arg_slot.mag >= MagMin && polar_arg_slot.mag <= MagMax
          && polar_arg_slot.shift != '0 && polar_arg_slot.shift <= ShiftMax)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_zero_output :
  assert property (@(posedge clk) disable iff (!rst_n)
      side_out.zero
      |-> side_out.live && side_out.lower && !side_out.upper && polar_arg_slot.theta == '0
          && polar_arg_slot.mag == '0 && polar_arg_slot.shift == '0)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      side_out.live && side_out.idle |-> side_out.zero && !side_out.valid)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_valid_live :
  assert property (@(posedge clk) disable iff (!rst_n) side_out.valid |-> side_out.live)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_flags_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      side_out.upper || side_out.lower || side_out.zero |-> side_out.live)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_flags_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(side_out.upper && side_out.lower))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      polar_regs_upper == (side_out.upper && side_out.valid)
      && polar_regs_lower == (side_out.lower && side_out.valid))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_energy_clamp :
  assert property (@(posedge clk) disable iff (!rst_n)
      side_out.live
      |-> (side_out.lower ? polar_arg_slot.energy == lower_out[EnergyWidth-1:0]
         : side_out.upper ? polar_arg_slot.energy == upper_out[EnergyWidth-1:0]
         : (LimitWidth'(polar_arg_slot.energy) > lower_out
            && LimitWidth'(polar_arg_slot.energy) < upper_out)))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // --------------------------------------------------------------------------
  // Against the entering slot
  // --------------------------------------------------------------------------
  a_side_latency :
  assert property (@(posedge clk) disable iff (!rst_n) (settled == 5'(PolarLatency)) |-> passed(
      side_out
  ) == entry_s[PolarLatency].side && side_out.zero == entry_s[PolarLatency].zero)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_limit_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      (settled == 5'(PolarLatency)) && side_out.live
      |-> side_out.lower == (entry_s[PolarLatency].energy <= lower_out)
          && side_out.upper == (entry_s[PolarLatency].energy >= upper_out && !side_out.lower))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_energy_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      (settled == 5'(PolarLatency)) && side_out.live && !side_out.upper && !side_out.lower
      |-> LimitWidth'(polar_arg_slot.energy) == entry_s[PolarLatency].energy)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

endmodule

bind hds_polar hds_polar_checker u_checker (.*);
