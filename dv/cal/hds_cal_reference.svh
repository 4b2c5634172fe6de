// ============================================================================
// hds_cal_reference.svh : block sums, solve and update reference
// ============================================================================

// ----------------------------------------------------------------------------
// Calibration constants
// ----------------------------------------------------------------------------
localparam int     BlockPairs    = 4096;
localparam int     NumSums       = 9;
localparam int     SolveLimit    = 1000;
// Outcome edges after the block's end edge (f + 8), by outcome
localparam int     OutcomeAccepted = 470;
localparam int     OutcomeQuality  = 383;
localparam int     OutcomeSingular = 73;
localparam int     OutcomeEnergy   = 46;

function automatic int outcome_delay(int reason);
  case (reason)
    0:       return OutcomeAccepted;
    1:       return OutcomeQuality;
    2:       return OutcomeSingular;
    default: return OutcomeEnergy;
  endcase
endfunction
// Weakest gain ratio of the accuracy table
localparam real    TableGainRatio = 0.25;
localparam int     StateFraction  = 8;
localparam longint SumMask        = 64'h0000_FFFF_FFFF_FFFF;

typedef enum int {
  SumR11   = 0,
  SumR22   = 1,
  SumR12Re = 2,
  SumR12Im = 3,
  SumP1Re  = 4,
  SumP1Im  = 5,
  SumP2Re  = 6,
  SumP2Im  = 7,
  SumEyy   = 8
} sum_index_e;

typedef longint sums_t[NumSums];

function automatic string sum_name(int index);
  case (index)
    SumR11:   return "R11";
    SumR22:   return "R22";
    SumR12Re: return "R12_RE";
    SumR12Im: return "R12_IM";
    SumP1Re:  return "P1_RE";
    SumP1Im:  return "P1_IM";
    SumP2Re:  return "P2_RE";
    SumP2Im:  return "P2_IM";
    default:  return "EYY";
  endcase
endfunction

