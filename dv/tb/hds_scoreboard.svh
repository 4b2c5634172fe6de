// ============================================================================
// hds_scoreboard.svh : predicts and checks every output slot
// ============================================================================

// One slot of the sample path, with the bank copies that its tags name
class hds_slot;
  longint unsigned edge_index;
  bit              valid;
  bit [31:0]       tdata;
  bit [15:0]       gain;
  hds_branch_set   branch;
  bit              evaluated;
  int              phase1;
  int              phase2;
  int              i1;
  int              q1;
  int              i2;
  int              q2;
  int              flags;

  function void evaluate();
    hds_model_sample(int'(tdata), int'(valid), int'(gain), int'(branch.a1), int'(branch.a2),
                     int'(branch.offset1), int'(branch.offset2),
                     phase1, phase2, i1, q1, i2, q2, flags);
    evaluated = 1'b1;
  endfunction
endclass

// Outputs of one cycle kept until the bank set of their slot is known
class hds_deferred;
  hds_slot  slot;
  hds_cycle cycle;

  function new(hds_slot slot, hds_cycle cycle);
    this.slot  = slot;
    this.cycle = cycle;
  endfunction
endclass

class hds_scoreboard;
  hds_config           cfg;
  hds_reg_model        regs;
  hds_coverage         coverage;
  mailbox #(hds_cycle) cycles;

  hds_slot             pipe[$];
  hds_deferred         deferred[$];
  longint unsigned     active_edges;
  longint unsigned     processed_edge;

  // Statistics
  int unsigned         slots_checked;
  int unsigned         valid_checked;
  int unsigned         idle_checked;
  int unsigned         idle_pair_checked;
  int unsigned         reset_cycles;
  int unsigned         real_count;
  real                 real_max[2];
  real                 real_sum_sq[2];
  real                 level_min_db;
  real                 level_max_db;
  int unsigned         level_count;
  longint unsigned     first_valid_out_edge;

  // Stream state for gap coverage
  int unsigned         gap_run;
  bit                  seen_beat;
  int                  swap_kind_before = -1;

  // Dump of valid output samples
  int                  samples_fd;
  bit                  dump_enable;


  function new(hds_config cfg, hds_reg_model regs, hds_coverage coverage,
               mailbox #(hds_cycle) cycles);
    this.cfg              = cfg;
    this.regs             = regs;
    this.coverage         = coverage;
    this.cycles           = cycles;
    this.dump_enable      = cfg.dump_samples;
    this.level_min_db     = 1.0e9;
    this.level_max_db     = -1.0e9;
  endfunction

  function void open_dump();
    string path = {cfg.out_dir, "/samples.txt"};
    if (!dump_enable) return;
    samples_fd = $fopen(path, "w");
    if (samples_fd == 0) hds_log::error($sformatf("cannot write %s", path));
  endfunction

  function void close_dump();
    if (samples_fd != 0) $fclose(samples_fd);
    samples_fd = 0;
  endfunction

  task run();
    hds_cycle cycle;
    forever begin
      cycles.get(cycle);
      process(cycle);
    end
  endtask

  // --------------------------------------------------------------------------
  // One edge: check the outputs registered at the edge before, then let the
  // slot of this edge enter
  // --------------------------------------------------------------------------
  function void process(hds_cycle cycle);
    hds_slot  slot;
    bit [2:0] flags;
    bit [2:0] flags_known;
    int       si;
    int       sq;
    int       saturated;

    processed_edge = cycle.edge_index;
    hds_log::check(!cycle.control_unknown,
                   "unknown value on tready, pready, out_valid or irq");

    // Reset
    if (!cycle.rst_n) begin
      check_in_reset(cycle);
      if (active_edges > 0 || pipe.size() > 0) begin
        coverage.sample_reset(pipe.size() > 0 && has_valid_in_flight() ? ResetTraffic : ResetIdle);
      end
      pipe.delete();
      active_edges = 0;
      gap_run      = 0;
      seen_beat    = 1'b0;
      regs.reset();
      return;
    end

    check_outputs(cycle);
    check_ready(cycle);

    // The slot of this edge, with the pointers before the edge
    active_edges++;
    slot            = new();
    slot.edge_index = cycle.edge_index;
    slot.valid      = cycle.accepted();
    slot.tdata      = slot.valid ? cycle.s_tdata : 32'h0;
    slot.gain       = regs.active_gain();
    slot.branch     = regs.active_branch();
    flags_known     = 3'b111;
    if (slot.branch.known) begin
      slot.evaluate();
      flags = {slot.flags[2], slot.flags[1], slot.flags[0]};
    end else begin
      hds_model_gain(int'(slot.tdata), int'(slot.gain), si, sq, saturated);
      flags       = {2'b00, saturated[0]};
      flags_known = 3'b001;
    end
    if (slot.valid) begin
      coverage.sample_slot(flags[0], flags[1], flags[2], slot.evaluated && slot.flags[3]);
    end
    sample_gap(cycle);
    regs.step(cycle, slot.valid, flags, flags_known);
    sample_events();
    pipe.push_back(slot);
  endfunction

  function bit has_valid_in_flight();
    foreach (pipe[index]) if (pipe[index].valid) return 1'b1;
    return 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Port checks
  // --------------------------------------------------------------------------
  function void check_in_reset(hds_cycle cycle);
    reset_cycles++;
    hds_log::check(!cycle.out_valid, "out_valid high in reset");
    hds_log::check(!cycle.s_tready, "s_axis_tready high in reset");
    hds_log::check(!cycle.f_tready, "fb_axis_tready high in reset");
    hds_log::check(!cycle.pready, "pready high in reset");
    hds_log::check(!cycle.irq, "irq high in reset");
  endfunction

  // Feedback ready rises at the first edge after reset, so that edge still
  // samples it low and no feedback beat is accepted there
  function void check_ready(hds_cycle cycle);
    bit feedback_ready = cfg.cal && active_edges > 0;
    hds_log::check(cycle.s_tready == regs.enable,
                   $sformatf("s_axis_tready %0d with enable %0d", cycle.s_tready, regs.enable));
    hds_log::check(cycle.f_tready == feedback_ready,
                   $sformatf("fb_axis_tready %0d %0d edges after reset, expected %0d (CAL = %0d)",
                             cycle.f_tready, active_edges, feedback_ready, cfg.cal));
  endfunction

  function void check_outputs(hds_cycle cycle);
    hds_slot     slot;
    hds_deferred waiting;

    // The edge before was in reset: only the valid strobe is defined
    if (active_edges == 0) begin
      hds_log::check(!cycle.out_valid, "out_valid high in the first cycle after reset");
      return;
    end

    hds_log::check(!cycle.data_unknown,
                   $sformatf("unknown value on the branch outputs %0d edges after reset",
                             active_edges));

    // No slot that entered after reset has arrived yet
    if (active_edges <= cfg.output_delay) begin
      check_idle_pair(cycle);
      return;
    end

    slot = pipe.pop_front();
    if (slot.edge_index + cfg.output_delay + 1 != cycle.edge_index) begin
      hds_log::error($sformatf("scoreboard lost its slots: slot of edge %0d at edge %0d",
                               slot.edge_index, cycle.edge_index));
    end
    if (!slot.branch.known) begin
      waiting = new(slot, cycle);
      deferred.push_back(waiting);
      return;
    end
    compare_slot(slot, cycle);
  endfunction

  function void check_idle_pair(hds_cycle cycle);
    bit [13:0] amplitude = cfg.cartesian ? 14'(CartAmplitude) : 14'd0;
    idle_pair_checked++;
    if (cycle.out_valid || cycle.phase1 != IdlePhase1 || cycle.phase2 != IdlePhase2 ||
        cycle.i1 != 14'd0 || cycle.q1 != amplitude || cycle.i2 != 14'd0 ||
        cycle.q2 != 14'(-int'(amplitude))) begin
      hds_log::error($sformatf({"idle pair expected %0d edges after reset: valid %0d, phases ",
                                "0x%04h 0x%04h, I/Q (%0d, %0d) (%0d, %0d)"},
                               active_edges, cycle.out_valid, cycle.phase1, cycle.phase2,
                               $signed(cycle.i1), $signed(cycle.q1), $signed(cycle.i2),
                               $signed(cycle.q2)));
    end else begin
      hds_log::passed();
    end
    check_level(cycle);
  endfunction

  // Bank sets read back later release the outputs that waited for them
  function void release_deferred();
    while (deferred.size() > 0 && deferred[0].slot.branch.known) begin
      compare_slot(deferred[0].slot, deferred[0].cycle);
      void'(deferred.pop_front());
    end
  endfunction

  function void compare_slot(hds_slot slot, hds_cycle cycle);
    bit [15:0] phase1;
    bit [15:0] phase2;
    bit [13:0] i1;
    bit [13:0] q1;
    bit [13:0] i2;
    bit [13:0] q2;

    if (!slot.evaluated) slot.evaluate();
    phase1 = 16'(slot.phase1);
    phase2 = 16'(slot.phase2);
    i1     = cfg.cartesian ? 14'(slot.i1) : 14'd0;
    q1     = cfg.cartesian ? 14'(slot.q1) : 14'd0;
    i2     = cfg.cartesian ? 14'(slot.i2) : 14'd0;
    q2     = cfg.cartesian ? 14'(slot.q2) : 14'd0;

    slots_checked++;
    if (cycle.out_valid != slot.valid || cycle.phase1 != phase1 || cycle.phase2 != phase2 ||
        cycle.i1 != i1 || cycle.q1 != q1 || cycle.i2 != i2 || cycle.q2 != q2) begin
      hds_log::error($sformatf({"slot of edge %0d (%s, tdata 0x%08h, gain 0x%04h, %s): ",
                                "seen valid %0d phases 0x%04h 0x%04h I/Q (%0d, %0d) (%0d, %0d), ",
                                "expected valid %0d phases 0x%04h 0x%04h I/Q (%0d, %0d) (%0d, %0d)"},
                               slot.edge_index, slot.valid ? "valid" : "idle", slot.tdata,
                               slot.gain, slot.branch.image(), cycle.out_valid, cycle.phase1,
                               cycle.phase2, $signed(cycle.i1), $signed(cycle.q1),
                               $signed(cycle.i2), $signed(cycle.q2), slot.valid, phase1, phase2,
                               $signed(i1), $signed(q1), $signed(i2), $signed(q2)));
    end else begin
      hds_log::passed();
    end

    if (slot.valid) begin
      valid_checked++;
      if (first_valid_out_edge == 0) first_valid_out_edge = cycle.edge_index - 1;
      compare_real(slot, cycle);
      dump(slot, cycle);
    end else begin
      idle_checked++;
    end
    check_level(cycle);
  endfunction

  // Branch phases within 4 LSB of the double-precision model
  function void compare_real(hds_slot slot, hds_cycle cycle);
    real expected_phase[2];
    real error;
    bit [15:0] seen[2];
    hds_real_sample(int'(slot.tdata), 1, int'(slot.gain), int'(slot.branch.a1),
                    int'(slot.branch.a2), int'(slot.branch.offset1), int'(slot.branch.offset2),
                    expected_phase[0], expected_phase[1]);
    seen[0] = cycle.phase1;
    seen[1] = cycle.phase2;
    real_count++;
    for (int branch = 0; branch < 2; branch++) begin
      error = real'(seen[branch]) - expected_phase[branch] * 65536.0;
      error = error - 65536.0 * $floor(error / 65536.0 + 0.5);
      if (error < 0.0) error = -error;
      if (error > real_max[branch]) real_max[branch] = error;
      real_sum_sq[branch] += error * error;
      if (error > PhaseMaxLsb) begin
        hds_log::error($sformatf({"branch %0d phase 0x%04h is %.2f LSB from the real model ",
                                  "(tdata 0x%08h gain 0x%04h %s)"},
                                 branch + 1, seen[branch], error, slot.tdata, slot.gain,
                                 slot.branch.image()));
      end
    end
  endfunction

  // Cartesian amplitude within 0.01 dB of A on every cycle
  function void check_level(hds_cycle cycle);
    real level;
    bit [13:0] i_word[2];
    bit [13:0] q_word[2];
    if (!cfg.cartesian) begin
      hds_log::check(cycle.i1 == 0 && cycle.q1 == 0 && cycle.i2 == 0 && cycle.q2 == 0,
                     "I/Q outputs not zero in the phase-only build");
      return;
    end
    i_word[0] = cycle.i1;
    q_word[0] = cycle.q1;
    i_word[1] = cycle.i2;
    q_word[1] = cycle.q2;
    for (int branch = 0; branch < 2; branch++) begin
      level = cart_level_db(i_word[branch], q_word[branch]);
      level_count++;
      if (level < level_min_db) level_min_db = level;
      if (level > level_max_db) level_max_db = level;
      if (level > CartLevelDb || level < -CartLevelDb) begin
        hds_log::error($sformatf("branch %0d I/Q (%0d, %0d) is %.4f dB from the amplitude %0d",
                                 branch + 1, $signed(i_word[branch]), $signed(q_word[branch]),
                                 level, CartAmplitude));
      end
    end
  endfunction

  function void dump(hds_slot slot, hds_cycle cycle);
    if (samples_fd == 0) return;
    $fdisplay(samples_fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
              slot.tdata, slot.gain, slot.branch.a1, slot.branch.a2, slot.branch.offset1,
              slot.branch.offset2, cycle.phase1, cycle.phase2, $signed(cycle.i1),
              $signed(cycle.q1), $signed(cycle.i2), $signed(cycle.q2));
  endfunction

  // --------------------------------------------------------------------------
  // Coverage of the stream and of the register events
  // --------------------------------------------------------------------------
  function void sample_gap(hds_cycle cycle);
    if (!regs.enable) begin
      gap_run   = 0;
      seen_beat = 1'b0;
      return;
    end
    if (cycle.s_tvalid) begin
      if (gap_run > 0) coverage.sample_gap(gap_run, !seen_beat);
      gap_run   = 0;
      seen_beat = 1'b1;
    end else begin
      gap_run++;
    end
  endfunction

  // A swap meets an underflow when the underflow cycle is the decision edge
  // or the edge at which the pointers change
  function void sample_events();
    hds_reg_events events = regs.events;
    bit underflow = events.underflow_cycle;
    if (swap_kind_before >= 0 && underflow) coverage.sample_swap(swap_kind_before, 1'b1);
    swap_kind_before = -1;
    if (events.strobe_swap) begin
      swap_kind_before = events.branch_swap ? SwapBoth : SwapGainOnly;
      coverage.sample_swap(swap_kind_before, underflow);
    end
    if (events.commit) begin
      swap_kind_before = SwapCommit;
      coverage.sample_swap(SwapCommit, underflow);
    end
    if (events.missed) coverage.sample_swap(events.strobe_while_preparing ? SwapMissedPreparing :
                                            SwapMissed, underflow);
    if (events.apb_held) coverage.sample_apb(ApbErrorNone, events.apb_strb, 1'b1);
    else if (events.apb_done) coverage.sample_apb(events.error_kind, events.apb_strb, 1'b0);
  endfunction

  // --------------------------------------------------------------------------
  // End of test
  // --------------------------------------------------------------------------
  function real rms(int branch);
    if (real_count == 0) return 0.0;
    return $sqrt(real_sum_sq[branch] / real'(real_count));
  endfunction

  function void final_checks();
    if (deferred.size() > 0) begin
      hds_log::error($sformatf("%0d output slots never checked: their bank set was not read back",
                               deferred.size()));
    end
    if (real_count >= RmsMinimumSamples) begin
      for (int branch = 0; branch < 2; branch++) begin
        hds_log::check(rms(branch) <= PhaseRmsLsb,
                       $sformatf("branch %0d phase error %.3f LSB RMS against the real model",
                                 branch + 1, rms(branch)));
      end
    end
  endfunction

  function string summary();
    return $sformatf({"slots checked %0d (valid %0d, idle %0d), idle pair %0d, reset cycles %0d; ",
                      "real model: %0d samples, branch 1 max %.3f rms %.3f LSB, branch 2 max %.3f ",
                      "rms %.3f LSB; Cartesian level %.5f to %.5f dB over %0d words"},
                     slots_checked, valid_checked, idle_checked, idle_pair_checked, reset_cycles,
                     real_count, real_max[0], rms(0), real_max[1], rms(1),
                     level_count > 0 ? level_min_db : 0.0, level_count > 0 ? level_max_db : 0.0,
                     level_count);
  endfunction
endclass
