// ============================================================================
// hds_cfr_test_utils.svh : probes and shared steps of the engine's tests
// ============================================================================

// Edges of the first accepted beat and of the first valid output after start
class hds_cfr_latency_probe extends hds_cfr_cycle_listener;
  bit              armed;
  longint unsigned accept_edge;
  longint unsigned output_edge;

  function void start();
    armed       = 1'b1;
    accept_edge = 0;
    output_edge = 0;
  endfunction

  virtual function void observe(hds_cfr_cycle cycle);
    if (!armed || !cycle.rst_n) return;
    if (accept_edge == 0 && cycle.accepted()) accept_edge = cycle.edge_index;
    if (accept_edge != 0 && output_edge == 0 && cycle.m_tvalid) output_edge = cycle.edge_index;
  endfunction

  function bit done();
    return output_edge != 0;
  endfunction

  function int latency();
    return int'(output_edge - accept_edge);
  endfunction
endclass

// Stalls and runs of the ports, for throughput
class hds_cfr_flow_probe extends hds_cfr_cycle_listener;
  int unsigned stalls;          // beats offered while enabled and not accepted
  int unsigned valid_run;
  int unsigned longest_run;
  int unsigned accepted;

  function void clear();
    stalls      = 0;
    valid_run   = 0;
    longest_run = 0;
    accepted    = 0;
  endfunction

  virtual function void observe(hds_cfr_cycle cycle);
    if (!cycle.rst_n) return;
    if (cycle.s_tvalid && !cycle.s_tready) stalls++;
    if (cycle.accepted()) accepted++;
    if (cycle.m_tvalid && cycle.m_tready) begin
      valid_run++;
      if (valid_run > longest_run) longest_run = valid_run;
    end else begin
      valid_run = 0;
    end
  endfunction
endclass

// Presented beats in order, with the edge of their first presentation
class hds_cfr_output_log extends hds_cfr_output_listener;
  hds_cfr_slot     beats[$];
  longint unsigned edges[$];

  virtual function void presented(hds_cfr_slot slot, longint unsigned edge_index);
    beats.push_back(slot);
    edges.push_back(edge_index);
  endfunction

  function void clear();
    beats.delete();
    edges.delete();
  endfunction
endclass

// Accepted beats in order, with their accept edges
class hds_cfr_input_log extends hds_cfr_cycle_listener;
  bit [31:0]       words[$];
  longint unsigned edges[$];

  virtual function void observe(hds_cfr_cycle cycle);
    if (!cycle.rst_n || !cycle.accepted()) return;
    words.push_back(cycle.s_tdata);
    edges.push_back(cycle.edge_index);
  endfunction

  function void clear();
    words.delete();
    edges.delete();
  endfunction
endclass

// Beats from a waveform, one per edge unless a gap is drawn
class hds_cfr_waveform_source extends hds_stream_source;
  bit [31:0]   words[$];
  int unsigned next;
  int unsigned gap_permille;
  bit          running;

  virtual function bit next_beat(longint unsigned edge_index, output bit [31:0] tdata);
    tdata = '0;
    if (!running || next >= words.size()) return 1'b0;
    if (gap_permille > 0 && $urandom_range(999) < gap_permille) return 1'b0;
    tdata = words[next];
    next++;
    return 1'b1;
  endfunction

  function bit done();
    return next >= words.size();
  endfunction
endclass

// Beats offered at chosen edges; a beat not accepted stays on offer
class hds_cfr_schedule_source extends hds_stream_source;
  bit [31:0] words[longint unsigned];

  virtual function bit next_beat(longint unsigned edge_index, output bit [31:0] tdata);
    tdata = '0;
    if (!words.exists(edge_index)) return 1'b0;
    tdata = words[edge_index];
    words.delete(edge_index);
    return 1'b1;
  endfunction
endclass

// Gaussian beats with random gaps, while running
class hds_cfr_random_source extends hds_stream_source;
  real         rms;
  int unsigned gap_permille;
  int unsigned burst_gap_permille;  // chance of a long gap
  int unsigned burst_gap_max;
  int unsigned gap_left;
  bit          running;

  function new(real rms = 4000.0);
    this.rms           = rms;
    this.burst_gap_max = 40;
  endfunction

  virtual function bit next_beat(longint unsigned edge_index, output bit [31:0] tdata);
    tdata = '0;
    if (!running) return 1'b0;
    if (gap_left > 0) begin
      gap_left--;
      return 1'b0;
    end
    if (burst_gap_permille > 0 && $urandom_range(999) < burst_gap_permille) begin
      gap_left = $urandom_range(1, burst_gap_max);
      return 1'b0;
    end
    if (gap_permille > 0 && $urandom_range(999) < gap_permille) return 1'b0;
    tdata = hds_cfr_stimulus::gaussian(rms);
    return 1'b1;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Shared steps
