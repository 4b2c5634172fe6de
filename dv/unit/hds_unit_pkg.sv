// ============================================================================
// hds_unit_pkg.sv : stimulus and model access for unit testbenches
// ============================================================================

// The testbench classes live in this package, and the model's DPI outputs
// are int wide where a field takes only its low bits.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */

package hds_unit_pkg;

  import hds_pkg::*;

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------
  import "DPI-C" function void hds_model_gain(
    input  int tdata,
    input  int gain,
    output int i,
    output int q,
    output int saturated
  );

  import "DPI-C" function void hds_model_bank(
    input int a1,
    input int a2,
    output longint upper,
    output longint lower,
    output longint diff,
    output int recip1,
    output int recip1_shift,
    output int recip2,
    output int recip2_shift
  );

  import "DPI-C" function void hds_model_polar(
    input int i,
    input int q,
    input longint upper,
    input longint lower,
    output int theta,
    output int mag,
    output int shift,
    output longint energy,
    output int flags
  );

  import "DPI-C" function void hds_model_arg(
    input int mag,
    input int shift,
    input longint energy,
    input int flags,
    input longint upper,
    input longint lower,
    input longint diff,
    input int recip1,
    input int recip1_shift,
    input int recip2,
    input int recip2_shift,
    output int sine_mode,
    output int negative,
    output int arg1,
    output int arg2
  );

  import "DPI-C" function void hds_model_asin(
    input int sine_mode,
    input int negative,
    input int arg1,
    input int arg2,
    input int flags,
    input longint diff,
    output int alpha1,
    output int alpha2
  );

  // Slot flags of the model
  localparam int FlagUpper = 2;
  localparam int FlagLower = 4;
  localparam int FlagZero = 8;

  localparam int unsigned ArgBound = 741455;
  localparam int unsigned NearCodes = 4000;
  localparam real TwoPi = 6.283185307179586;

  // --------------------------------------------------------------------------
  // Scenario kinds
  // --------------------------------------------------------------------------
  typedef enum int {
    BankMatched,  // a1 = a2
    BankDecibel,  // up to 1 dB apart
    BankClose,    // 1 to 16 LSB apart
    BankTiny,     // 0 to 8 LSB apart, for small inputs
    BankWide      // any non-zero pair
  } bank_kind_e;

  typedef enum int {
    InputUniform,   // raw beats, unity or random gain
    InputEnvelope,  // log-uniform envelope over the whole range
    InputNearUpper, // last energy codes below S, S itself and beyond
    InputNearLower, // energy codes just above T, T itself and below
    InputSmall,     // |I|, |Q| up to 16
    InputNegative,  // |a1 - a2| < r < sqrt(|D|): weaker branch with cos < 0
    InputHalfAngle, // a branch angle near 45 or 135 degrees: cosine and sine tie
    InputCorner     // full scale, diagonals, axes, exact limits, zero
  } input_kind_e;

  // --------------------------------------------------------------------------
  // Scenario of one traffic segment
  // --------------------------------------------------------------------------
  class hds_scenario;
    rand bank_kind_e  bank_kind;
    rand input_kind_e input_kind;
    rand int unsigned length;
    rand int unsigned idle_percent;
    rand bit          mix_tags;
    rand bit          random_gain;

    constraint c_length {length inside {[300 : 2500]};}
    constraint c_idle {idle_percent inside {0, 3, 20, 60};}
    constraint c_small {
      input_kind == InputSmall ->
      bank_kind inside {BankTiny, BankMatched};
    }
    constraint c_negative {
      input_kind == InputNegative ->
      bank_kind inside {BankDecibel, BankClose, BankWide};
    }
    constraint c_near {
      input_kind inside {InputNearUpper, InputNearLower} ->
      bank_kind != BankWide;
    }
    constraint c_gain {input_kind != InputUniform -> random_gain == 1'b0;}

    function string describe();
      return $sformatf(
          "%s/%s len %0d idle %0d%% mix %0b gain %0b",
          bank_kind.name(),
          input_kind.name(),
          length,
          idle_percent,
          mix_tags,
          random_gain
      );
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Random values
  // --------------------------------------------------------------------------
  function automatic int urange(int low, int high);
    return low + int'($urandom_range(32'(high - low), 0));
  endfunction

  function automatic bit coin();
    return $urandom_range(1, 0) == 1;
  endfunction

  function automatic real unit_real();
    return real'($urandom) / 4294967296.0;
  endfunction

  function automatic int clip_sample(int value);
    if (value > 32767) return 32767;
    if (value < -32767) return -32767;
    return value;
  endfunction

  function automatic int pack_beat(int i, int q);
    return int'({q[15:0], i[15:0]});
  endfunction

  // --------------------------------------------------------------------------
  // Banks
  // --------------------------------------------------------------------------
  function automatic hds_branch_bank_t make_bank(int a1, int a2, int offset1, int offset2);
    hds_branch_bank_t bank;
    longint upper, lower, diff;
    int recip1, recip1_shift, recip2, recip2_shift;

    hds_model_bank(a1, a2, upper, lower, diff, recip1, recip1_shift, recip2, recip2_shift);
    bank.a1           = a1[AmpWidth-1:0];
    bank.a2           = a2[AmpWidth-1:0];
    bank.offset1      = offset1[PhaseWidth-1:0];
    bank.offset2      = offset2[PhaseWidth-1:0];
    bank.upper        = upper[LimitWidth-1:0];
    bank.lower        = lower[LimitWidth-1:0];
    bank.diff         = diff[DiffWidth-1:0];
    bank.recip1       = recip1[RecipWidth-1:0];
    bank.recip1_shift = recip1_shift[ShiftWidth-1:0];
    bank.recip2       = recip2[RecipWidth-1:0];
    bank.recip2_shift = recip2_shift[ShiftWidth-1:0];
    return bank;
  endfunction

  function automatic int clip_amp(int value);
    if (value < 1) return 1;
    if (value > 65535) return 65535;
    return value;
  endfunction

  function automatic hds_branch_bank_t random_bank(bank_kind_e kind);
    int a1, a2, step;
    real ratio;

    case (kind)
      BankMatched: begin
        a1 = (urange(0, 7) == 0) ? 16384 : urange(2000, 23000);
        a2 = a1;
      end
      BankDecibel: begin
        a1    = urange(8000, 22000);
        ratio = $pow(10.0, (2.0 * unit_real() - 1.0) / 20.0);
        a2    = clip_amp(int'($floor(real'(a1) * ratio + 0.5)));
        if (urange(0, 3) == 0) begin
          // exactly 1 dB either way
          a2 = clip_amp(int'($floor(real'(a1) * $pow(10.0, (coin() ? 1.0 : -1.0) / 20.0) + 0.5)));
        end
      end
      BankClose: begin
        a1   = urange(2000, 23000);
        step = urange(1, 16);
        a2   = coin() ? a1 + step : a1 - step;
      end
      BankTiny: begin
        a1 = urange(1000, 23000);
        a2 = a1 + urange(-8, 8);
      end
      default: begin
        a1 = urange(1, 65535);
        a2 = urange(0, 3) == 0 ? clip_amp(a1 + urange(-64, 64)) : urange(1, 65535);
      end
    endcase
    return make_bank(a1, a2, urange(0, 65535), urange(0, 65535));
  endfunction

  // --------------------------------------------------------------------------
  // Samples
  // --------------------------------------------------------------------------

  // Post-gain sample at a random angle with I^2 + Q^2 at or just below
  // target. Sums of two squares are sparse near large targets, so a few I
  // around the angle are tried and the closest energy is kept.
  function automatic void energy_sample(longint target, output int i, output int q);
    real radius, angle;
    longint rest, gap, best_gap;
    int start, trial, root;

    i = 0;
    q = 0;
    if (target <= 0) return;
    radius   = $sqrt(real'(target));
    angle    = TwoPi * unit_real();
    start    = int'($floor(radius * $cos(angle) + 0.5));
    best_gap = -1;
    for (int offset = 0; offset < 48; offset++) begin
      trial = clip_sample(start + ((offset % 2) == 0 ? offset / 2 : -(offset + 1) / 2));
      rest  = target - longint'(trial) * longint'(trial);
      if (rest < 0) continue;
      root = int'($floor($sqrt(real'(rest))));
      while ((longint'(root) + 1) * (longint'(root) + 1) <= rest) root++;
      while (root > 0 && longint'(root) * longint'(root) > rest) root--;
      if (root > 32767) continue;
      gap = rest - longint'(root) * longint'(root);
      if (best_gap < 0 || gap < best_gap) begin
        best_gap = gap;
        i        = trial;
        q        = ($sin(angle) < 0.0) ? -root : root;
      end
      if (gap == 0) break;
    end
  endfunction

  // Exact representation of a small target as I^2 + Q^2, if there is one
  function automatic bit exact_sample(longint target, output int i, output int q);
    int limit, first, trial, root;
    i = 0;
    q = 0;
    if (target <= 0 || target >= (longint'(1) << 20)) return 1'b0;
    limit = int'($floor($sqrt(real'(target))));
    first = urange(0, limit);
    for (int count = 0; count <= limit; count++) begin
      trial = (first + count) % (limit + 1);
      root  = int'($floor($sqrt(real'(target - longint'(trial) * longint'(trial)))));
      while (root > 0 && longint'(trial) * trial + longint'(root) * root > target) root--;
      while (longint'(trial) * trial + (longint'(root) + 1) * (longint'(root) + 1) <= target)
      root++;
      if (longint'(trial) * trial + longint'(root) * root == target) begin
        i = coin() ? trial : -trial;
        q = coin() ? root : -root;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Energy at which one branch has |cos| = sin = 1/sqrt(2), from
  // r^2 -+ sqrt(2) a_k r +- D = 0, picked at random among the roots that
  // lie inside the envelope limits
  function automatic longint half_angle_energy(hds_branch_bank_t bank);
    real amp[2], roots[8], low, high, root, disc, sign_d;
    int count;

    amp[0] = real'(bank.a1);
    amp[1] = real'(bank.a2);
    low    = real'(bank.a1) - real'(bank.a2);
    if (low < 0.0) low = -low;
    high = real'(bank.a1) + real'(bank.a2);
    if (high > 46340.0) high = 46340.0;
    count = 0;
    for (int branch = 0; branch < 2; branch++) begin
      sign_d = (branch == 0) ? real'(bank.diff) : -real'(bank.diff);
      for (int negative = 0; negative < 2; negative++) begin
        // r^2 - s sqrt(2) a r + sign_d = 0 with s = +1 (cos > 0) or -1 (cos < 0)
        disc = 2.0 * amp[branch] * amp[branch] - 4.0 * sign_d;
        if (disc < 0.0) continue;
        for (int choice = 0; choice < 2; choice++) begin
          root = ((negative == 0 ? 1.0 : -1.0) * $sqrt(2.0) * amp[branch] +
                  (choice == 0 ? 1.0 : -1.0) * $sqrt(disc)) / 2.0;
          if (root > low && root < high) begin
            roots[count] = root;
            count++;
          end
        end
      end
    end
    if (count == 0) return longint'(high * high / 2.0);
    root = roots[urange(0, count-1)];
    return longint'(root * root);
  endfunction

  // One slot's beat and gain for the bank it names
  function automatic void make_beat(hds_scenario scenario, hds_branch_bank_t bank, output int tdata,
                                    output int gain);
    int i, q, pick;
    longint upper, lower, diff, target;
    real low, high, radius, angle;

    upper = longint'(bank.upper);
    lower = longint'(bank.lower);
    diff  = longint'(bank.diff);
    gain  = int'(ResetGain);
    i     = 0;
    q     = 0;

    case (scenario.input_kind)
      InputUniform: begin
        tdata = int'($urandom);
        if (scenario.random_gain) gain = urange(0, 65535);
        return;
      end
      InputEnvelope: begin
        radius = $pow(2.0, 15.6 * unit_real());
        energy_sample(longint'(radius * radius), i, q);
      end
      InputNearUpper: begin
        pick = urange(0, 15);
        if (pick == 0) target = upper;
        else if (pick == 1) target = upper + longint'(urange(1, 5000));
        else target = upper - longint'(urange(1, NearCodes));
        energy_sample(target, i, q);
      end
      InputNearLower: begin
        pick = urange(0, 15);
        if (pick == 0) target = lower;
        else if (pick == 1) target = lower - longint'(urange(1, 100));
        else target = lower + longint'(urange(1, NearCodes));
        energy_sample(target, i, q);
      end
      InputSmall: begin
        i = urange(-16, 16);
        q = urange(-16, 16);
      end
      InputNegative: begin
        // r^2 = |D| exactly gives a weaker branch with cos = 0
        if (urange(0, 3) == 0 && exact_sample(diff < 0 ? -diff : diff, i, q)) begin
          tdata = pack_beat(i, q);
          return;
        end
        // envelope between |a1 - a2| and sqrt(|D|)
        low  = $sqrt(real'(lower));
        high = $sqrt(real'(diff < 0 ? -diff : diff));
        if (high > 46000.0) high = 46000.0;
        radius = (high > low) ? low + (high - low) * unit_real() : low;
        energy_sample(longint'(radius * radius), i, q);
      end
      InputHalfAngle: begin
        target = half_angle_energy(bank);
        energy_sample(target + longint'(urange(-2000, 2000)), i, q);
      end
      default: begin
        pick = urange(0, 11);
        case (pick)
          0: begin
            i = coin() ? 32767 : -32767;
            q = coin() ? 32767 : -32767;
          end
          1: begin
            i = coin() ? 32767 : -32767;
            q = 0;
          end
          2: begin
            i = 0;
            q = coin() ? 32767 : -32767;
          end
          3: begin
            // raw -32768 saturates at unity gain
            tdata = pack_beat(coin() ? -32768 : urange(-32767, 32767), -32768);
            return;
          end
          4, 5: begin
            // exact limits on an axis
            target = (pick == 4) ? upper : lower;
            radius = $sqrt(real'(target));
            if (radius <= 32767.0) begin
              i = int'(radius);
              q = 0;
              if (coin()) begin
                q = i;
                i = 0;
              end
              if (coin()) i = -i;
              if (coin()) q = -q;
            end
          end
          6: begin
            i = 0;
            q = 0;
          end
          7: begin
            // power-of-two axis vectors just off the axis
            i = 1 << urange(0, 14);
            q = urange(-3, 3);
            if (coin()) i = -i;
          end
          default: begin
            radius = real'(urange(1, 32767));
            i      = int'(radius) * (coin() ? 1 : -1);
            q      = int'(radius) * (coin() ? 1 : -1);
          end
        endcase
      end
    endcase
    tdata = pack_beat(i, q);
  endfunction

  // --------------------------------------------------------------------------
  // Model of the units
  // --------------------------------------------------------------------------

  // hds_in and hds_polar: the slot that reaches hds_arg
  function automatic hds_polar_arg_t polar_slot(int tdata, int gain, bit valid, bit gain_tag,
                                                bit branch_tag, hds_branch_bank_t bank,
                                                output bit small_input);
    hds_polar_arg_t slot;
    int i, q, saturated, theta, mag, shift, flags;
    longint energy;

    i         = 0;
    q         = 0;
    saturated = 0;
    if (valid) hds_model_gain(tdata, gain, i, q, saturated);
    small_input = (i != 0 || q != 0) && i >= -16 && i <= 16 && q >= -16 && q <= 16;
    hds_model_polar(i, q, longint'(bank.upper), longint'(bank.lower), theta, mag, shift, energy,
                    flags);

    slot.side.live       = 1'b1;
    slot.side.valid      = valid;
    slot.side.idle       = !valid;
    slot.side.gain_tag   = gain_tag;
    slot.side.branch_tag = branch_tag;
    slot.side.saturated  = valid && (saturated != 0);
    slot.side.upper      = (flags & FlagUpper) != 0;
    slot.side.lower      = (flags & FlagLower) != 0;
    slot.side.zero       = (flags & FlagZero) != 0;
    slot.theta           = theta[ThetaWidth-1:0];
    slot.mag             = mag[MagWidth-1:0];
    slot.shift           = shift[ShiftWidth-1:0];
    slot.energy          = energy[EnergyWidth-1:0];
    return slot;
  endfunction

  function automatic int slot_flags(hds_side_t side);
    return (side.upper ? FlagUpper : 0) | (side.lower ? FlagLower : 0) | (side.zero ? FlagZero : 0);
  endfunction

  // hds_arg
  function automatic hds_arg_asin_t arg_expect(hds_polar_arg_t slot, hds_branch_bank_t bank);
    hds_arg_asin_t result;
    int sine_mode, negative, arg1, arg2;

    hds_model_arg(int'(slot.mag), int'(slot.shift), longint'(slot.energy), slot_flags(slot.side),
                  longint'(bank.upper), longint'(bank.lower), longint'(bank.diff),
                  int'(bank.recip1), int'(bank.recip1_shift), int'(bank.recip2),
                  int'(bank.recip2_shift), sine_mode, negative, arg1, arg2);
    result.side      = slot.side;
    result.theta     = slot.theta;
    result.sine_mode = sine_mode[1:0];
    result.negative  = negative[1:0];
    result.arg[0]    = arg1[ArgWidth-1:0];
    result.arg[1]    = arg2[ArgWidth-1:0];
    return result;
  endfunction

  // hds_asin
  function automatic hds_asin_combine_t asin_expect(hds_arg_asin_t slot, hds_branch_bank_t bank);
    hds_asin_combine_t result;
    int alpha1, alpha2;

    hds_model_asin(int'(slot.sine_mode), int'(slot.negative), int'(slot.arg[0]), int'(slot.arg[1]),
                   slot_flags(slot.side), longint'(bank.diff), alpha1, alpha2);
    result.side   = slot.side;
    result.theta  = slot.theta;
    result.alpha1 = alpha1[PhaseWidth-1:0];
    result.alpha2 = alpha2[PhaseWidth-1:0];
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Bank copies and tags under traffic
  // --------------------------------------------------------------------------
  // A copy is rewritten only when no slot in flight names it, as the
  // registers guarantee. Slots name the current copy, or either copy when
  // tags are mixed.
  class hds_bank_schedule;
    hds_branch_bank_t copies  [2];
    bit               current;
    longint unsigned  last_use[2];
    int unsigned      drain;

    function new(int unsigned latency);
      drain       = latency + 2;
      copies[0]   = ResetBranchBank;
      copies[1]   = ResetBranchBank;
      current     = 1'b0;
      last_use[0] = 0;
      last_use[1] = 0;
    endfunction

    // The other copy may be rewritten once it has drained
    function bit can_load(longint unsigned cycle);
      return cycle > last_use[!current] + longint'(drain);
    endfunction

    function void load(hds_branch_bank_t bank);
      copies[!current] = bank;
      current          = !current;
    endfunction

    function bit pick_tag(longint unsigned cycle, bit mix);
      bit tag;
      tag = current;
      if (mix && urange(0, 3) == 0) tag = !current;
      last_use[tag] = cycle;
      return tag;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Coverage of checked slots
  // --------------------------------------------------------------------------
  class hds_slot_coverage;
    int unsigned checked;
    int unsigned idle;
    int unsigned zero;
    int unsigned upper;
    int unsigned lower;
    int unsigned near_upper;
    int unsigned near_lower;
    int unsigned negative;
    int unsigned sine_mode;
    int unsigned small_inputs;
    int unsigned matched;
    int unsigned mismatched;
    int unsigned tag_one;
    int unsigned saturated;
    int unsigned near_bound;

    function void sample (hds_polar_arg_t slot, hds_arg_asin_t result, hds_branch_bank_t bank,
                          bit small_input);
      bit limit;
      limit = slot.side.upper || slot.side.lower || slot.side.zero;
      checked++;
      if (slot.side.idle) idle++;
      if (slot.side.saturated) saturated++;
      if (slot.side.branch_tag) tag_one++;
      if (!slot.side.valid) return;
      if (slot.side.zero) zero++;
      if (slot.side.upper) upper++;
      if (slot.side.lower && !slot.side.zero) lower++;
      if (bank.diff == 0) matched++;
      else mismatched++;
      if (limit) return;
      if (longint'(slot.energy) >= longint'(bank.upper) - longint'(NearCodes)) near_upper++;
      if (longint'(slot.energy) <= longint'(bank.lower) + longint'(NearCodes)) near_lower++;
      if (result.negative != 2'b00) negative++;
      if (result.sine_mode != 2'b00) sine_mode++;
      if (result.arg[0] > ArgWidth'(ArgBound - 64) || result.arg[1] > ArgWidth'(ArgBound - 64))
        near_bound++;
      if (small_input) small_inputs++;
    endfunction

    function void report();
      $display("coverage: checked %0d idle %0d zero %0d upper %0d lower %0d", checked, idle, zero,
               upper, lower);
      $display("coverage: near S %0d near T %0d cos<0 %0d sine mode %0d small %0d", near_upper,
               near_lower, negative, sine_mode, small_inputs);
      $display("coverage: matched %0d mismatched %0d tag 1 %0d saturated %0d near 1/sqrt(2) %0d",
               matched, mismatched, tag_one, saturated, near_bound);
    endfunction

    // Every case that the unit testbenches must reach
    function int unsigned holes();
      int unsigned count;
      count = 0;
      if (checked == 0) count++;
      if (idle == 0) count++;
      if (zero == 0) count++;
      if (upper == 0) count++;
      if (lower == 0) count++;
      if (near_upper == 0) count++;
      if (near_lower == 0) count++;
      if (negative == 0) count++;
      if (sine_mode == 0) count++;
      if (small_inputs == 0) count++;
      if (matched == 0) count++;
      if (mismatched == 0) count++;
      if (tag_one == 0) count++;
      if (saturated == 0) count++;
      if (near_bound == 0) count++;
      return count;
    endfunction
  endclass

endpackage
