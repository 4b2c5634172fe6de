// ============================================================================
// hds_cfr_peak_tests.svh : peak test, cancellation and CPG allocation tests
// ============================================================================

// ----------------------------------------------------------------------------
// Shared steps: beats tagged with what the test expects of them
// ----------------------------------------------------------------------------
class hds_cfr_peak_test extends hds_cfr_test;
  hds_cfr_output_log outputs;
  bit [31:0]         sent[$];
  int                role[$];
  bit [15:0]         role_threshold[$];
  bit [31:0]         role_word[$];

  localparam int RoleBackground = 0;  // checked by the scoreboard alone
  localparam int RolePeak       = 1;  // isolated peak, magnitude within 2.5 LSB of T
  localparam int RoleUnchanged  = 2;  // leaves exactly as it entered
  localparam int RoleExact      = 3;  // leaves as the word given

  function new(string name);
    super.new(name);
  endfunction

  function void attach_log();
    outputs = new();
    env.scoreboard.add_output_listener(outputs);
  endfunction

  task send(bit [31:0] word, int kind = RoleBackground, bit [15:0] threshold = 16'h0,
            int unsigned gap = 0, bit [31:0] expected = '0);
    env.source.push(word, gap);
    sent.push_back(word);
    role.push_back(kind);
    role_threshold.push_back(threshold);
    role_word.push_back(expected);
    if (sent.size() % 256 == 0) env.throttle(512);
  endtask

  task send_background(int unsigned count, real level);
    repeat (count) send(hds_cfr_stimulus::polar(0.0, level));
  endtask

  // Checks the roles against the presented beats, in order
  function void check_roles(string what);
    int  peaks = 0;
    int  bad = 0;
    real value;
    check(outputs.beats.size() == sent.size(),
          $sformatf("%s: %0d beats left, %0d sent", what, outputs.beats.size(), sent.size()));
    foreach (role[index]) begin
      if (index >= outputs.beats.size()) break;
      if (role[index] == RolePeak) begin
        peaks++;
        value = hds_cfr_stimulus::magnitude(outputs.beats[index].seen);
        if (!(value > real'(role_threshold[index]) - IsolatedBoundLsb &&
              value < real'(role_threshold[index]) + IsolatedBoundLsb)) begin
          bad++;
          fail($sformatf("%s: isolated peak (%0d, %0d) left as (%0d, %0d), magnitude %.3f, T %0d",
                         what, word_i(sent[index]), word_q(sent[index]),
                         word_i(outputs.beats[index].seen),
                         word_q(outputs.beats[index].seen), value, role_threshold[index]));
        end
      end else if (role[index] == RoleExact && outputs.beats[index].seen != role_word[index]) begin
        bad++;
        fail($sformatf("%s: beat %0d (%0d, %0d) left as (%0d, %0d), expected (%0d, %0d)", what,
                       index, word_i(sent[index]), word_q(sent[index]),
                       word_i(outputs.beats[index].seen),
                       word_q(outputs.beats[index].seen),
                       word_i(role_word[index]), word_q(role_word[index])));
      end else if (role[index] == RoleUnchanged && outputs.beats[index].seen != sent[index]) begin
        bad++;
        fail($sformatf("%s: beat %0d (%0d, %0d) changed to (%0d, %0d)", what, index,
                       word_i(sent[index]), word_q(sent[index]),
                       word_i(outputs.beats[index].seen),
                       word_q(outputs.beats[index].seen)));
      end
    end
    note($sformatf("%s: %0d isolated peaks checked, %0d faults", what, peaks, bad));
  endfunction

  function void clear_roles();
    sent.delete();
    role.delete();
    role_threshold.delete();
    role_word.delete();
    outputs.clear();
  endfunction

  // Stage counters against independent expectations
  task expect_counts(int stage, int unsigned peaks, int unsigned skips, string what);
    bit [31:0] value;
    env.apb.read(stage_count_addr(stage), value);
    check(value[15:0] == 16'(peaks) && value[31:16] == 16'(skips),
          $sformatf("%s: stage %0d PEAKS %0d SKIPS %0d, expected %0d and %0d", what, stage + 1,
                    value[15:0], value[31:16], peaks, skips));
  endtask
endclass

// ----------------------------------------------------------------------------
// isolated_peak: an isolated peak leaves with magnitude within 2.5 LSB of T
// ----------------------------------------------------------------------------
class hds_cfr_isolated_peak_test extends hds_cfr_peak_test;
  function new();
    super.new("isolated_peak");
  endfunction

  virtual task run();
    hds_cfr_setting setting;
    bit [15:0]      threshold;
    real            level;
    int unsigned    peaks = 0;
    int unsigned    spacing = 2 * env.cfg.half_length + 4;

    attach_log();
    start_enabled();
    load_pulse_file();
    for (int round = 0; round < 8; round++) begin
      threshold = 16'($urandom_range(1500, 24000));
      setting   = cascade(threshold, 1);
      env.program_bank(setting, 1'b1);
      clear_roles();
      send_background(spacing / 2, 0.2 * real'(threshold));
      repeat (12) begin
        level = real'(threshold) * (1.0 + 0.7 * hds_cfr_stimulus::uniform()) + 3.0;
        if (level > 46000.0) level = 46000.0;
        send(hds_cfr_stimulus::polar(level, level), RolePeak, threshold);
        send_background(spacing, 0.2 * real'(threshold));
        peaks++;
      end
      env.drain();
      check_roles($sformatf("T %0d", threshold));
      expect_counts(0, peaks, 0, $sformatf("T %0d", threshold));
    end
  endtask
endclass

// ----------------------------------------------------------------------------
// full_scale_peak: +-32767 on both rails, and -32768, as peaks
// ----------------------------------------------------------------------------
class hds_cfr_full_scale_peak_test extends hds_cfr_peak_test;
  int zero_k[$];

  function new();
    super.new("full_scale_peak");
  endfunction

  function void zero_taps(bit [15:0] threshold);
    zero_k.delete();
    for (int k = 1; k <= int'(env.cfg.half_length); k++) if (pulse[k] == 16'h0) zero_k.push_back(k);
    check(zero_k.size() > 0, "the test pulse has no zero tap");
  endfunction

  // A peak with -32768 on one rail at a zero of the pulse after it, and at
  // M + 4 slots, beyond its reach
  task send_near_peak(bit [31:0] peak, bit [15:0] threshold);
    int          k = zero_k[$urandom_range(0, zero_k.size() - 1)];
    int unsigned spacing = 2 * env.cfg.half_length + 4;
    bit [31:0]   word;
    bit          rail_q = $urandom_range(0, 1);
    send(peak, RolePeak, threshold);
    for (int slot = 1; slot <= int'(env.cfg.half_length) + 4; slot++) begin
      if (slot == k || slot == int'(env.cfg.half_length) + 4) begin
        word = rail_q ? hds_cfr_stimulus::pack($urandom_range(0, 200) - 100, -32768) :
                        hds_cfr_stimulus::pack(-32768, $urandom_range(0, 200) - 100);
        if (slot == k) begin
          send(word, RoleExact, 16'h0, 0,
               rail_q ? {16'h8001, word[15:0]} : {word[31:16], 16'h8001});
        end else begin
          send(word, RoleUnchanged);
        end
      end else begin
        send(hds_cfr_stimulus::polar(0.0, 200.0));
      end
    end
    send_background(spacing, 200.0);
  endtask

  virtual task run();
    bit [31:0]   corners[$];
    bit [15:0]   threshold;
    int unsigned peaks = 0;
    int unsigned spacing = 2 * env.cfg.half_length + 4;

    corners = '{32'h7FFF_7FFF, 32'h8001_8001, 32'h7FFF_8001, 32'h8001_7FFF, 32'h8000_8000,
                32'h7FFF_8000, 32'h8000_7FFF, 32'h0000_8000, 32'h8000_0000, 32'h7FFF_0000};
    attach_log();
    start_enabled();
    load_pulse_file();
    for (int round = 0; round < 3; round++) begin
      threshold = round == 0 ? 16'd2000 : round == 1 ? 16'd16000 : 16'd30000;
      env.program_bank(cascade(threshold, 1), 1'b1);
      clear_roles();
      send_background(spacing / 2, 200.0);
      foreach (corners[index]) begin
        send(corners[index], RolePeak, threshold);
        send_background(spacing, 200.0);
        peaks++;
      end
      env.drain();
      check_roles($sformatf("full scale, T %0d", threshold));
      expect_counts(0, peaks, 0, $sformatf("full scale, T %0d", threshold));
    end

    // A tap of value zero still limits: -32768 at a zero of the pulse leaves
    // as -32767, and one beyond the pulse leaves unchanged
    zero_taps(threshold);
    env.program_bank(cascade(16'd33000, 1), 1'b1);
    clear_roles();
    clear_status();
    send_background(spacing / 2, 200.0);
    foreach (corners[index]) begin
      if (hds_cfr_stimulus::magnitude(corners[index]) < 33100.0) continue;
      send_near_peak(corners[index], 16'd33000);
    end
    env.drain();
    check_roles("-32768 at a zero of the pulse");
    env.apb.read_expect(RegStatus, 32'h2, 32'h2, "SATURATED from a tap of value zero");

    // Both stages on: the second at T + 3 spends nothing on the cut peaks
    if (env.cfg.stages > 1) begin
      env.program_bank(cascade(16'd16000), 1'b1);
      clear_roles();
      send_background(spacing / 2, 200.0);
      foreach (corners[index]) begin
        send(corners[index]);
        send_background(spacing, 200.0);
      end
      env.drain();
    end
  endtask
endclass

// ----------------------------------------------------------------------------
// zero_sample: zero samples at threshold 0 are never peaks and stay zero
// ----------------------------------------------------------------------------
class hds_cfr_zero_sample_test extends hds_cfr_peak_test;
  function new();
    super.new("zero_sample");
  endfunction

  virtual task run();
    int unsigned spacing = 2 * env.cfg.half_length + 4;
    int unsigned peaks = 0;

    attach_log();
    start_enabled();
    load_pulse_file();
    env.program_bank(cascade(16'd0, 1), 1'b1);

    // Zeros alone: no peak, zero out
    repeat (300) send(32'h0, RoleUnchanged);
    env.drain();
    expect_counts(0, 0, 0, "zeros alone");

    // One small sample among zeros is a peak at T = 0 and leaves within 2.5 LSB of 0
    repeat (6) begin
      send(hds_cfr_stimulus::pack($urandom_range(1, 3), $urandom_range(0, 3)), RolePeak, 16'd0);
      repeat (spacing) send(32'h0);
      peaks++;
    end
    repeat (40) send(32'h0, RoleUnchanged);
    repeat (env.cfg.half_length + 2) send(32'h0);

    // Zeros beside a larger sample: one peak, the zeros are not
    repeat (8) begin
      send(32'h0);
      send(hds_cfr_stimulus::polar(100.0, 30000.0), RolePeak, 16'd0);
      repeat (spacing) send(32'h0);
      peaks++;
    end
    env.drain();
    check_roles("zeros");
    expect_counts(0, peaks, 0, "zeros and single samples");
  endtask
endclass

// ----------------------------------------------------------------------------
// thresholds_ends: 0 (every local maximum), 65,535 and 46,341 (never)
// ----------------------------------------------------------------------------
class hds_cfr_thresholds_ends_test extends hds_cfr_peak_test;
  function new();
    super.new("thresholds_ends");
  endfunction

  function bit [31:0] draw();
    if ($urandom_range(0, 3) == 0) return {$urandom_range(0, 1) ? 16'h7FFF : 16'h8000,
                                           $urandom_range(0, 1) ? 16'h7FFF : 16'h8000};
    return $urandom();
  endfunction

  virtual task run();
    bit [31:0] value;

    attach_log();
    start_enabled();
    load_pulse_file();

    // Thresholds that no magnitude reaches: nothing changes
    for (int round = 0; round < 2; round++) begin
      env.program_bank(cascade(round == 0 ? 16'hFFFF : 16'd46341), 1'b1);
      clear_roles();
      repeat (1500) send(draw(), RoleUnchanged);
      env.drain();
      check_roles(round == 0 ? "T 65535" : "T 46341");
      for (int stage = 0; stage < int'(env.cfg.stages); stage++) begin
        expect_counts(stage, 0, 0, "T high");
      end
    end

    // Threshold 0: every local maximum is a peak, the CPGs run out
    env.program_bank(cascade(16'd0), 1'b1);
    clear_roles();
    repeat (1500) send(hds_cfr_stimulus::gaussian(6000.0));
    env.drain();
    env.apb.read(stage_count_addr(0), value);
    note($sformatf("T 0: stage 1 PEAKS %0d SKIPS %0d", value[15:0], value[31:16]));
    check(value[15:0] > 300 && value[31:16] > 0, "threshold 0 found few peaks or skipped none");

    // Threshold 0 on the second stage only
    if (env.cfg.stages > 1) begin
      hds_cfr_setting setting = cascade(16'hFFFF);
      setting.threshold[1] = 16'd0;
      env.program_bank(setting, 1'b1);
      repeat (1000) send(hds_cfr_stimulus::gaussian(6000.0));
      env.drain();
    end
  endtask
endclass

// ----------------------------------------------------------------------------
// plateau: equal magnitudes, the last slot of the plateau is the peak
// ----------------------------------------------------------------------------
class hds_cfr_plateau_test extends hds_cfr_peak_test;
  function new();
    super.new("plateau");
  endfunction

  virtual task run();
    bit [15:0]   threshold;
    bit [31:0]   word;
    bit [31:0]   flipped;
    int unsigned length;
    int unsigned peaks = 0;
    int unsigned spacing = 2 * env.cfg.half_length + 4;
    real         level;

    attach_log();
    start_enabled();
    load_pulse_file();
    threshold = 16'($urandom_range(3000, 12000));
    env.program_bank(cascade(threshold, 1), 1'b1);
    send_background(spacing, 0.1 * real'(threshold));

    // Plateaus of equal samples, and of samples negated (same magnitude)
    repeat (10) begin
      length  = $urandom_range(2, 6);
      level   = real'(threshold) * (1.05 + 0.3 * hds_cfr_stimulus::uniform());
      word    = hds_cfr_stimulus::polar(level, level);
      flipped = hds_cfr_stimulus::pack(-int'(word_i(word)), -int'(word_q(word)));
      for (int index = 0; index < int'(length); index++) begin
        send(index % 2 == 0 || word[15:0] == 16'h0 ? word : flipped,
             index == int'(length) - 1 ? RolePeak : RoleBackground, threshold);
      end
      peaks++;
      send_background(spacing, 0.1 * real'(threshold));
    end

    // A plateau after a higher sample: two peaks, the high one and the plateau's last
    repeat (4) begin
      level = real'(threshold) * 1.2;
      word  = hds_cfr_stimulus::polar(level, level);
      send(hds_cfr_stimulus::polar(1.6 * real'(threshold), 1.6 * real'(threshold)));
      repeat (3) send(word);
      peaks += 2;
      send_background(spacing, 0.1 * real'(threshold));
    end

    // A plateau followed by a higher sample: only the higher one
    repeat (4) begin
      level = real'(threshold) * 1.2;
      word  = hds_cfr_stimulus::polar(level, level);
      repeat (3) send(word);
      send(hds_cfr_stimulus::polar(1.6 * real'(threshold), 1.6 * real'(threshold)));
      peaks++;
      send_background(spacing, 0.1 * real'(threshold));
    end
    env.drain();
    check_roles("plateaus");
    expect_counts(0, peaks, 0, "plateaus");
  endtask
endclass

// ----------------------------------------------------------------------------
// cpg_exhaust: peaks two samples apart until every CPG is busy
// ----------------------------------------------------------------------------
class hds_cfr_cpg_exhaust_test extends hds_cfr_peak_test;
  int unsigned expected_peaks;
  int unsigned expected_skips;

  function new();
    super.new("cpg_exhaust");
  endfunction

  // Allocation of the specification over peak slot numbers
  function int unsigned skips_of(ref int slots[$]);
    int          free_from[];
    int unsigned skips = 0;
    bit          taken;
    free_from = new[env.cfg.cpgs];
    foreach (free_from[index]) free_from[index] = -1000000;
    foreach (slots[index]) begin
      taken = 1'b0;
      foreach (free_from[cpg]) begin
        if (slots[index] >= free_from[cpg]) begin
          free_from[cpg] = slots[index] + 2 * int'(env.cfg.half_length) + 1;
          taken = 1'b1;
          break;
        end
      end
      if (!taken) skips++;
    end
    return skips;
  endfunction

  // Peaks at the given slot offsets, small beats between, a quiet run after
  task send_peaks(ref int slots[$], input bit [15:0] threshold);
    int last = slots[slots.size() - 1];
    int next = 0;
    for (int slot = 0; slot <= last; slot++) begin
      if (next < slots.size() && slots[next] == slot) begin
        send(hds_cfr_stimulus::polar(4.0 * real'(threshold), 4.0 * real'(threshold)));
        next++;
      end else begin
        send(hds_cfr_stimulus::polar(0.0, 0.1 * real'(threshold)));
      end
    end
    send_background(3 * env.cfg.half_length, 0.1 * real'(threshold));
    expected_peaks += slots.size();
    expected_skips += skips_of(slots);
  endtask

  virtual task run();
    bit [15:0] threshold = 16'd1000;
    int        slots[$];
    bit [31:0] value;
    int        period = 2 * int'(env.cfg.half_length) + 1;

    attach_log();
    start_enabled();
    load_pulse_file();
    env.program_bank(cascade(threshold, 1), 1'b1);
    send_background(80, 100.0);

    // Two apart, well past the pool
    slots.delete();
    for (int index = 0; index < 4 * int'(env.cfg.cpgs) + 40; index++) slots.push_back(2 * index);
    send_peaks(slots, threshold);
    env.drain();
    expect_counts(0, expected_peaks, expected_skips, "peaks two apart");
    note($sformatf("peaks two apart: %0d peaks, %0d skipped", expected_peaks, expected_skips));
    env.apb.read_expect(RegStatus, 32'h4, 32'h4, "SKIPPED after the pool ran out");
    check(expected_skips > 0, "the pattern did not exhaust the pool");

    // Pool full, then a peak in the slot in which CPG 0 frees: taken
    clear_status();
    slots.delete();
    for (int index = 0; index < int'(env.cfg.cpgs); index++) slots.push_back(2 * index);
    slots.push_back(period);
    send_peaks(slots, threshold);
    env.drain();
    expect_counts(0, expected_peaks, expected_skips, "peak where a CPG frees");
    env.apb.read_expect(RegStatus, 32'h0, 32'h4, "no SKIPPED for the peak where a CPG frees");

    // Pool full, then a peak one slot before CPG 0 frees: skipped
    slots.delete();
    for (int index = 0; index < int'(env.cfg.cpgs); index++) slots.push_back(2 * index);
    slots.push_back(period - 1);
    send_peaks(slots, threshold);
    env.drain();
    expect_counts(0, expected_peaks, expected_skips, "peak one slot before a CPG frees");
    env.apb.read_expect(RegStatus, 32'h4, 32'h4, "SKIPPED for the peak before a CPG frees");

    // Random spacing from two to eight slots
    slots.delete();
    slots.push_back(0);
    repeat (200) slots.push_back(slots[slots.size() - 1] + $urandom_range(2, 8));
    send_peaks(slots, threshold);
    env.drain();
    expect_counts(0, expected_peaks, expected_skips, "random spacing");
    env.apb.read(stage_count_addr(0), value);
    note($sformatf("in all %0d peaks, %0d skipped", value[15:0], value[31:16]));

    // Peaks two apart until both counters have passed 2^16
    slots.delete();
    for (int index = 0; index < 90000; index++) slots.push_back(2 * index);
    send_peaks(slots, threshold);
    env.drain();
    expect_counts(0, expected_peaks, expected_skips, "counters past 2^16");
    check(expected_peaks > 65536 && expected_skips > 65536,
          $sformatf("%0d peaks and %0d skips do not wrap the counters", expected_peaks,
                    expected_skips));
  endtask
endclass

// ----------------------------------------------------------------------------
// peak_gap: a peak beside a gap, and gaps inside a pulse
// ----------------------------------------------------------------------------
class hds_cfr_peak_gap_test extends hds_cfr_peak_test;
  function new();
    super.new("peak_gap");
  endfunction

  virtual task run();
    bit [15:0]   threshold;
    int unsigned spacing = 2 * env.cfg.half_length + 4;
    int unsigned peaks = 0;
    real         high;

    attach_log();
    start_enabled();
    load_pulse_file();
    threshold = 16'($urandom_range(2000, 10000));
    env.program_bank(cascade(threshold, 1), 1'b1);
    high = 1.5 * real'(threshold);
    send_background(spacing, 0.1 * real'(threshold));

    // A gap after the sample: the sample is a peak although a higher one follows
    repeat (5) begin
      send(hds_cfr_stimulus::polar(high, high));
      send(hds_cfr_stimulus::polar(1.3 * high, 1.3 * high), RoleBackground, 16'h0,
           $urandom_range(1, 3));
      peaks += 2;
      send_background(spacing, 0.1 * real'(threshold));
    end

    // A gap before the sample: the higher sample beyond the gap does not count
    repeat (5) begin
      send(hds_cfr_stimulus::polar(1.3 * high, 1.3 * high));
      send(hds_cfr_stimulus::polar(high, high), RoleBackground, 16'h0, 1);
      peaks += 2;
      send_background(spacing, 0.1 * real'(threshold));
    end

    // Gaps inside the pulse of an isolated peak, on both sides
    repeat (5) begin
      send(hds_cfr_stimulus::polar(0.0, 0.1 * real'(threshold)));
      send(hds_cfr_stimulus::polar(0.0, 0.1 * real'(threshold)), RoleBackground, 16'h0, 2);
      send(hds_cfr_stimulus::polar(high, high), RolePeak, threshold);
      send(hds_cfr_stimulus::polar(0.0, 0.1 * real'(threshold)), RoleBackground, 16'h0,
           $urandom_range(1, 5));
      send(hds_cfr_stimulus::polar(0.0, 0.1 * real'(threshold)), RoleBackground, 16'h0,
           $urandom_range(1, 20));
      peaks++;
      send_background(spacing, 0.1 * real'(threshold));
    end
    env.drain();
    check_roles("peaks beside gaps");
    expect_counts(0, peaks, 0, "peaks beside gaps");

    // Random gaps through a stream with many peaks, both stages
    env.program_bank(cascade(threshold), 1'b1);
    repeat (2000) begin
      send(hds_cfr_stimulus::gaussian(0.6 * real'(threshold)), RoleBackground, 16'h0,
           $urandom_range(0, 3) == 0 ? $urandom_range(1, 4) : 0);
    end
    env.drain();
  endtask
endclass
