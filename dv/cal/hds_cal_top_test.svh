// ============================================================================
// hds_cal_top_test.svh : shared steps of the top-level calibration tests
// ============================================================================

// Rising edges of irq: an accepted block's update is taken at that edge
class hds_cal_irq_listener extends hds_cycle_listener;
  longint unsigned rises[$];
  bit              irq_before;

  virtual function void observe(hds_cycle cycle);
    if (!cycle.rst_n) begin
      irq_before = 1'b0;
      return;
    end
    // irq seen in this cycle was registered at the edge before
    if (cycle.irq && !irq_before) rises.push_back(cycle.edge_index - 1);
    irq_before = cycle.irq;
  endfunction
endclass

// Outcome of one block as read over APB
typedef struct {
  longint unsigned end_edge;
  bit              accepted;
  bit              refused;
  int              reason;
  int              quality;
  int              mag1;
  int              mag2;
  int              angle1;
  int              angle2;
  int              accepted_count;
  int              refused_count;
} cal_outcome_t;

class hds_cal_test extends hds_base_test;
  hds_cal_feedback       feedback;
  hds_cal_block_listener blocks;
  hds_cal_sum_view       sum_view;
  hds_cal_irq_listener   irqs;
  hds_cal_loop_source    source;
  hds_cal_rng            rng;
  longint unsigned       seed;

  // Settings written to the block
  int                    delay;
  int                    step;
  int                    min_quality;
  int                    nominal;

  // Reference state of the calibration unit
  cal_state_t            state;
  bank_fields_t          active;
  int                    accepted_total;
  int                    refused_total;
  int                    blocks_checked;
  int                    reason_count[4];
  cal_outcome_t          last;
  real                   residual_db;
  real                   residual_deg;

  function new(string name);
    super.new(name);
    step        = 1;
    min_quality = int'(ResetCalQmin);
    nominal     = int'(ResetCalNom);
  endfunction

  virtual function bit applies(hds_config cfg);
    return cfg.cal && cfg.cartesian;
  endfunction

  virtual function int unsigned watchdog_cycles();
    return 200_000;
  endfunction

  // --------------------------------------------------------------------------
  // Set-up
  // --------------------------------------------------------------------------
  task read_case(string file, ref bit [31:0] words[$]);
    int        fd;
    string     line;
    string     cases;
    bit [31:0] word;
    if (!$value$plusargs("HDS_CASES=%s", cases)) cases = "dv/tests/cases";
    fd = $fopen({cases, "/", file}, "r");
    if (fd == 0) begin
      fail($sformatf("cannot read the stimulus file %s/%s", cases, file));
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

  // Plant, reference, OFDM source; the tracker follows the commits
  task build();
    seed     = {32'($urandom()), 32'($urandom())};
    rng      = new(seed);
    feedback = new(env, seed ^ 64'h0123_4567_89AB_CDEF);
    blocks   = new(env);
    irqs     = new();
    source   = new();
    env.monitor.add_listener(blocks);
    env.monitor.add_listener(irqs);
    sum_view = new(blocks);
    env.regs.sum_view = sum_view;
    read_case("ofdm_64qam_seed1.hex", source.words);
    check(source.words.size() >= 4096, "the OFDM stimulus is too short");
    env.sample.source   = source;
    env.feedback.source = feedback;
    fork
      feedback.run();
    join_none
    note($sformatf("calibration test %s, plant seed 0x%016h", name, seed));
  endtask

  // Reset, enable, settings, interrupt for the tracker, samples running
  task start(int delay_setting, int latency, int step_setting = 1);
    build();
    delay                 = delay_setting;
    step                  = step_setting;
    feedback.plant.latency = latency > 0 ? latency : 1;
    feedback.predict      = latency == 0;
    start_enabled();
    env.apb.write(RegIntEn, 32'h1 << StCalAccept);
    env.start_tracker();
    write_settings();
    source.running = 1'b1;
  endtask

  task write_settings();
    env.apb.write(RegCalCfg, {21'h0, 3'(step), 8'(delay)});
    env.apb.write(RegCalQmin, {16'h0, 16'(min_quality)});
    env.apb.write(RegCalNom, {16'h0, 16'(nominal)});
  endtask

  task set_delay(int delay_setting, int latency);
    delay                  = delay_setting;
    feedback.plant.latency = latency > 0 ? latency : 1;
    feedback.predict       = latency == 0;
    env.apb.write(RegCalCfg, {21'h0, 3'(step), 8'(delay)});
  endtask

  // Calibration on; the state loads from the active copy, which cannot
  // change before the first commit
  task enable_cal();
    env.write_ctrl(1'b1, 1'b1);
    read_active(active);
    state = state_from_bank(active);
  endtask

  task disable_cal();
    env.write_ctrl(1'b1, 1'b0);
  endtask

  task read_active(output bank_fields_t fields);
    bit [31:0] value;
    env.apb.read(RegA1Active, value);
    fields.a1 = value[15:0];
    env.apb.read(RegA2Active, value);
    fields.a2 = value[15:0];
    env.apb.read(RegOffset1Active, value);
    fields.offset1 = value[15:0];
    env.apb.read(RegOffset2Active, value);
    fields.offset2 = value[15:0];
  endtask

  // --------------------------------------------------------------------------
  // Blocks
  // --------------------------------------------------------------------------
  task wait_edge(longint unsigned edge_index);
    while (edge_now() < edge_index) env.next_cycle();
  endtask

  // Waits for the next completed block of the reference
  task next_block(output block_t block, input int unsigned limit = 12000);
    longint unsigned deadline = edge_now() + longint'(limit);
    while (blocks.blocks.size() == 0 && edge_now() < deadline) env.next_cycle();
    if (blocks.blocks.size() == 0) begin
      fail($sformatf("no block ended within %0d cycles", limit));
      block.f = 0;
      return;
    end
    block = blocks.blocks.pop_front();
  endtask

  // The nine sums of the last completed block, read over APB
  task check_sums(block_t block);
    bit [31:0] low;
    bit [31:0] high;
    longint    value;
    if (blocks.blocks.size() != 0) begin
      fail($sformatf("block sums of edge %0d read after a later block ended", block.f));
      return;
    end
    for (int index = 0; index < NumSums; index++) begin
      env.apb.read(RegSumFirst + 12'(8 * index), low);
      env.apb.read(RegSumFirst + 12'(8 * index + 4), high);
      value = longint'({high[15:0], low});
      check(high[31:16] == 16'h0 && (value & SumMask) == (block.sums[index] & SumMask),
            $sformatf("block sum %s over APB: 0x%04h_%08h, model 0x%012h", sum_name(index),
                      high, low, block.sums[index] & SumMask));
    end
  endtask

  task read_outcome(output cal_outcome_t outcome);
    bit [31:0] count;
    bit [31:0] quality;
    bit [31:0] gain1;
    bit [31:0] gain2;
    env.apb.read(RegCalCount, count);
    env.apb.read(RegCalQuality, quality);
    env.apb.read(RegCalGain1, gain1);
    env.apb.read(RegCalGain2, gain2);
    outcome.accepted = int'(count[15:0]) != (accepted_total & 32'hFFFF);
    outcome.refused  = int'(count[31:16]) != (refused_total & 32'hFFFF);
    check(int'(count[15:0]) - (accepted_total & 32'hFFFF) + int'(count[31:16]) -
          (refused_total & 32'hFFFF) <= 1,
          $sformatf("counters moved from %0d/%0d to %0d/%0d in one block", accepted_total,
                    refused_total, count[15:0], count[31:16]));
    outcome.accepted_count = int'(count[15:0]);
    outcome.refused_count  = int'(count[31:16]);
    outcome.reason  = int'(quality[17:16]);
    outcome.quality = int'(quality[15:0]);
    outcome.mag1    = int'(gain1[15:0]);
    outcome.angle1  = int'(gain1[31:16]);
    outcome.mag2    = int'(gain2[15:0]);
    outcome.angle2  = int'(gain2[31:16]);
  endtask

  // Checks one block: sums, outcome against the double-precision solve, and
  // for an accepted block the committed bank against the update rule.
  // expect_outcome 0: the block must end without an outcome.
  task check_block(block_t block, bit expect_outcome = 1'b1);
    cal_outcome_t    outcome;
    hds_cal_solution solution;
    hds_cal_exact    exact;
    bank_fields_t    expected;
    bank_fields_t    committed;
    real             scale;
    real             ratio_unit;
    real             ratio_model;
    int              angle;

    wait_edge(block.f + 2);
    check_sums(block);
    wait_edge(block.f + longint'(SolveLimit) + 4);
    read_outcome(outcome);
    outcome.end_edge = block.f;
    blocks_checked++;

    if (!expect_outcome) begin
      check(!outcome.accepted && !outcome.refused,
            $sformatf("block ending at edge %0d has an outcome", block.f));
      return;
    end
    check(outcome.accepted || outcome.refused,
          $sformatf("block ending at edge %0d has no outcome within %0d cycles", block.f,
                    SolveLimit));
    if (!outcome.accepted && !outcome.refused) return;
    if (outcome.accepted) accepted_total++;
    else refused_total++;

    solution = new();
    solution.compute(block.sums, min_quality);
    exact = new();
    exact.solve_block(block.sums, min_quality, nominal);
    if (outcome.accepted) reason_count[0]++;
    else reason_count[outcome.reason]++;
    note($sformatf("block at edge %0d: %s reason %0d (model %0d), quality %0d (model %0d), G1 %0d/%0d, G2 %0d/%0d",
                   block.f, outcome.accepted ? "accepted" : "refused", outcome.accepted ? 0 :
                   outcome.reason, solution.reason, outcome.quality, solution.quality_code,
                   outcome.mag1, outcome.angle1, outcome.mag2, outcome.angle2));

    // Bit-exact solver results: the counter that moved, the reason, and the
    // fields of a solved block
    check(exact.range_errors == 0,
          $sformatf("block at edge %0d: solver model has %0d values outside their specified range, first: %s",
                    block.f, exact.range_errors, exact.range_note));
    check(outcome.accepted == (exact.reason == 0) && outcome.refused == (exact.reason != 0) &&
          outcome.accepted_count == (accepted_total & 32'hFFFF) &&
          outcome.refused_count == (refused_total & 32'hFFFF),
          $sformatf("block at edge %0d: CAL_COUNT accepted %0d refused %0d, expected %0d %0d from the solver model (reason %0d)",
                    block.f, outcome.accepted_count, outcome.refused_count,
                    (accepted_total - int'(outcome.accepted) + int'(exact.reason == 0)) & 32'hFFFF,
                    (refused_total - int'(outcome.refused) + int'(exact.reason != 0)) & 32'hFFFF,
                    exact.reason));
    if (outcome.refused) begin
      check(outcome.reason == exact.reason,
            $sformatf("block at edge %0d: reason %0d, solver model %0d", block.f, outcome.reason,
                      exact.reason));
    end
    if (exact.reason <= 1) begin
      check(outcome.quality == exact.quality && outcome.mag1 == exact.mag1 &&
            outcome.mag2 == exact.mag2 && outcome.angle1 == exact.angle1 &&
            outcome.angle2 == exact.angle2,
            $sformatf("block at edge %0d: quality %0d, magnitudes %0d %0d, angles %0d %0d; solver model %s",
                      block.f, outcome.quality, outcome.mag1, outcome.mag2, outcome.angle1,
                      outcome.angle2, exact.describe()));
    end

    // Reason against the double-precision solve
    if (solution.reason >= 2 || solution.exact_quality) begin
      check((outcome.accepted ? 0 : outcome.reason) == solution.reason,
            $sformatf("block at edge %0d: outcome reason %0d, model %0d", block.f,
                      outcome.accepted ? 0 : outcome.reason, solution.reason));
    end
    if (outcome.refused && outcome.reason >= 2) begin
      check(outcome.quality == last.quality && outcome.mag1 == last.mag1 &&
            outcome.mag2 == last.mag2 && outcome.angle1 == last.angle1 &&
            outcome.angle2 == last.angle2,
            "a singular or energy refusal changed the quality, magnitudes or angles");
    end
    last = outcome;
    if (outcome.refused && outcome.reason >= 2) return;
    if (solution.reason >= 2) return;

    // Quality refusal exactly below the minimum; accuracy for a good fit only
    if (outcome.quality < min_quality) begin
      check(outcome.refused, $sformatf("quality %0d below minimum %0d accepted",
                                       outcome.quality, min_quality));
    end else if (solution.fit > 0.0) begin
      check(outcome.accepted, $sformatf("quality %0d not below minimum %0d refused",
                                        outcome.quality, min_quality));
    end
    if (solution.bounded()) begin
      check(outcome.quality - solution.quality_code <= 4 &&
            solution.quality_code - outcome.quality <= 4,
            $sformatf("quality %0d, model %0d", outcome.quality, solution.quality_code));
      scale = solution.error_scale();
      if (outcome.mag1 != 0 && cabs(solution.gain1) > 0.0) begin
        ratio_unit  = real'(outcome.mag2) / real'(outcome.mag1);
        ratio_model = cabs(solution.gain2) / cabs(solution.gain1);
        check(solution.ratio_within(ratio_unit, ratio_model),
              $sformatf("magnitude ratio %f, model %f", ratio_unit, ratio_model));
      end else begin
        fail($sformatf("magnitude of G1 is %0d", outcome.mag1));
      end
      check(outcome.mag1 >= 32768 || outcome.mag2 >= 32768,
            $sformatf("neither magnitude (%0d, %0d) in 0x8000 to 0xFFFF", outcome.mag1,
                      outcome.mag2));
      angle = int'($floor(wrap_turns(carg(solution.gain1)) * 65536.0 + 0.5)) & 32'hFFFF;
      check(angle_distance(outcome.angle1, angle) <= 2.0 * scale,
            $sformatf("angle of G1 %0d, model %0d", outcome.angle1, angle));
      angle = int'($floor(wrap_turns(carg(solution.gain2)) * 65536.0 + 0.5)) & 32'hFFFF;
      check(angle_distance(outcome.angle2, angle) <= 2.0 * scale,
            $sformatf("angle of G2 %0d, model %0d", outcome.angle2, angle));
    end
    if (!outcome.accepted) return;

    // The update is taken at the edge after the outcome, where irq rises
    check(irqs.rises.size() != 0 &&
          irqs.rises[$] == block.f + longint'(OutcomeAccepted) + 1,
          $sformatf("accepted outcome of the block ending at edge %0d not seen on irq at edge %0d",
                    block.f, block.f + longint'(OutcomeAccepted) + 1));

    // The commit holds the rounded state after the step on the solver
    // model's results, or on the reported ones when the model refused
    if (exact.reason == 0) begin
      state = state_step(state, exact.mag1, exact.mag2, exact.angle1, exact.angle2, nominal, step);
    end else begin
      state = state_step(state, outcome.mag1, outcome.mag2, outcome.angle1, outcome.angle2,
                         nominal, step);
    end
    expected = state_round(state);
    wait_edge(block.f + longint'(SolveLimit) + 64);
    read_active(committed);
    active = committed;
    check(committed == expected,
          $sformatf("committed bank a1 0x%04h a2 0x%04h offsets 0x%04h 0x%04h, update rule gives a1 0x%04h a2 0x%04h offsets 0x%04h 0x%04h",
                    committed.a1, committed.a2, committed.offset1, committed.offset2,
                    expected.a1, expected.a2, expected.offset1, expected.offset2));
    measure_residual(committed);
  endtask

  function int angle_distance(int a, int b);
    int difference = (a - b) & 32'hFFFF;
    if (difference >= 32768) difference = 65536 - difference;
    return difference;
  endfunction

  // Remaining mismatch between the plant and the bank
  function void measure_residual(bank_fields_t bank);
    cplx_t effective1;
    cplx_t effective2;
    cplx_t ratio;
    effective1 = cscale(cmul(feedback.plant.gain1, polar(1.0, real'(bank.offset1) / 65536.0)),
                        1.0 / real'(bank.a1));
    effective2 = cscale(cmul(feedback.plant.gain2, polar(1.0, real'(bank.offset2) / 65536.0)),
                        1.0 / real'(bank.a2));
    ratio        = cdiv(effective2, effective1);
    residual_db  = db20(cabs(ratio));
    residual_deg = 360.0 * wrap_turns(carg(ratio));
  endfunction

  // Runs blocks until the given number of accepted ones, checking each
  task run_accepted(int count, int limit_blocks = 0);
    block_t block;
    int     target = accepted_total + count;
    int     seen = 0;
    if (limit_blocks == 0) limit_blocks = count + 2;
    while (accepted_total < target && seen < limit_blocks) begin
      next_block(block);
      if (block.f == 0) return;
      check_block(block);
      seen++;
      note($sformatf("after block %0d: residual %.5f dB %.4f degrees", blocks_checked,
                     residual_db, residual_deg));
    end
    check(accepted_total >= target, $sformatf("%0d of %0d blocks accepted", accepted_total,
                                              target));
  endtask

  // Residual after convergence, against the specification's target
  task check_residual(string what);
    bank_fields_t bank;
    read_active(bank);
    measure_residual(bank);
    note($sformatf("%s: residual %.5f dB %.4f degrees (bank a1 0x%04h a2 0x%04h offsets 0x%04h 0x%04h)",
                   what, residual_db, residual_deg, bank.a1, bank.a2, bank.offset1,
                   bank.offset2));
    $display("HDS_MEASURE %s residual_db %.5f residual_deg %.4f", name, residual_db,
             residual_deg);
    check(residual_db <= 0.02 && residual_db >= -0.02,
          $sformatf("%s: residual gain %.5f dB above 0.02 dB", what, residual_db));
    check(residual_deg <= 0.1 && residual_deg >= -0.1,
          $sformatf("%s: residual phase %.4f degrees above 0.1 degrees", what, residual_deg));
  endtask

  // Mismatch of the plant, split over both branches, and the feedback path
  function void set_plant(real gain_db, real phase_deg, real path_turns, real path_mag = 1.3);
    feedback.plant.set_mismatch(gain_db, phase_deg);
    feedback.plant.set_path(path_mag, path_turns);
    note($sformatf("plant: branch 2 against 1 %.3f dB %.3f degrees, feedback path %.2f degrees gain %.2f",
                   gain_db, phase_deg, 360.0 * path_turns, path_mag));
  endfunction

  function void write_plant_file();
    cplx_t unit1;
    cplx_t unit2;
    int    fd;
    feedback.plant.bank_units(real'(nominal), unit1, unit2);
    fd = $fopen({env.cfg.out_dir, "/plant.txt"}, "w");
    if (fd == 0) begin
      fail("cannot write plant.txt");
      return;
    end
    $fdisplay(fd, "%.12e %.12e %.12e %.12e", unit1.re, unit1.im, unit2.re, unit2.im);
    $fclose(fd);
  endfunction

  // Blocks of the reference that were not checked
  function void report();
    check(feedback.plant.saturations == 0,
          $sformatf("the plant clipped %0d feedback beats", feedback.plant.saturations));
    if (blocks.blocks.size() != 0) begin
      note($sformatf("%0d blocks ended after the last check", blocks.blocks.size()));
    end
    note($sformatf("%0d blocks checked, %0d accepted, %0d refused (quality %0d, singular %0d, energy %0d), %0d restarts",
                   blocks_checked, accepted_total, refused_total, reason_count[1],
                   reason_count[2], reason_count[3], blocks.restarts));
  endfunction
endclass
