// ============================================================================
// hds_cfr_random_tests.svh : random swaps, resets and constrained-random runs
// ============================================================================

// Knobs of one phase of a random run, drawn with randomize()
class hds_cfr_phase_knobs;
  rand int unsigned cycles;
  rand int unsigned rms;
  rand int unsigned gap_permille;
  rand int unsigned burst_gap_permille;
  rand int unsigned ready_permille;
  rand int unsigned ready_run;
  rand int unsigned strobes;
  rand int unsigned disarm_permille;
  rand bit          settle;
  rand bit          toggle_enable;

  constraint c_cycles { cycles inside {[400 : 2500]}; }
  constraint c_stream {
    rms inside {[1000 : 9000]};
    gap_permille dist {0 := 4, [1 : 400] :/ 6};
    burst_gap_permille inside {[0 : 20]};
  }
  constraint c_ready {
    ready_permille dist {0 := 6, [1 : 30] :/ 4};
    ready_run inside {[1 : 60]};
  }
  constraint c_bank {
    strobes inside {[0 : 4]};
    disarm_permille inside {[0 : 300]};
  }
  constraint c_enable { toggle_enable dist {0 := 4, 1 := 1}; }
endclass

// ----------------------------------------------------------------------------
// Shared steps of the random tests
// ----------------------------------------------------------------------------
class hds_cfr_random_test extends hds_cfr_reg_test;
  hds_cfr_random_source traffic;
  hds_cfr_setting_draw  draw;
  hds_cfr_phase_knobs   knobs;
  bit                   irq_service;
  bit                   stop_service;

  function new(string name);
    super.new(name);
    traffic = new();
    draw    = new();
    knobs   = new();
  endfunction

  // Reads STATUS whenever irq is high and clears what it read
  task service_irq();
    bit [31:0] value;
    forever begin
      env.next_cycle();
      if (stop_service) break;
      if (!irq_service || env.monitor.irq_vif.irq !== 1'b1) continue;
      env.apb.read(RegStatus, value);
      if (value != 0) env.apb.write(RegStatus, value);
    end
  endtask

  task random_setting(output hds_cfr_setting setting);
    if (draw.randomize() != 1) fail("setting randomize failed");
    setting = draw.make(real'(knobs.rms), env.cfg.stages, env.cfg.half_length, pulse);
  endtask

  // Bank traffic of one phase: shadow writes (held when closed), arms,
  // disarms and strobes at random times
  task bank_phase();
    hds_cfr_setting setting;
    repeat (knobs.strobes) begin
      case ($urandom_range(0, 9))
        0, 1: begin
          // Armed at once, so that a closed bank misses the strobe
          env.arm();
          env.wait_cycles($urandom_range(0, 20));
          env.strobe.pulse();
        end
        2: env.strobe.pulse();
        default: begin
          random_setting(setting);
          if (knobs.settle) env.wait_open();
          env.write_shadow(setting);
          if ($urandom_range(999) < knobs.disarm_permille) env.disarm();
          else env.arm();
          env.wait_cycles($urandom_range(0, knobs.cycles / (knobs.strobes + 1)));
          env.strobe.pulse($urandom_range(0, 9) == 0 ? 2 : 1);
        end
      endcase
      env.wait_cycles($urandom_range(0, knobs.cycles / (knobs.strobes + 1)));
    end
  endtask

  task random_reads(int unsigned count);
    bit [31:0] value;
    repeat (count) begin
      env.apb.read(random_mapped(), value);
      env.wait_cycles($urandom_range(0, 50));
    end
  endtask

  task phase();
    if (knobs.randomize() != 1) fail("phase randomize failed");
    traffic.rms                = real'(knobs.rms);
    traffic.gap_permille       = knobs.gap_permille;
    traffic.burst_gap_permille = knobs.burst_gap_permille;
    traffic.running            = 1'b1;
    if (knobs.ready_permille > 0) env.sink.random_windows(knobs.ready_permille, knobs.ready_run);
    else env.sink.stop_random();
    fork
      bank_phase();
      random_reads($urandom_range(0, 8));
      begin
        if (knobs.toggle_enable) begin
          env.wait_cycles($urandom_range(50, knobs.cycles));
          env.set_enable(1'b0);
          env.wait_cycles($urandom_range(0, 40));
          env.set_enable(1'b1);
        end
      end
    join
    env.wait_cycles(knobs.cycles);
  endtask

  task start_random();
    start_enabled();
    load_pulse_file();
    env.source.source = traffic;
    fork
      service_irq();
    join_none
  endtask

  task end_random();
    traffic.running = 1'b0;
    env.sink.stop_random();
    env.drain();
    irq_service = 1'b0;
    stop_service = 1'b1;
    env.wait_cycles(2);
  endtask
endclass

// ----------------------------------------------------------------------------
// random_swaps: random bank contents swapped under traffic
// ----------------------------------------------------------------------------
class hds_cfr_random_swaps_test extends hds_cfr_random_test;
  function new();
    super.new("random_swaps");
  endfunction

  virtual task run();
    start_random();
    for (int index = 0; index < 10; index++) begin
      phase();
      knobs.strobes = knobs.strobes + 2;
    end
    end_random();
    note($sformatf("%0d swaps, %0d missed strobes, %0d held writes", env.regs.swaps,
                   env.regs.missed, env.regs.held_writes));
    check(env.regs.swaps >= 5, $sformatf("only %0d swaps", env.regs.swaps));
  endtask
endclass

// ----------------------------------------------------------------------------
// random: every knob at once, with the interrupt serviced
// ----------------------------------------------------------------------------
class hds_cfr_constrained_random_test extends hds_cfr_random_test;
  function new();
    super.new("random");
  endfunction

  virtual task run();
    start_random();
    env.apb.write(RegIntEn, 32'($urandom_range(1, 63)));
    irq_service = 1'b1;
    for (int index = 0; index < 12; index++) begin
      phase();
      if ($urandom_range(0, 9) == 0) begin
        env.reset_async($urandom_range(1000, 6000), $urandom_range(1, 4));
        env.wait_cycles($urandom_range(0, 3));
        env.set_enable(1'b1);
        env.apb.write(RegIntEn, 32'($urandom_range(1, 63)));
      end
      if ($urandom_range(0, 3) == 0) env.apb.write(RegIntEn, 32'($urandom_range(0, 63)));
    end
    end_random();
    check(env.scoreboard.beats_out > 1000, "too few beats in the random run");
  endtask
endclass

// ----------------------------------------------------------------------------
// reset_traffic: resets in mid-traffic, every output cycle checked after them
// ----------------------------------------------------------------------------
class hds_cfr_reset_traffic_test extends hds_cfr_random_test;
  function new();
    super.new("reset_traffic");
  endfunction

  virtual task run();
    hds_cfr_setting setting;
    start_random();
    for (int round = 0; round < 6; round++) begin
      random_setting(setting);
      setting.cascade(hds_cfr_stimulus::threshold_db(4000.0, 3.0), env.cfg.stages);
      env.program_bank(setting);
      traffic.rms          = 4000.0;
      traffic.gap_permille = round % 2 == 0 ? 0 : 100;
      traffic.running      = 1'b1;
      if (round == 2) env.sink.random_windows(30, 20);
      env.wait_cycles($urandom_range(50, 3 * env.cfg.latency));

      // A held write, an armed bank or the output hold when reset comes
      case (round)
        1: begin
          env.arm();
          env.strobe.pulse();
          fork
            env.apb.write(stage_shadow_addr(0), 32'h0001_1111);
          join_none
          env.wait_cycles($urandom_range(2, 60));
        end
        3: env.arm();
        4: begin
          env.sink.low_window(env.drive_edge() + 1, 50);
          env.wait_cycles($urandom_range(2, 40));
        end
        default: ;
      endcase
      env.reset_async($urandom_range(500, 6000), $urandom_range(1, 4));
      env.sink.stop_random();
      env.wait_cycles($urandom_range(0, 5));
      check_reset_values("after a reset in traffic");
      env.set_enable(1'b1);
    end
    traffic.running = 1'b1;
    env.wait_cycles(2000);
    end_random();
    check(env.scoreboard.reset_cycles > 6, "no reset reached the bench");
  endtask
endclass

// ----------------------------------------------------------------------------
// reset_first_cycle: an APB access and a beat in the first cycle after reset
// ----------------------------------------------------------------------------
class hds_cfr_reset_first_cycle_test extends hds_cfr_reg_test;
  function new();
    super.new("reset_first_cycle");
  endfunction

  virtual task run();
    hds_cfr_input_log inputs = new();
    longint unsigned  first;
    bit [31:0]        value;

    env.monitor.add_listener(inputs);
    for (int round = 0; round < 6; round++) begin
      if (!at_drive_point()) env.next_cycle();
      env.assert_reset();
      env.wait_cycles(1 + round % 3);
      inputs.clear();
      env.source.push(hds_cfr_stimulus::pack(1000 * round + 7, -3));
      env.source.push(hds_cfr_stimulus::pack(5, 5));
      env.sys.rst_n = 1'b1;
      first = edge_now() + 1;
      case (round % 3)
        0: begin
          env.apb.write(RegCtrl, CtrlEnable);
          check(env.apb.last_done_edge == first + 1 && env.apb.last_wait_states == 0,
                $sformatf("write set up in the first cycle done at %0d, expected %0d",
                          env.apb.last_done_edge, first + 1));
        end
        1: begin
          env.apb.read(RegId, value);
          check(value == IdValue && env.apb.last_done_edge == first + 1,
                $sformatf("read set up in the first cycle: 0x%08h at edge %0d", value,
                          env.apb.last_done_edge));
          env.apb.write(RegCtrl, CtrlEnable);
        end
        default: begin
          env.apb.write(stage_shadow_addr(0), 32'h0001_0123);
          check(env.apb.last_done_edge == first + 1, "shadow write in the first cycle waited");
          env.apb.read_expect(stage_shadow_addr(0), 32'h0001_0123, '1, "first-cycle shadow write");
          env.apb.write(RegCtrl, CtrlEnable);
        end
      endcase
      env.drain();
      check(inputs.edges.size() == 2, $sformatf("%0d beats accepted of 2", inputs.edges.size()));
      if (inputs.edges.size() > 0) begin
        check(inputs.edges[0] == env.regs.last_rise_edge + 1,
              $sformatf("first beat accepted at edge %0d, ENABLE rose at %0d",
                        inputs.edges[0], env.regs.last_rise_edge));
        if (round % 3 == 0) begin
          check(inputs.edges[0] == first + 2,
                $sformatf("first beat accepted at edge %0d, expected %0d", inputs.edges[0],
                          first + 2));
        end
      end
    end
  endtask
endclass

// ----------------------------------------------------------------------------
// random_init: from a random initial state, short reset, traffic and registers
// ----------------------------------------------------------------------------
class hds_cfr_random_init_test extends hds_cfr_random_test;
  function new();
    super.new("random_init");
  endfunction

  virtual task run();
    env.reset(1);
    env.wait_cycles(1);
    check_reset_values("after a one-cycle reset");
    env.set_enable(1'b1);
    load_pulse_file();
    env.source.source = traffic;
    fork
      service_irq();
    join_none
    for (int index = 0; index < 3; index++) phase();
    env.reset_async($urandom_range(1000, 6000), 1);
    env.set_enable(1'b1);
    for (int index = 0; index < 2; index++) phase();
    end_random();
  endtask
endclass
