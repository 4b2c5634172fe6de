// ============================================================================
// hds_dpd_adapt_tests.svh : adaptation, restart and reset tests
// ============================================================================

// ----------------------------------------------------------------------------
// offsets: nonzero o1 and o2 and unequal amplitudes in the reference
// ----------------------------------------------------------------------------
class hds_dpd_offsets_test extends hds_dpd_adapt_test;
  function new();
    super.new("offsets");
  endfunction

  virtual task run();
    start();
    env.write_shadow_scalars(16'h4800, 16'h3900, 16'h0123, 16'hFE80);
    env.swap_in();
    env.write_shadow_scalars(16'h4800, 16'h3900, 16'h0123, 16'hFE80);
    env.swap_in();
    env.set_ctrl(1'b1);
    traffic_with_plant();
    env.start_adaptation();
    updates(2);

    // A published update that changes the offsets restarts adaptation
    env.write_shadow_scalars(16'h4800, 16'h3900, 16'h0200, 16'h0040);
    updates(1);
    updates(1);
    env.read_status();
  endtask
endclass

// ----------------------------------------------------------------------------
// zero_feedback: every block refused for energy
// ----------------------------------------------------------------------------
class hds_dpd_zero_feedback_test extends hds_dpd_adapt_test;
  function new();
    super.new("zero_feedback");
  endfunction

  virtual task run();
    hds_dpd_random_source source = new(0);
    bit [31:0]            data;
    start();
    env.samples.source = source;
    env.fb.set_mode(FbZero);
    env.poll = 1'b1;
    env.write(RegDelay, 32'd3);
    env.write(RegIntEn, 32'h1);
    env.set_ctrl(1'b1, 1'b1);
    env.wait_decisions(3, 3 * 5000);
    env.read_status();
    check(env.regs.blocks_refused == env.regs.blocks_decided,
          $sformatf("%0d of %0d blocks refused", env.regs.blocks_refused, env.regs.blocks_decided));
    check(env.regs.last_decided_reason == ReasonEnergy, "the refusal was not for energy");
    check(env.regs.passes == 0, "a pass ran on zero feedback");
    env.read(RegLastQuality, data);

    // The plant with a threshold that refuses every block for quality, then
    // with a threshold of zero, which refuses nothing
    env.write(RegQmin, 32'hFFFF);
    env.fb.use_plant(FbPlantOut, PlantHarsh, int'($urandom()), 3);
    env.wait_decisions(2, 2 * 5000);
    check(env.regs.last_decided_reason == ReasonQuality, "the refusal was not for quality");
    env.start_adaptation();
    env.write(RegQmin, 32'h0);
    env.wait_decisions(2, 2 * 5000);
    check(env.regs.last_decided_reason == ReasonNone, "a QMIN of zero refused a block");
    env.read_status();
    env.read_bank();
  endtask
endclass

// ----------------------------------------------------------------------------
// delay_ends: d = 0 with the plant on the input words, d = 255 with the plant
// on the outputs
// ----------------------------------------------------------------------------
class hds_dpd_delay_ends_test extends hds_dpd_adapt_test;
  function new();
    super.new("delay_ends");
  endfunction

  virtual task run();
    start();
    env.set_ctrl(1'b1);
    traffic_with_plant(PlantHarsh, 0);
    env.start_adaptation();
    updates(2);
    env.set_ctrl(1'b1);
    traffic_with_plant(PlantHarsh, 255);
    env.start_adaptation();
    updates(2);
    env.read_status();
  endtask
endclass

// ----------------------------------------------------------------------------
// fb_gaps: feedback beats missing inside blocks
// ----------------------------------------------------------------------------
class hds_dpd_fb_gaps_test extends hds_dpd_adapt_test;
  function new();
    super.new("fb_gaps");
  endfunction

  virtual task run();
    start();
    env.set_ctrl(1'b1);
    traffic_with_plant(PlantHarsh, 2, 30);
    env.fb.gap_permille = 150;
    env.start_adaptation();
    updates(2);
    env.read_status();
  endtask
endclass

// ----------------------------------------------------------------------------
// delay_change: d changed in mid-block, and written with the same value
// ----------------------------------------------------------------------------
class hds_dpd_delay_change_test extends hds_dpd_adapt_test;
  function new();
    super.new("delay_change");
  endfunction

  virtual task run();
    start();
    env.set_ctrl(1'b1);
    traffic_with_plant(PlantHarsh, 1);
    env.start_adaptation();
    updates(1);
    wait_state(StCollect, 20_000);
    env.wait_cycles(1000);
    env.write(RegDelay, 32'd1);
    env.wait_cycles(500);
    env.fb.set_mode(FbPlantOut, 4);
    env.write(RegDelay, 32'd4);
    env.settle();
    check(env.regs.restarts >= 2, "no restart on the change of d");
    updates(2);
    env.read_status();
  endtask
endclass

// ----------------------------------------------------------------------------
// shadow_write_adapting: table writes end with PSLVERR, scalars land
// ----------------------------------------------------------------------------
class hds_dpd_shadow_write_adapting_test extends hds_dpd_adapt_test;
  function new();
    super.new("shadow_write_adapting");
  endfunction

  virtual task run();
    start();
    env.set_ctrl(1'b1);
    traffic_with_plant();
    env.start_adaptation();
    env.wait_cycles(20);
    env.wait_open();
    for (int k = 0; k < 8; k++) begin
      env.apb.write_expect_error(RegT1Shadow + 12'(4 * $urandom_range(63)), $urandom(), 4'hF,
                                 "shadow table while adapting");
      env.apb.write_expect_error(RegT2Shadow + 12'(4 * $urandom_range(63)), $urandom(), 4'hF,
                                 "shadow table while adapting");
    end
    updates(1);

    // During the pass: a table write fails, a scalar write lands and is
    // published, and an armed strobe is missed and stays armed until the
    // pass's swap clears it
    wait_state(StPass, 30_000);
    env.apb.write_expect_error(RegT1Shadow, 32'h1234, 4'hF, "shadow table during the pass");
    env.write(RegScalarShadow + 8, 32'h0010);
    env.arm();
    env.strobe.pulse();
    updates(1);
    updates(1);

    // A strobe swap while a block collects publishes software's shadow and
    // restarts adaptation
    wait_state(StCollect, 30_000);
    env.wait_cycles(300);
    env.arm();
    env.strobe.pulse();
    env.wait_cycles(20);
    updates(1);
    env.set_ctrl(1'b1);
    env.wait_open();
    env.write(RegT1Shadow, 32'h1234);
    env.read_bank();
  endtask
endclass

// ----------------------------------------------------------------------------
// restart_between_blocks and restart_mid_pass
// ----------------------------------------------------------------------------
class hds_dpd_restart_test extends hds_dpd_adapt_test;
  bit mid_pass;

  function new(string name, bit mid_pass);
    super.new(name);
    this.mid_pass = mid_pass;
  endfunction

  virtual task run();
    start();
    env.set_ctrl(1'b1);
    traffic_with_plant();
    env.start_adaptation();
    updates(1);
    for (int round = 0; round < 3; round++) begin
      int unsigned decided = env.regs.blocks_decided;
      if (mid_pass) begin
        wait_state(StPass, 30_000);
        env.wait_cycles($urandom_range(50));
      end else begin
        while (env.regs.blocks_decided == decided) env.next_cycle();
        env.wait_cycles($urandom_range(20));
      end
      case (round)
        0: begin
          env.set_ctrl(1'b1);
          env.set_ctrl(1'b1, 1'b1);
        end
        1: begin
          env.write(RegDelay, 32'd2);
          env.fb.set_mode(FbPlantOut, 2);
        end
        default: begin
          env.set_ctrl(1'b0);
          env.wait_cycles(10);
          env.set_ctrl(1'b1, 1'b1);
        end
      endcase
      updates(1);
    end
    env.read_status();
  endtask
endclass

// ----------------------------------------------------------------------------
// arm_restart: software's arm, written before the update block, during the
// pass or while the pass's update waits, kept over a restart or a stop that
// drops the update or the pass, and taken by the next frame strobe
// ----------------------------------------------------------------------------
class hds_dpd_arm_restart_test extends hds_dpd_adapt_test;
  int unsigned delay;

  function new();
    super.new("arm_restart");
  endfunction

  virtual task run();
    start();
    env.set_ctrl(1'b1);
    delay = 18;
    traffic_with_plant(PlantHarsh, delay);
    env.start_adaptation(1'b1);

    // The model finds the end of a pass in strobe mode without irq, so
    // SWAPPED is left set for the reads after each strobe
    env.sweep_swapped = 1'b0;
    env.write(RegIntEn, 32'((1 << StSwapped) | (1 << StMissed)));

    // Software's arm with no update waiting
    wait_state(StMeasure, 100);
    env.wait_cycles($urandom_range(1000, 200));
    env.arm();
    env.wait_cycles($urandom_range(60, 10));
    begin
      int unsigned kept = env.cov.counts[CovArmKept];
      halt(1'b1);
      check(env.cov.counts[CovArmKept] == kept, "the restart met an update that waited");
    end
    strobe_after_reload(1'b1);

    for (int when = 0; when < 3; when++) begin
      arm_case(when, 1'b1);
      arm_case(when, 1'b0);
    end
    pass_case(1'b1);
    pass_case(1'b0);
    env.read_status();
  endtask

  // ARM at the given point of the cycle, then a restart or a stop while the
  // pass's update waits
  task arm_case(int when, bit restart);
    bit [31:0]   data;
    int unsigned kept = env.cov.counts[CovArmKept];
    string       names[3] = '{"before the update block", "during the pass",
                              "while the update waits"};
    note($sformatf("ARM %s, then a %s", names[when], restart ? "restart" : "stop"));
    case (when)
      0: begin
        wait_state(StMeasure, 100);
        env.wait_cycles($urandom_range(2000, 100));
        check(env.regs.state == StMeasure, "the ARM did not fall in the measuring block");
        env.arm();
      end
      1: begin
        // BUSY read after the ARM shows that the pass had not armed yet
        wait_state(StPass, 30_000);
        env.wait_cycles($urandom_range(200, 20));
        env.arm();
        env.read(RegBankStatus, data);
        check(data[BankBusy], "the ARM did not fall in the pass");
      end
      default: begin
        wait_state(StWait, 40_000);
        env.wait_cycles($urandom_range(100, 10));
        env.read(RegBankStatus, data);
        env.arm();
      end
    endcase

    // The update waits with both arms, and the shadow holds it
    wait_state(StWait, 40_000);
    env.wait_cycles($urandom_range(100, 10));
    env.read(RegBankStatus, data);
    env.settle();
    check(env.regs.software_armed && env.regs.pass_armed,
          "the update does not wait with both arms before the restart or stop");
    env.read_bank();

    halt(restart);
    check(env.cov.counts[CovArmKept] == kept + 1, "the restart or stop dropped no waiting update");
    strobe_after_reload(restart);
    if (!restart) env.set_ctrl(1'b1, 1'b1, 1'b1);
  endtask

  // The halt in strobe mode and a read of the bank state at once
  task halt(bit restart);
    bit [31:0] data;
    halt_write(restart, 1'b1);
    env.read(RegBankStatus, data);
    env.settle();
    check_halted(restart);
  endtask

  // A DELAY write that changes d, or a CTRL write that clears ADAPT
  task halt_write(bit restart, bit swap_mode);
    if (restart) begin
      delay = delay == 18 ? 19 : 18;
      env.write(RegDelay, 32'(delay));
      env.fb.set_mode(FbPlantOut, delay);
    end else begin
      env.set_ctrl(1'b1, 1'b0, swap_mode);
    end
  endtask

  // Only software's arm is left, and the cycle is measuring or off
  function void check_halted(bit restart);
    check(env.regs.software_armed && !env.regs.pass_armed,
          "software's arm is not the only arm after the restart or stop");
    check(env.regs.state == (restart ? StMeasure : StOff),
          $sformatf("state %0d after the restart or stop", env.regs.state));
  endfunction

  // ARM while a pass runs, then a restart or a stop that drops the pass. With
  // SWAP_MODE clear the model sees the end of the pass on irq, so BUSY after
  // the halt is compared exactly.
  task pass_case(bit restart);
    note($sformatf("ARM during the pass, then a %s in the pass", restart ? "restart" : "stop"));
    env.set_ctrl(1'b1, 1'b1);
    wait_state(StPass, 30_000);
    env.wait_cycles($urandom_range(200, 20));
    env.arm();
    env.settle();
    check(env.regs.state == StPass && env.regs.busy && env.regs.software_armed,
          "the ARM did not fall in the pass");
    halt_in_pass(restart);
    strobe_after_reload(restart);
  endtask

  // The halt's write and a BANK_STATUS read whose setup phase follows its
  // completing edge r, then a read of the contents after r + 2. BUSY stays
  // high after r and falls at r + 1.
  task halt_in_pass(bit restart);
    bit [31:0]       data;
    longint unsigned halt_edge;
    longint unsigned read_edge;
    env.poll = 1'b0;
    halt_write(restart, 1'b0);
    halt_edge = env.apb.last_done_edge;
    env.read(RegBankStatus, data);
    read_edge = env.apb.last_done_edge;
    env.read(RegBankStatus, data);
    check(read_edge == halt_edge + 2,
          $sformatf("the read after the halt at edge %0d completed at edge %0d", halt_edge,
                    read_edge));
    env.wait_cycles(Lookahead + 4);
    env.settle();
    bank_read_expected(halt_edge + 1, 1'b1);
    bank_read_expected(halt_edge + 3, 1'b0);
    env.poll = 1'b1;
    check_halted(restart);
  endtask

  // The model's value for a compared BANK_STATUS read of the contents held
  // before the given edge: CLOSED and ARMED set, BUSY as given, none masked
  task bank_read_expected(longint unsigned content_edge, bit busy);
    bit [31:0] bits = (1 << BankClosed) | (1 << BankArmed) | (1 << BankBusy);
    bit [31:0] value = (1 << BankClosed) | (1 << BankArmed) | (32'(busy) << BankBusy);
    bit        found = 1'b0;
    foreach (env.regs.bank_reads[index]) begin
      hds_dpd_read_check read = env.regs.bank_reads[index];
      if (read.content_edge == content_edge) begin
        found = 1'b1;
        check((read.mask & bits) == bits && (read.expected & bits) == value,
              $sformatf({"BANK_STATUS of the contents before edge %0d: model 0x%08h under ",
                         "mask 0x%08h, expected CLOSED 1, ARMED 1, BUSY %0d"}, content_edge,
                        read.expected, read.mask, busy));
      end
    end
    check(found, $sformatf("no BANK_STATUS read of the contents before edge %0d was compared",
                           content_edge));
  endtask

  // A strobe once the shadow has reloaded swaps the bank; after a stop a
  // shadow table edit goes with it
  task strobe_after_reload(bit active);
    bit [31:0]   data;
    int unsigned swaps;
    int unsigned restarts;
    bit          ptr;
    env.wait_open();
    if (!active) begin
      env.write(RegT1Shadow + 12'(4 * $urandom_range(63)), 32'($urandom_range(8192)) - 32'd4096);
    end
    env.wait_cycles($urandom_range(20, 1));
    env.settle();
    swaps    = env.regs.swaps;
    restarts = env.regs.restarts;
    ptr      = env.regs.ptr;
    env.strobe.pulse();
    env.read(RegStatus, data);
    env.read(RegBankStatus, data);
    env.wait_cycles(Lookahead + 2);
    env.settle();
    check(env.regs.swaps == swaps + 1 && env.regs.ptr != ptr,
          "the strobe after the reload did not swap the bank");
    check(env.regs.status[StSwapped] && !env.regs.status[StMissed],
          "the strobe after the reload did not set SWAPPED alone");
    check(env.regs.restarts == restarts + (active ? 1 : 0),
          active ? "the swap did not restart adaptation" : "the swap restarted adaptation");
    env.write(RegStatus, 32'(1 << StSwapped));
    env.wait_open();
    env.read_bank();
  endtask
endclass

// ----------------------------------------------------------------------------
// reset_mid_pass and reset between blocks: the next pass from the reset set
// ----------------------------------------------------------------------------
class hds_dpd_reset_mid_pass_test extends hds_dpd_adapt_test;
  function new();
    super.new("reset_mid_pass");
  endfunction

  virtual task run();
    start();
    env.set_ctrl(1'b1);
    traffic_with_plant();
    env.start_adaptation();
    updates(1);
    wait_state(StPass, 30_000);
    env.wait_cycles($urandom_range(30));
    env.reset_async($urandom_range(11000));

    // First cycle after reset: an APB access
    env.read(RegBankStatus, env.apb.last_rdata);
    env.set_ctrl(1'b1);
    traffic_with_plant();
    env.start_adaptation();
    updates(2);
    env.read_status();
    check(env.cov.counts[CovResetMidPass] == 1, "the reset did not fall in a pass");
  endtask
endclass

// ----------------------------------------------------------------------------
// reset_traffic: resets in mid-traffic at any offset in the cycle, each
// followed by an APB access and a sample in the first cycle after it
// ----------------------------------------------------------------------------
class hds_dpd_reset_traffic_test extends hds_dpd_base_test;
  function new();
    super.new("reset_traffic");
  endfunction

  virtual task run();
    hds_dpd_random_source source = new(100);
    hds_dpd_tables        tables = new();
    start();
    env.samples.source = source;
    if (env.cfg.adapt) env.fb.set_mode(FbRandom);
    for (int round = 0; round < 6; round++) begin
      tables.randomize_entries(1 << 16);
      env.set_ctrl(1'b1);
      env.program_tables(tables.t1, tables.t2);
      env.write(RegIntEn, 32'hF);
      if (env.cfg.adapt && round % 2 == 1) env.set_ctrl(1'b1, 1'b1);
      env.wait_cycles($urandom_range(200, 20));
      // An access under way when reset is asserted is aborted
      fork
        env.read(RegCtrl, env.apb.last_rdata);
      join_none
      env.reset_async($urandom_range(12400), $urandom_range(3, 2));

      // Setup phase and a valid sample in the first cycle after reset
      env.samples.push(1'b1, 16'($urandom()), 16'($urandom()));
      env.read(RegId, env.apb.last_rdata);
      env.set_ctrl(1'b1);
      env.wait_cycles(env.cfg.latency + 20);
    end
    env.read_bank();
    check(env.cov.counts[CovApbFirstCycle] >= 6 && env.cov.counts[CovSampleFirstCycle] >= 6,
          $sformatf("%0d APB setups and %0d samples in the first cycle after 6 resets",
                    env.cov.counts[CovApbFirstCycle], env.cov.counts[CovSampleFirstCycle]));
  endtask
endclass

// ----------------------------------------------------------------------------
// block_lengths: one update at each block length from 2^13 to 2^16 pairs, each
// after a restart, with the plant at d = 1
// ----------------------------------------------------------------------------
class hds_dpd_block_lengths_test extends hds_dpd_adapt_test;
  function new();
    super.new("block_lengths");
  endfunction

  virtual function int unsigned watchdog_cycles();
    return 400_000;
  endfunction

  virtual task run();
    start();
    env.set_ctrl(1'b1);
    traffic_with_plant(PlantHarsh, 1);
    for (int unsigned log2 = 13; log2 <= 16; log2++) begin
      int unsigned published_before = env.regs.published;
      env.set_ctrl(1'b1);
      env.set_block(log2);
      env.start_adaptation();
      env.wait_updates(1, (longint'(3) << log2) + 20_000);
      env.wait_open();
      check(env.regs.published == published_before + 1, $sformatf("no update with blocks of 2^%0d", log2));
      env.read_bank();
    end
    env.read_status();
  endtask
endclass
