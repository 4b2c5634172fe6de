// ============================================================================
// hds_cal_top_tests.svh : top-level calibration tests
// ============================================================================

// ----------------------------------------------------------------------------
// cal_converge: mismatch up to 1 dB and 10 degrees, 50 dB SNR, k = 1, eight
// blocks; the feedback-path phase is drawn over the whole turn
// ----------------------------------------------------------------------------
class hds_cal_converge_test extends hds_cal_test;
  real path_low;
  real path_high;
  bit  extreme;

  function new(string name = "cal_converge");
    super.new(name);
    path_low  = -0.5;
    path_high = 0.5;
  endfunction

  virtual task run();
    real gain_db;
    real phase_deg;
    real path_turns;
    int  latency;

    latency = 1 + int'($urandom_range(0, 60));
    start(latency, latency, 1);
    gain_db    = rng.uniform_range(-1.0, 1.0);
    phase_deg  = rng.uniform_range(-10.0, 10.0);
    if (extreme) begin
      gain_db   = rng.uniform() < 0.5 ? -1.0 : 1.0;
      phase_deg = rng.uniform() < 0.5 ? -10.0 : 10.0;
    end
    path_turns = rng.uniform_range(path_low, path_high);
    set_plant(gain_db, phase_deg, path_turns, rng.uniform_range(0.8, 1.6));
    enable_cal();
    measure_residual(active);
    note($sformatf("starting residual %.4f dB %.3f degrees, d = %0d", residual_db, residual_deg,
                   delay));
    run_accepted(8, 8);
    check_residual("after eight blocks");
    report();
  endtask
endclass

// Feedback-path phase within 5 degrees of half a turn, branch phases of
// opposite sign, the case in which the offset target must be wrapped
class hds_cal_converge_wrap_test extends hds_cal_converge_test;
  function new();
    super.new("cal_converge_wrap");
    path_low  = 0.5 - 5.0 / 360.0;
    path_high = 0.5 + 5.0 / 360.0;
    extreme   = 1'b1;
  endfunction
endclass

// ----------------------------------------------------------------------------
// cal_delay_off: d one sample late and one sample early, refused on every
// block with the coefficients unchanged
// ----------------------------------------------------------------------------
class hds_cal_delay_off_test extends hds_cal_test;
  function new();
    super.new("cal_delay_off");
  endfunction

  virtual task run();
    block_t       block;
    bank_fields_t earlier;
    bank_fields_t later;
    int           latency = 20 + int'($urandom_range(0, 40));
    int           commits;

    start(latency + 1, latency, 1);
    set_plant(0.8, -7.0, rng.uniform(), 1.2);
    read_active(earlier);
    enable_cal();
    commits = env.regs.commit_count;
    for (int index = 0; index < 4; index++) begin
      if (index == 2) set_delay(latency - 1, latency);
      next_block(block);
      if (block.f == 0) break;
      check_block(block);
      check(last.refused && last.reason == 1,
            $sformatf("d = %0d against a plant delay of %0d: block not refused for quality",
                      delay, latency));
    end
    read_active(later);
    check(later == earlier, "coefficients changed by refused blocks");
    check(accepted_total == 0, $sformatf("%0d blocks accepted with a wrong delay",
                                         accepted_total));
    check(env.regs.commit_count == commits, "a commit with a wrong delay");
    report();
  endtask
endclass

// ----------------------------------------------------------------------------
// cal_delay_ends: d = 0 and d = 255 exact
// ----------------------------------------------------------------------------
class hds_cal_delay_ends_test extends hds_cal_test;
  function new();
    super.new("cal_delay_ends");
  endfunction

  virtual function int unsigned watchdog_cycles();
    return 250_000;
  endfunction

  virtual task run();
    start(0, 0, 1);
    set_plant(-0.6, 6.0, rng.uniform(), 1.1);
    enable_cal();
    run_accepted(4, 4);

    disable_cal();
    set_delay(255, 255);
    env.wait_cycles(300);
    enable_cal();
    run_accepted(4, 4);
    check_residual("after eight blocks at both ends of the delay");
    report();
  endtask
endclass

