// ============================================================================
// hds_cfr_sample_tests.svh : sample path tests of the engine
// ============================================================================

// ----------------------------------------------------------------------------
// smoke: identification, latency, one sample per clock without a stall
// ----------------------------------------------------------------------------
class hds_cfr_smoke_test extends hds_cfr_test;
  function new();
    super.new("smoke");
  endfunction

  virtual task run();
    hds_cfr_flow_probe probe = new();
    hds_cfr_setting    setting;
    int unsigned       beats = 3000;

    env.reset();
    env.wait_cycles(1);
    env.apb.read_expect(RegId, IdValue, '1, "identifier");
    env.apb.read_expect(RegVersion, VersionValue, '1, "version");
    env.apb.read_expect(RegBuild, env.cfg.build_value(), '1, "build");
    load_pulse_file();
    setting = cascade(hds_cfr_stimulus::threshold_db(3000.0, 6.0));
    env.program_bank(setting);
    env.set_enable(1'b1);
    check_latency();

    // Back to back, with the receiver always ready
    env.monitor.add_listener(probe);
    env.drain();
    probe.clear();
    for (int unsigned index = 0; index < beats; index++) begin
      env.source.push(hds_cfr_stimulus::gaussian(3000.0));
      if (index % 256 == 0) env.throttle(512);
    end
    env.drain();
    note($sformatf("%0d beats accepted, %0d stalls, longest run of output beats %0d",
                   probe.accepted, probe.stalls, probe.longest_run));
    check(probe.accepted == beats, $sformatf("%0d of %0d beats accepted", probe.accepted, beats));
    check(probe.stalls == 0, $sformatf("s_axis_tready low for %0d offered beats", probe.stalls));
    check(probe.longest_run == beats,
          $sformatf("longest run of output beats %0d, expected %0d", probe.longest_run, beats));
    check(env.scoreboard.peaks_total[0] > 0, "no peak in the smoke stream");
    env.apb.read_expect(RegCtrl, CtrlEnable, '1, "enabled");
  endtask
endclass

// ----------------------------------------------------------------------------
// bypass: every stage disabled passes the input delayed, bit for bit
// ----------------------------------------------------------------------------
class hds_cfr_bypass_test extends hds_cfr_test;
  hds_cfr_output_log outputs;

  function new();
    super.new("bypass");
  endfunction

  function bit [31:0] draw();
    int roll = $urandom_range(0, 9);
    case (roll)
      0:       return 32'h8000_8000;
      1:       return hds_cfr_stimulus::pack(-32768, $urandom_range(0, 65535) - 32768);
      2:       return hds_cfr_stimulus::pack($urandom_range(0, 65535) - 32768, -32768);
      3:       return {$urandom_range(0, 1) == 1 ? 16'h7FFF : 16'h8001,
                        $urandom_range(0, 1) == 1 ? 16'h7FFF : 16'h8000};
      4:       return 32'h0;
      default: return $urandom();
    endcase
  endfunction

  task run_stream(int unsigned beats, int unsigned gap_permille);
    bit [31:0] words[$];
    int        mismatches = 0;
    outputs.clear();
    for (int unsigned index = 0; index < beats; index++) words.push_back(draw());
    push_words(words, 0, 0, gap_permille);
    env.drain();
    check(outputs.beats.size() == words.size(),
          $sformatf("%0d beats left, %0d entered", outputs.beats.size(), words.size()));
    foreach (outputs.beats[index]) begin
      if (index >= words.size()) break;
      if (outputs.beats[index].seen != words[index]) begin
        mismatches++;
        if (mismatches <= 10) begin
          fail($sformatf("bypass beat %0d: 0x%08h left as 0x%08h", index, words[index],
                         outputs.beats[index].seen));
        end
      end
    end
    check(mismatches == 0, $sformatf("%0d beats changed with every stage disabled", mismatches));
  endtask

  virtual task run();
    hds_cfr_setting setting;
    outputs = new();
    env.scoreboard.add_output_listener(outputs);
    start_enabled();

    // Reset set: every stage disabled
    run_stream(4000, 100);

    // Disabled stages with threshold 0 and a full pulse
    load_pulse_file();
    setting = cascade(16'd0);
    foreach (setting.enable[stage]) setting.enable[stage] = 1'b0;
    env.program_bank(setting, 1'b1);
    run_stream(4000, 0);
    check(env.scoreboard.peaks_total[0] == 0, "a disabled stage found a peak");
  endtask
endclass

// ----------------------------------------------------------------------------
// gaps: gap slots leave where they entered
// ----------------------------------------------------------------------------
class hds_cfr_gaps_test extends hds_cfr_test;
  function new();
    super.new("gaps");
  endfunction

  virtual task run();
    hds_cfr_input_log  inputs = new();
    hds_cfr_output_log outputs = new();
    hds_cfr_stream_scenario scenario = new();
    int                misplaced = 0;

    env.monitor.add_listener(inputs);
    env.scoreboard.add_output_listener(outputs);
    start_enabled();
    load_pulse_file();
    env.program_bank(cascade(hds_cfr_stimulus::threshold_db(4000.0, 4.0)));

    repeat (4) begin
      if ((scenario.randomize() with {
            beats inside {[800 : 1500]};
            gap_permille >= 100;
          }) != 1) begin
        fail("scenario randomize failed");
      end
      push_scenario(scenario, 4000.0);
      env.drain();
    end

    // Every beat leaves exactly L edges after it entered, so the gaps do too
    check(outputs.beats.size() == inputs.words.size(),
          $sformatf("%0d beats left, %0d entered", outputs.beats.size(), inputs.words.size()));
    foreach (outputs.beats[index]) begin
      if (index >= inputs.edges.size()) break;
      if (outputs.edges[index] != inputs.edges[index] + env.cfg.latency) begin
        misplaced++;
        if (misplaced <= 10) begin
          fail($sformatf("beat accepted at edge %0d presented at edge %0d, expected %0d",
                         inputs.edges[index], outputs.edges[index],
                         inputs.edges[index] + env.cfg.latency));
        end
      end
    end
    check(misplaced == 0, $sformatf("%0d beats out of place", misplaced));
    check(env.scoreboard.peaks_total[0] > 0, "no peak among the gaps");
  endtask
endclass
