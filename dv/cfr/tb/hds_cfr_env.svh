// ============================================================================
// hds_cfr_env.svh : environment of the engine's top-level bench
// ============================================================================

class hds_cfr_env;
  hds_cfr_config      cfg;
  virtual hds_sys_if  sys;
  hds_stream_driver   source;
  hds_cfr_sink_driver sink;
  hds_apb_driver      apb;
  hds_strobe_driver   strobe;
  hds_cfr_monitor     monitor;
  hds_cfr_reg_model   regs;
  hds_cfr_scoreboard  scoreboard;

  function new(hds_cfr_config cfg, virtual hds_sys_if sys, virtual hds_stream_if source_vif,
               virtual hds_stream_if sink_vif, virtual hds_strobe_if strobe_vif,
               virtual hds_apb_if apb_vif, virtual hds_cfr_irq_if irq_vif);
    this.cfg        = cfg;
    this.sys        = sys;
    this.source     = new("s_axis", source_vif);
    this.sink       = new(sink_vif);
    this.apb        = new(apb_vif, sys);
    this.strobe     = new(strobe_vif);
    this.monitor    = new(sys, source_vif, sink_vif, strobe_vif, apb_vif, irq_vif);
    this.regs       = new(cfg);
    this.scoreboard = new(cfg, regs, monitor.cycles);
  endfunction

  // --------------------------------------------------------------------------
  // Start and timing
  // --------------------------------------------------------------------------
  task start();
    scoreboard.open_dump();
    fork
      source.run();
      sink.run();
      monitor.run();
      scoreboard.run();
    join_none
  endtask

  // Returns one nanosecond after the next rising edge
  task next_cycle();
    @(posedge sys.clk);
    #1;
  endtask

  task wait_cycles(int unsigned cycles);
    repeat (cycles) next_cycle();
  endtask

  // Edge that samples a drive made now
  function longint unsigned drive_edge();
    return at_drive_point() ? edge_now() + 1 : edge_now() + 2;
  endfunction

  // Returns at the drive point whose drives the given edge samples
  task wait_until_edge(longint unsigned edge_index);
    if (!at_drive_point()) next_cycle();
    if (edge_now() + 1 > edge_index) begin
      hds_log::error($sformatf("edge %0d has passed", edge_index));
      return;
    end
    while (edge_now() + 1 < edge_index) next_cycle();
  endtask

  // --------------------------------------------------------------------------
  // Reset: asserted one nanosecond after an edge, released the same way
  // --------------------------------------------------------------------------
  task reset(int unsigned cycles = 4);
    if (!at_drive_point()) next_cycle();
    assert_reset();
    wait_cycles(cycles);
    sys.rst_n = 1'b1;
  endtask

  // Asserted at the given offset after the next rising edge, before the
  // falling edge, and held for the given number of edges
  task reset_async(int unsigned offset_ps, int unsigned cycles = 3);
    @(posedge sys.clk);
    repeat (offset_ps / 100) #100ps;
    assert_reset();
    wait_cycles(cycles);
    sys.rst_n = 1'b1;
  endtask

  function void assert_reset();
    sys.rst_n = 1'b0;
    strobe.clear();
    source.flush();
    source.vif.tvalid = 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  task write_ctrl(bit enable, bit arm = 1'b0, bit disarm = 1'b0);
    apb.write(RegCtrl, {28'h0, disarm, arm, 1'b0, enable});
  endtask

  task set_enable(bit enable);
    write_ctrl(enable);
  endtask

  task arm();
    write_ctrl(regs.enable, 1'b1);
  endtask

  task disarm();
    write_ctrl(regs.enable, 1'b0, 1'b1);
  endtask

  task write_stage(int stage, bit enable, bit [15:0] threshold);
    apb.write(stage_shadow_addr(stage), {15'h0, enable, threshold});
  endtask

  // Writes the shadow fields that differ from the setting
  task write_shadow(hds_cfr_setting setting);
    bit shadow = !regs.ptr;
    for (int stage = 0; stage < int'(cfg.stages); stage++) begin
      if (regs.stage_cfg[shadow][stage] != {setting.enable[stage], setting.threshold[stage]}) begin
        write_stage(stage, setting.enable[stage], setting.threshold[stage]);
      end
    end
    for (int k = 0; k <= int'(cfg.half_length); k++) begin
      if (regs.taps[shadow][k] != setting.taps[k]) begin
        apb.write(pulse_shadow_addr(k), {16'h0, setting.taps[k]});
      end
    end
  endtask

  task wait_open();
    while (regs.closed) next_cycle();
  endtask

  // Writes the shadow, arms and swaps it in with a strobe; returns once the
  // swap is decided. With settle, also waits for the reload.
  task program_bank(hds_cfr_setting setting, bit settle = 1'b0);
    int unsigned swaps = regs.swaps;
    wait_open();
    write_shadow(setting);
    arm();
    strobe.pulse();
    next_cycle();
    hds_log::check(regs.swaps == swaps + 1, "bank programming strobe did not swap");
    if (settle) wait_open();
  endtask

  // --------------------------------------------------------------------------
  // Streams
  // --------------------------------------------------------------------------
  task wait_source_idle();
    while (source.busy()) next_cycle();
  endtask

  // Waits until the queued beats have been accepted, have left and have been
  // checked, which the status model does some edges late
  task drain(int unsigned extra = 4);
    wait_source_idle();
    wait_cycles(32'(cfg.latency) + scoreboard.lag + extra);
  endtask

  task throttle(int unsigned depth = 256);
    while (source.queued() > depth) next_cycle();
  endtask

  // --------------------------------------------------------------------------
  // End of test: sources stop, and every edge is checked
  // --------------------------------------------------------------------------
  task finish();
    source.flush();
    source.source = null;
    sink.stop_random();
    wait_cycles(32'(cfg.latency) + scoreboard.lag + 8);
    scoreboard.final_checks();
    scoreboard.close_dump();
    hds_log::info(scoreboard.summary());
    hds_log::info($sformatf({"registers: %0d swaps, %0d missed, %0d reloads, %0d enable rises, ",
                             "%0d held writes over %0d cycles, %0d APB errors, %0d reads, ",
                             "%0d writes, %0d underflow cycles"},
                            regs.swaps, regs.missed, regs.reloads, regs.rises, regs.held_writes,
                            regs.held_cycles, regs.apb_errors, regs.apb_reads, regs.apb_writes,
                            regs.underflows));
  endtask
endclass

// ----------------------------------------------------------------------------
// Base of every test
// ----------------------------------------------------------------------------
class hds_cfr_base_test;
  string      name;
  hds_cfr_env env;

  function new(string name);
    this.name = name;
  endfunction

  function void attach(hds_cfr_env env);
    this.env = env;
  endfunction

  virtual function int unsigned watchdog_cycles();
    return 400_000;
  endfunction

  virtual function bit applies(hds_cfr_config cfg);
    return cfg != null;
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

  // Power-on reset and enable, the usual start of a test
  task start_enabled(int unsigned reset_cycles = 4);
    env.reset(reset_cycles);
    env.wait_cycles(2);
    env.set_enable(1'b1);
  endtask
endclass