// Signed value of a 48-bit sum
function automatic longint sign48(longint value);
  longint masked;
  masked = value & SumMask;
  if (masked[47]) return masked - (64'sd1 <<< 48);
  return masked;
endfunction

// ----------------------------------------------------------------------------
// Reference samples and feedback
// ----------------------------------------------------------------------------
typedef struct packed {
  logic        valid;
  logic [13:0] i1;
  logic [13:0] q1;
  logic [13:0] i2;
  logic [13:0] q2;
} ref_word_t;

function automatic int s14(logic [13:0] value);
  return int'($signed(value));
endfunction

function automatic void pair_products(ref_word_t word, int yi, int yq, ref sums_t add);
  longint i1;
  longint q1;
  longint i2;
  longint q2;
  i1 = longint'(s14(word.i1));
  q1 = longint'(s14(word.q1));
  i2 = longint'(s14(word.i2));
  q2 = longint'(s14(word.q2));
  add[SumR11]   = i1 * i1 + q1 * q1;
  add[SumR22]   = i2 * i2 + q2 * q2;
  add[SumR12Re] = i1 * i2 + q1 * q2;
  add[SumR12Im] = i1 * q2 - q1 * i2;
  add[SumP1Re]  = i1 * longint'(yi) + q1 * longint'(yq);
  add[SumP1Im]  = i1 * longint'(yq) - q1 * longint'(yi);
  add[SumP2Re]  = i2 * longint'(yi) + q2 * longint'(yq);
  add[SumP2Im]  = i2 * longint'(yq) - q2 * longint'(yi);
  add[SumEyy]   = longint'(yi) * longint'(yi) + longint'(yq) * longint'(yq);
endfunction

// ----------------------------------------------------------------------------
// Double-precision solve of one block
// ----------------------------------------------------------------------------
class hds_cal_solution;
  sums_t  sums;
  int     shift;
  longint mant[NumSums];
  int     reason;         // 0 none, 1 quality, 2 singular, 3 energy
  real    det;
  real    conditioning;   // r11 r22 / det
  cplx_t  gain1;
  cplx_t  gain2;
  real    fit;
  real    quality;        // fit / e
  int     quality_code;   // floor(2^16 Q) limited as the unit reports it
  bit     exact_quality;  // decision on quality far from the threshold

  function void compute(sums_t block, int min_quality);
    int     bits;
    longint magnitude;
    longint det_exact;
    longint r12_norm;
    cplx_t  r12;
    cplx_t  p1;
    cplx_t  p2;
    real    r11;
    real    r22;
    real    e;

    sums = block;

    // Reference sums into 24-bit mantissas by their common count; the
    // energy test takes the whole EYY
    bits = 0;
    for (int index = SumR11; index <= SumR12Im; index++) begin
      magnitude = sums[index] < 0 ? -sums[index] - 1 : sums[index];
      while (bits < 62 && (magnitude >> bits) != 0) bits++;
    end
    // sums[index] lies in [-2^bits, 2^bits)
    shift = bits > 23 ? bits - 23 : 0;
    for (int index = 0; index < NumSums; index++) mant[index] = sums[index] >>> shift;
    mant[SumEyy] = sums[SumEyy];

    reason        = 0;
    det           = 0.0;
    conditioning  = 0.0;
    gain1         = cplx(0.0, 0.0);
    gain2         = cplx(0.0, 0.0);
    fit           = 0.0;
    quality       = 0.0;
    quality_code  = 0;
    exact_quality = 1'b1;

    if (mant[SumR11] == 0 || mant[SumR22] == 0 || mant[SumEyy] == 0) begin
      reason = 3;
      return;
    end

    r12_norm  = mant[SumR12Re] * mant[SumR12Re] + mant[SumR12Im] * mant[SumR12Im];
    det_exact = mant[SumR11] * mant[SumR22] - r12_norm;
    if (4096 * det_exact <= mant[SumR11] * mant[SumR22]) begin
      reason = 2;
      return;
    end

    // Gains and quality from the whole sums; a common scale leaves the gains
    // unchanged, and Q uses the whole Eyy
    r11 = real'(sums[SumR11]);
    r22 = real'(sums[SumR22]);
    e   = real'(sums[SumEyy]);
    r12 = cplx(real'(sums[SumR12Re]), real'(sums[SumR12Im]));
    p1  = cplx(real'(sums[SumP1Re]), real'(sums[SumP1Im]));
    p2  = cplx(real'(sums[SumP2Re]), real'(sums[SumP2Im]));

    det          = r11 * r22 - cabs2(r12);
    conditioning = r11 * r22 / det;
    gain1 = cscale(csub(cscale(p1, r22), cmul(r12, p2)), 1.0 / det);
    gain2 = cscale(csub(cscale(p2, r11), cmul(cconj(r12), p1)), 1.0 / det);
    fit   = cmul(cconj(gain1), p1).re + cmul(cconj(gain2), p2).re;
    quality = fit / e;
    if (fit <= 0.0) quality_code = 0;
    else if (quality * 65536.0 >= 65535.0) quality_code = 65535;
    else quality_code = int'($floor(quality * 65536.0));

    if (fit <= 0.0 || quality_code < min_quality) reason = 1;
    exact_quality = fit <= 0.0 ||
        (quality * 65536.0 < real'(min_quality) - 4.0 - 1.0) ||
        (quality * 65536.0 > real'(min_quality) + 4.0 + 1.0);
  endfunction

  // The accuracy bounds hold for a good fit only
  function bit bounded();
    return quality >= 0.9;
  endfunction

  // Error scale of the results for this block
  function real error_scale();
    real ratio;
    ratio = conditioning / 16.0;
    return ratio > 1.0 ? ratio : 1.0;
  endfunction

  // Reported magnitude ratio against the solve's ratio. Past the table's
  // gain ratio only the truncation of the two magnitudes is allowed on top,
  // because the table gives nothing there.
  function bit ratio_within(real reported, real ratio);
    real weaker;
    real tolerance;
    weaker    = ratio > 1.0 ? 1.0 / ratio : ratio;
    tolerance = ratio * error_scale() / 4096.0;
    if (weaker < TableGainRatio) tolerance += 2.0 / 32768.0 * (1.0 + ratio);
    return (reported > ratio ? reported - ratio : ratio - reported) <= tolerance;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Integer update of the calibration state
// ----------------------------------------------------------------------------
typedef struct {
  longint a1;  // UQ1.23
  longint a2;
  longint o1;  // 24-bit turns
  longint o2;
} cal_state_t;

typedef struct packed {
  logic [15:0] a1;
  logic [15:0] a2;
  logic [15:0] offset1;
  logic [15:0] offset2;
} bank_fields_t;

function automatic longint wrap24(longint value);
  longint masked;
  masked = value & 64'hFF_FFFF;
  if (masked[23]) return masked - 64'sd16777216;
  return masked;
endfunction

function automatic cal_state_t state_from_bank(bank_fields_t bank);
  cal_state_t state;
  state.a1 = longint'(bank.a1) <<< StateFraction;
  state.a2 = longint'(bank.a2) <<< StateFraction;
  state.o1 = longint'(bank.offset1) <<< StateFraction;
  state.o2 = longint'(bank.offset2) <<< StateFraction;
  return state;
endfunction

function automatic longint update_target(int nominal, int mag, int other);
  longint target;
  if (mag + other == 0) return 256;
  target = (longint'(nominal) * longint'(mag) * 512) / (longint'(mag) + longint'(other));
  if (target < 256) target = 256;
  if (target > 64'd16777215) target = 64'd16777215;
  return target;
endfunction

function automatic cal_state_t state_step(cal_state_t state, int mag1, int mag2, int angle1,
                                          int angle2, int nominal, int step);
  cal_state_t next;
  longint     target1;
  longint     target2;
  longint     error;
  longint     half;
  longint     difference;
  target1    = update_target(nominal, mag1, mag2);
  target2    = update_target(nominal, mag2, mag1);
  next.a1    = state.a1 + ((target1 - state.a1) >>> step);
  next.a2    = state.a2 + ((target2 - state.a2) >>> step);
  difference = (longint'(angle2) - longint'(angle1)) & 64'hFFFF;
  error      = wrap24(difference * 256 - state.o1 + state.o2);
  half       = error >>> (step + 1);
  next.o1    = (state.o1 + half) & 64'hFF_FFFF;
  next.o2    = (state.o2 - half) & 64'hFF_FFFF;
  return next;
endfunction

function automatic bank_fields_t state_round(cal_state_t state);
  bank_fields_t fields;
  longint       value;
  value          = (state.a1 + 128) >>> StateFraction;
  fields.a1      = value > 65535 ? 16'hFFFF : 16'(value);
  value          = (state.a2 + 128) >>> StateFraction;
  fields.a2      = value > 65535 ? 16'hFFFF : 16'(value);
  fields.offset1 = 16'((state.o1 + 128) >>> StateFraction);
  fields.offset2 = 16'((state.o2 + 128) >>> StateFraction);
  return fields;
endfunction

// ----------------------------------------------------------------------------
// Block sums reference, one call per rising edge
// ----------------------------------------------------------------------------
typedef struct {
  longint f;      // edge of the block's last beat, or its end edge once ended
  sums_t  sums;
  bit     solved;  // cleared by a restart at f + 6 to f + 8
} block_t;

class hds_cal_sums_model;
  localparam int HistoryDepth = 512;

  ref_word_t history[HistoryDepth];
  longint    history_edge[HistoryDepth];

  bit        enable_before;
  int        delay_before;
  longint    block_start;
  int        pairs;
  sums_t     accumulator;
  block_t    completing[$];

  // Visible sums, copied by segment
  sums_t     visible;
  sums_t     last_sums;
  longint    blocks_completed;
  longint    blocks_discarded;
  longint    pairs_taken;
  longint    early_beats;    // beats that would pair with a word older than the block
  block_t    ended[$];       // ended blocks, f holding the end edge

  function new();
    reset();
  endfunction

  function int index_of(longint n);
    return int'(n % longint'(HistoryDepth));
  endfunction

  function void reset();
    enable_before = 1'b0;
    delay_before  = 0;
    block_start   = 64'h7FFF_FFFF_FFFF_FFFF;
    pairs         = 0;
    completing.delete();
    ended.delete();
    foreach (accumulator[index]) begin
      accumulator[index] = 0;
      visible[index]     = 0;
      last_sums[index]   = 0;
    end
    foreach (history_edge[index]) history_edge[index] = -1;
  endfunction

  function void clear_block();
    pairs = 0;
    foreach (accumulator[index]) accumulator[index] = 0;
  endfunction

  // Edge n: in_reset is rst_n low at n, word is the reference presented at n,
  // beat is a feedback beat accepted at n, enable and delay are the settings
  // sampled at n. Returns 1 when a restart happened at n.
  function bit at_edge(longint n, bit in_reset, ref_word_t word, bit beat, int yi, int yq,
                    bit enable, int delay);
    bit        restart;
    longint    m;
    ref_word_t paired;
    sums_t     add;

    if (in_reset) begin
      reset();
      return 1'b0;
    end

    restart = enable && (!enable_before || delay != delay_before);
    // A disabled edge acts on the blocks like a restart
    if (restart || !enable) begin
      if (restart) block_start = n;
      clear_block();
      // A block whose last beat is within five edges is lost, one within
      // eight edges is copied but not solved
      while (completing.size() != 0 && completing[$].f + 6 > n) begin
        void'(completing.pop_back());
        blocks_discarded++;
      end
      foreach (completing[index]) begin
        if (completing[index].f + 8 >= n) completing[index].solved = 1'b0;
      end
    end

    history[index_of(n)]      = word;
    history_edge[index_of(n)] = n;

    if (enable && beat) begin
      m = n - longint'(delay);
      if (m < block_start) early_beats++;
      if (m >= block_start && history_edge[index_of(m)] == m) begin
        paired = history[index_of(m)];
        if (paired.valid) begin
          pair_products(paired, yi, yq, add);
          foreach (accumulator[index]) accumulator[index] += add[index];
          pairs++;
          pairs_taken++;
          if (pairs == BlockPairs) begin
            block_t done;
            done.f     = n;
            done.sums  = accumulator;
            done.solved = 1'b1;
            completing.push_back(done);
            clear_block();
          end
        end
      end
    end

    // Segment copies at f + 6, f + 7 and f + 8
    for (int index = 0; index < completing.size(); index++) begin
      for (int segment = 0; segment < 3; segment++) begin
        if (completing[index].f + 6 + longint'(segment) == n) begin
          for (int sum = 0; sum < NumSums; sum++) begin
            longint mask;
            mask = 64'hFFFF << (16 * segment);
            visible[sum] = (visible[sum] & ~mask) | (completing[index].sums[sum] & mask);
          end
        end
      end
    end
    while (completing.size() != 0 && completing[0].f + 8 <= n) begin
      block_t done;
      done = completing.pop_front();
      last_sums = done.sums;
      blocks_completed++;
      done.f = n;
      ended.push_back(done);
    end

    enable_before = enable;
    delay_before  = delay;
    return restart;
  endfunction
endclass
