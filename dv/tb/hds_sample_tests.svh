// ============================================================================
// hds_sample_tests.svh : sample path tests
// ============================================================================

// ----------------------------------------------------------------------------
// Shared steps of the sample path tests
// ----------------------------------------------------------------------------
class hds_sample_test extends hds_base_test;
  hds_latency_probe probe;

  function new(string name);
    super.new(name);
  endfunction

  // Sends one beat into an empty pipeline and measures the edges from the one
  // that accepts it to the one that samples it on the outputs; the result must
  // equal the specification's latency and the build register, within 128
  task check_latency();
    bit [31:0] build;
    int        measured;
    if (probe == null) begin
      probe = new();
      env.monitor.add_listener(probe);
    end
    env.drain();
    probe.start();
    env.sample.push(hds_stimulus::pack(12000, -5000));
    while (!probe.done()) begin
      env.next_cycle();
      if (edge_now() > probe.accept_edge + MaxLatency + 8 && probe.accept_edge != 0) break;
    end
    measured = probe.done() ? probe.latency() : -1;
    env.apb.read(RegBuild, build);
    note($sformatf("latency measured %0d, specified %0d, build register %0d", measured,
                   env.cfg.latency, build[15:8]));
    check(measured == int'(env.cfg.latency),
          $sformatf("latency measured %0d cycles, the specification gives %0d", measured,
                    env.cfg.latency));
    check(int'(build[15:8]) == int'(env.cfg.latency),
          $sformatf("BUILD.LATENCY %0d, the specification gives %0d", build[15:8],
                    env.cfg.latency));
    check(measured >= 0 && measured <= int'(MaxLatency),
          $sformatf("latency %0d above %0d cycles", measured, MaxLatency));
    check(build[0] == env.cfg.cartesian && build[1] == env.cfg.cal,
          $sformatf("BUILD parameters 0x%08h", build));
  endtask

  // Pushes a stream drawn from a scenario, envelope within [low, high]; the
  // first beat waits for the scenario's start gap
  task push_stream(hds_stream_scenario scenario, real low, real high);
    for (int unsigned index = 0; index < scenario.beats; index++) begin
      env.sample.push(hds_stimulus::polar(low, high),
                      index == 0 ? scenario.start_gap : scenario.draw_gap());
    end
  endtask

  task push_words(ref bit [31:0] words[$], input int unsigned limit = 0);
    int unsigned count = 0;
    foreach (words[index]) begin
      if (limit != 0 && count >= limit) break;
      env.sample.push(words[index]);
      count++;
    end
  endtask

  // Keeps the sample queue short so that a long sweep does not sit in memory
  task throttle(int unsigned depth = 256);
    while (env.sample.queued() > depth) env.next_cycle();
  endtask
endclass

