// ============================================================================
// hds_env.svh : top-level environment
// ============================================================================

// Follows accepted calibration updates through the interrupt and reads the
// committed bank sets back, so that the scoreboard can check the slots that
// use them. It needs INT_EN to hold CAL_ACCEPT alone.
class hds_cal_tracker;
  hds_reg_model  regs;
  hds_apb_driver apb;
  hds_scoreboard scoreboard;
  hds_branch_set expected[$];   // optional, from a calibration reference model
  int unsigned   accepts_cleared;
  int unsigned   sets_read;

  function new(hds_reg_model regs, hds_apb_driver apb, hds_scoreboard scoreboard);
    this.regs       = regs;
    this.apb        = apb;
    this.scoreboard = scoreboard;
  endfunction

  task run();
    int unsigned   seen = 0;
    hds_branch_set set;
    bit [31:0]     value;
    forever begin
      @(posedge apb.vif.clk);
      #1;

      // Clear CAL_ACCEPT so that the next accepted block raises irq again
      if (regs.accepts_seen != seen) begin
        seen = regs.accepts_seen;
        apb.write(RegStatus, 32'h1 << StCalAccept);
        accepts_cleared++;
      end

      // Read a committed set back once its pointer has changed
      if (regs.commits.size() > 0 && edge_now() >= regs.last_commit_edge + 3) begin
        set = regs.commits.pop_front();
        apb.read(RegA1Active, value);
        set.a1 = value[15:0];
        apb.read(RegA2Active, value);
        set.a2 = value[15:0];
        apb.read(RegOffset1Active, value);
        set.offset1 = value[15:0];
        apb.read(RegOffset2Active, value);
        set.offset2 = value[15:0];
        set.known = 1'b1;
        sets_read++;
        hds_log::info($sformatf("calibration commit read back: %s", set.image()));
        if (expected.size() > 0) begin
          hds_branch_set want = expected.pop_front();
          hds_log::check(want.a1 == set.a1 && want.a2 == set.a2 && want.offset1 == set.offset1 &&
                         want.offset2 == set.offset2,
                         $sformatf("calibration commit %s, expected %s", set.image(),
                                   want.image()));
        end
        scoreboard.release_deferred();
      end
    end
  endtask
endclass

class hds_env;
  hds_config            cfg;
  virtual hds_sys_if    sys;
  virtual hds_out_if    out_vif;
  hds_stream_driver     sample;
  hds_stream_driver     feedback;
  hds_apb_driver        apb;
  hds_strobe_driver     strobe;
  hds_monitor           monitor;
  hds_reg_model         regs;
  hds_coverage          coverage;
  hds_scoreboard        scoreboard;
  hds_cal_tracker       tracker;
  bit                   tracker_started;

  function new(hds_config cfg, virtual hds_sys_if sys, virtual hds_stream_if sample_vif,
               virtual hds_stream_if feedback_vif, virtual hds_strobe_if strobe_vif,
               virtual hds_apb_if apb_vif, virtual hds_out_if out_vif);
    this.cfg        = cfg;
    this.sys        = sys;
    this.out_vif    = out_vif;
    this.sample     = new("sample", sample_vif);
    this.feedback   = new("feedback", feedback_vif);
    this.apb        = new(apb_vif, sys);
    this.strobe     = new(strobe_vif);
    this.monitor    = new(sys, sample_vif, feedback_vif, strobe_vif, apb_vif, out_vif);
    this.regs       = new(cfg);
    this.coverage   = new(cfg.cartesian, cfg.cal);
    this.scoreboard = new(cfg, regs, coverage, monitor.cycles);
    this.tracker    = new(regs, apb, scoreboard);
  endfunction

  // --------------------------------------------------------------------------
  // Start and timing
  // --------------------------------------------------------------------------
  task start();
    scoreboard.open_dump();
    fork
      sample.run();
      feedback.run();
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
  task reset(int unsigned cycles = 4, bit flush_sources = 1'b1);
    if (!at_drive_point()) next_cycle();
    assert_reset(flush_sources);
    wait_cycles(cycles);
    release_reset();
  endtask

  // Released at a drive point: the next edge is the first one out of reset
  function void release_reset();
    sys.rst_n = 1'b1;
  endfunction

  // Asserts reset at the given offset after the next rising edge, before the
  // falling edge, and holds it for the given number of edges
  task reset_async(int unsigned offset_ps, int unsigned cycles = 3, bit flush_sources = 1'b1);
    @(posedge sys.clk);
    repeat (offset_ps / 100) #100ps;
    assert_reset(flush_sources);
    wait_cycles(cycles);
    sys.rst_n = 1'b1;
  endtask

  function void assert_reset(bit flush_sources);
    sys.rst_n = 1'b0;
    strobe.clear();
    if (flush_sources) begin
      sample.flush();
      feedback.flush();
      sample.vif.tvalid   = 1'b0;
      feedback.vif.tvalid = 1'b0;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Register access
  // --------------------------------------------------------------------------
  task write_ctrl(bit enable, bit cal_en, bit arm = 1'b0, bit disarm = 1'b0);
    apb.write(RegCtrl, {28'h0, disarm, arm, cal_en, enable});
  endtask

  task set_enable(bit enable);
    write_ctrl(enable, regs.cal_en);
  endtask

  task arm();
    write_ctrl(regs.enable, regs.cal_en, 1'b1);
  endtask

  task write_gain(bit [15:0] gain);
    apb.write(RegGainShadow, {16'h0, gain});
  endtask

  task write_branch(bit [15:0] a1, bit [15:0] a2, bit [15:0] offset1, bit [15:0] offset2);
    apb.write(RegA1Shadow, {16'h0, a1});
    apb.write(RegA2Shadow, {16'h0, a2});
    apb.write(RegOffset1Shadow, {16'h0, offset1});
    apb.write(RegOffset2Shadow, {16'h0, offset2});
  endtask

  // Writes both shadows, arms, waits for the preparation and swaps with a
  // strobe; returns once the swap has been decided
  task program_banks(bit [15:0] gain, bit [15:0] a1, bit [15:0] a2, bit [15:0] offset1,
                     bit [15:0] offset2);
    int unsigned swaps = regs.strobe_swaps;
    wait_open();
    write_gain(gain);
    write_branch(a1, a2, offset1, offset2);
    arm();
    wait_ready();
    strobe.pulse();
    wait_cycles(1);
    hds_log::check(regs.strobe_swaps == swaps + 1, "bank programming strobe did not swap");
  endtask

  // Waits until both banks are open and the branch shadow is prepared
  task wait_open();
    while (regs.gain_closed || regs.branch_closed) next_cycle();
  endtask

  task wait_ready();
    while (regs.gain_closed || regs.branch_closed || regs.preparing) next_cycle();
  endtask

  // --------------------------------------------------------------------------
  // Streams
  // --------------------------------------------------------------------------
  task wait_sample_idle();
    while (sample.busy()) next_cycle();
  endtask

  // Waits until the queued samples have been accepted and have left
  task drain(int unsigned extra = 4);
    wait_sample_idle();
    wait_cycles(32'(cfg.latency) + extra);
  endtask

  task start_tracker();
    if (tracker_started) return;
    tracker_started = 1'b1;
    regs.begin_tracking();
    fork
      tracker.run();
    join_none
  endtask

  // --------------------------------------------------------------------------
  // End of test
  // --------------------------------------------------------------------------
  function void finish();
    scoreboard.final_checks();
    scoreboard.close_dump();
    hds_log::info(scoreboard.summary());
    hds_log::info({"cover: ", coverage.summary()});
    hds_log::info($sformatf({"banks: %0d strobe swaps, %0d gain and %0d branch swaps, ",
                             "%0d commits, %0d missed, %0d held APB cycles, %0d APB errors"},
                            regs.strobe_swaps, regs.gain_swaps, regs.branch_swaps,
                            regs.commit_count, regs.missed_count, regs.held_cycles,
                            regs.apb_errors));
    if (cfg.diagnostic) begin
      hds_log::error($sformatf("diagnostic run: outputs loaded %0d edges after acceptance, not %0d",
                               cfg.output_delay, cfg.latency - 1));
    end
    if (scoreboard.slots_checked == 0 && scoreboard.idle_pair_checked == 0) begin
      hds_log::error("no output slot was checked");
    end
  endfunction
endclass

// ----------------------------------------------------------------------------
// Base of every test, top-level and calibration
// ----------------------------------------------------------------------------
class hds_base_test;
  string  name;
  hds_env env;

  function new(string name);
    this.name = name;
  endfunction

  function void attach(hds_env env);
    this.env = env;
  endfunction

  // Longest run in cycles before the watchdog ends it
  virtual function int unsigned watchdog_cycles();
    return 400_000;
  endfunction

  // Builds in which the test applies
  virtual function bit applies(hds_config cfg);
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
