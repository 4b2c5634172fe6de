// ============================================================================
// hds_cfr_chain_tests.svh : chain tests and their factory
// ============================================================================

class hds_cfr_chain_test;
  string                    name;
  hds_config                cfg;
  hds_env                   separator;
  hds_cfr_chain_engine      engine;
  hds_cfr_chain_link_probe  link;
  hds_cfr_chain_upper_probe upper;

  // Stimulus and settings
  bit [31:0]                words[$];
  bit [15:0]                taps[];
  bit [15:0]                thresholds[];
  bit                       enables[];
  real                      input_rms;
  bit [15:0]                amplitude;      // a1 = a2
  int unsigned              sample_limit;

  function new(string name, int unsigned sample_limit);
    this.name         = name;
    this.sample_limit = sample_limit;
  endfunction

  function void attach(hds_config cfg, hds_env separator, hds_cfr_chain_engine engine);
    this.cfg       = cfg;
    this.separator = separator;
    this.engine    = engine;
    this.link      = new();
    this.upper     = new();
    separator.monitor.add_listener(link);
    separator.monitor.add_listener(upper);
  endfunction

  // The separator dumps its valid slots for the recombination check
  virtual function bit dumps_samples();
    return 1'b1;
  endfunction

  virtual function int unsigned watchdog_cycles();
    return 400_000;
  endfunction

  virtual task run();
    hds_log::error($sformatf("test %s has no body", name));
  endtask

  function void check(bit condition, string message);
    hds_log::check(condition, message);
  endfunction

  function void fail(string message);
    hds_log::error(message);
  endfunction

  function void note(string message);
    hds_log::info(message);
  endfunction

  task next_cycle();
    separator.next_cycle();
  endtask

  task wait_cycles(int unsigned cycles);
    repeat (cycles) next_cycle();
  endtask

  // --------------------------------------------------------------------------
  // Test-case files: one hex word per line, comment lines skipped
  // --------------------------------------------------------------------------
  function void read_hex(string path, ref bit [31:0] values[$]);
    int        fd;
    int        cut;
    string     line;
    bit [31:0] value;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot read the test case %s", path));
      return;
    end
    while (!$feof(fd)) begin
      line = "";
      if ($fgets(line, fd) == 0) break;
      cut = -1;
      for (int index = 0; index + 1 < line.len(); index++) begin
        if (line.substr(index, index + 1) == "//") begin
          cut = index;
          break;
        end
      end
      if (cut == 0) continue;
      if (cut > 0) line = line.substr(0, cut - 1);
      if (line.len() > 0 && line[0] == "#") continue;
      if ($sscanf(line, "%h", value) == 1) values.push_back(value);
    end
    $fclose(fd);
  endfunction

  function string cases_dir();
    string cases;
    if (!$value$plusargs("HDS_CASES=%s", cases)) cases = "dv/tests/cases";
    return cases;
  endfunction

  // Input stream: the first sample_limit beats, or +HDS_CHAIN_SAMPLES of them
  function void load_input();
    bit [31:0]   all[$];
    int unsigned limit = sample_limit;
    real         energy = 0.0;
    real         i_value;
    real         q_value;
    read_hex({cases_dir(), "/ofdm_64qam_long_seed1.hex"}, all);
    void'($value$plusargs("HDS_CHAIN_SAMPLES=%d", limit));
    check(all.size() >= 128_000,
          $sformatf("the long OFDM case has %0d samples, at least 128,000 expected", all.size()));
    foreach (all[index]) begin
      if (limit != 0 && index >= limit) break;
      words.push_back(all[index]);
      i_value = real'($signed(all[index][15:0]));
      q_value = real'($signed(all[index][31:16]));
      energy += i_value * i_value + q_value * q_value;
    end
    if (words.size() == 0) return;
    input_rms = $sqrt(energy / real'(words.size()));
    note($sformatf("%0d of %0d input samples, RMS %.1f LSB (%.2f dB below full scale)",
                   words.size(), all.size(), input_rms,
                   -20.0 * $log10(input_rms / 32768.0)));
  endfunction

  // Pulse taps p(0) to p(M): the file holds either those or the whole even
  // pulse p(-M) to p(M)
  function void load_pulse();
    bit [31:0] values[$];
    int        center;
    read_hex({cases_dir(), "/cfr_pulse.hex"}, values);
    taps = new[CfrHalfLength + 1];
    if (values.size() == CfrHalfLength + 1) begin
      center = 0;
    end else if (values.size() == 2 * CfrHalfLength + 1) begin
      center = CfrHalfLength;
      for (int k = 1; k <= CfrHalfLength; k++) begin
        check(values[center + k] == values[center - k],
              $sformatf("the pulse is not even: p(%0d) 0x%0h, p(-%0d) 0x%0h", k,
                        values[center + k], k, values[center - k]));
      end
    end else begin
      fail($sformatf("the pulse case has %0d taps, %0d or %0d expected", values.size(),
                     CfrHalfLength + 1, 2 * CfrHalfLength + 1));
      return;
    end
    for (int k = 0; k <= CfrHalfLength; k++) begin
      bit [31:0] value = values[center + k];
      check(value[31:16] == 16'h0 || value[31:16] == {16{value[15]}},
            $sformatf("pulse tap %0d 0x%08h is not a 16-bit word", k, value));
      taps[k] = value[15:0];
    end
    check(taps[0] == CfrUnitTap, $sformatf("pulse p(0) 0x%04h, 1.0 (0x4000) expected", taps[0]));
  endfunction

  // --------------------------------------------------------------------------
  // Settings: stage 1 at 7 dB above the input RMS, each later stage at its
  // predecessor's threshold plus 3 LSB, the isolated-peak rounding bound of 2.5 LSB rounded up,
  // and matched branches with a1 + a2 0.5 dB above stage 1
  // --------------------------------------------------------------------------
  function void choose_settings();
    real total;
    thresholds = new[CfrStages];
    enables    = new[CfrStages];
    thresholds[0] = 16'(int'($floor(input_rms * $pow(10.0, 7.0 / 20.0) + 0.5)));
    for (int stage = 0; stage < CfrStages; stage++) begin
      if (stage > 0) thresholds[stage] = thresholds[stage - 1] + 16'd3;
      enables[stage] = 1'b1;
    end
    total     = real'(thresholds[0]) * $pow(10.0, 0.5 / 20.0);
    amplitude = 16'(int'($floor(total / 2.0 + 0.5)));
    note($sformatf("thresholds %0d and %0d LSB; a1 = a2 = %0d, a1 + a2 = %0d (%.3f dB above T)",
                   thresholds[0], thresholds[CfrStages - 1], amplitude, 2 * amplitude,
                   20.0 * $log10(2.0 * real'(amplitude) / real'(thresholds[0]))));
  endfunction

  // Matched branches with zero offsets: G = a / 32768 on both
  function void write_plant();
    int  fd;
    real gain = real'(amplitude) / 32768.0;
    fd = $fopen({cfg.out_dir, "/plant.txt"}, "w");
    if (fd == 0) begin
      fail("cannot write plant.txt");
      return;
    end
    $fdisplay(fd, "%.12e %.12e %.12e %.12e", gain, 0.0, gain, 0.0);
    $fclose(fd);
  endfunction

  // --------------------------------------------------------------------------
  // Steps
  // --------------------------------------------------------------------------
  // Both blocks come out of reset at the same edge
  task reset_both(int unsigned cycles = 4);
    if (!at_drive_point()) next_cycle();
    separator.assert_reset(1'b1);
    engine.assert_reset();
    wait_cycles(cycles);
    separator.release_reset();
    engine.release_reset();
  endtask

  task program_separator();
    separator.program_banks(16'h4000, amplitude, amplitude, 16'h0, 16'h0);
    separator.apb.write(RegStatus, 32'h1FF);
    separator.apb.write(RegIntEn, 32'h1 << StUpper);
    upper.armed = 1'b1;
  endtask

  // The traffic that follows starts before the closure of the swap ends, so
  // the first slots name a copy whose shadow still holds the reset set
  task program_engine(bit [5:0] int_en);
    engine.check_identity();
    engine.program_bank(thresholds, enables, taps);
    engine.apb.write(CfrRegStatus, {26'h0, CfrStatusMask});
    engine.apb.write(CfrRegIntEn, {26'h0, int_en});
  endtask

  // Receiver first, so that the engine's output is never held
  task enable_both();
    separator.set_enable(1'b1);
    engine.write_ctrl(1'b1);
    check(engine.regs.closed, "the engine's traffic starts after its bank has reopened");
  endtask

  task push_input();
    foreach (words[index]) engine.source.push(words[index]);
  endtask

  task wait_input_done();
    while (engine.source.busy()) next_cycle();
  endtask

  // Every slot through both blocks and through the model
  task drain();
    wait_cycles(32'(CfrLatency + cfg.latency) + engine.scoreboard.model_delay + 16);
  endtask

  // Final reads, which the scoreboards compare with their predictions
  task read_counters();
    bit [31:0] status;
    bit [31:0] overflows;
    bit [31:0] counts[CfrStages];
    engine.apb.read(CfrRegStatus, status);
    engine.apb.read(CfrRegOverflowCount, overflows);
    for (int stage = 0; stage < CfrStages; stage++) begin
      engine.apb.read(cfr_stage_addr(CfrRegStageCount, stage), counts[stage]);
    end
    note($sformatf("engine STATUS 0x%02h, OVERFLOW_COUNT %0d, STAGE1_COUNT 0x%08h, STAGE2_COUNT 0x%08h",
                   status, overflows, counts[0], counts[CfrStages - 1]));
    separator.apb.read_expect(RegStatus, 32'h0, 32'h1 << StUpper, "UPPER");
    wait_cycles(engine.scoreboard.model_delay + 4);
  endtask

  function void report();
    note(engine.scoreboard.summary());
    note($sformatf("largest engine output %.2f dB above T, %.2f dB below a1 + a2",
                   20.0 * $log10(engine.scoreboard.max_magnitude / real'(thresholds[0])),
                   20.0 * $log10(2.0 * real'(amplitude) / engine.scoreboard.max_magnitude)));
  endfunction

  function void finish();
    engine.scoreboard.final_checks();
  endfunction
endclass

// ----------------------------------------------------------------------------
// chain: the engine's output drives the separator, which never limits it
// ----------------------------------------------------------------------------
class hds_cfr_chain_main_test extends hds_cfr_chain_test;
  function new();
    super.new("chain", 0);
  endfunction

  virtual task run();
    bit [31:0] value;
    load_input();
    load_pulse();
    if (words.size() == 0 || taps.size() == 0) return;
    choose_settings();
    write_plant();

    reset_both();
    wait_cycles(2);
    program_separator();
    program_engine((6'h1 << CfrStSaturated) | (6'h1 << CfrStSkipped) | (6'h1 << CfrStOverflow));
    enable_both();

    push_input();
    wait_input_done();
    drain();
    engine.write_ctrl(1'b0);
    read_counters();

    check(engine.scoreboard.beats_in == words.size(),
          $sformatf("the engine accepted %0d beats of %0d", engine.scoreboard.beats_in,
                    words.size()));
    check(engine.scoreboard.beats_out == words.size(),
          $sformatf("the separator accepted %0d engine beats of %0d", engine.scoreboard.beats_out,
                    words.size()));
    check(engine.scoreboard.drops == 0 && engine.scoreboard.hold_cycles == 0,
          $sformatf("the enabled separator held the engine for %0d cycles, %0d beats dropped",
                    engine.scoreboard.hold_cycles, engine.scoreboard.drops));
    engine.apb.read_expect(CfrRegOverflowCount, 32'h0, '1, "no drops with the separator enabled");
    check(separator.scoreboard.valid_checked == words.size(),
          $sformatf("%0d separator output samples checked of %0d",
                    separator.scoreboard.valid_checked, words.size()));
    check(upper.cycles_high == 0, $sformatf("the separator's UPPER flag was set for %0d cycles",
                                            upper.cycles_high));
    report();
  endtask
endclass

// ----------------------------------------------------------------------------
// chain_reset: the separator alone is reset in mid-traffic, so the engine
// holds its output beat and drops the valid slots behind it
// ----------------------------------------------------------------------------
class hds_cfr_chain_reset_test extends hds_cfr_chain_test;
  function new();
    super.new("chain_reset", 24_000);
  endfunction

  // The stream is cut at the resets, so it is not one for the spectrum
  virtual function bit dumps_samples();
    return 1'b0;
  endfunction

  // Reset of the separator alone, then its software restores its bank and
  // enables it again
  task reset_separator();
    int unsigned reset_cycles = $urandom_range(2, 8);
    int unsigned idle_before  = $urandom_range(0, 40);
    int unsigned idle_after   = $urandom_range(0, 20);
    note($sformatf("separator reset for %0d cycles, restored after %0d and enabled %0d later",
                   reset_cycles, idle_before, idle_after));
    separator.reset(reset_cycles, 1'b1);
    wait_cycles(idle_before);
    program_separator();
    wait_cycles(idle_after);
    separator.set_enable(1'b1);
  endtask

  virtual task run();
    int unsigned resets = $urandom_range(1, 2);
    int unsigned first_gap;
    int unsigned expected_first;
    load_input();
    load_pulse();
    if (words.size() == 0 || taps.size() == 0) return;
    choose_settings();
    write_plant();

    reset_both();
    wait_cycles(2);
    program_separator();
    program_engine(6'h1 << CfrStOverflow);
    enable_both();
    push_input();

    // Resets spread over the stream, each after the engine's output has started
    for (int index = 0; index < resets; index++) begin
      first_gap = $urandom_range(32'(CfrLatency) + 500, words.size() / (resets + 1));
      wait_cycles(first_gap);
      reset_separator();
    end

    wait_input_done();
    drain();
    engine.write_ctrl(1'b0);
    read_counters();

    check(engine.scoreboard.beats_in == words.size(),
          $sformatf("the engine accepted %0d beats of %0d", engine.scoreboard.beats_in,
                    words.size()));
    check(engine.scoreboard.drops > 0, "no valid slot arrived while the output was held");
    check(engine.scoreboard.beats_out + engine.scoreboard.drops == words.size(),
          $sformatf("%0d beats delivered and %0d dropped of %0d accepted",
                    engine.scoreboard.beats_out, engine.scoreboard.drops, words.size()));
    check(link.accepted == engine.scoreboard.beats_out,
          $sformatf("the separator accepted %0d beats, the engine delivered %0d", link.accepted,
                    engine.scoreboard.beats_out));
    engine.apb.read_expect(CfrRegOverflowCount, {16'h0, 16'(engine.scoreboard.drops)}, '1,
                           "one count for each dropped slot");
    engine.apb.read_expect(CfrRegStatus, 32'h1 << CfrStOverflow, 32'h1 << CfrStOverflow,
                           "OVERFLOW");

    // Each hold ends with the held beat as the separator's first after its reset
    expected_first = engine.scoreboard.held_beats.size() + 1;
    check(link.first_beats.size() == expected_first,
          $sformatf("%0d first beats after separator resets, %0d holds of the engine",
                    link.first_beats.size(), engine.scoreboard.held_beats.size()));
    check(engine.scoreboard.held_beats.size() == resets,
          $sformatf("%0d holds of the engine for %0d separator resets",
                    engine.scoreboard.held_beats.size(), resets));
    foreach (engine.scoreboard.held_beats[index]) begin
      if (index + 1 >= link.first_beats.size()) break;
      check(link.first_beats[index + 1] == engine.scoreboard.held_beats[index],
            $sformatf("hold from edge %0d: the separator's first beat 0x%08h at edge %0d, held 0x%08h",
                      engine.scoreboard.held_edges[index], link.first_beats[index + 1],
                      link.first_edges[index + 1], engine.scoreboard.held_beats[index]));
    end
    report();
  endtask
endclass

function automatic hds_cfr_chain_test create_chain_test(string name);
  case (name)
    "chain": begin
      hds_cfr_chain_main_test test = new();
      return test;
    end
    "chain_reset": begin
      hds_cfr_chain_reset_test test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
