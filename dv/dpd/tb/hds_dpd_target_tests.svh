// ============================================================================
// hds_dpd_target_tests.svh : long plant targets of the predistorter
// ============================================================================

// ----------------------------------------------------------------------------
// Phase words of the limited OFDM waveform, fed back to back from an index
// and wrapping at the end; each valid sample's entry edge keeps its index
// ----------------------------------------------------------------------------
class hds_dpd_waveform_source extends hds_dpd_phase_source;
  bit [31:0]       words[$];
  int unsigned     next_index;
  bit              running;
  int unsigned     entries[longint unsigned];
  longint unsigned fed;

  virtual function void next(longint unsigned edge_index, output bit valid,
                             output bit [15:0] phase1, output bit [15:0] phase2);
    if (!running || words.size() == 0) begin
      valid  = 1'b0;
      phase1 = 16'h4000;
      phase2 = 16'hC000;
      return;
    end
    valid               = 1'b1;
    phase1              = words[next_index][15:0];
    phase2              = words[next_index][31:16];
    entries[edge_index] = next_index;
    next_index          = (next_index + 1) % words.size();
    fed++;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Receiver of the plant and the SNR that every target run must hold
// ----------------------------------------------------------------------------
localparam real TargetFbGain     = 0.7;
localparam real TargetFbPhase    = 1.1;      // rad
localparam real TargetFbScale    = 32768.0;  // LSB at full scale
localparam real TargetSnrDb      = 50.0;
localparam real TargetSnrBoundDb = 0.2;

// ----------------------------------------------------------------------------
// Plant output and feedback beat of every valid sample of the waveform, with
// its entry edge. The feedback SNR is measured against G y over the same
// samples, so quantization counts as noise.
// ----------------------------------------------------------------------------
class hds_dpd_plant_log extends hds_dpd_plant_listener;
  hds_dpd_waveform_source source;
  hds_dpd_fb_driver       fb;
  longint unsigned        latency;
  longint unsigned        entry_edges[$];
  int unsigned            indices[$];
  real                    out_re[$];
  real                    out_im[$];
  bit [31:0]              fb_beats[$];

  // Feedback SNR
  bit                     metering;
  real                    signal_sum;
  real                    noise_sum;
  longint unsigned        metered;
  longint unsigned        missing;

  function new(hds_dpd_waveform_source source, hds_dpd_fb_driver fb, longint unsigned latency);
    this.source   = source;
    this.fb       = fb;
    this.latency  = latency;
    this.metering = 1'b1;
  endfunction

  function void restart_meter(bit metering);
    this.metering = metering;
    signal_sum    = 0.0;
    noise_sum     = 0.0;
    metered       = 0;
    missing       = 0;
  endfunction

  function real snr_db();
    if (metered == 0 || noise_sum <= 0.0) return 0.0;
    return 10.0 * $log10(signal_sum / noise_sum);
  endfunction

  function void meter(real out_re, real out_im, bit [31:0] beat);
    real signal_re = TargetFbScale * TargetFbGain *
        (out_re * $cos(TargetFbPhase) - out_im * $sin(TargetFbPhase));
    real signal_im = TargetFbScale * TargetFbGain *
        (out_im * $cos(TargetFbPhase) + out_re * $sin(TargetFbPhase));
    real error_re = real'($signed(beat[15:0])) - signal_re;
    real error_im = real'($signed(beat[31:16])) - signal_im;
    signal_sum += signal_re * signal_re + signal_im * signal_im;
    noise_sum  += error_re * error_re + error_im * error_im;
    metered++;
  endfunction

  virtual function void plant_output(longint unsigned presented_edge, bit [15:0] phase1,
                                     bit [15:0] phase2, real out_re, real out_im);
    longint unsigned entry;
    bit [31:0]       beat = '0;
    if (presented_edge < latency) return;
    entry = presented_edge - latency;
    if (!source.entries.exists(entry)) return;
    if (fb.beats.exists(presented_edge + fb.delay)) begin
      beat = fb.beats[presented_edge+fb.delay];
      if (metering) meter(out_re, out_im, beat);
    end else begin
      missing++;
    end
    entry_edges.push_back(entry);
    indices.push_back(source.entries[entry]);
    this.out_re.push_back(out_re);
    this.out_im.push_back(out_im);
    fb_beats.push_back(beat);
    source.entries.delete(entry);
  endfunction
