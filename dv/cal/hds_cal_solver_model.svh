// ============================================================================
// hds_cal_solver_model.svh : bit-exact calibration solver
// ============================================================================

// ----------------------------------------------------------------------------
// Widths of the solver's groups and operators
// ----------------------------------------------------------------------------
localparam int     SolverSumWidth        = 23;
localparam int     SolverCorrWidth       = 23;
localparam int     SolverNumeratorWidth  = 19;
localparam int     SolverDetWidth        = 19;
localparam int     SolverFitWidth        = 19;
localparam int     SolverEnergyWidth     = 19;
localparam int     SolverMagWidth        = 16;
localparam int     SolverGainFraction    = 17;
localparam int     SolverGainBits        = 19;
localparam int     SolverQualityFraction = 17;
localparam int     SolverQualityBits     = 18;
localparam int     SolverTargetFraction  = 9;
localparam int     SolverTargetBits      = 25;
localparam int     SolverVectorWidth     = 20;
localparam int     SolverVectorNorm      = 17;  // width of a CORDIC vector after its shift
localparam int     SolverAngleWidth      = 20;
localparam int     SolverCordicSteps     = 18;
localparam int     SolverSingularShift   = 12;
localparam int     SolverLeftLimit       = 17;  // largest left shift of the quality exponent
localparam int     SolverRightLimit      = 63;
localparam longint SolverTargetLow       = 256;
localparam longint SolverTargetHigh      = 64'd16777215;
localparam int     SolverZeroAngle       = 32'h4707;

// Angle of step i in 2^-20 turn
function automatic longint solver_step_angle(int i);
  case (i)
    0:       return 131072;
    1:       return 77376;
    2:       return 40884;
    3:       return 20753;
    4:       return 10417;
    5:       return 5213;
    6:       return 2607;
    7:       return 1304;
    8:       return 652;
    9:       return 326;
    10:      return 163;
    11:      return 81;
    12:      return 41;
    13:      return 20;
    14:      return 10;
    15:      return 5;
    16:      return 3;
    default: return 1;
  endcase
endfunction

// ----------------------------------------------------------------------------
// Operators
// ----------------------------------------------------------------------------
// Smallest b >= 0 for which every value lies in [-2^b, 2^b)
function automatic int solver_span(longint values[$]);
  int     span;
  longint magnitude;
  span = 0;
  foreach (values[index]) begin
    magnitude = values[index] < 0 ? -values[index] - 1 : values[index];
    while (span < 63 && (magnitude >>> span) != 0) span++;
  end
  return span;
endfunction

// Right by a positive count, rounding toward minus infinity, left otherwise
function automatic longint solver_shift(longint value, int count);
  if (count >= 0) return count >= 63 ? (value < 0 ? -64'sd1 : 64'sd0) : value >>> count;
  return value <<< -count;
endfunction