// ----------------------------------------------------------------------------
// smoke: reset, identification, latency and a random stream
// ----------------------------------------------------------------------------
class hds_smoke_test extends hds_sample_test;
  function new();
    super.new("smoke");
  endfunction

  virtual task run();
    hds_stream_scenario scenario = new();
    env.reset();
    env.wait_cycles(1);
    env.apb.read_expect(RegId, IdValue, '1, "identifier");
    env.apb.read_expect(RegVersion, VersionValue, '1, "version");
    env.set_enable(1'b1);
    check_latency();

    if ((scenario.randomize() with { beats == 2000; }) != 1) fail("scenario randomize failed");
    push_stream(scenario, 0.0, 46000.0);
    env.drain();
    env.apb.read_expect(RegCtrl, CtrlEnable, '1, "enabled");
  endtask
endclass

// ----------------------------------------------------------------------------
// phase_matched: matched branches over the whole envelope range
// ----------------------------------------------------------------------------
class hds_phase_matched_test extends hds_sample_test;
  function new();
    super.new("phase_matched");
  endfunction

  virtual task run();
    hds_bank_setting setting = new();
    start_enabled();

    // Reset bank, a1 = a2 = 0.5: envelope from zero to beyond full scale
    for (int index = 0; index < 1500; index++) env.sample.push(hds_stimulus::polar(0.0, 33500.0));
    for (int index = 0; index < 500; index++) env.sample.push(hds_stimulus::full_scale_random());
    for (int index = 0; index < 20; index++) env.sample.push(hds_stimulus::pack(0, 0));
    env.drain();

    // Matched random amplitudes with a random gain and offsets
    repeat (6) begin
      if ((setting.randomize() with { close_branches == 1; apart_lsb == 0; }) != 1) begin
        fail("bank randomize failed");
      end
      note($sformatf("bank %s", setting.image()));
      env.program_banks(setting.gain, setting.amplitude1, setting.amplitude1, setting.offset1, setting.offset2);
      for (int index = 0; index < 1000; index++) begin
        env.sample.push(hds_stimulus::polar(0.0, 2.1 * real'(setting.amplitude1)));
      end
      env.drain();
    end
    check(env.coverage.hits_upper > 0 && env.coverage.hits_lower > 0,
          "the stream did not reach both envelope limits");
  endtask
endclass

// ----------------------------------------------------------------------------
// phase_mismatch: up to +-1 dB and +-10 degrees, branches 1 to 16 LSB apart,
// and the weaker branch with a negative cosine
// ----------------------------------------------------------------------------
class hds_phase_mismatch_test extends hds_sample_test;
  int unsigned negative_cosine;

  function new();
    super.new("phase_mismatch");
  endfunction

  // Counts the samples in which the weaker branch has a negative cosine,
  // |a1 - a2| < r < sqrt(|D|)
  function void count_negative(bit [31:0] word, bit [15:0] gain, bit [15:0] a1, bit [15:0] a2);
    int  i_value;
    int  q_value;
    int  saturated;
    longint energy;
    longint lower;
    longint diff;
    hds_model_gain(int'(word), int'(gain), i_value, q_value, saturated);
    energy = longint'(i_value) * i_value + longint'(q_value) * q_value;
    lower  = (longint'(a1) - longint'(a2)) * (longint'(a1) - longint'(a2));
    diff   = longint'(a1) * a1 - longint'(a2) * a2;
    if (diff < 0) diff = -diff;
    if (energy > lower && energy < diff) negative_cosine++;
  endfunction

  task run_setting(hds_bank_setting setting, int unsigned samples);
    bit [31:0] word;
    real       top = 1.08 * (real'(setting.amplitude1) + real'(setting.amplitude2));
    note($sformatf("bank %s", setting.image()));
    env.program_banks(setting.gain, setting.amplitude1, setting.amplitude2, setting.offset1, setting.offset2);
    for (int unsigned index = 0; index < samples; index++) begin
      // Half of the samples go to the low envelopes where the cosine turns
      word = index % 2 == 0 ? hds_stimulus::polar(0.0, top) :
             hds_stimulus::polar(0.0, 0.6 * top);
      count_negative(word, setting.gain, setting.amplitude1, setting.amplitude2);
      env.sample.push(word);
    end
    env.drain();
  endtask

  virtual task run();
    hds_bank_setting setting = new();
    start_enabled();

    // The review's case: 1 dB, unity gain, no offsets
    setting.gain = 16'h4000;
    setting.amplitude1 = 16'd16384;
    setting.amplitude2 = 16'd14602;
    setting.offset1 = '0;
    setting.offset2 = '0;
    run_setting(setting, 1500);

    // Random mismatch up to +-1 dB and +-10 degrees
    repeat (10) begin
      if ((setting.randomize() with { close_branches == 0; }) != 1) fail("bank randomize failed");
      run_setting(setting, 2000);
    end

    // Branches 1 to 16 LSB apart, both signs
    repeat (8) begin
      if ((setting.randomize() with {
            close_branches == 1;
            apart_lsb inside {[-16 : -1], [1 : 16]};
          }) != 1) begin
        fail("bank randomize failed");
      end
      run_setting(setting, 600);
    end
    for (int apart = 1; apart <= 16; apart += 5) begin
      setting.gain = 16'h4000;
      setting.amplitude1 = 16'd16384;
      setting.amplitude2 = 16'(16384 - apart);
      setting.offset1 = '0;
      setting.offset2 = '0;
      run_setting(setting, 300);
    end

    note($sformatf("%0d samples with a negative cosine on the weaker branch", negative_cosine));
    check(negative_cosine >= 500, "too few samples with a negative cosine on the weaker branch");
  endtask
endclass

// ----------------------------------------------------------------------------
// phase_small: |I| and |Q| up to 16 with branches 0 to 8 LSB apart
// ----------------------------------------------------------------------------
class hds_phase_small_test extends hds_sample_test;
  function new();
    super.new("phase_small");
  endfunction

  virtual task run();
    bit [31:0] words[$];
    start_enabled();
    for (int apart = 0; apart <= 8; apart++) begin
      env.program_banks(16'h4000, 16'd16384, 16'(16384 - apart), 16'h0, 16'h0);
      words.delete();
      for (int i = -16; i <= 16; i++) begin
        for (int q = -16; q <= 16; q++) words.push_back(hds_stimulus::pack(i, q));
      end
      words.shuffle();
      push_words(words);
      env.drain();
    end
  endtask
endclass

// ----------------------------------------------------------------------------
// phase_limits: the last 4,000 r^2 codes below S and above T
// ----------------------------------------------------------------------------
class hds_phase_limits_test extends hds_sample_test;
  function new();
    super.new("phase_limits");
  endfunction

  // One lattice point for every reachable code of [low, high), then more
  // points up to the limit
  task sweep(longint unsigned low, longint unsigned high, int unsigned extra);
    bit [31:0]       words[$];
    bit              seen[longint unsigned];
    bit [31:0]       others[$];
    longint unsigned energy;
    int              i_value;
    int              q_value;
    hds_stimulus::annulus(low, high, words);
    foreach (words[index]) begin
      i_value = int'($signed(words[index][15:0]));
      q_value = int'($signed(words[index][31:16]));
      energy  = longint'(i_value * i_value) + longint'(q_value * q_value);
      if (!seen.exists(energy)) begin
        seen[energy] = 1'b1;
        env.sample.push(words[index]);
        throttle();
      end else if (others.size() < extra) begin
        others.push_back(words[index]);
      end
    end
    note($sformatf("r^2 in [%0d, %0d): %0d codes reached, %0d more points", low, high,
                   seen.num(), others.size()));
    check(seen.num() > 300, "too few r^2 codes in the sweep");
    push_words(others);
    env.drain();
  endtask

  virtual task run();
    bit [15:0]       a1[4] = '{16'd16384, 16'd16384, 16'd15000, 16'd12000};
    bit [15:0]       a2[4] = '{16'd16384, 16'd14602, 16'd16000, 16'd12001};
    longint unsigned upper;
    longint unsigned lower;
    start_enabled();
    for (int index = 0; index < 4; index++) begin
      env.program_banks(16'h4000, a1[index], a2[index], 16'h0, 16'h0);
      upper = (longint'(a1[index]) + longint'(a2[index])) * (longint'(a1[index]) + longint'(a2[index]));
      lower = (longint'(a1[index]) - longint'(a2[index])) * (longint'(a1[index]) - longint'(a2[index]));
      note($sformatf("a1 %0d a2 %0d: S %0d T %0d", a1[index], a2[index], upper, lower));
      sweep(upper - 4000, upper, 3000);
      sweep(lower + 1, lower + 4001, 3000);
    end
  endtask
endclass

// ----------------------------------------------------------------------------
// recombination: OFDM 64-QAM with programmed branch mismatch
// ----------------------------------------------------------------------------
// Branch gain ratio and phase difference near the ends of +-1 dB and +-10
// degrees; the mismatch test covers the values between
class hds_plant_setting;
  rand int mismatch_centi_db;
  rand int phase1_centi_degrees;
  rand int skew_centi_degrees;
  int      phase2_centi_degrees;

  constraint c_plant {
    mismatch_centi_db inside {[-100 : -80], [80 : 100]};
    skew_centi_degrees inside {[-1000 : -800], [800 : 1000]};
    phase1_centi_degrees inside {[-18000 : 18000]};
  }

  function void post_randomize();
    phase2_centi_degrees = phase1_centi_degrees + skew_centi_degrees;
  endfunction
endclass

class hds_recombination_test extends hds_sample_test;
  function new();
    super.new("recombination");
  endfunction

  task read_case(string path, ref bit [31:0] words[$]);
    int        fd;
    string     line;
    bit [31:0] word;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot read the stimulus file %s", path));
      return;
    end
    while (!$feof(fd)) begin
      line = "";
      if ($fgets(line, fd) == 0) break;
      if (line.len() < 8 || line.substr(0, 1) == "//") continue;
      if ($sscanf(line, "%h", word) == 1) words.push_back(word);
    end
    $fclose(fd);
  endtask

  virtual task run();
    hds_plant_setting plant = new();
    bit [31:0]        words[$];
    string            cases;
    real              magnitude[2];
    real              angle[2];
    bit [15:0]        amplitude[2];
    bit [15:0]        offset[2];
    int               fd;

    if (!$value$plusargs("HDS_CASES=%s", cases)) cases = "dv/tests/cases";
    read_case({cases, "/ofdm_64qam_seed1.hex"}, words);
    note($sformatf("%0d beats of OFDM stimulus", words.size()));
    check(words.size() >= 4096, "the OFDM stimulus is too short");

    // Plant branch gains, mismatch split between the two branches
    if (plant.randomize() != 1) fail("plant randomize failed");
    magnitude[0] = 0.5 * $pow(10.0, real'(plant.mismatch_centi_db) / 4000.0);
    magnitude[1] = 0.5 * $pow(10.0, -real'(plant.mismatch_centi_db) / 4000.0);
    angle[0]     = real'(plant.phase1_centi_degrees) / 36000.0;
    angle[1]     = real'(plant.phase2_centi_degrees) / 36000.0;
    for (int branch = 0; branch < 2; branch++) begin
      amplitude[branch] = 16'(int'($floor(32768.0 * magnitude[branch] + 0.5)));
      offset[branch]    = 16'(int'($floor(-65536.0 * angle[branch] + 0.5)));
    end
    note($sformatf("plant: %.4f dB, %.2f and %.2f degrees; bank a1 %0d a2 %0d offsets %0d %0d",
                   real'(plant.mismatch_centi_db) / 100.0,
                   real'(plant.phase1_centi_degrees) / 100.0,
                   real'(plant.phase2_centi_degrees) / 100.0, amplitude[0], amplitude[1],
                   $signed(offset[0]), $signed(offset[1])));

    fd = $fopen({env.cfg.out_dir, "/plant.txt"}, "w");
    if (fd == 0) fail("cannot write plant.txt");
    else begin
      $fdisplay(fd, "%.12e %.12e %.12e %.12e", magnitude[0] * $cos(TwoPi * angle[0]),
                magnitude[0] * $sin(TwoPi * angle[0]), magnitude[1] * $cos(TwoPi * angle[1]),
                magnitude[1] * $sin(TwoPi * angle[1]));
      $fclose(fd);
    end

    start_enabled();
    env.program_banks(16'h4000, amplitude[0], amplitude[1], offset[0], offset[1]);

    // One contiguous stream of valid samples
    foreach (words[index]) begin
      env.sample.push(words[index]);
      throttle(1024);
    end
    env.drain();
    check(env.scoreboard.valid_checked == words.size(),
          $sformatf("%0d valid samples checked of %0d", env.scoreboard.valid_checked,
                    words.size()));
  endtask
endclass

// ----------------------------------------------------------------------------
// invariants: theta1 + theta2 = 2 theta, fixed latency, Cartesian amplitude
// ----------------------------------------------------------------------------
class hds_sum_probe extends hds_cycle_listener;
  int unsigned     checked;
  int unsigned     failed;
  real             worst;
  bit [31:0]       accepted_words[longint unsigned];
  hds_config       cfg;

  function new(hds_config cfg);
    this.cfg = cfg;
  endfunction

  // With matched branches and zero offsets the phase words sum to twice the
  // rounded theta, so the sum is even and its half is theta within rounding
  virtual function void observe(hds_cycle cycle);
    longint unsigned source_edge;
    int              i_value;
    int              q_value;
    int              saturated;
    int              sum;
    real             theta;
    real             error;
    if (!cycle.rst_n) begin
      accepted_words.delete();
      return;
    end
    if (cycle.accepted()) accepted_words[cycle.edge_index] = cycle.s_tdata;
    if (!cycle.out_valid) return;
    source_edge = cycle.edge_index - 1 - cfg.output_delay;
    if (!accepted_words.exists(source_edge)) return;
    hds_model_gain(int'(accepted_words[source_edge]), int'(ResetGain), i_value, q_value,
                   saturated);
    accepted_words.delete(source_edge);
    sum   = (int'(cycle.phase1) + int'(cycle.phase2)) % 65536;
    theta = (i_value == 0 && q_value == 0) ? 0.0 :
            $atan2(real'(q_value), real'(i_value)) / TwoPi * 65536.0;
    error = real'(sum) / 2.0 - theta;
    error = error - 32768.0 * $floor(error / 32768.0 + 0.5);
    if (error < 0.0) error = -error;
    if (error > worst) worst = error;
    checked++;
    if (sum % 2 != 0 || error > 1.0) begin
      failed++;
      hds_log::error($sformatf({"phase words 0x%04h + 0x%04h = 0x%04h are not twice theta ",
                                "%.3f (I %0d, Q %0d)"}, cycle.phase1, cycle.phase2, sum, theta,
                               i_value, q_value));
    end
  endfunction
endclass

class hds_invariants_test extends hds_sample_test;
  function new();
    super.new("invariants");
  endfunction

  virtual task run();
    hds_sum_probe sum_probe = new(env.cfg);
    env.monitor.add_listener(sum_probe);
    start_enabled();
    check_latency();
    for (int index = 0; index < 3000; index++) env.sample.push(hds_stimulus::polar(0.0, 33000.0));
    for (int index = 0; index < 200; index++) env.sample.push(hds_stimulus::pack(0, 0));
    env.drain();
    check_latency();
    note($sformatf("phase sum checked on %0d samples, worst half-sum error %.3f LSB",
                   sum_probe.checked, sum_probe.worst));
    check(sum_probe.checked >= 3000, "the phase sum was checked on too few samples");
  endtask
endclass

// ----------------------------------------------------------------------------
// corners: zero input, both limits exactly, full scale, diagonal, phase wrap
// ----------------------------------------------------------------------------
class hds_corners_test extends hds_sample_test;
  function new();
    super.new("corners");
  endfunction

  task push_set(bit [31:0] words[$]);
    foreach (words[index]) env.sample.push(words[index], index % 3 == 2 ? 1 : 0);
  endtask

  virtual task run();
    bit [31:0] zero[$];
    bit [31:0] limits[$];
    bit [31:0] full[$];
    bit [31:0] wrap[$];
    start_enabled();

    // Zero input, matched and mismatched
    repeat (20) begin
      zero.push_back(hds_stimulus::pack(0, 0));
      zero.push_back(hds_stimulus::polar(1000.0, 30000.0));
    end
    push_set(zero);
    env.drain();
    env.program_banks(16'h4000, 16'd16384, 16'd14602, 16'd1500, -16'sd900);
    push_set(zero);
    env.drain();
    // A sample that the gain takes to zero
    env.program_banks(16'h1000, 16'd16384, 16'd15000, 16'd0, 16'd0);
    push_set('{hds_stimulus::pack(1, 0), hds_stimulus::pack(0, -1), hds_stimulus::pack(1, 1),
               hds_stimulus::pack(-2, 1), hds_stimulus::pack(2000, 0)});
    env.drain();

    // Envelope exactly at a1 + a2 = 30000 and at |a1 - a2| = 2000
    env.program_banks(16'h4000, 16'd16000, 16'd14000, 16'd300, 16'd65000);
    limits = '{hds_stimulus::pack(30000, 0), hds_stimulus::pack(0, 30000),
               hds_stimulus::pack(-18000, 24000), hds_stimulus::pack(24000, -18000),
               hds_stimulus::pack(-30000, 0), hds_stimulus::pack(0, -30000),
               hds_stimulus::pack(29999, 0), hds_stimulus::pack(30001, 0),
               hds_stimulus::pack(2000, 0), hds_stimulus::pack(0, -2000),
               hds_stimulus::pack(1200, -1600), hds_stimulus::pack(-1600, 1200),
               hds_stimulus::pack(1999, 0), hds_stimulus::pack(2001, 0),
               hds_stimulus::pack(-2000, 0), hds_stimulus::pack(0, 2000)};
    push_set(limits);
    env.drain();
    // The same with the branches exchanged, D < 0
    env.program_banks(16'h4000, 16'd14000, 16'd16000, 16'd0, 16'd0);
    push_set(limits);
    env.drain();

    // Full scale and diagonal, reset bank and a gain above unity
    full = '{hds_stimulus::pack(32767, 32767), hds_stimulus::pack(-32767, 32767),
             hds_stimulus::pack(32767, -32767), hds_stimulus::pack(-32767, -32767),
             hds_stimulus::pack(-32768, -32768), hds_stimulus::pack(-32768, 32767),
             hds_stimulus::pack(32767, 0), hds_stimulus::pack(0, 32767),
             hds_stimulus::pack(-32768, 0), hds_stimulus::pack(0, -32768),
             hds_stimulus::pack(23170, 23170), hds_stimulus::pack(-23170, 23171)};
    env.program_banks(16'h4000, 16'h4000, 16'h4000, 16'h0, 16'h0);
    push_set(full);
    env.drain();
    env.program_banks(16'h7FFF, 16'h4000, 16'h3800, 16'h0, 16'h0);
    push_set(full);
    push_set('{hds_stimulus::pack(20000, 20000), hds_stimulus::pack(-16384, 16384),
               hds_stimulus::pack(16385, 0)});
    env.drain();

    // Phase wrapping across +-pi between samples
    env.program_banks(16'h4000, 16'h4000, 16'h3A00, 16'h0, 16'h0);
    for (int step = 0; step < 40; step++) begin
      wrap.push_back(hds_stimulus::pack(-20000, step % 2 == 0 ? step : -step));
      wrap.push_back(hds_stimulus::pack(-31000, step % 2 == 0 ? -1 : 1));
    end
    for (int step = -40; step <= 40; step++) begin
      wrap.push_back(hds_stimulus::pack(int'(-25000.0 * $cos(real'(step) / 400.0)),
                                        int'(25000.0 * $sin(real'(step) / 400.0))));
    end
    foreach (wrap[index]) env.sample.push(wrap[index]);
    env.drain();

    note($sformatf("cover: %s", env.coverage.summary()));
    check(env.coverage.hits_zero >= 40, "zero input not reached");
    check(env.coverage.hits_upper > 0 && env.coverage.hits_lower > 0, "limits not reached");
    check(env.coverage.hits_saturated > 0, "saturation not reached");
  endtask
endclass

// ----------------------------------------------------------------------------
// underflow: gaps of one cycle and long ones, at the start and in mid-stream,
// and the enable toggled in mid-stream
// ----------------------------------------------------------------------------
class hds_underflow_test extends hds_sample_test;
  function new();
    super.new("underflow");
  endfunction

  virtual task run();
    hds_stream_scenario scenario = new();
    start_enabled();

    // Gap at the start: no underflow before the first beat
    env.wait_cycles(30);
    env.apb.read_expect(RegStatus, 32'h0, 32'h1, "no underflow before the first beat");
    env.sample.push(hds_stimulus::polar(0.0, 30000.0), 5);
    for (int index = 0; index < 50; index++) env.sample.push(hds_stimulus::polar(0.0, 30000.0));
    env.wait_sample_idle();
    env.wait_cycles(3);
    env.apb.read_expect(RegStatus, 32'h1, 32'h1, "underflow after the stream stopped");
    env.apb.write(RegStatus, 32'h1);
    env.wait_cycles(2);

    // Gaps of one cycle and long gaps in mid-stream
    for (int index = 0; index < 400; index++) begin
      env.sample.push(hds_stimulus::polar(0.0, 32000.0),
                      index % 37 == 5 ? 1 : index % 101 == 50 ? 150 : index % 13 == 7 ? 3 : 0);
    end
    if ((scenario.randomize() with { beats == 1500; gap_percent >= 10; long_gap_percent >= 1; }) != 1) begin
      fail("scenario randomize failed");
    end
    push_stream(scenario, 0.0, 32767.0);

    // Enable dropped and raised in mid-stream, the beat on offer held
    for (int round = 0; round < 4; round++) begin
      env.wait_cycles(200 + 37 * round);
      env.set_enable(1'b0);
      env.wait_cycles(5 + 20 * round);
      env.apb.read_expect(RegCtrl, 32'h0, CtrlEnable, "disabled");
      env.set_enable(1'b1);
    end
    env.drain();
    env.set_enable(1'b0);
    env.wait_cycles(5);
    env.apb.write(RegStatus, 32'h1FF);
    env.wait_cycles(20);
    env.apb.read_expect(RegStatus, 32'h0, 32'h1, "no underflow while disabled");

    note($sformatf("cover: %s", env.coverage.summary()));
    check(env.coverage.hits_gap_one > 0, "no gap of one cycle");
    check(env.coverage.hits_gap_long > 0, "no long gap");
    check(env.coverage.hits_gap_start > 0, "no gap at the start");
  endtask
endclass

// ----------------------------------------------------------------------------
// start_gap: the scenario's start gap between the enable and the first beat,
// a gap of exactly one slot among them, and no underflow before the first beat
// ----------------------------------------------------------------------------
// Edges that sample tready high before the first accepted beat, measured at
// the ports after every rise of tready
class hds_start_probe extends hds_cycle_listener;
  bit              waiting;
  longint unsigned ready_edge;
  int unsigned     gaps[$];

  virtual function void observe(hds_cycle cycle);
    if (!cycle.rst_n || !cycle.s_tready) begin
      waiting    = 1'b1;
      ready_edge = 0;
      return;
    end
    if (!waiting) return;
    if (ready_edge == 0) ready_edge = cycle.edge_index;
    if (cycle.accepted()) begin
      gaps.push_back(32'(cycle.edge_index - ready_edge));
      waiting = 1'b0;
    end
  endfunction
endclass

class hds_start_gap_test extends hds_sample_test;
  hds_start_probe start_probe;

  function new();
    super.new("start_gap");
  endfunction

  // The enable write lands at edge w, and edge w + 1 is the first to sample
  // tready high. The driver takes its next queue front one nanosecond after
  // every edge, so a stream queued between the drive points of edges w - 1
  // and w offers its first beat for edge w + 1 + start_gap.
  task enable_with_stream(hds_stream_scenario scenario);
    longint unsigned enable_edge = env.drive_edge() + 3;
    fork
      env.apb.write_at(enable_edge, RegCtrl, CtrlEnable);
      begin
        env.wait_until_edge(enable_edge);
        @(negedge env.sys.clk);
        push_stream(scenario, 0.0, 32000.0);
      end
    join
    check(env.apb.last_done_edge == enable_edge,
          $sformatf("enable write completed at edge %0d, not at edge %0d",
                    env.apb.last_done_edge, enable_edge));
  endtask

  task run_round(hds_stream_scenario scenario, bit quiet_stream);
    int unsigned measured = start_probe.gaps.size();
    note($sformatf("stream of %0d beats, start gap %0d, gaps %0d %%, long gaps %0d %%",
                   scenario.beats, scenario.start_gap, scenario.gap_percent,
                   scenario.long_gap_percent));
    env.wait_sample_idle();
    enable_with_stream(scenario);

    // Inside a stream without gaps no cycle so far was an underflow
    if (quiet_stream) begin
      env.wait_cycles(scenario.start_gap + 20);
      env.apb.read_expect(RegStatus, 32'h0, 32'h1 << StUnderflow,
                          "no underflow from the start gap");
    end
    env.drain();
    if (start_probe.gaps.size() != measured + 1) begin
      fail($sformatf("%0d first beats after the enable, expected one",
                     start_probe.gaps.size() - measured));
    end else begin
      check(start_probe.gaps[$] == scenario.start_gap,
            $sformatf("first beat %0d slots after the enable, the scenario's start gap is %0d",
                      start_probe.gaps[$], scenario.start_gap));
    end

    env.set_enable(1'b0);
    env.wait_cycles(2);
    env.apb.write(RegStatus, 32'h1 << StUnderflow);
  endtask

  virtual task run();
    hds_stream_scenario scenario = new();
    int unsigned        fixed_gaps[5] = '{1, 0, 2, 1, 6};
    int unsigned        wanted;
    start_probe = new();
    env.monitor.add_listener(start_probe);
    env.reset();
    env.wait_cycles(2);

    // Chosen start gaps, no gaps after the first beat
    foreach (fixed_gaps[index]) begin
      wanted = fixed_gaps[index];
      if ((scenario.randomize() with {
            start_gap == wanted;
            beats inside {[500 : 600]};
            gap_percent == 0;
            long_gap_percent == 0;
          }) != 1) begin
        fail("scenario randomize failed");
      end
      run_round(scenario, 1'b1);
    end

    // Random scenarios
    repeat (3) begin
      if ((scenario.randomize() with { beats inside {[500 : 600]}; }) != 1) begin
        fail("scenario randomize failed");
      end
      run_round(scenario, 1'b0);
    end

    check(start_probe.gaps.size() == 8,
          $sformatf("%0d streams started, expected 8", start_probe.gaps.size()));
    check(env.coverage.hits_gap_start_one >= 2, "no gap of one slot before the first beat");
  endtask
endclass
