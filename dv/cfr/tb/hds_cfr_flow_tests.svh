// ============================================================================
// hds_cfr_flow_tests.svh : waveform, flow control, enable and swap tests
// ============================================================================

// ----------------------------------------------------------------------------
// accuracy: output against the double-precision model on the OFDM waveform
// ----------------------------------------------------------------------------
class hds_cfr_accuracy_test extends hds_cfr_test;
  rand int threshold_tenth_db;

  constraint c_threshold { threshold_tenth_db inside {[20 : 70]}; }

  function new();
    super.new("accuracy");
  endfunction

  virtual task run();
    int unsigned first;
    int unsigned beats = 8000;
    bit [15:0]   threshold;

    start_enabled();
    load_pulse_file();
    load_waveform();
    for (int segment = 0; segment < 3; segment++) begin
      if (this.randomize() != 1) fail("threshold randomize failed");
      threshold = hds_cfr_stimulus::threshold_db(waveform_rms, real'(threshold_tenth_db) / 10.0);
      first     = $urandom_range(0, waveform.size() > beats ? waveform.size() - beats : 0);
      note($sformatf({"segment %0d: beats %0d to %0d, T %0d (%.1f dB above the RMS), ",
                      "later stages +3"},
                     segment, first, first + beats - 1, threshold,
                     real'(threshold_tenth_db) / 10.0));
      env.program_bank(cascade(threshold));
      push_words(waveform, first, beats, segment == 1 ? 20 : 0);
      env.drain();
    end
    note($sformatf("double model: I max %.3f rms %.3f, Q max %.3f rms %.3f LSB over %0d beats",
                   env.scoreboard.real_max[0], env.scoreboard.rms(0), env.scoreboard.real_max[1],
                   env.scoreboard.rms(1), env.scoreboard.real_count));
    check(env.scoreboard.real_count >= 3 * beats, "too few beats compared with the double model");
  endtask
endclass

// ----------------------------------------------------------------------------
// Whole waveform at a threshold above its RMS, back to back
// ----------------------------------------------------------------------------
class hds_cfr_waveform_test extends hds_cfr_test;
  real threshold_db;

  function new(string name, real threshold_db);
    super.new(name);
    this.threshold_db = threshold_db;
  endfunction

  virtual function int unsigned watchdog_cycles();
    return 400_000;
  endfunction

  virtual function bit applies(hds_cfr_config cfg);
    return cfg.build_name() == "default";
  endfunction

  task run_waveform(output bit [15:0] threshold);
    hds_cfr_waveform_source source = new();
    hds_cfr_flow_probe      probe = new();
    real                    started = $realtime;

    start_enabled();
    load_pulse_file();
    load_waveform();
    threshold = hds_cfr_stimulus::threshold_db(waveform_rms, threshold_db);
    note($sformatf("T %0d LSB (%.1f dB above %.1f LSB RMS), later stages T + 3", threshold,
                   threshold_db, waveform_rms));
    env.program_bank(cascade(threshold), 1'b1);
    env.monitor.add_listener(probe);
    probe.clear();
    source.words      = waveform;
    source.running    = 1'b1;
    env.source.source = source;
    while (!source.done()) env.wait_cycles(1000);
    env.drain();
    env.source.source = null;
    check(probe.accepted == waveform.size() && probe.stalls == 0,
          $sformatf("%0d of %0d beats accepted, %0d stalls", probe.accepted, waveform.size(),
                    probe.stalls));
    check(env.scoreboard.beats_out == waveform.size(),
          $sformatf("%0d beats presented", env.scoreboard.beats_out));
  endtask
endclass

class hds_cfr_targets_7db_test extends hds_cfr_waveform_test;
  function new();
    super.new("targets_7db", 7.0);
  endfunction

  virtual task run();
    bit [15:0] threshold;
    bit [31:0] values[$];
    run_waveform(threshold);
    read_counters(values);
    report_counters(values);
  endtask
endclass

class hds_cfr_skips_5db_test extends hds_cfr_waveform_test;
  function new();
    super.new("skips_5db", 5.0);
  endfunction

  virtual task run();
    bit [15:0] threshold;
    bit [31:0] values[$];
    run_waveform(threshold);
    read_counters(values);
    report_counters(values);
    for (int stage = 0; stage < int'(env.cfg.stages); stage++) begin
      check(values[2 + stage][15:0] == 16'(hds_cfr_model_peaks(stage)),
            $sformatf("stage %0d PEAKS %0d, the bit-exact model counted %0d", stage + 1,
                      values[2 + stage][15:0], hds_cfr_model_peaks(stage)));
      check(values[2 + stage][31:16] == 16'h0,
            $sformatf("stage %0d SKIPS %0d at 5 dB", stage + 1, values[2 + stage][31:16]));
      check(hds_cfr_model_skips(stage) == 0,
            $sformatf("bit-exact model: stage %0d skipped %0d peaks at 5 dB", stage + 1,
                      hds_cfr_model_skips(stage)));
      check(env.scoreboard.skips_total[stage] == 0,
            $sformatf("stage %0d: %0d skips predicted", stage + 1,
                      env.scoreboard.skips_total[stage]));
    end
    check(values[2][15:0] > 0, "no peak at 5 dB");
    check(values[0][StSkipped] == 1'b0, "SKIPPED set at 5 dB");
  endtask
endclass

// ----------------------------------------------------------------------------
// tready_low_one and tready_low_many: the output hold register, OVERFLOW and
// its count
// ----------------------------------------------------------------------------
class hds_cfr_tready_test extends hds_cfr_test;
  bit many;

  function new(string name, bit many);
    super.new(name);
    this.many = many;
  endfunction

  virtual task run();
    hds_cfr_random_source traffic = new(3000.0);
    int unsigned          expected = 0;
    int unsigned          length;
    longint unsigned      first;
    bit [31:0]            value;

    start_enabled();
    load_pulse_file();
    env.program_bank(cascade(hds_cfr_stimulus::threshold_db(3000.0, 5.0)), 1'b1);

    // Back to back: every cycle with ready low drops the slot that arrives
    env.source.source = traffic;
    traffic.running   = 1'b1;
    env.wait_cycles(32'(env.cfg.latency) + 8);
    repeat (many ? 12 : 30) begin
      length = many ? $urandom_range(2, 300) : 1;
      first  = env.drive_edge() + $urandom_range(4, 60);
      env.sink.low_window(first, length);
      expected += length;
      env.wait_until_edge(first + length + 2);
    end
    // The count wraps at 2^16
    if (many) begin
      first = env.drive_edge() + 4;
      env.sink.low_window(first, 66000);
      expected += 66000;
      env.wait_until_edge(first + 66002);
    end
    traffic.running = 1'b0;
    env.drain();
    env.apb.read(RegOverflowCount, value);
    check(value == (expected & 32'hFFFF),
          $sformatf("OVERFLOW_COUNT %0d, expected %0d modulo 2^16", value, expected));
    env.apb.read_expect(RegStatus, 32'h8, 32'h8, "OVERFLOW");
    check(env.scoreboard.drops == expected,
          $sformatf("%0d drops predicted, %0d ready-low cycles", env.scoreboard.drops, expected));

    // Ready low with the register empty: nothing is lost
    clear_status();
    repeat (5) begin
      env.sink.low_window(env.drive_edge() + 2, many ? 40 : 1);
      env.wait_cycles(many ? 44 : 4);
    end
    env.apb.read_expect(RegOverflowCount, expected & 32'hFFFF, '1, "no drop while empty");
    env.apb.read_expect(RegStatus, 32'h0, 32'h8, "no OVERFLOW while empty");

    // Gaps, and ready low in random windows: the scoreboard predicts the drops
    traffic.gap_permille       = 150;
    traffic.burst_gap_permille = 5;
    traffic.running            = 1'b1;
    env.sink.random_windows(many ? 10 : 60, many ? 80 : 1);
    env.wait_cycles(6000);
    env.sink.stop_random();
    traffic.running = 1'b0;
    env.drain();
    env.apb.read(RegOverflowCount, value);
    note($sformatf("OVERFLOW_COUNT %0d after random windows", value));
    check(value != (expected & 32'hFFFF), "random ready windows dropped nothing");
  endtask
endclass

// ----------------------------------------------------------------------------
// enable_epoch: the enable cleared and set in mid-traffic, with a peak at the
// end of the first burst
// ----------------------------------------------------------------------------
class hds_cfr_enable_epoch_test extends hds_cfr_peak_test;
  hds_cfr_schedule_source schedule;
  hds_cfr_input_log       inputs;

  function new();
    super.new("enable_epoch");
  endfunction

  function void expect_beat(bit [31:0] word, int kind, bit [15:0] threshold = 16'h0);
    sent.push_back(word);
    role.push_back(kind);
    role_threshold.push_back(threshold);
  endfunction

  task wait_schedule();
    while (schedule.words.size() > 0) env.next_cycle();
  endtask

  // Burst of beats offered at consecutive edges from first; ENABLE is cleared
  // by a write that completes at the edge of the last beat and set again two
  // edges later, where the next burst's first beat is offered and refused
  task burst(longint unsigned first, int unsigned beats, bit [15:0] threshold, bit peak_last,
             bit peak_first, bit unchanged, output longint unsigned last);
    bit [31:0] word;
    for (int unsigned index = 0; index < beats; index++) begin
      if ((peak_last && index == beats - 1) || (peak_first && index == 0)) begin
        word = hds_cfr_stimulus::polar(1.5 * real'(threshold), 1.5 * real'(threshold));
        expect_beat(word, peak_last && index == beats - 1 ? RolePeak : RoleBackground, threshold);
      end else begin
        word = hds_cfr_stimulus::polar(0.0, 0.2 * real'(threshold));
        expect_beat(word, unchanged ? RoleUnchanged : RoleBackground);
      end
      // The first beat is refused at the rise edge and accepted at the next
      schedule.words[index == 0 ? first : first + 1 + index] = word;
    end
    last = first + beats;
  endtask

  virtual task run();
    bit [15:0]       threshold = 16'd4000;
    longint unsigned first;
    longint unsigned last;
    longint unsigned rise;
    hds_cfr_setting  setting;

    attach_log();
    schedule = new();
    inputs   = new();
    env.monitor.add_listener(inputs);
    start_enabled();
    load_pulse_file();
    env.source.source = schedule;

    // The last stage alone cuts, so that an isolated peak keeps its bound
    for (int stage = int'(env.cfg.stages) - 1; stage >= 0; stage--) begin
      setting = cascade(16'hFFFF);
      foreach (setting.enable[other]) setting.enable[other] = other == stage;
      setting.threshold[stage] = threshold;
      env.program_bank(setting, 1'b1);
      note($sformatf("stage %0d cuts at T %0d", stage + 1, threshold));

      // Peak at the end of the first burst: cut to T, no tap on the next
      // burst; then a peak at the start of a burst: no tap on the one before
      for (int scenario = 0; scenario < 2; scenario++) begin
        clear_roles();
        inputs.clear();
        first = env.drive_edge() + 6;
        burst(first, 100, threshold, scenario == 0, 1'b0, scenario == 1, last);
        env.apb.write_at(last, RegCtrl, 32'h0);
        rise = last + 2;
        burst(rise, 100, threshold, 1'b0, scenario == 1, scenario == 0, last);
        env.apb.write_at(rise, RegCtrl, CtrlEnable);
        check(env.regs.last_rise_edge == rise, "ENABLE did not rise where planned");
        wait_schedule();
        env.drain();
        check(inputs.edges.size() == 200,
              $sformatf("%0d beats accepted of 200", inputs.edges.size()));
        if (inputs.edges.size() == 200) begin
          check(inputs.edges[99] == rise - 2,
                $sformatf("last beat of the burst accepted at edge %0d, ENABLE cleared at %0d",
                          inputs.edges[99], rise - 2));
          check(inputs.edges[100] == rise + 1,
                $sformatf("beat offered at the rise edge %0d accepted at edge %0d, expected %0d",
                          rise, inputs.edges[100], rise + 1));
        end
        check_roles(scenario == 0 ? "peak at the end of a burst" : "peak at the start of a burst");
      end

      // Sixteen rises wrap the epoch; each burst has peaks at both ends
      clear_roles();
      for (int round = 0; round < 18; round++) begin
        first = env.drive_edge() + 6;
        burst(first, 40, threshold, 1'b1, 1'b1, 1'b0, last);
        env.apb.write_at(last, RegCtrl, 32'h0);
        env.apb.write_at(last + $urandom_range(2, 6), RegCtrl, CtrlEnable);
      end
      wait_schedule();
      env.drain();
      check_roles("bursts through the epoch wrap");
    end
    check(env.regs.rises >= 20, $sformatf("only %0d rises of ENABLE", env.regs.rises));
  endtask
endclass

// ----------------------------------------------------------------------------
// swap_in_flight: swaps with pulses in flight, and at underflow edges
// ----------------------------------------------------------------------------
class hds_cfr_swap_in_flight_test extends hds_cfr_test;
  function new();
    super.new("swap_in_flight");
  endfunction

  virtual task run();
    hds_cfr_random_source traffic = new(4000.0);
    hds_cfr_setting       settings[2];
    int unsigned          swaps;
    longint unsigned      strobe_edge;
    hds_cfr_schedule_source schedule = new();

    start_enabled();
    load_pulse_file();
    settings[0] = cascade(hds_cfr_stimulus::threshold_db(4000.0, 3.0));
    settings[1] = cascade(hds_cfr_stimulus::threshold_db(4000.0, 4.5));
    foreach (settings[1].taps[k]) begin
      settings[1].taps[k] = 16'(int'($signed(settings[1].taps[k])) * 3 / 4);
    end
    settings[1].taps[0] = UnitTap;
    env.program_bank(settings[0], 1'b1);
    env.source.source = traffic;
    traffic.running   = 1'b1;

    // Dense peaks: every swap has pulses of both copies in flight
    for (int round = 0; round < 8; round++) begin
      env.wait_open();
      env.write_shadow(settings[(round + 1) % 2]);
      env.arm();
      env.wait_cycles($urandom_range(0, 40));
      env.strobe.pulse();
    end
    env.wait_open();
    traffic.running = 1'b0;
    env.drain();
    check(env.scoreboard.peaks_total[0] > 100, "too few peaks around the swaps");

    // Swap decided at an underflow edge: both flags
    env.write_shadow(settings[0]);
    env.arm();
    clear_status();
    swaps = env.regs.swaps;
    env.strobe.pulse();
    env.wait_cycles(2);
    check(env.regs.swaps == swaps + 1 && env.regs.swap_underflows > 0,
          "no swap at an underflow edge");
    env.apb.read_expect(RegStatus, 32'h11, 32'h11, "UNDERFLOW and SWAP_DONE");

    // Beat at the decision edge, underflow where the pointer changes, and the
    // other way round
    for (int round = 0; round < 2; round++) begin
      env.wait_open();
      env.write_shadow(settings[round]);
      env.arm();
      env.source.source = schedule;
      strobe_edge = env.drive_edge() + 20;
      for (longint unsigned edge_index = strobe_edge - 12; edge_index <= strobe_edge + 12;
           edge_index++) begin
        if (round == 0 ? edge_index != strobe_edge + 1 : edge_index != strobe_edge) begin
          schedule.words[edge_index] = hds_cfr_stimulus::gaussian(4000.0);
        end
      end
      swaps = env.regs.swaps;
      env.strobe.pulse_at(strobe_edge);
      env.wait_cycles(20);
      check(env.regs.swaps == swaps + 1 && env.regs.last_swap_edge == strobe_edge,
            "the planned swap did not happen");
      check(env.regs.last_underflow_edge >= strobe_edge, "no underflow beside the swap");
    end
    env.drain();
  endtask
endclass