// ----------------------------------------------------------------------------
// One block
// ----------------------------------------------------------------------------
class hds_cal_exact;
  // Results as the unit reports them
  int     reason;       // 0 accepted, 1 quality, 2 singular, 3 energy
  int     quality;
  int     mag1;
  int     mag2;
  int     angle1;
  int     angle2;
  longint target1;      // targets of an accepted block, before the step
  longint target2;

  // Intermediate values, for messages
  longint mant[NumSums];
  int     shift_sums;   // c, of the reference sums
  int     shift_corr;   // cp
  int     shift_num;    // sn
  int     shift_det;    // sd
  int     shift_fit;    // sa
  int     shift_energy; // se
  int     shift_vector[2];  // s1, s2
  int     shift_mag;    // sm
  int     exponent;     // t
  bit     left_limited; // the quality test shifted by the limit, t > 17
  longint det;
  longint det_n;
  longint numerator[4];
  longint numerator_n[4];
  longint gain[4];      // g1re, g1im, g2re, g2im
  longint fit;
  longint fit_n;
  longint energy_n;
  longint quotient;
  longint cordic_mag[2];     // scaled back, x1 and x2
  longint cordic_angle[2];

  // A value outside the range that the specification gives it
  int     range_errors;
  string  range_note;

  local function void range_check(bit holds, string what);
    if (!holds) begin
      range_errors++;
      if (range_note == "") range_note = what;
    end
  endfunction

  // div(x, d, F) on a quotient of the given number of bits
  function longint divide(longint x, longint d, int fraction, int bits, string what);
    longint magnitude;
    longint result;
    range_check(d > 0, {what, ": divisor not positive"});
    if (d <= 0) return 0;
    magnitude = x < 0 ? -x : x;
    result    = (magnitude <<< fraction) / d;
    range_check(result < (64'sd1 <<< bits), {what, ": quotient wider than the divider"});
    return x < 0 ? -result : result;
  endfunction

  // Vectoring CORDIC: scaled-back magnitude, 20-bit angle and shift of (x, y)
  function void vector(longint x_in, longint y_in, output longint magnitude,
                       output longint angle, output int shift);
    longint x;
    longint y;
    longint z;
    longint x_next;
    longint y_next;
    longint limit;
    longint group[$];
    limit = 64'sd1 <<< (SolverVectorWidth - 1);
    x = x_in;
    y = y_in;
    z = 0;
    if (x < 0) begin
      x = -x;
      y = -y;
      z = 64'sd1 <<< (SolverAngleWidth - 1);
    end

    // Turned vector to 17 bits
    group.push_back(x);
    group.push_back(y);
    shift = solver_span(group) - SolverVectorNorm;
    x = solver_shift(x, shift);
    y = solver_shift(y, shift);
    range_check(shift >= -SolverVectorNorm && shift <= 2, "CORDIC shift outside [-17, 2]");
    range_check(x >= -(64'sd1 <<< SolverVectorNorm) && x < (64'sd1 <<< SolverVectorNorm) &&
                y >= -(64'sd1 <<< SolverVectorNorm) && y < (64'sd1 <<< SolverVectorNorm),
                "normalized CORDIC vector outside 17 bits");
    for (int i = 0; i < SolverCordicSteps; i++) begin
      range_check(x >= -limit && x < limit && y >= -limit && y < limit,
                  $sformatf("CORDIC step %0d: vector outside 20 bits", i));
      if (y >= 0) begin
        x_next = x + (y >>> i);
        y_next = y - (x >>> i);
        z      = z + solver_step_angle(i);
      end else begin
        x_next = x - (y >>> i);
        y_next = y + (x >>> i);
        z      = z - solver_step_angle(i);
      end
      x = x_next;
      y = y_next;
    end
    range_check(x >= 0 && x < limit, "CORDIC magnitude outside [0, 2^19)");

    // Scaled back by the vector's shift
    magnitude = solver_shift(x, -shift);
    range_check(magnitude >= 0 && magnitude < (64'sd1 <<< 21), "scaled magnitude not below 2^21");
    angle     = z & ((64'sd1 <<< SolverAngleWidth) - 1);
  endfunction

  // Nearest 16-bit turn, ties up
  function int round_angle(longint angle);
    return int'(((angle >>> 4) + ((angle >>> 3) & 64'sd1)) & 64'hFFFF);
  endfunction

  function void solve_block(sums_t sums, int min_quality, int nominal);
    longint group[$];
    longint r11;
    longint r22;
    longint r12re;
    longint r12im;
    longint p1re;
    longint p1im;
    longint p2re;
    longint p2im;
    longint e;
    longint x_test;
    longint y_test;
    longint v;
    longint largest;
    int     span;
    int     u;
    bit     quality_low;

    reason       = 0;
    quality      = 0;
    mag1         = 0;
    mag2         = 0;
    angle1       = 0;
    angle2       = 0;
    target1      = 0;
    target2      = 0;
    range_errors = 0;
    range_note   = "";
    exponent     = 0;
    left_limited = 1'b0;

    // Sums into 24-bit mantissas, never shifted left: the count c of the
    // four reference sums, the count cp of the four correlations. EYY stays
    // whole.
    group.delete();
    group.push_back(sums[SumR11]);
    group.push_back(sums[SumR22]);
    group.push_back(sums[SumR12Re]);
    group.push_back(sums[SumR12Im]);
    span       = solver_span(group);
    shift_sums = span > SolverSumWidth ? span - SolverSumWidth : 0;
    group.delete();
    group.push_back(sums[SumP1Re]);
    group.push_back(sums[SumP1Im]);
    group.push_back(sums[SumP2Re]);
    group.push_back(sums[SumP2Im]);
    span       = solver_span(group);
    shift_corr = span > SolverCorrWidth ? span - SolverCorrWidth : 0;
    foreach (sums[index]) begin
      if (index == SumP1Re || index == SumP1Im || index == SumP2Re || index == SumP2Im) begin
        mant[index] = sums[index] >>> shift_corr;
      end else if (index == SumEyy) begin
        mant[index] = sums[index];
      end else begin
        mant[index] = sums[index] >>> shift_sums;
      end
    end
    r11   = mant[SumR11];
    r22   = mant[SumR22];
    r12re = mant[SumR12Re];
    r12im = mant[SumR12Im];
    p1re  = mant[SumP1Re];
    p1im  = mant[SumP1Im];
    p2re  = mant[SumP2Re];
    p2im  = mant[SumP2Im];
    e     = sums[SumEyy];

    // Energy on the whole EYY, and singularity
    range_check(r11 >= 0 && r22 >= 0 && e >= 0, "negative R11, R22 or EYY");
    if (r11 == 0 || r22 == 0 || e == 0) begin
      reason = 3;
      return;
    end
    det = r11 * r22 - r12re * r12re - r12im * r12im;
    if (det - ((r11 * r22) >>> SolverSingularShift) <= 0) begin
      reason = 2;
      return;
    end

    // Numerators, normalized together, and the determinant
    numerator[0] = r22 * p1re - r12re * p2re + r12im * p2im;
    numerator[1] = r22 * p1im - r12re * p2im - r12im * p2re;
    numerator[2] = r11 * p2re - r12re * p1re - r12im * p1im;
    numerator[3] = r11 * p2im - r12re * p1im + r12im * p1re;
    group.delete();
    foreach (numerator[index]) begin
      range_check(numerator[index] > -(64'sd1 <<< 48) && numerator[index] < (64'sd1 <<< 48),
                  "numerator not below 2^48");
      group.push_back(numerator[index]);
    end
    shift_num = solver_span(group) - SolverNumeratorWidth;
    foreach (numerator[index]) numerator_n[index] = solver_shift(numerator[index], shift_num);
    group.delete();
    group.push_back(det);
    shift_det = solver_span(group) - SolverDetWidth;
    det_n     = solver_shift(det, shift_det);
    range_check(det_n >= (64'sd1 <<< (SolverDetWidth - 1)) && det_n < (64'sd1 <<< SolverDetWidth),
                "normalized determinant outside [2^18, 2^19)");

    // Gain components
    foreach (gain[index]) begin
      gain[index] = divide(numerator_n[index], det_n, SolverGainFraction, SolverGainBits,
                           $sformatf("gain component %0d", index));
      range_check(gain[index] >= -(64'sd1 <<< 18) && gain[index] <= (64'sd1 <<< 18),
                  "gain component outside [-2^18, 2^18]");
    end
    largest = 0;
    foreach (gain[index]) begin
      if (gain[index] > largest) largest = gain[index];
      if (-gain[index] > largest) largest = -gain[index];
    end
    range_check(largest == 0 || largest >= (64'sd1 <<< 16), "largest gain component below 2^16");

    // Fit, feedback energy and the quality exponent
    fit = gain[0] * p1re + gain[1] * p1im + gain[2] * p2re + gain[3] * p2im;
    range_check(fit > -(64'sd1 <<< 44) && fit < (64'sd1 <<< 44), "fit not below 2^44");
    group.delete();
    group.push_back(fit);
    shift_fit = solver_span(group) - SolverFitWidth;
    fit_n     = solver_shift(fit, shift_fit);
    group.delete();
    group.push_back(sums[SumEyy]);
    shift_energy = solver_span(group) - SolverEnergyWidth;
    energy_n     = solver_shift(sums[SumEyy], shift_energy);
    exponent     = 2 * shift_corr - shift_sums - 1 + shift_num - shift_det + shift_fit -
                   shift_energy;

    // Quality test on Y - X
    x_test = longint'(min_quality) * energy_n;
    if (exponent > 0) begin
      left_limited = exponent > SolverLeftLimit;
      y_test = fit_n <<< (exponent < SolverLeftLimit ? exponent : SolverLeftLimit);
    end else begin
      y_test = fit_n >>> (-exponent < SolverRightLimit ? -exponent : SolverRightLimit);
    end
    quality_low = (y_test - x_test) < 0;

    // Reported quality
    if (fit > 0) begin
      quotient = divide(fit_n, energy_n, SolverQualityFraction, SolverQualityBits, "quality");
      u = SolverQualityFraction - exponent;
      if (u >= 0) v = quotient >>> (u < SolverRightLimit ? u : SolverRightLimit);
      else v = quotient <<< (-u < SolverLeftLimit ? -u : SolverLeftLimit);
      quality = v >= 64'sd65536 ? 32'hFFFF : int'(v);
    end else begin
      quotient = 0;
      quality  = 0;
    end

    // Magnitudes and angles, G1 first
    vector(gain[0], gain[1], cordic_mag[0], cordic_angle[0], shift_vector[0]);
    vector(gain[2], gain[3], cordic_mag[1], cordic_angle[1], shift_vector[1]);
    angle1 = round_angle(cordic_angle[0]);
    angle2 = round_angle(cordic_angle[1]);
    group.delete();
    group.push_back(cordic_mag[0]);
    group.push_back(cordic_mag[1]);
    shift_mag = solver_span(group) - SolverMagWidth;
    range_check(shift_mag >= 1 || (cordic_mag[0] == 0 && cordic_mag[1] == 0),
                "larger scaled magnitude not above 2^16");
    mag1 = int'(solver_shift(cordic_mag[0], shift_mag));
    mag2 = int'(solver_shift(cordic_mag[1], shift_mag));

    if (fit <= 0 || quality_low) begin
      reason = 1;
      return;
    end

    // Targets of an accepted block
    target1 = divide(longint'(nominal) * longint'(mag1), longint'(mag1 + mag2),
                     SolverTargetFraction, SolverTargetBits, "target 1");
    target2 = divide(longint'(nominal) * longint'(mag2), longint'(mag1 + mag2),
                     SolverTargetFraction, SolverTargetBits, "target 2");
    if (target1 < SolverTargetLow) target1 = SolverTargetLow;
    if (target1 > SolverTargetHigh) target1 = SolverTargetHigh;
    if (target2 < SolverTargetLow) target2 = SolverTargetLow;
    if (target2 > SolverTargetHigh) target2 = SolverTargetHigh;
  endfunction

  function string describe();
    return $sformatf("reason %0d quality %0d mags %0d %0d angles %0d %0d (c %0d cp %0d sn %0d sd %0d sa %0d se %0d s1 %0d s2 %0d sm %0d t %0d, fit %0d, gains %0d %0d %0d %0d)",
                     reason, quality, mag1, mag2, angle1, angle2, shift_sums, shift_corr,
                     shift_num, shift_det, shift_fit, shift_energy, shift_vector[0],
                     shift_vector[1], shift_mag, exponent, fit, gain[0], gain[1], gain[2],
                     gain[3]);
  endfunction
endclass
