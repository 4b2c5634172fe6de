// ============================================================================
// hds_dpd_env.svh : environment of the predistorter's top-level bench
// ============================================================================

class hds_dpd_env;
  hds_dpd_config        cfg;
  virtual hds_sys_if    sys;
  hds_dpd_sample_driver samples;
  hds_dpd_fb_driver     fb;
  hds_apb_driver        apb;
  hds_strobe_driver     strobe;
  hds_dpd_monitor       monitor;
  hds_dpd_coverage      cov;
  hds_dpd_window        window;
  hds_dpd_reg_model     regs;
  hds_dpd_scoreboard    scoreboard;
  bit                   sweep_swapped;
  bit                   poll;           // background reads of the status registers

  function new(hds_dpd_config cfg, virtual hds_sys_if sys, virtual hds_dpd_in_if in_vif,
               virtual hds_dpd_out_if out_vif, virtual hds_dpd_fb_if fb_vif,
               virtual hds_strobe_if strobe_vif, virtual hds_apb_if apb_vif);
    this.cfg        = cfg;
    this.sys        = sys;
    this.samples    = new(in_vif);
    this.fb         = new(fb_vif, out_vif, in_vif, sys, cfg.latency);
    this.apb        = new(apb_vif, sys);
    this.strobe     = new(strobe_vif);
    this.monitor    = new(sys, in_vif, out_vif, fb_vif, strobe_vif, apb_vif, fb);
    this.cov        = new();
    this.window     = new();
    this.regs       = new(cfg, cov, window);
    this.scoreboard = new(cfg, regs, cov, window, monitor.cycles);
  endfunction

  // --------------------------------------------------------------------------
  // Start and timing
  // --------------------------------------------------------------------------
  task start();
    fork
      samples.run();
      monitor.run();
      scoreboard.run();
      sweeper();
      poller();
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

  // Returns at the drive point whose drives the given edge samples
  task wait_until_edge(longint unsigned edge_index);
    if (!at_drive_point()) next_cycle();
    if (edge_now() + 1 > edge_index) begin
      hds_log::error($sformatf("edge %0d has passed", edge_index));
      return;
    end
    while (edge_now() + 1 < edge_index) next_cycle();
  endtask

  // Edge that the scoreboard has modelled last
  function longint unsigned modelled_edge();
    return scoreboard.last_edge;
  endfunction

  // Waits until the scoreboard has modelled every edge up to now
  task settle();
    longint unsigned target = edge_now();
    while (scoreboard.last_edge < target) next_cycle();
  endtask

  // --------------------------------------------------------------------------
  // Reset: asserted one nanosecond after an edge and released the same way,
  // or asserted at an offset inside a cycle
  // --------------------------------------------------------------------------
  task reset(int unsigned cycles = 4);
    if (!at_drive_point()) next_cycle();
    sys.rst_n = 1'b0;
    strobe.clear();
    wait_cycles(cycles);
    sys.rst_n = 1'b1;
  endtask

  task reset_async(int unsigned offset_ps, int unsigned cycles = 3);
    // Clear of both clock edges, so that no edge races the reset
    if (offset_ps < 200) offset_ps = 200;
    if (offset_ps > 12_300) offset_ps = 12_300;
    if (offset_ps > 6_100 && offset_ps < 6_400) offset_ps = 6_500;
    @(posedge sys.clk);
    repeat (offset_ps / 100) #100ps;
    sys.rst_n = 1'b0;
    strobe.clear();
    wait_cycles(cycles);
    sys.rst_n = 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // Registers. Every read is compared with the model by the scoreboard.
  // --------------------------------------------------------------------------
  task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'b1111);
    apb.write(addr, data, strb);
  endtask

  task read(bit [11:0] addr, output bit [31:0] data);
    apb.read(addr, data);
  endtask

  // Any transfer, error or not; the scoreboard predicts its outcome
  task access(bit write, bit [11:0] addr, bit [31:0] data = '0, bit [3:0] strb = 4'hF);
    bit [31:0] rdata;
    bit        error;
    bit        aborted;
    apb.transfer(write, addr, write ? data : '0, write ? strb : 4'h0, rdata, error, aborted);
  endtask

  task set_ctrl(bit enable, bit adapt = 1'b0, bit swap_mode = 1'b0, bit arm = 1'b0,
                bit disarm = 1'b0);
    apb.write(RegCtrl, {26'h0, disarm, arm, 1'b0, swap_mode, adapt, enable});
  endtask

  task arm();
    set_ctrl(regs.enable, regs.adapt, regs.swap_mode, 1'b1);
  endtask

  task disarm();
    set_ctrl(regs.enable, regs.adapt, regs.swap_mode, 1'b0, 1'b1);
  endtask

  task set_block(int unsigned log2, int unsigned step_exp = 1, int unsigned kappa_exp = 2,
                 int unsigned eta_exp = 6);
    apb.write(RegBlock, {4'h0, 4'(eta_exp), 5'h0, 3'(kappa_exp), 5'h0, 3'(step_exp), 3'h0,
                         5'(log2)});
  endtask

  task wait_open();
    while (regs.closed) next_cycle();
  endtask

  // Shadow tables and scalars; only the entries that differ are written
  task write_shadow_tables(int table1[Entries], int table2[Entries]);
    bit shadow;
    wait_open();
    shadow = !regs.ptr;
    for (int b = 0; b < Entries; b++) begin
      if (regs.t1[shadow][b] != table1[b]) apb.write(RegT1Shadow + 12'(4 * b), 32'(table1[b]));
      if (regs.t2[shadow][b] != table2[b]) apb.write(RegT2Shadow + 12'(4 * b), 32'(table2[b]));
    end
  endtask

  task write_shadow_scalars(bit [15:0] a1, bit [15:0] a2, bit [15:0] o1, bit [15:0] o2);
    apb.write(RegScalarShadow, {16'h0, a1});
    apb.write(RegScalarShadow + 4, {16'h0, a2});
    apb.write(RegScalarShadow + 8, {16'h0, o1});
    apb.write(RegScalarShadow + 12, {16'h0, o2});
  endtask

  // Arms and strobes the shadow in; returns once the shadow is open again
  task swap_in();
    int unsigned swaps = regs.swaps;
    wait_open();
    arm();
    strobe.pulse();
    wait_cycles(Lookahead + 2);
    settle();
    hds_log::check(regs.swaps == swaps + 1, "the programming strobe did not swap the bank");
    wait_cycles(ClosureEdges + Lookahead + 2);
    wait_open();
  endtask

  task program_tables(int table1[Entries], int table2[Entries]);
    write_shadow_tables(table1, table2);
    swap_in();
  endtask

  // Reads every entry of both copies and every scalar; the scoreboard compares
  task read_bank();
    bit [31:0] data;
    for (int b = 0; b < Entries; b++) begin
      apb.read(RegT1Active + 12'(4 * b), data);
      apb.read(RegT2Active + 12'(4 * b), data);
      apb.read(RegT1Shadow + 12'(4 * b), data);
      apb.read(RegT2Shadow + 12'(4 * b), data);
    end
    for (int k = 0; k < 4; k++) begin
      apb.read(RegScalarActive + 12'(4 * k), data);
      apb.read(RegScalarShadow + 12'(4 * k), data);
    end
  endtask

  // Reads every control, status, counter and result register
  task read_status();
    bit [31:0] data;
    foreach (StatusRegs[index]) apb.read(StatusRegs[index], data);
  endtask

  // --------------------------------------------------------------------------
  // Adaptation. The scoreboard sees the end of a pass through SWAPPED on irq,
  // so tests that adapt keep INT_EN at SWAPPED alone and the sweeper clears
  // SWAPPED after every swap.
  // --------------------------------------------------------------------------
  task start_adaptation(bit swap_mode = 1'b0);
    apb.write(RegStatus, 32'hF);
    apb.write(RegIntEn, 32'(1 << StSwapped));
    sweep_swapped = 1'b1;
    set_ctrl(1'b1, 1'b1, swap_mode);
  endtask

  task sweeper();
    forever begin
      next_cycle();
      if (sweep_swapped && regs.status[StSwapped] && sys.rst_n === 1'b1) begin
        apb.write(RegStatus, 32'(1 << StSwapped));
        wait_cycles(Lookahead + 1);
      end
    end
  endtask

  // Reads of the bank state, flags and counters whenever the bus is free
  task poller();
    bit [31:0] data;
    forever begin
      next_cycle();
      if (poll && sys.rst_n === 1'b1 && apb.lock.try_get(1)) begin
        apb.lock.put(1);
        case ($urandom_range(5))
          0: apb.read(RegStatus, data);
          1: apb.read(RegRefuseCount, data);
          2: apb.read(RegUpdateCount, data);
          3: apb.read(RegLastPass, data);
          default: apb.read(RegBankStatus, data);
        endcase
      end
    end
  endtask

  // Waits for a number of published updates, or of decided blocks, with a limit
  task wait_updates(int unsigned count, longint unsigned limit_cycles);
    longint unsigned start = edge_now();
    int unsigned     target = regs.published + count;
    while (regs.published < target && edge_now() - start < limit_cycles) next_cycle();
    hds_log::check(regs.published >= target,
                   $sformatf("%0d updates within %0d cycles, expected %0d",
                             regs.published - (target - count), limit_cycles, count));
  endtask

  task wait_decisions(int unsigned count, longint unsigned limit_cycles);
    longint unsigned start = edge_now();
    int unsigned     target = regs.blocks_decided + count;
    while (regs.blocks_decided < target && edge_now() - start < limit_cycles) next_cycle();
    hds_log::check(regs.blocks_decided >= target,
                   $sformatf("%0d blocks decided within %0d cycles, expected %0d",
                             regs.blocks_decided - (target - count), limit_cycles, count));
  endtask

  // --------------------------------------------------------------------------
  // End of test: every edge so far is checked
  // --------------------------------------------------------------------------
  task finish();
    samples.flush();
    wait_cycles(32'(cfg.latency) + Lookahead + 8);
    settle();
    regs.check_reads(regs.reads.size() == 0 ? 0 : regs.reads[$].content_edge + 3);
    scoreboard.final_checks();
    hds_log::info(scoreboard.summary());
    hds_log::info($sformatf({"adaptation: %0d pairs, %0d blocks decided, %0d refused, %0d passes, ",
                             "%0d swaps, %0d published, %0d restarts, %0d missed, longest period ",
                             "%0d edges"}, regs.pairs_total, regs.blocks_decided,
                            regs.blocks_refused, regs.passes, regs.swaps, regs.published,
                            regs.restarts, regs.missed, regs.longest_period));
    hds_log::info($sformatf({"registers: %0d reads, %0d writes, %0d errors, %0d held writes, ",
                             "%0d reads of BANK_STATUS.STATE within its open window"},
                            regs.apb_reads, regs.apb_writes, regs.apb_errors, regs.held_writes,
                            regs.late_state_reads));
    hds_log::info(cov.summary());
  endtask
endclass

// ----------------------------------------------------------------------------
// Base of every test
// ----------------------------------------------------------------------------
class hds_dpd_base_test;
  string      name;
  hds_dpd_env env;

  function new(string name);
    this.name = name;
  endfunction

  function void attach(hds_dpd_env env);
    this.env = env;
  endfunction

  virtual function int unsigned watchdog_cycles();
    return 400_000;
  endfunction

  virtual function bit applies(hds_dpd_config cfg);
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

  // Power-on reset, the usual start of a test
  task start(int unsigned reset_cycles = 4);
    env.reset(reset_cycles);
    env.wait_cycles(2);
  endtask
endclass
