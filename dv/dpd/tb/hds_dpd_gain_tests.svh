// ============================================================================
// hds_dpd_gain_tests.svh : gain inverse at the ends of its shift range
// ============================================================================

// ----------------------------------------------------------------------------
// Gain inverse and error rails of the bit-exact model, block by block
// ----------------------------------------------------------------------------
class hds_dpd_gain_log extends hds_dpd_model_observer;
  localparam longint ErrorMax = (longint'(1) << 19) - 1;
  localparam longint ErrorMin = -(longint'(1) << 19);

  // Larger part of h at which the exponent X_h reaches 18, and the margin
  // within which a double-precision estimate cannot tell 17 from 18
  localparam real    FloorEdge   = 262144.0;
  localparam real    EstimateTol = 1.0 / 1024.0;

  int              shifts[$];          // sh of each accepted block
  int              shift_count[int];
  int unsigned     accepted;
  int unsigned     refused;
  int unsigned     floor_exact;        // sh = 0 with X_h = 17
  int unsigned     floor_clamped;      // sh = 0 with X_h of 18 or more
  longint unsigned pairs;
  longint unsigned error_high;         // rails limited to 2^19 - 1
  longint unsigned error_low;          // rails limited to -2^19
  longint unsigned block_high;
  longint unsigned block_low;

  // Error rails of step 8, from the reference of steps 1 and 3
  virtual function void paired(chandle model, hds_dpd_record record, int fb_i, int fb_q, int a1,
                               int a2, int o1, int o2);
    int     re;
    int     im;
    int     shift;
    int     unit1_i;
    int     unit1_q;
    int     unit2_i;
    int     unit2_q;
    longint ref_i;
    longint ref_q;
    longint gain_i;
    longint gain_q;
    bit [15:0] angle1 = record.phase1 - 16'(o1);
    bit [15:0] angle2 = record.phase2 - 16'(o2);
    void'(hds_dpd_model_gain(model, re, im, shift));
    hds_dpd_model_rotate(int'(angle1), unit1_i, unit1_q);
    hds_dpd_model_rotate(int'(angle2), unit2_i, unit2_q);
    ref_i  = round_shift(longint'(a1) * unit1_i + longint'(a2) * unit2_i, 14);
    ref_q  = round_shift(longint'(a1) * unit1_q + longint'(a2) * unit2_q, 14);
    gain_i = longint'(re) * fb_i - longint'(im) * fb_q;
    gain_q = longint'(re) * fb_q + longint'(im) * fb_i;
    pairs++;
    count_rail(round_shift(gain_i, shift) - ref_i);
    count_rail(round_shift(gain_q, shift) - ref_q);
  endfunction

  static function longint round_shift(longint value, int shift);
    if (shift <= 0) return value;
    return (value + (longint'(1) << (shift - 1))) >>> shift;
  endfunction

  function void count_rail(longint error);
    if (error > ErrorMax) begin
      error_high++;
      block_high++;
    end
    if (error < ErrorMin) begin
      error_low++;
      block_low++;
    end
  endfunction

  // The model's h and sh against h = E C* / |C|^2 in double precision
  virtual function void decided(chandle model, longint unsigned edge_index, bit measuring,
                                int reason, int quality);
    int     re;
    int     im;
    int     shift;
    longint corr_re;
    longint corr_im;
    longint ref_power;
    longint fb_power;
    real    power;
    real    larger;
    real    exponent;
    string  kind = "";
    hds_dpd_model_block_sums(model, corr_re, corr_im, ref_power, fb_power);
    hds_log::info($sformatf({"gain: block decided at edge %0d, reason %0d, %0d rails at ",
                             "2^19 - 1 and %0d at -2^19, C (%0d, %0d), E %0d, Y %0d"},
                            edge_index, reason, block_high, block_low, corr_re, corr_im,
                            ref_power, fb_power));
    block_high = 0;
    block_low  = 0;
    if (reason != ReasonNone) begin
      refused++;
      return;
    end
    void'(hds_dpd_model_gain(model, re, im, shift));
    accepted++;
    shifts.push_back(shift);
    if (shift_count.exists(shift)) shift_count[shift]++;
    else shift_count[shift] = 1;

    power  = real'(corr_re) * real'(corr_re) + real'(corr_im) * real'(corr_im);
    larger = real'(corr_re < 0 ? -corr_re : corr_re);
    if (real'(corr_im < 0 ? -corr_im : corr_im) > larger) begin
      larger = real'(corr_im < 0 ? -corr_im : corr_im);
    end
    larger   = real'(ref_power) * larger / power;
    exponent = $floor($ln(larger) / $ln(2.0));
    if (shift == 0 && larger >= FloorEdge * (1.0 + EstimateTol)) begin
      floor_clamped++;
      kind = ", limited to 0";
    end else if (shift == 0 && larger < FloorEdge * (1.0 - EstimateTol)) begin
      floor_exact++;
      kind = ", X_h = 17";
    end
    hds_log::info($sformatf("gain: accepted, h = (%0d, %0d) 2^-%0d, larger part 2^%.3f%s", re,
                            im, shift, $ln(larger) / $ln(2.0), kind));

    // sh = 17 - X_h within 0 to 47, where the estimate is clear of a power of two
    if (larger / $pow(2.0, exponent) > 1.0 + EstimateTol &&
        larger / $pow(2.0, exponent + 1.0) < 1.0 - EstimateTol) begin
      int expected = 17 - int'(exponent);
      if (expected < 0) expected = 0;
      if (expected > 47) expected = 47;
      hds_log::check(shift == expected, $sformatf(
                     "model's sh %0d, %0d from h = E/C in double precision", shift, expected));
    end
  endfunction

  function string shift_summary();
    string text = "";
    foreach (shift_count[shift]) text = {text, $sformatf(" %0d (x%0d)", shift, shift_count[shift])};
    return text;
  endfunction

  function string summary();
    return $sformatf({"gain: %0d blocks accepted, %0d refused; sh reached:%s; %0d with sh = 0 ",
                      "and X_h = 17, %0d with sh limited to 0; over %0d pairs %0d error rails ",
                      "at 2^19 - 1 and %0d at -2^19"},
                     accepted, refused, shift_summary(), floor_exact, floor_clamped, pairs,
                     error_high, error_low);
  endfunction
endclass

// ----------------------------------------------------------------------------
// Phase words near zero: both branches within a few degrees of the I axis
// ----------------------------------------------------------------------------
class hds_dpd_axis_source extends hds_dpd_phase_source;
  int unsigned common_span;  // LSB either side of zero
  int unsigned delta_span;

  function new(int unsigned common_span, int unsigned delta_span);
    this.common_span = common_span;
    this.delta_span  = delta_span;
  endfunction

  virtual function void next(longint unsigned edge_index, output bit valid,
                             output bit [15:0] phase1, output bit [15:0] phase2);
    valid  = 1'b1;
    phase1 = 16'($urandom_range(2 * common_span)) - 16'(common_span);
    phase2 = phase1 - (16'($urandom_range(2 * delta_span)) - 16'(delta_span));
  endfunction
endclass

// ----------------------------------------------------------------------------
// Base: the plant on the outputs at d = 1 behind a receiver gain that each
// block sets, and the whole bank and status compared after every pass
// ----------------------------------------------------------------------------
class hds_dpd_gain_test extends hds_dpd_adapt_test;
  hds_dpd_fb_scaler scaler;
  hds_dpd_gain_log  gains;

  function new(string name);
    super.new(name);
  endfunction

  virtual function int unsigned watchdog_cycles();
    return 800_000;
  endfunction

  // Settings before adaptation starts
  task setup(hds_dpd_phase_source source, real snr_db, bit [15:0] qmin, int unsigned step_exp,
             bit [14:0] limit);
    scaler = new();
    gains  = new();
    env.regs.observers.push_back(gains);
    env.samples.source = source;
    env.fb.use_plant(FbPlantOut, PlantHarsh, int'($urandom()), 1, AmpReset, AmpReset, snr_db);
    env.fb.scaler = scaler;
    env.write(RegDelay, 32'd1);
    env.write(RegQmin, 32'(qmin));
    env.set_block(12, step_exp);
    env.write(RegLimit, 32'(limit));
    env.poll = 1'b1;
    note($sformatf("plant at %.1f dB, QMIN 0x%04h, step 2^-%0d, limit %0d LSB", snr_db, qmin,
                   step_exp, limit));
  endtask

  // Waits until the block in progress has its last pair. Between that pair
  // and the decision edge no pair counts, so a new gain set here applies to
  // the whole of the next block.
  task wait_complete();
    longint unsigned start = edge_now();
    while (env.regs.state != StDecide && edge_now() - start < 40_000) env.next_cycle();
    check(env.regs.state == StDecide, "no block completed within 40,000 cycles");
  endtask

  // Runs the block in progress to its decision and sets the gain of the next
  // one; after a pass, waits for its swap and reads the whole bank
  task block(real next_scale);
    int unsigned passes = env.regs.passes;
    wait_complete();
    scaler.scale = next_scale;
    env.wait_decisions(1, 2 * DecisionEdges);
    if (env.regs.passes != passes) begin
      env.wait_updates(1, PassMaxEdges + 1000);
      env.wait_open();
      env.read_bank();
    end
    env.read_status();
  endtask

  // One block at each receiver gain, from a restart
  task run_blocks(real scales[$]);
    scaler.scale = scales[0];
    env.start_adaptation();
    for (int k = 1; k <= scales.size(); k++) block(scales[k < scales.size() ? k : k - 1]);
  endtask

  task finish_blocks();
    env.wait_open();
    env.read_bank();
    env.read_status();
    note(gains.summary());
    note($sformatf("receiver gain: %0d of %0d rails saturated to 16 bits", scaler.saturated,
                   scaler.rails));
    check(env.regs.passes >= 2, $sformatf("%0d passes ran", env.regs.passes));
  endtask
endclass

// ----------------------------------------------------------------------------
// gain_steps: the plant's feedback scaled by 1/64 and by 8 in turn, so that
// the h of one block meets a feedback 512 times stronger or weaker
// ----------------------------------------------------------------------------
class hds_dpd_gain_steps_test extends hds_dpd_gain_test;
  function new();
    super.new("gain_steps");
  endfunction

  virtual task run();
    real                  scales[$] = '{1.0 / 64.0, 8.0, 1.0 / 64.0, 8.0, 1.0, 8.0, 1.0 / 64.0};
    hds_dpd_random_source source = new(0);
    start();
    env.set_ctrl(1'b1);

    // Low QMIN because the saturated beats at 8 keep the quality near 0.78
    setup(source, 50.0, 16'h4000, 7, 15'h7FFF);
    run_blocks(scales);
    finish_blocks();

    check(gains.accepted == scales.size(), $sformatf("%0d of %0d blocks accepted",
                                                     gains.accepted, scales.size()));
    check(gains.error_high >= 1000 && gains.error_low >= 1000,
          $sformatf("%0d error rails at 2^19 - 1 and %0d at -2^19, 1,000 of each expected",
                    gains.error_high, gains.error_low));
    check(gains.shift_count.size() >= 3, $sformatf("sh took only the values%s",
                                                   gains.shift_summary()));
  endtask
endclass

// ----------------------------------------------------------------------------
// gain_floor: a feedback that is mostly noise, at one or two LSB, puts the
// gain inverse at sh = 0, both with X_h = 17 and limited from above. Each such
// block is followed by one of full-scale noise beats, whose errors against
// that h lie at the limits of sat_20.
// ----------------------------------------------------------------------------
class hds_dpd_gain_floor_test extends hds_dpd_gain_test;
  localparam int unsigned QuietMin = 4;
  localparam int unsigned QuietMax = 14;

  function new();
    super.new("gain_floor");
  endfunction

  // Beats of one LSB leave sh limited to 0 in most blocks, and beats of two
  // put X_h at 17 in about half of them
  function real quiet_scale(int unsigned index);
    int unsigned lsb;
    if (gains.floor_clamped == 0) lsb = 1;
    else if (gains.floor_exact == 0) lsb = 2;
    else lsb = 1 + index % 2;
    return real'(lsb) / 32767.0;
  endfunction

  virtual task run();
    hds_dpd_random_source source = new(0);
    int unsigned          quiet = 0;
    bit                   done;
    start();
    env.set_ctrl(1'b1);

    // The noise 40 dB over the signal saturates the receiver's 16 bits, so
    // it is 1-bit noise that the scaling brings down to a few LSB
    setup(source, -40.0, 16'h0000, 7, 15'h7FFF);
    scaler.scale = quiet_scale(0);
    env.start_adaptation();
    do begin
      block(1.0);
      quiet++;
      done = quiet >= QuietMax ||
             (quiet >= QuietMin && gains.floor_exact > 0 && gains.floor_clamped > 0);
      block(done ? 1.0 : quiet_scale(quiet));
    end while (!done);
    finish_blocks();

    check(gains.refused == 0, $sformatf("%0d blocks refused with a QMIN of zero",
                                        gains.refused));
    check(gains.floor_exact >= 1,
          $sformatf("none of %0d blocks at one or two LSB had sh = 0 with X_h = 17", quiet));
    check(gains.floor_clamped >= 1,
          $sformatf("none of %0d blocks at one or two LSB had sh limited to 0", quiet));
    check(gains.error_high >= 1000 && gains.error_low >= 1000,
          $sformatf("%0d error rails at 2^19 - 1 and %0d at -2^19, 1,000 of each expected",
                    gains.error_high, gains.error_low));
  endtask
endclass

// ----------------------------------------------------------------------------
// gain_ceiling: a reference of one LSB (a1 = 2, a2 = 0, branch 1 near the I
// axis) against full-scale beats. |h| is at least 2^-15.5, so sh never
// exceeds 34. The full-scale blocks hold it at 33, and the blocks between them,
// at 1.3 times the plant's feedback, put it at 32 and give errors of one LSB.
// ----------------------------------------------------------------------------
class hds_dpd_gain_ceiling_test extends hds_dpd_gain_test;
  localparam int ShiftCeiling = 33;

  function new();
    super.new("gain_ceiling");
  endfunction

  virtual task run();
    real                scales[$] = '{65536.0, 1.3, 65536.0, 1.3, 65536.0, 1.3, 65536.0};
    // Branch 1 within 10 degrees of zero and an outphasing within 20, so the
    // reference is (1, 0) and the plant's output lies in the first quadrant
    hds_dpd_axis_source source = new(1820, 3641);
    start();
    env.write_shadow_scalars(16'd2, 16'd0, 16'h0, 16'h0);
    env.swap_in();
    env.set_ctrl(1'b1);
    setup(source, 50.0, QminReset[15:0], 7, LimitReset[14:0]);
    run_blocks(scales);
    finish_blocks();

    check(gains.accepted == scales.size(), $sformatf("%0d of %0d blocks accepted",
                                                     gains.accepted, scales.size()));
    foreach (gains.shifts[k]) begin
      if (k < scales.size() && scales[k] > 2.0) begin
        check(gains.shifts[k] == ShiftCeiling, $sformatf("block %0d: sh %0d, %0d expected", k,
                                                         gains.shifts[k], ShiftCeiling));
      end
    end
  endtask
endclass