// ----------------------------------------------------------------------------
// cal_gaps: feedback beats missing at random and in bursts, input gaps
// ----------------------------------------------------------------------------
class hds_cal_gaps_test extends hds_cal_test;
  function new();
    super.new("cal_gaps");
  endfunction

  virtual task run();
    int latency = 5 + int'($urandom_range(0, 20));
    start(latency, latency, 1);
    set_plant(0.9, 9.0, rng.uniform(), 1.4);
    feedback.plant.gap_rate = 0.12;
    source.gap_rate         = 0.02;
    enable_cal();
    run_accepted(8, 8);
    check_residual("after eight blocks with gaps");
    report();
  endtask
endclass

// ----------------------------------------------------------------------------
// cal_no_signal: no input samples, a silent receiver, and zero samples
// ----------------------------------------------------------------------------
class hds_cal_no_signal_test extends hds_cal_test;
  function new();
    super.new("cal_no_signal");
  endfunction

  virtual task run();
    block_t      block;
    bit [31:0]   count;
    bit [31:0]   zeros[$];

    start(3, 3, 1);
    set_plant(0.5, 5.0, rng.uniform(), 1.0);

    // No input: every reference is idle, nothing accumulates
    source.running = 1'b0;
    env.drain(16);
    enable_cal();
    env.wait_cycles(12000);
    env.apb.read(RegCalCount, count);
    check(count == 0, $sformatf("outcomes without input: CAL_COUNT 0x%08h", count));
    check(blocks.blocks.size() == 0 && blocks.sums.pairs == 0,
          "pairs accumulated without input");

    // Silent receiver: every block refused for energy
    feedback.silent = 1'b1;
    source.running  = 1'b1;
    next_block(block);
    check_block(block);
    check(last.refused && last.reason == 3, "silent receiver not refused for energy");

    // Zero input samples: branches in antiphase, refused as singular
    feedback.silent = 1'b0;
    disable_cal();
    repeat (5000) zeros.push_back(32'h0);
    source.words    = zeros;
    source.position = 0;
    env.wait_cycles(200);
    enable_cal();
    next_block(block);
    check_block(block);
    check(last.refused && last.reason == 2, "zero input not refused as singular");
    check(accepted_total == 0, "a block without signal was accepted");
    report();
  endtask
endclass

// ----------------------------------------------------------------------------
// cal_constant_envelope: a constant-envelope input is refused as singular
// ----------------------------------------------------------------------------
class hds_cal_constant_envelope_test extends hds_cal_test;
  function new();
    super.new("cal_constant_envelope");
  endfunction

  virtual task run();
    block_t    block;
    bit [31:0] words[$];
    real       angle;
    start(2, 2, 1);
    set_plant(-0.9, -9.0, rng.uniform(), 1.3);
    for (int index = 0; index < 6000; index++) begin
      angle = rng.uniform();
      words.push_back(hds_stimulus::pack(int'($floor(14000.0 * $cos(TurnRadians * angle) + 0.5)),
                                         int'($floor(14000.0 * $sin(TurnRadians * angle) + 0.5))));
    end
    source.words    = words;
    source.position = 0;
    env.wait_cycles(200);
    enable_cal();
    for (int index = 0; index < 2; index++) begin
      next_block(block);
      check_block(block);
      check(last.refused && last.reason == 2, "constant envelope not refused as singular");
    end
    check(accepted_total == 0, "a constant-envelope block was accepted");
    report();
  endtask
endclass

// ----------------------------------------------------------------------------
// cal_disable: calibration disabled in mid-block and in mid-solve, nothing
// written or swapped afterwards; enabled right after a strobe swap
// ----------------------------------------------------------------------------
class hds_cal_disable_test extends hds_cal_test;
  function new();
    super.new("cal_disable");
  endfunction

  virtual task run();
    block_t       block;
    bank_fields_t earlier;
    bank_fields_t later;
    bit [31:0]    count_before;
    bit [31:0]    count_after;
    bit [31:0]    bank_status;
    bit [31:0]    status_before;
    longint unsigned restart_edge;

    start(7, 7, 1);
    set_plant(0.7, 8.0, rng.uniform(), 1.2);
    enable_cal();
    run_accepted(1, 1);

    // Mid-block: the next block holds only pairs after the enable
    env.wait_cycles(2000);
    disable_cal();
    env.wait_cycles(100);
    enable_cal();
    restart_edge = blocks.last_restart_edge;
    next_block(block);
    check(block.f >= restart_edge + longint'(BlockPairs) + 7 + 7,
          $sformatf("block after the re-enable ended at edge %0d, restart at %0d", block.f,
                    restart_edge));
    check_block(block);

    // Mid-solve: the solve is abandoned, no outcome, no commit
    next_block(block);
    env.apb.write_at(block.f + 120, RegCtrl, CtrlEnable);
    read_active(earlier);
    env.apb.read(RegCalCount, count_before);
    env.apb.read(RegBankStatus, status_before);
    wait_edge(block.f + 1300);
    env.apb.read(RegCalCount, count_after);
    read_active(later);
    env.apb.read(RegBankStatus, bank_status);
    check(count_after == count_before, "an outcome after calibration was disabled in mid-solve");
    check(later == earlier, "the bank changed after calibration was disabled in mid-solve");
    check(!bank_status[BankCalPending], "an update pending after the disable");
    check(bank_status[BankBranchPtr] == status_before[BankBranchPtr],
          "the branch bank swapped after calibration was disabled in mid-solve");
    check_sums(block);
    env.wait_cycles(5000);
    read_active(later);
    check(later == earlier, "the bank changed while calibration was disabled");

    // A strobe swaps both banks one edge before the write that enables
    // calibration; the state loads from the new active copy
    env.write_branch(16'h4100, 16'h3F00, 16'h0040, 16'hFFC0);
    env.arm();
    env.wait_ready();
    enable_with_strobe();
    read_active(active);
    state = state_from_bank(active);
    check(active == bank_fields(16'h4100, 16'h3F00, 16'h0040, 16'hFFC0),
          "the strobe before the enable did not swap the branch bank");
    run_accepted(2, 2);
    report();
  endtask

  function bank_fields_t bank_fields(bit [15:0] a1, bit [15:0] a2, bit [15:0] offset1,
                                     bit [15:0] offset2);
    bank_fields_t fields;
    fields.a1      = a1;
    fields.a2      = a2;
    fields.offset1 = offset1;
    fields.offset2 = offset2;
    return fields;
  endfunction

  // Strobe sampled at edge e - 1, CTRL write completing at edge e
  task enable_with_strobe();
    longint unsigned access_edge = edge_now() + 6;
    fork
      env.strobe.pulse_at(access_edge - 1);
      env.apb.write_at(access_edge, RegCtrl, CtrlEnable | CtrlCalEn);
    join
  endtask
endclass

// ----------------------------------------------------------------------------
// cal_delay_change: d changed in mid-block and in mid-solve
// ----------------------------------------------------------------------------
class hds_cal_delay_change_test extends hds_cal_test;
  function new();
    super.new("cal_delay_change");
  endfunction

  virtual task run();
    block_t          block;
    bank_fields_t    earlier;
    bank_fields_t    later;
    bit [31:0]       count_before;
    bit [31:0]       count_after;
    bit [31:0]       status_before;
    bit [31:0]       bank_status;
    longint unsigned change_edge;

    start(11, 11, 1);
    set_plant(-0.4, 3.0, rng.uniform(), 1.0);
    enable_cal();
    run_accepted(1, 1);

    // Mid-block: restart with the new delay
    env.wait_cycles(1500);
    feedback.plant.latency = 12;
    delay = 12;
    env.apb.write(RegCalCfg, {21'h0, 3'(step), 8'(delay)});
    change_edge = edge_now();
    next_block(block);
    check(block.f >= change_edge + longint'(BlockPairs),
          $sformatf("block after the delay change ended at edge %0d, change at %0d", block.f,
                    change_edge));
    check_block(block);

    // Mid-solve: abandoned, nothing written or swapped
    next_block(block);
    env.apb.read(RegCalCount, count_before);
    read_active(earlier);
    feedback.plant.latency = 11;
    delay = 11;
    env.apb.read(RegBankStatus, status_before);
    env.apb.write_at(block.f + 100, RegCalCfg, {21'h0, 3'(step), 8'(delay)});
    wait_edge(block.f + 1300);
    env.apb.read(RegCalCount, count_after);
    read_active(later);
    env.apb.read(RegBankStatus, bank_status);
    check(count_after == count_before, "an outcome after the delay changed in mid-solve");
    check(!bank_status[BankCalPending] &&
          bank_status[BankBranchPtr] == status_before[BankBranchPtr],
          "an update pending or a swap after the delay changed in mid-solve");
    check(later == earlier, "the bank changed after the delay changed in mid-solve");
    check_sums(block);
    run_accepted(2, 2);
    report();
  endtask
endclass

// ----------------------------------------------------------------------------
// gain_armed_cal: a gain edit armed while calibration runs takes effect
// exactly at the frame strobe, after calibration commits
// ----------------------------------------------------------------------------
class hds_cal_gain_armed_test extends hds_cal_test;
  function new();
    super.new("gain_armed_cal");
  endfunction

  virtual task run();
    bit [31:0]       value;
    bit [31:0]       bank_status;
    int              commits;
    longint unsigned strobe_edge;

    start(4, 4, 1);
    set_plant(0.6, -6.0, rng.uniform(), 1.2);
    enable_cal();
    env.write_gain(16'h3A00);
    env.arm();
    commits = env.regs.commit_count;
    run_accepted(2, 2);
    env.apb.read(RegBankStatus, bank_status);
    check(bank_status[BankArmed], "a calibration commit cleared the armed state");
    env.apb.read(RegGainActive, value);
    check(value[15:0] == 16'h4000, "the gain changed before the frame strobe");
    check(env.regs.commit_count >= commits + 2, "no calibration commit before the strobe");

    strobe_edge = edge_now() + 3;
    env.strobe.pulse_at(strobe_edge);
    env.wait_cycles(2);
    env.apb.read(RegGainActive, value);
    check(value[15:0] == 16'h3A00, "the gain did not change at the frame strobe");
    env.apb.read(RegBankStatus, bank_status);
    check(!bank_status[BankArmed], "the frame strobe left the swap armed");
    env.apb.read(RegStatus, value);
    check(value[StSwapDone], "no SWAP_DONE after the frame strobe");
    run_accepted(1, 1);
    report();
  endtask
endclass

// ----------------------------------------------------------------------------
// cal_commit_closure: frame strobe swaps around and at a calibration commit
// ----------------------------------------------------------------------------
class hds_cal_commit_closure_test extends hds_cal_test;
  function new();
    super.new("cal_commit_closure");
  endfunction

  virtual function int unsigned watchdog_cycles();
    return 260_000;
  endfunction

  virtual task run();
    block_t          block;
    longint unsigned handshake;
    longint unsigned commit_edge;
    int              offsets[5] = '{-40, -1, 0, 1, 60};
    bit [31:0]       value;
    bit [15:0]       gain;

    start(3, 3, 1);
    set_plant(-0.8, 9.5, rng.uniform(), 1.3);
    enable_cal();
    foreach (offsets[index]) begin
      gain = 16'(16'h3800 + 16'h0100 * index);
      env.wait_open();
      env.write_gain(gain);
      env.arm();
      irqs.rises.delete();
      next_block(block);
      while (irqs.rises.size() == 0 && edge_now() < block.f + 1100) env.next_cycle();
      if (irqs.rises.size() == 0) begin
        fail("no accepted block to meet a strobe");
        break;
      end
      handshake   = irqs.rises[0];
      commit_edge = handshake + PrepareEdges;
      env.strobe.pulse_at(longint'(commit_edge) + longint'(offsets[index]));
      note($sformatf("strobe at the commit edge plus %0d", offsets[index]));
      check_block(block);
      env.apb.read(RegGainActive, value);
      check(value[15:0] == gain, $sformatf("gain 0x%04h after a strobe at the commit plus %0d",
                                           value[15:0], offsets[index]));
    end
    report();
  endtask
endclass

// ----------------------------------------------------------------------------
// cal_reset_d255: reset in mid-traffic, d = 255 from the first cycle after it
// ----------------------------------------------------------------------------
class hds_cal_reset_d255_test extends hds_cal_test;
  function new();
    super.new("cal_reset_d255");
  endfunction

  virtual function int unsigned watchdog_cycles();
    return 250_000;
  endfunction

  virtual task run();
    start(255, 255, 1);
    set_plant(0.5, 4.0, rng.uniform(), 1.1);
    feedback.keep_line = 1'b1;
    enable_cal();
    env.wait_cycles(3000);

    // Delay first, then the enables, as the first accesses after reset
    for (int order = 0; order < 2; order++) begin
      env.reset(3, 1'b0);
      if (order == 0) begin
        env.apb.write(RegCalCfg, {21'h0, 3'(step), 8'd255});
        env.write_ctrl(1'b1, 1'b1);
      end else begin
        env.write_ctrl(1'b1, 1'b1);
        env.apb.write(RegCalCfg, {21'h0, 3'(step), 8'd255});
      end
      env.apb.write(RegIntEn, 32'h1 << StCalAccept);
      accepted_total = 0;
      refused_total  = 0;
      blocks.blocks.delete();
      read_active(active);
      state = state_from_bank(active);
      blocks.sums.early_beats = 0;
      run_accepted(2, 2);
      check(blocks.sums.early_beats >= 200,
            $sformatf("only %0d beats arrived before the delay line was filled",
                      blocks.sums.early_beats));
    end
    report();
  endtask
endclass

// ----------------------------------------------------------------------------
// cal_fb_queue: a feedback source with a queue, calibration off for a while;
// enabling calibration does not shift the delay
// ----------------------------------------------------------------------------
class hds_cal_fb_queue_test extends hds_cal_test;
  function new();
    super.new("cal_fb_queue");
  endfunction

  virtual task run();
    start(9, 9, 1);
    set_plant(-0.7, -8.0, rng.uniform(), 1.2);
    feedback.plant.queue_depth = 4;
    env.wait_cycles(3000);
    check(feedback.max_queue <= 1,
          $sformatf("feedback queue reached %0d beats while calibration was off",
                    feedback.max_queue));
    enable_cal();
    run_accepted(3, 3);
    check(feedback.max_queue <= 1 && feedback.plant.dropped == 0,
          $sformatf("feedback queue reached %0d beats, %0d dropped", feedback.max_queue,
                    feedback.plant.dropped));
    report();
  endtask
endclass

// ----------------------------------------------------------------------------
// cal_recombine: after convergence the recombined output meets the sample
// path's target with the plant's mismatch (checked by the recombination
// script on the dumped samples)
// ----------------------------------------------------------------------------
class hds_cal_recombine_test extends hds_cal_test;
  function new();
    super.new("cal_recombine");
  endfunction

  virtual function int unsigned watchdog_cycles();
    return 300_000;
  endfunction

  virtual task run();
    bit [31:0] words[$];
    start(6, 6, 1);
    set_plant(1.0, -10.0, rng.uniform(), 1.2);
    enable_cal();
    run_accepted(8, 8);
    check_residual("after eight blocks");
    run_accepted(8, 8);
    check_residual("after sixteen blocks");

    // One contiguous pass of the OFDM stream with the converged bank
    disable_cal();
    source.running = 1'b0;
    env.drain(16);
    env.wait_cycles(300);
    check(env.scoreboard.deferred.size() == 0, "slots still wait for a bank read-back");
    write_plant_file();
    env.scoreboard.close_dump();
    env.scoreboard.open_dump();
    words = source.words;
    source.running = 1'b0;
    foreach (words[index]) env.sample.push(words[index]);
    env.drain();
    report();
  endtask
endclass

// ----------------------------------------------------------------------------
// cal_sums_latch: a LO read latches bits 47:32 of its sum for the HI read,
// across block ends, other reads, writes and reset. The feedback is silenced
// in every other block, so that the bits of Eyy change at every block end.
// ----------------------------------------------------------------------------
class hds_cal_sums_latch_test extends hds_cal_test;
  function new();
    super.new("cal_sums_latch");
  endfunction

  function bit [11:0] sum_addr(int index, bit high);
    return RegSumFirst + 12'(8 * index) + (high ? 12'h4 : 12'h0);
  endfunction

  function bit [15:0] high_of(longint sum);
    return 16'(sum >>> 32);
  endfunction

  task next_end(output block_t block);
    next_block(block);
    check(blocks.blocks.size() == 0, $sformatf("two blocks ended by edge %0d", block.f));
  endtask

  // Waits until the reference has taken the last pair of the next block, at
  // edge f, before its sums are copied
  task wait_last_pair(output block_t block);
    longint unsigned deadline = edge_now() + 12000;
    while (blocks.sums.completing.size() == 0 && edge_now() < deadline) env.next_cycle();
    if (blocks.sums.completing.size() == 0) begin
      fail("no block took its last pair within 12000 cycles");
      block.f = 0;
      return;
    end
    block = blocks.sums.completing[0];
  endtask

  task expect_low(int index, block_t block, string what);
    bit [31:0] value;
    env.apb.read(sum_addr(index, 1'b0), value);
    check(value == 32'(block.sums[index]),
          $sformatf("%s: SUM_%s_LO 0x%08h, block ending at edge %0d has 0x%08h", what,
                    sum_register_name(index), value, block.f, 32'(block.sums[index])));
  endtask

  // The other value is what the rule under test must not return, so the two
  // must differ for the case to count
  task expect_high(int index, bit [15:0] expected, bit [15:0] other, string what);
    bit [31:0] value;
    check(expected != other,
          $sformatf("%s: the case does not tell the rules apart (both 0x%04h)", what, expected));
    env.apb.read(sum_addr(index, 1'b1), value);
    note($sformatf("%s: SUM_%s_HI 0x%08h, expected 0x%04h, the other rule gives 0x%04h", what,
                   sum_register_name(index), value, expected, other));
    check(value == {16'h0, expected},
          $sformatf("%s: SUM_%s_HI 0x%08h, expected 0x%04h", what, sum_register_name(index),
                    value, expected));
  endtask

  virtual task run();
    block_t    first;
    block_t    second;
    block_t    third;
    block_t    fourth;
    block_t    fifth;
    bit [31:0] value;

    start(5, 5, 1);
    set_plant(0.5, 4.0, rng.uniform(), 1.2);
    enable_cal();

    // LO read before a block end, HI read after it: both from the earlier block
    next_end(first);
    expect_low(SumEyy, first, "LO before a block end");
    feedback.silent = 1'b1;
    next_end(second);
    expect_high(SumEyy, high_of(first.sums[SumEyy]), high_of(second.sums[SumEyy]),
                "HI after a block end");

    // A LO read of another sum in between: the HI read returns the live bits
    expect_low(SumEyy, second, "LO of EYY");
    expect_low(SumR11, second, "LO of R11 after LO of EYY");
    feedback.silent = 1'b0;
    next_end(third);
    expect_high(SumEyy, high_of(third.sums[SumEyy]), high_of(second.sums[SumEyy]),
                "HI of EYY after LO of R11");

    // HI read of another sum than the last LO read: live bits
    expect_low(SumR11, third, "LO of R11");
    expect_high(SumEyy, high_of(third.sums[SumEyy]), high_of(third.sums[SumR11]),
                "HI of EYY right after LO of R11");

    // Other reads, a HI read of another sum and a refused write keep the held
    // bits, and so does a block end; the held value is read twice
    expect_low(SumEyy, third, "LO of EYY");
    env.apb.read_expect(RegId, IdValue, '1, "ID between LO and HI");
    env.apb.read(RegCalCount, value);
    expect_high(SumR22, high_of(third.sums[SumR22]), high_of(third.sums[SumEyy]),
                "HI of R22 after LO of EYY");
    env.apb.write_expect_error(sum_addr(SumEyy, 1'b0), 32'hFFFF_FFFF, 4'b1111, "read-only sum");
    feedback.silent = 1'b1;
    next_end(fourth);
    expect_high(SumEyy, high_of(third.sums[SumEyy]), high_of(fourth.sums[SumEyy]),
                "HI of EYY held across reads, a write and a block end");
    expect_high(SumEyy, high_of(third.sums[SumEyy]), high_of(fourth.sums[SumEyy]),
                "HI of EYY read again");

    // A LO read whose setup phase follows edge f + 6 of the next block sees
    // bits 15:0 of the new sum and bits 47:16 of the old one, and latches the
    // old bits 47:32
    feedback.silent = 1'b0;
    wait_last_pair(fifth);
    if (fifth.f == 0) return;
    env.wait_until_edge(fifth.f + 7);
    env.apb.read(sum_addr(SumEyy, 1'b0), value);
    check(value == ((32'(fourth.sums[SumEyy]) & 32'hFFFF_0000) |
                    (32'(fifth.sums[SumEyy]) & 32'h0000_FFFF)),
          $sformatf("LO of EYY in the copy window: 0x%08h, old 0x%012h, new 0x%012h", value,
                    fourth.sums[SumEyy] & SumMask, fifth.sums[SumEyy] & SumMask));
    next_end(fifth);
    expect_high(SumEyy, high_of(fourth.sums[SumEyy]), high_of(fifth.sums[SumEyy]),
                "HI of EYY after a LO read in the copy window");

    // Reset empties the holding register
    expect_low(SumR11, fifth, "LO of R11 before reset");
    env.reset(3);
    env.wait_cycles(1);
    expect_high(SumR11, 16'h0, high_of(fifth.sums[SumR11]), "HI of R11 after reset");
    report();
  endtask
endclass

// ----------------------------------------------------------------------------
// cal_update_discard: a write that clears CAL_EN lands at the edge that takes
// an accepted block's update, one edge before it and one edge after it. No
// update is committed, and the branch shadow holds the active set again.
// ----------------------------------------------------------------------------
class hds_cal_update_discard_test extends hds_cal_test;
  function new();
    super.new("cal_update_discard");
  endfunction

  task read_shadow(output bank_fields_t fields);
    bit [31:0] value;
    env.apb.read(RegA1Shadow, value);
    fields.a1 = value[15:0];
    env.apb.read(RegA2Shadow, value);
    fields.a2 = value[15:0];
    env.apb.read(RegOffset1Shadow, value);
    fields.offset1 = value[15:0];
    env.apb.read(RegOffset2Shadow, value);
    fields.offset2 = value[15:0];
  endtask

  // No update pending or prepared, the branch bank open and not swapped
  task check_bank_quiet(bit [31:0] earlier, string what);
    bit [31:0] value;
    env.apb.read(RegBankStatus, value);
    check(!value[BankCalPending] && !value[BankPreparing] && !value[BankBranchClosed] &&
          value[BankBranchPtr] == earlier[BankBranchPtr],
          $sformatf("%s: BANK_STATUS 0x%02h, branch pointer before %0d", what, value[7:0],
                    earlier[BankBranchPtr]));
  endtask

  virtual task run();
    block_t          block;
    hds_cal_exact    exact;
    bank_fields_t    earlier;
    bank_fields_t    later;
    bank_fields_t    shadow;
    bit [31:0]       count_before;
    bit [31:0]       count_after;
    bit [31:0]       bank_before;
    longint unsigned handshake;
    longint unsigned change_edge;
    int              offsets[3] = '{0, -1, 1};
    string           what;

    start(5, 5, 1);
    set_plant(0.7, -8.0, rng.uniform(), 1.2);
    enable_cal();

    // A first block shows the update taken at the edge after the outcome edge
    run_accepted(1, 1);

    foreach (offsets[index]) begin
      next_block(block);
      if (block.f == 0) break;
      exact = new();
      exact.solve_block(block.sums, min_quality, nominal);
      if (exact.reason != 0) begin
        fail($sformatf("block ending at edge %0d is not accepted by the solver model (reason %0d)",
                       block.f, exact.reason));
        break;
      end
      handshake   = block.f + longint'(OutcomeAccepted) + 1;
      change_edge = longint'(handshake) + longint'(offsets[index]);
      what        = offsets[index] > 0 ?
                    $sformatf("CAL_EN cleared at the handshake edge +%0d", offsets[index]) :
                    $sformatf("CAL_EN cleared at the handshake edge %0d", offsets[index]);
      read_active(earlier);
      env.apb.read(RegCalCount, count_before);
      env.apb.read(RegBankStatus, bank_before);
      irqs.rises.delete();

      env.apb.write_at(change_edge, RegCtrl, CtrlEnable);
      check(env.apb.last_done_edge == change_edge,
            $sformatf("%s: the write completed at edge %0d, not %0d", what,
                      env.apb.last_done_edge, change_edge));
      note($sformatf("%s: block end %0d, handshake edge %0d, write at edge %0d", what, block.f,
                     handshake, change_edge));

      // Right after the change the shadow holds the active set
      check_bank_quiet(bank_before, {what, ", just after"});
      read_shadow(shadow);
      check(shadow == earlier,
            $sformatf("%s: shadow a1 0x%04h a2 0x%04h offsets 0x%04h 0x%04h, active a1 0x%04h a2 0x%04h offsets 0x%04h 0x%04h",
                      what, shadow.a1, shadow.a2, shadow.offset1, shadow.offset2, earlier.a1,
                      earlier.a2, earlier.offset1, earlier.offset2));

      // Past the edge at which a commit would have swapped and reopened the bank
      wait_edge(handshake + PrepareEdges + env.cfg.latency + 8);
      check_bank_quiet(bank_before, {what, ", after the commit's time"});
      read_active(later);
      check(later == earlier, $sformatf("%s: the active branch set changed", what));
      env.apb.read(RegCalCount, count_after);
      check(count_after[15:0] == count_before[15:0] + 16'd1 &&
            count_after[31:16] == count_before[31:16],
            $sformatf("%s: CAL_COUNT 0x%08h before, 0x%08h after, one accepted block expected",
                      what, count_before, count_after));
      check(irqs.rises.size() == 1 && irqs.rises[0] == handshake,
            $sformatf("%s: CAL_ACCEPT not raised at edge %0d alone", what, handshake));
      accepted_total++;
      blocks_checked++;

      // Calibration on again, its state loaded from the active set
      enable_cal();
    end

    // A later block commits a step from the active set, so nothing of the
    // discarded updates remains
    run_accepted(1, 1);
    report();
  endtask
endclass

// ----------------------------------------------------------------------------
// Factory
// ----------------------------------------------------------------------------
function automatic hds_base_test create_test(string name);
  hds_cal_converge_test converge;
  case (name)
    "cal_converge":          begin
      converge = new();
      return converge;
    end
    "cal_converge_extreme":  begin
      converge = new("cal_converge_extreme");
      converge.extreme = 1'b1;
      return converge;
    end
    "cal_converge_wrap":     begin
      hds_cal_converge_wrap_test test = new();
      return test;
    end
    "cal_delay_off":         begin
      hds_cal_delay_off_test test = new();
      return test;
    end
    "cal_delay_ends":        begin
      hds_cal_delay_ends_test test = new();
      return test;
    end
    "cal_gaps":              begin
      hds_cal_gaps_test test = new();
      return test;
    end
    "cal_no_signal":         begin
      hds_cal_no_signal_test test = new();
      return test;
    end
    "cal_constant_envelope": begin
      hds_cal_constant_envelope_test test = new();
      return test;
    end
    "cal_disable":           begin
      hds_cal_disable_test test = new();
      return test;
    end
    "cal_delay_change":      begin
      hds_cal_delay_change_test test = new();
      return test;
    end
    "gain_armed_cal":        begin
      hds_cal_gain_armed_test test = new();
      return test;
    end
    "cal_commit_closure":    begin
      hds_cal_commit_closure_test test = new();
      return test;
    end
    "cal_reset_d255":        begin
      hds_cal_reset_d255_test test = new();
      return test;
    end
    "cal_fb_queue":          begin
      hds_cal_fb_queue_test test = new();
      return test;
    end
    "cal_recombine":         begin
      hds_cal_recombine_test test = new();
      return test;
    end
    "cal_update_discard":    begin
      hds_cal_update_discard_test test = new();
      return test;
    end
    "cal_sums_latch":        begin
      hds_cal_sums_latch_test test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