// ----------------------------------------------------------------------------
class hds_cfr_test extends hds_cfr_base_test;
  bit [15:0] pulse[$];
  bit [31:0] waveform[$];
  real       waveform_rms;

  function new(string name);
    super.new(name);
  endfunction

  // Test pulse p(0) to p(M), Q2.14
  task load_pulse_file();
    bit [31:0] words[$];
    string     path = {env.cfg.cases_dir, "/cfr_pulse.hex"};
    pulse.delete();
    if (!hds_cfr_stimulus::read_words(path, words)) begin
      fail($sformatf("cannot read the pulse file %s", path));
      return;
    end
    check(words.size() == env.cfg.half_length + 1,
          $sformatf("%s holds %0d taps, the build needs %0d", path, words.size(),
                    env.cfg.half_length + 1));
    foreach (words[index]) pulse.push_back(words[index][15:0]);
    check(pulse.size() > 0 && pulse[0] == UnitTap,
          $sformatf("test pulse p(0) 0x%04h, expected 1.0", pulse.size() > 0 ? pulse[0] : 16'h0));
  endtask

  // Long OFDM waveform, with its RMS envelope
  task load_waveform();
    string path = {env.cfg.cases_dir, "/ofdm_64qam_long_seed1.hex"};
    if (!hds_cfr_stimulus::read_words(path, waveform)) begin
      fail($sformatf("cannot read the waveform %s", path));
      return;
    end
    waveform_rms = hds_cfr_stimulus::rms_of(waveform);
    note($sformatf("%0d beats of OFDM waveform, RMS envelope %.1f LSB (%.2f dB below full scale)",
                   waveform.size(), waveform_rms,
                   20.0 * $log10(32767.0 / (waveform_rms > 0.0 ? waveform_rms : 1.0))));
  endtask

  // Test pulse with the given thresholds, stage 1 at first and later stages 3 LSB apart
  function hds_cfr_setting cascade(bit [15:0] first, int unsigned stages = 0);
    hds_cfr_setting setting = new();
    setting.set_taps(pulse);
    setting.cascade(first, stages == 0 ? env.cfg.stages : stages);
    return setting;
  endfunction

  task push_words(ref bit [31:0] words[$], input int unsigned first = 0,
                  input int unsigned count = 0, input int unsigned gap_permille = 0);
    int unsigned last = count == 0 ? words.size() : first + count;
    if (last > words.size()) last = words.size();
    for (int unsigned index = first; index < last; index++) begin
      env.source.push(words[index],
                      gap_permille > 0 && $urandom_range(999) < gap_permille ?
                      $urandom_range(1, 3) : 0);
      if (index % 256 == 0) env.throttle(512);
    end
  endtask

  task push_scenario(hds_cfr_stream_scenario scenario, real rms);
    for (int unsigned index = 0; index < scenario.beats; index++) begin
      env.source.push(hds_cfr_stimulus::gaussian(rms),
                      index == 0 ? scenario.start_gap : scenario.draw_gap());
      if (index % 256 == 0) env.throttle(512);
    end
  endtask

  // Sends one beat into an empty pipeline and measures the edges from the
  // one that accepts it to the one that samples it on m_axis
  task check_latency();
    hds_cfr_latency_probe probe = new();
    bit [31:0]            build;
    int                   measured;
    env.monitor.add_listener(probe);
    env.drain();
    probe.start();
    env.source.push(hds_cfr_stimulus::pack(1200, -500));
    while (!probe.done()) begin
      env.next_cycle();
      if (probe.accept_edge != 0 && edge_now() > probe.accept_edge + env.cfg.latency + 16) break;
    end
    measured = probe.done() ? probe.latency() : -1;
    probe.armed = 1'b0;
    env.apb.read(RegBuild, build);
    note($sformatf("latency measured %0d, specified %0d, BUILD.LATENCY %0d", measured,
                   env.cfg.latency, build[31:16]));
    check(measured == int'(env.cfg.latency),
          $sformatf("latency measured %0d cycles, 2 + S (57 + M) gives %0d", measured,
                    env.cfg.latency));
    check(int'(build[31:16]) == measured,
          $sformatf("BUILD.LATENCY %0d, measured %0d", build[31:16], measured));
    check(env.cfg.stage_latency <= MaxStageLatency,
          $sformatf("stage latency %0d above %0d", env.cfg.stage_latency, MaxStageLatency));
  endtask

  // Reads every counter and STATUS; the status model checks the values
  task read_counters(output bit [31:0] values[$]);
    bit [31:0] value;
    values.delete();
    env.apb.read(RegStatus, value);
    values.push_back(value);
    env.apb.read(RegOverflowCount, value);
    values.push_back(value);
    for (int stage = 0; stage < int'(env.cfg.stages); stage++) begin
      env.apb.read(stage_count_addr(stage), value);
      values.push_back(value);
    end
  endtask

  function void report_counters(ref bit [31:0] values[$]);
    string text = $sformatf("STATUS 0x%02h, OVERFLOW_COUNT %0d", values[0], values[1]);
    for (int stage = 0; stage < int'(env.cfg.stages); stage++) begin
      text = {text, $sformatf(", stage %0d PEAKS %0d SKIPS %0d", stage + 1, values[2 + stage][15:0],
                              values[2 + stage][31:16])};
    end
    note(text);
  endfunction

  task clear_status();
    env.apb.write(RegStatus, {26'h0, StatusMask});
  endtask
endclass
