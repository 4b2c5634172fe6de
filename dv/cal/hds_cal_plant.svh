// ============================================================================
// hds_cal_plant.svh : behavioural branch and feedback plant
// ============================================================================

// ----------------------------------------------------------------------------
// Seeded generator
// ----------------------------------------------------------------------------
// xorshift64* with Box-Muller, so that every simulator draws the same noise
class hds_cal_rng;
  longint unsigned state;

  function new(longint unsigned seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 64'd1;
    repeat (4) void'(next());
  endfunction

  function longint unsigned next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  // uniform in (0, 1)
  function real uniform();
    longint unsigned bits;
    bits = next() >> 11;
    return (real'(bits) + 0.5) / 9007199254740992.0;
  endfunction

  function real uniform_range(real low, real high);
    return low + (high - low) * uniform();
  endfunction

  function int unsigned below(int unsigned limit);
    return int'(next() % longint'(limit));
  endfunction

  function real gauss();
    real radius;
    real angle;
    radius = $sqrt(-2.0 * $ln(uniform()));
    angle  = TurnRadians * uniform();
    return radius * $cos(angle);
  endfunction
endclass

// ----------------------------------------------------------------------------
// Plant
// ----------------------------------------------------------------------------
// The feedback of the sample shown on the branch outputs after edge n is the
// beat accepted on edge n + latency (latency at least 1, since the outputs are
// registered). The test sets latency from the delay it programs and the
// alignment rule of the calibration unit.
class hds_cal_plant;

  // Branch and feedback-path gains
  cplx_t gain1;
  cplx_t gain2;
  cplx_t path;

  int unsigned latency;
  real         snr_db;
  bit          noise_on;
  real         gap_rate;     // probability of a cycle without a feedback beat
  int unsigned queue_depth;  // 0: beats are never held, others: a source FIFO

  hds_cal_rng  noise_rng;
  hds_cal_rng  gap_rng;

  // Delay line of produced samples, one entry per cycle
  cplx_t       line[$];
  // Source FIFO for a source that holds beats while tready is low
  int unsigned fifo[$];
  int unsigned dropped;

  // Noise power from the running mean of the clean signal
  real         power_sum;
  longint      power_count;

  // Last drive
  bit          tvalid;
  logic [31:0] tdata;
  bit          held;

  longint unsigned saturations;

  function new(longint unsigned seed);
    gain1       = cplx(1.0, 0.0);
    gain2       = cplx(1.0, 0.0);
    path        = cplx(1.0, 0.0);
    latency     = 1;
    snr_db      = 50.0;
    noise_on    = 1'b1;
    gap_rate    = 0.0;
    queue_depth = 0;
    noise_rng   = new(seed);
    gap_rng     = new(seed + 64'd7919);
    clear();
  endfunction

  // Mismatch of branch 2 against branch 1 in dB and degrees, split evenly
  function void set_mismatch(real gain_db, real phase_deg, real mean_mag = 1.0);
    real ratio;
    ratio = $pow(10.0, gain_db / 20.0);
    gain1 = polar(mean_mag * 2.0 / (1.0 + ratio), -phase_deg / 720.0);
    gain2 = polar(mean_mag * 2.0 * ratio / (1.0 + ratio), phase_deg / 720.0);
  endfunction

  function void set_path(real magnitude, real phase_turns);
    path = polar(magnitude, phase_turns);
  endfunction

  // Reset of the source: empty queue and line
  function void clear();
    line.delete();
    fifo.delete();
    tvalid      = 1'b0;
    tdata       = '0;
    held        = 1'b0;
    power_sum   = 0.0;
    power_count = 0;
    dropped     = 0;
  endfunction

  function cplx_t clean(int i1, int q1, int i2, int q2);
    cplx_t branch;
    branch = cadd(cmul(gain1, cplx(real'(i1), real'(q1))), cmul(gain2, cplx(real'(i2), real'(q2))));
    return cmul(path, branch);
  endfunction

  function int unsigned quantize(cplx_t value);
    int i;
    int q;
    i = round_sat16(value.re);
    q = round_sat16(value.im);
    if ((i == 32767 || i == -32767) || (q == 32767 || q == -32767)) saturations++;
    return {q[15:0], i[15:0]};
  endfunction

  // One clock edge. branch_* are the outputs shown after this edge, in_reset
  // is rst_n low, ready is the DUT's tready in the cycle that ends at this
  // edge. Returns the drive for the next edge in tvalid and tdata.
  function void step(int i1, int q1, int i2, int q2, bit in_reset, bit ready);
    cplx_t value;
    real   sigma;
    cplx_t oldest;
    bit    gap;

    if (in_reset) begin
      clear();
      return;
    end

    // A beat shown in the cycle just ended has left when ready was high
    if (queue_depth != 0 && held && ready) begin
      void'(fifo.pop_front());
      held = 1'b0;
    end

    value = clean(i1, q1, i2, q2);
    power_sum += cabs2(value);
    power_count++;
    if (noise_on) begin
      sigma = $sqrt(power_sum / real'(power_count) / $pow(10.0, snr_db / 10.0) / 2.0);
      value.re += sigma * noise_rng.gauss();
      value.im += sigma * noise_rng.gauss();
    end
    line.push_back(value);

    tvalid = 1'b0;
    if (line.size() < latency) return;
    while (line.size() > latency) void'(line.pop_front());
    oldest = line.pop_front();
    gap = (gap_rate > 0.0) && (gap_rng.uniform() < gap_rate);

    if (queue_depth == 0) begin
      // Receiver without a queue: a beat not taken is lost
      if (!gap) begin
        tvalid = 1'b1;
        tdata  = quantize(oldest);
      end
    end else begin
      if (!gap) begin
        if (fifo.size() < queue_depth) fifo.push_back(quantize(oldest));
        else dropped++;
      end
      if (fifo.size() != 0) begin
        tvalid = 1'b1;
        tdata  = fifo[0];
        held   = 1'b1;
      end
    end
  endfunction

  // Plant gains in bank units, with the common phase removed: the bank set
  // that recombines exactly, at mean amplitude nominal, has
  // unit_k = a_k / 32768 * exp(-j offset_k)
  function void bank_units(real nominal, output cplx_t unit1, output cplx_t unit2);
    real   scale;
    real   common;
    scale  = 2.0 * nominal / 32768.0 / (cabs(gain1) + cabs(gain2));
    common = carg(gain1) + wrap_turns(carg(gain2) - carg(gain1)) / 2.0;
    unit1  = cmul(cplx(scale, 0.0), cmul(gain1, polar(1.0, -common)));
    unit2  = cmul(cplx(scale, 0.0), cmul(gain2, polar(1.0, -common)));
  endfunction
endclass