endclass

// ----------------------------------------------------------------------------
// Base of the target tests: the waveform, the bank's amplitudes, the plant on
// the outputs and the dumps that dpd_targets.py reads
// ----------------------------------------------------------------------------
class hds_dpd_target_test extends hds_dpd_base_test;
  hds_dpd_waveform_source source;
  hds_dpd_plant_log       plant_log;
  bit [15:0]              amp1;
  bit [15:0]              amp2;
  int unsigned            delay;
  int                     variant;
  int                     plant_seed;
  real                    snr_db = TargetSnrDb;
  int unsigned            first_index;

  // Published updates: pointer edge of each, and the active tables read
  // through APB after it
  longint unsigned        publish_edges[$];
  hds_dpd_tables          tables[int unsigned];
  bit                     watching;

  function new(string name);
    super.new(name);
  endfunction

  virtual function bit applies(hds_dpd_config cfg);
    return cfg.adapt;
  endfunction

  virtual function int unsigned watchdog_cycles();
    return 2_000_000;
  endfunction

  // --------------------------------------------------------------------------
  // Test-case files: one hex word per line, comment lines skipped
  // --------------------------------------------------------------------------
  function string cases_dir();
    string cases;
    if (!$value$plusargs("HDS_CASES=%s", cases)) cases = "dv/tests/cases";
    return cases;
  endfunction

  function bit read_hex(string path, ref bit [31:0] values[$]);
    int        fd;
    string     line;
    bit [31:0] value;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot read the test case %s", path));
      return 1'b0;
    end
    while (!$feof(fd)) begin
      line = "";
      if ($fgets(line, fd) == 0) break;
      if (line.len() >= 2 && line.substr(0, 1) == "//") continue;
      if ($sscanf(line, "%h", value) == 1) values.push_back(value);
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  // Phase words and a1, a2 of the generated case
  function bit load_waveform();
    bit [31:0] amplitudes[$];
    source = new();
    if (!read_hex({cases_dir(), "/dpd_phases_long_seed1.hex"}, source.words)) return 1'b0;
    if (!read_hex({cases_dir(), "/dpd_amplitudes_long_seed1.hex"}, amplitudes)) return 1'b0;
    check(source.words.size() == 128_000,
          $sformatf("the phase-word case holds %0d samples, 128,000 expected",
                    source.words.size()));
    check(amplitudes.size() == 2, $sformatf("the amplitude case holds %0d words, 2 expected",
                                            amplitudes.size()));
    if (source.words.size() == 0 || amplitudes.size() != 2) return 1'b0;
    amp1 = amplitudes[0][15:0];
    amp2 = amplitudes[1][15:0];
    note($sformatf("%0d phase-word pairs, a1 %0d a2 %0d (UQ1.15)", source.words.size(), amp1,
                   amp2));
    return 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // Setup: bank scalars swapped in, the plant at delay d on the outputs, the
  // waveform from a random index, correction on
  // --------------------------------------------------------------------------
  task setup(int variant, int unsigned delay, int unsigned plant_delay = 0);
    this.variant     = variant;
    this.delay       = delay;
    this.plant_seed  = int'($urandom());
    this.first_index = $urandom_range(source.words.size() - 1);
    if (plant_delay == 0) plant_delay = delay;

    start();
    env.write_shadow_scalars(amp1, amp2, 16'h0, 16'h0);
    env.swap_in();
    env.set_ctrl(1'b1);

    plant_log = new(source, env.fb, env.cfg.latency);
    env.fb.use_plant(FbPlantOut, variant, plant_seed, plant_delay, int'(amp1), int'(amp2),
                     snr_db);
    env.fb.add_listener(plant_log);
    env.write(RegDelay, 32'(delay));
    source.next_index  = first_index;
    source.running     = 1'b1;
    env.samples.source = source;
    note($sformatf({"plant %s at %.1f dB SNR, seed %0d, delay %0d edges, DELAY.D %0d, ",
                    "waveform from sample %0d"}, variant_name(variant), snr_db, plant_seed,
                   plant_delay, delay, first_index));
  endtask

  static function string variant_name(int variant);
    case (variant)
      PlantHarsh:  return "harsh";
      PlantMirror: return "mirror";
      PlantLinear: return "linear";
      PlantZero:   return "zero";
      default:     return "unknown";
    endcase
  endfunction

  // Records each published update's pointer edge, and optionally its tables
  task watch_updates(bit read_tables);
    int unsigned seen = env.regs.published;
    watching = 1'b1;
    fork
      while (watching) begin
        env.next_cycle();
        if (env.regs.published != seen) begin
          seen = env.regs.published;
          publish_edges.push_back(env.regs.last_publish_edge);
          if (read_tables) read_active_tables(publish_edges.size());
        end
      end
    join_none
  endtask

  // The active copy as the design returns it; dropped if another swap
  // comes in between
  task read_active_tables(int unsigned update);
    bit [31:0]     data;
    int unsigned   published = env.regs.published;
    hds_dpd_tables copy = new();
    for (int b = 0; b < Entries; b++) begin
      env.read(RegT1Active + 12'(4 * b), data);
      copy.t1[b] = entry_value(data);
      env.read(RegT2Active + 12'(4 * b), data);
      copy.t2[b] = entry_value(data);
    end
    if (env.regs.published != published) begin
      note($sformatf("the tables of update %0d were swapped out while being read", update));
      return;
    end
    tables[update] = copy;
  endtask

  // --------------------------------------------------------------------------
  // Runs until count updates are published, then one more window
  // --------------------------------------------------------------------------
  task run_updates(int unsigned count, int unsigned tail_cycles = 8192);
    longint unsigned started = edge_now();
    env.start_adaptation();
    env.wait_updates(count, longint'(count + 2) * 20_000);
    env.wait_cycles(tail_cycles);
    source.running = 1'b0;
    watching       = 1'b0;
    note($sformatf("%0d updates published in %0d cycles, %0d samples fed", env.regs.published,
                   edge_now() - started, source.fed));
  endtask

  // Update in force for a sample that entered at the given edge: a pointer
  // that changes at edge n applies from the sample entering at edge n + 1
  function void write_dumps();
    int          fd;
    int unsigned update = 0;
    string       path = {env.cfg.out_dir, "/dpd_plant.txt"};
    fd = $fopen(path, "w");
    if (fd == 0) begin
      fail($sformatf("cannot write %s", path));
      return;
    end
    $fdisplay(fd, "# test %s", name);
    $fdisplay(fd, "# snr_db %.1f", snr_db);
    $fdisplay(fd, "# index update out_re out_im fb_i fb_q");
    foreach (plant_log.entry_edges[index]) begin
      bit [31:0] beat = plant_log.fb_beats[index];
      int        fb_i = int'($signed(beat[15:0]));
      int        fb_q = int'($signed(beat[31:16]));
      while (update < publish_edges.size() && publish_edges[update] < plant_log.entry_edges[index])
        update++;
      $fdisplay(fd, "%0d %0d %.9e %.9e %0d %0d", plant_log.indices[index], update,
                plant_log.out_re[index], plant_log.out_im[index], fb_i, fb_q);
    end
    $fclose(fd);

    path = {env.cfg.out_dir, "/dpd_tables.txt"};
    fd   = $fopen(path, "w");
    if (fd == 0) begin
      fail($sformatf("cannot write %s", path));
      return;
    end
    $fdisplay(fd, "# update T1[0..63] T2[0..63], 1/256 LSB");
    foreach (tables[number]) begin
      string text = $sformatf("update %0d", number);
      for (int b = 0; b < Entries; b++) text = {text, $sformatf(" %0d", tables[number].t1[b])};
      for (int b = 0; b < Entries; b++) text = {text, $sformatf(" %0d", tables[number].t2[b])};
      $fdisplay(fd, "%s", text);
    end
    $fclose(fd);
    note($sformatf("%0d plant outputs and the tables of %0d updates written to %s",
                   plant_log.entry_edges.size(), tables.num(), env.cfg.out_dir));
  endfunction

  // Final reads: the scoreboard compares them with the model
  task read_counters(output bit [31:0] refused, output bit [31:0] updated);
    bit [31:0] data;
    env.read_status();
    env.read(RegRefuseCount, refused);
    env.read(RegUpdateCount, updated);
    env.read(RegLastQuality, data);
    note($sformatf("REFUSE_COUNT %0d, UPDATE_COUNT %0d, LAST_QUALITY %0d (%.4f)", refused,
                   updated, data[15:0], real'(data[15:0]) / 65536.0));
  endtask

  // Feedback SNR of the run's waveform samples against the plant's setting
  function void check_snr();
    real measured = plant_log.snr_db();
    note($sformatf("feedback SNR %.3f dB over %0d waveform samples, plant set to %.1f dB",
                   measured, plant_log.metered, snr_db));
    check(plant_log.missing == 0, $sformatf("%0d waveform samples without a feedback beat",
                                            plant_log.missing));
    check(plant_log.metered > 0, "no feedback beat was measured");
    check(measured >= snr_db - TargetSnrBoundDb && measured <= snr_db + TargetSnrBoundDb,
          $sformatf("feedback SNR %.3f dB, %.1f dB within %.1f dB expected", measured, snr_db,
                    TargetSnrBoundDb));
  endfunction

  function void check_dump_coverage(int unsigned updates);
    check(plant_log.entry_edges.size() > 0, "no plant output was logged");
    check(publish_edges.size() >= updates,
          $sformatf("%0d published updates seen, %0d expected", publish_edges.size(), updates));
  endfunction
endclass

// ----------------------------------------------------------------------------
// converge, mirror, linear, lower_limit, lower_limit_mirror: adaptation from
// zero tables on the plant, default settings, dumps for dpd_targets.py.
// converge_48db is converge with the feedback noise 2 dB stronger.
// ----------------------------------------------------------------------------
class hds_dpd_plant_target_test extends hds_dpd_target_test;
  int          plant_variant;
  int unsigned update_count;
  bit          no_refusal;

  function new(string name, int plant_variant, int unsigned update_count,
               real snr_db = TargetSnrDb);
    super.new(name);
    this.plant_variant = plant_variant;
    this.update_count  = update_count;
    this.snr_db        = snr_db;
  endfunction

  // Every entry of every update within 0.1 degree (4,660 entry units)
  function void check_small_entries();
    int largest = 0;
    for (int unsigned number = 1; number <= update_count; number++) begin
      hds_dpd_tables copy;
      if (!tables.exists(number)) begin
        fail($sformatf("no tables read after update %0d", number));
        continue;
      end
      copy = tables[number];
      for (int b = 0; b < Entries; b++) begin
        if (copy.t1[b] > largest) largest = copy.t1[b];
        if (-copy.t1[b] > largest) largest = -copy.t1[b];
        if (copy.t2[b] > largest) largest = copy.t2[b];
        if (-copy.t2[b] > largest) largest = -copy.t2[b];
      end
    end
    note($sformatf("largest entry over updates 1 to %0d: %.4f degrees", update_count,
                   real'(largest) * 360.0 / 16777216.0));
    check(largest <= 4660, $sformatf("an entry of %.4f degrees on the linear plant",
                                     real'(largest) * 360.0 / 16777216.0));
  endfunction

  virtual task run();
    bit [31:0] refused;
    bit [31:0] updated;
    bit [31:0] data;
    int        difference;
    if (!load_waveform()) return;
    setup(plant_variant, $urandom_range(1, 255));
    watch_updates(1'b1);
    run_updates(update_count);
    read_counters(refused, updated);
    check(refused == 0, $sformatf("%0d blocks refused with the correct delay", refused));
    check(updated >= update_count, $sformatf("UPDATE_COUNT %0d, at least %0d expected", updated,
                                             update_count));
    check_dump_coverage(update_count);
    if (plant_variant == PlantLinear) check_small_entries();

    // The lower-limited samples (outphasing of a half turn, entry 32) need
    // T1 - T2 of the sign of the plant's branch phase difference there
    if (plant_variant == PlantHarsh || plant_variant == PlantMirror) begin
      env.read(RegT1Active + 12'(4 * 32), data);
      difference = entry_value(data);
      env.read(RegT2Active + 12'(4 * 32), data);
      difference -= entry_value(data);
      note($sformatf("T1[32] - T2[32] = %.3f degrees", real'(difference) * 360.0 / 16777216.0));
      if (plant_variant == PlantHarsh) begin
        check(difference < 0, "entry 32 does not narrow the outphasing below a half turn");
      end else begin
        check(difference > 0, "entry 32 does not take the outphasing across the half turn");
      end
    end
    env.read_bank();
    check_snr();
    write_dumps();
  endtask
endclass

// ----------------------------------------------------------------------------
// first_blocks: no refusal in the first 16 blocks from zero tables
// ----------------------------------------------------------------------------
class hds_dpd_first_blocks_test extends hds_dpd_target_test;
  function new();
    super.new("first_blocks");
  endfunction

  virtual function int unsigned watchdog_cycles();
    return 600_000;
  endfunction

  virtual task run();
    bit [31:0] refused;
    bit [31:0] updated;
    if (!load_waveform()) return;
    setup(PlantHarsh, $urandom_range(1, 255));
    env.start_adaptation();
    env.wait_decisions(16, 16 * 20_000);
    read_counters(refused, updated);
    check(env.regs.blocks_decided >= 16, "fewer than 16 blocks decided");
    check(refused == 0, $sformatf("%0d of the first %0d blocks refused", refused,
                                  env.regs.blocks_decided));
    check(updated >= 14, $sformatf("UPDATE_COUNT %0d after 16 blocks", updated));
    source.running = 1'b0;
    env.read_bank();
    check_snr();
  endtask
endclass

// ----------------------------------------------------------------------------
// delay_off_by_one: the plant one edge later or earlier than DELAY.D; every
// block is refused for quality and the tables stay zero
// ----------------------------------------------------------------------------
class hds_dpd_delay_off_by_one_test extends hds_dpd_target_test;
  function new();
    super.new("delay_off_by_one");
  endfunction

  virtual function int unsigned watchdog_cycles();
    return 600_000;
  endfunction

  virtual task run();
    int unsigned     blocks = 8;
    int unsigned     d = $urandom_range(2, 254);
    bit              later = $urandom_range(1);
    bit [31:0]       refused;
    bit [31:0]       updated;
    bit [31:0]       data;
    bit [31:0]       bank;
    bit [11:0]       addresses[4];
    longint unsigned started;
    longint unsigned expected;
    if (!load_waveform()) return;
    setup(PlantHarsh, d, later ? d + 1 : d - 1);
    env.read(RegBankStatus, bank);

    // Each refused block ends at its decision edge and the next takes the
    // pairs after it, so the blocks follow each other at 2^12 + 256 edges
    started = edge_now();
    env.start_adaptation();
    expected = longint'(blocks) * (4096 + DecisionEdges) + env.cfg.latency + d + 64;
    env.wait_decisions(blocks, expected);
    note($sformatf("%0d blocks decided in %0d cycles", env.regs.blocks_decided,
                   edge_now() - started));
    read_counters(refused, updated);
    check(refused == blocks, $sformatf("REFUSE_COUNT %0d after %0d blocks", refused, blocks));
    check(updated == 0, $sformatf("UPDATE_COUNT %0d with every block refused", updated));
    check(env.regs.blocks_refused == env.regs.blocks_decided && env.regs.passes == 0,
          $sformatf("%0d of %0d blocks refused, %0d passes", env.regs.blocks_refused,
                    env.regs.blocks_decided, env.regs.passes));
    env.read(RegLastPass, data);
    check(data[9:8] == 2'(ReasonQuality), $sformatf("LAST_PASS.REASON %0d, quality expected",
                                                    data[9:8]));
    env.read(RegLastQuality, data);
    check(data[15:0] < QminReset[15:0],
          $sformatf("LAST_QUALITY %0d of a refused block at or above QMIN", data[15:0]));
    env.read(RegBankStatus, data);
    check(data[BankPtr] == bank[BankPtr], "the bank swapped with every block refused");

    // Both copies still zero
    addresses = '{RegT1Active, RegT2Active, RegT1Shadow, RegT2Shadow};
    for (int b = 0; b < Entries; b++) begin
      foreach (addresses[k]) begin
        env.read(addresses[k] + 12'(4 * b), data);
        check(data == 32'h0, $sformatf("entry %0d at 0x%03h is 0x%08h after refused blocks", b,
                                       addresses[k] + 12'(4 * b), data));
      end
    end
    source.running = 1'b0;
    check_snr();
  endtask
endclass

// ----------------------------------------------------------------------------
// adapt_period: swap to swap within 16,384 cycles at 4,096-pair blocks and
// d = 255 with continuous traffic
// ----------------------------------------------------------------------------
class hds_dpd_adapt_period_test extends hds_dpd_target_test;
  function new();
    super.new("adapt_period");
  endfunction

  virtual function int unsigned watchdog_cycles();
    return 600_000;
  endfunction

  virtual task run();
    int unsigned     updates = 8;
    longint unsigned longest = 0;
    if (!load_waveform()) return;
    setup(PlantHarsh, 255);
    watch_updates(1'b0);
    run_updates(updates, 64);
    check(publish_edges.size() >= updates, $sformatf("%0d updates published",
                                                     publish_edges.size()));
    for (int k = 1; k < publish_edges.size(); k++) begin
      longint unsigned period = publish_edges[k] - publish_edges[k-1];
      if (period > longest) longest = period;
      check(period <= 16_384, $sformatf("updates %0d and %0d are %0d cycles apart", k, k + 1,
                                        period));
    end
    note($sformatf("longest swap-to-swap period %0d cycles over %0d updates", longest,
                   publish_edges.size()));
    check_snr();
  endtask
endclass

// ----------------------------------------------------------------------------
// throughput: every pair of a block counts. With continuous traffic and a
// beat at every edge a block is 2^L consecutive edges. REFUSE_COUNT and
// LAST_QUALITY, which change at the decision edge, are read back to back,
// and the scoreboard compares every read with the model at its edge. Zero
// feedback first (refused blocks, one every 2^L + 256 edges), then the
// plant, whose tables the model predicts bit for bit from exactly those
// pairs.
// ----------------------------------------------------------------------------
class hds_dpd_throughput_test extends hds_dpd_target_test;
  bit          polling;
  bit          spaced;
  int unsigned polls;

  function new();
    super.new("throughput");
  endfunction

  virtual function int unsigned watchdog_cycles();
    return 800_000;
  endfunction

  task poll();
    bit [31:0] data;
    polling = 1'b1;
    fork
      while (polling) begin
        env.read(RegRefuseCount, data);
        env.read(RegLastQuality, data);
        polls += 2;

        // Leaves the bus to the sweeper, which clears SWAPPED after a swap
        if (spaced) env.next_cycle();
      end
    join_none
  endtask

  virtual task run();
    int unsigned     log2 = $urandom_range(12, 13);
    int unsigned     d = $urandom_range(1, 255);
    longint unsigned decisions[$];
    int unsigned     decided;
    bit [31:0]       refused;
    bit [31:0]       updated;
    if (!load_waveform()) return;
    setup(PlantZero, d);
    plant_log.restart_meter(1'b0);
    env.set_block(log2);
    note($sformatf("blocks of 2^%0d pairs", log2));
    poll();

    // Zero feedback: every block refused for energy
    env.start_adaptation();
    decided = env.regs.blocks_decided;
    while (decisions.size() < 5) begin
      env.next_cycle();
      if (env.regs.blocks_decided != decided) begin
        decided = env.regs.blocks_decided;
        decisions.push_back(env.regs.last_decision);
      end
      if (edge_now() > 400_000) break;
    end
    for (int k = 1; k < decisions.size(); k++) begin
      check(decisions[k] - decisions[k-1] == (longint'(1) << log2) + DecisionEdges,
            $sformatf("blocks decided at edges %0d and %0d, %0d apart", decisions[k-1],
                      decisions[k], decisions[k] - decisions[k-1]));
    end
    check(env.regs.blocks_refused == env.regs.blocks_decided,
          "a block was accepted on zero feedback");

    // The plant: every pair of each block enters the bin sums
    spaced = 1'b1;
    env.set_ctrl(1'b1);
    env.fb.use_plant(FbPlantOut, PlantHarsh, plant_seed, d, int'(amp1), int'(amp2), snr_db);
    plant_log.restart_meter(1'b1);
    env.start_adaptation();
    env.wait_updates(3, 5 * 40_000);
    polling = 1'b0;
    env.wait_cycles(8);
    read_counters(refused, updated);
    check(updated == 3, $sformatf("UPDATE_COUNT %0d, 3 expected", updated));
    note($sformatf("%0d reads of REFUSE_COUNT and LAST_QUALITY", polls));
    check(polls > 1000, "too few reads during the blocks");
    source.running = 1'b0;
    env.read_bank();
    check_snr();
  endtask
endclass

// ----------------------------------------------------------------------------
// Factory
// ----------------------------------------------------------------------------
function automatic hds_dpd_base_test create_target_test(string name);
  case (name)
    "converge": begin
      hds_dpd_plant_target_test test = new("converge", PlantHarsh, 64);
      return test;
    end
    "converge_48db": begin
      hds_dpd_plant_target_test test = new("converge_48db", PlantHarsh, 64, TargetSnrDb - 2.0);
      return test;
    end
    "mirror": begin
      hds_dpd_plant_target_test test = new("mirror", PlantMirror, 64);
      return test;
    end
    "linear": begin
      hds_dpd_plant_target_test test = new("linear", PlantLinear, 8);
      return test;
    end
    "lower_limit": begin
      hds_dpd_plant_target_test test = new("lower_limit", PlantHarsh, 16);
      return test;
    end
    "lower_limit_mirror": begin
      hds_dpd_plant_target_test test = new("lower_limit_mirror", PlantMirror, 16);
      return test;
    end
    "first_blocks": begin
      hds_dpd_first_blocks_test test = new();
      return test;
    end
    "delay_off_by_one": begin
      hds_dpd_delay_off_by_one_test test = new();
      return test;
    end
    "adapt_period": begin
      hds_dpd_adapt_period_test test = new();
      return test;
    end
    "throughput": begin
      hds_dpd_throughput_test test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
