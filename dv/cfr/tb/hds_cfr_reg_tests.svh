// ============================================================================
// hds_cfr_reg_tests.svh : register, bank and interrupt tests of the engine
// ============================================================================

// ----------------------------------------------------------------------------
// Shared steps of the register tests
// ----------------------------------------------------------------------------
class hds_cfr_reg_test extends hds_cfr_test;
  function new(string name);
    super.new(name);
  endfunction

  // Every mapped address of the build
  function void mapped_addresses(ref bit [11:0] addresses[$]);
    addresses.delete();
    addresses.push_back(RegId);
    addresses.push_back(RegVersion);
    addresses.push_back(RegBuild);
    addresses.push_back(RegCtrl);
    addresses.push_back(RegStatus);
    addresses.push_back(RegIntEn);
    addresses.push_back(RegBankStatus);
    addresses.push_back(RegOverflowCount);
    for (int stage = 0; stage < int'(env.cfg.stages); stage++) begin
      addresses.push_back(stage_count_addr(stage));
      addresses.push_back(stage_shadow_addr(stage));
      addresses.push_back(stage_active_addr(stage));
    end
    for (int k = 0; k <= int'(env.cfg.half_length); k++) begin
      addresses.push_back(pulse_shadow_addr(k));
      addresses.push_back(pulse_active_addr(k));
    end
  endfunction

  // Reset values of the register table
  function bit [31:0] reset_value(bit [11:0] addr);
    case (addr)
      RegId:      return IdValue;
      RegVersion: return VersionValue;
      RegBuild: begin
        if (env.cfg.build_name() == "default") return 32'h00B4_2082;
        if (env.cfg.build_name() == "single") return 32'h005B_2041;
        return env.cfg.build_value();
      end
      default: ;
    endcase
    if ((addr >= RegStageShadow && addr < RegStageShadow + 12'h10) ||
        (addr >= RegStageActive && addr < RegStageActive + 12'h10)) begin
      return 32'h0000_FFFF;
    end
    if (addr == RegPulseShadow || addr == RegPulseActive) return 32'h0000_4000;
    return 32'h0;
  endfunction

  task check_reset_values(string when);
    bit [11:0] addresses[$];
    mapped_addresses(addresses);
    foreach (addresses[index]) begin
      env.apb.read_expect(addresses[index], reset_value(addresses[index]), '1,
                          {env.regs.reg_name(addresses[index]), " ", when});
    end
  endtask

  // Unmapped word addresses at the ends of every hole, and some inside
  function void unmapped_addresses(ref bit [11:0] addresses[$]);
    bit [11:0] candidate;
    addresses.delete();
    addresses.push_back(12'h00C);
    addresses.push_back(12'h024);
    addresses.push_back(12'h02C);
    addresses.push_back(stage_count_addr(env.cfg.stages));
    addresses.push_back(12'h03C);
    addresses.push_back(stage_shadow_addr(env.cfg.stages));
    addresses.push_back(12'h04C);
    addresses.push_back(stage_active_addr(env.cfg.stages));
    addresses.push_back(12'h05C);
    addresses.push_back(12'h060);
    addresses.push_back(12'h0FC);
    addresses.push_back(pulse_shadow_addr(env.cfg.half_length + 1));
    addresses.push_back(12'h1FC);
    addresses.push_back(pulse_active_addr(env.cfg.half_length + 1));
    addresses.push_back(12'h2FC);
    addresses.push_back(12'h300);
    addresses.push_back(12'h400);
    addresses.push_back(12'h800);
    addresses.push_back(12'hFFC);
    // Misaligned addresses of mapped registers
    addresses.push_back(RegCtrl + 12'h1);
    addresses.push_back(RegIntEn + 12'h2);
    addresses.push_back(RegStageShadow + 12'h3);
    addresses.push_back(RegPulseShadow + 12'h2);
    addresses.push_back(RegId + 12'h1);
    repeat (24) begin
      candidate = 12'($urandom_range(0, 4095));
      if (!env.regs.is_mapped(candidate)) addresses.push_back(candidate);
    end
  endfunction

  function bit [11:0] random_mapped();
    bit [11:0] addresses[$];
    mapped_addresses(addresses);
    return addresses[$urandom_range(0, addresses.size() - 1)];
  endfunction
endclass

// ----------------------------------------------------------------------------
// registers: reset values, access, errors, strobes, BUILD, ID and VERSION
// ----------------------------------------------------------------------------
class hds_cfr_registers_test extends hds_cfr_reg_test;
  function new();
    super.new("registers");
  endfunction

  virtual task run();
    bit [11:0] addresses[$];
    bit [11:0] addr;
    bit [31:0] value;
    bit [31:0] data;
    bit [3:0]  strb;
    int        index;
    int        errors_before;

    env.reset();
    env.wait_cycles(1);
    check_reset_values("after reset");
    env.apb.read(RegBuild, value);
    check(value[1:0] == 2'(env.cfg.stages) && value[7:4] == 4'(env.cfg.cpgs) &&
          value[13:8] == 6'(env.cfg.half_length) && value[31:16] == 16'(env.cfg.latency),
          $sformatf("BUILD 0x%08h does not give S %0d, CPGS %0d, M %0d, L %0d", value,
                    env.cfg.stages, env.cfg.cpgs, env.cfg.half_length, env.cfg.latency));

    // Unmapped addresses end with PSLVERR, for reads and writes with any strobes
    unmapped_addresses(addresses);
    foreach (addresses[i]) begin
      env.apb.read_expect_error(addresses[i], "unmapped");
      env.apb.write_expect_error(addresses[i], $urandom(), 4'($urandom_range(0, 15)), "unmapped");
    end

    // Read-only registers refuse writes, with any strobes, and keep their value
    mapped_addresses(addresses);
    foreach (addresses[i]) begin
      if (env.regs.is_writable(addresses[i])) continue;
      env.apb.write_expect_error(addresses[i], $urandom(), 4'($urandom_range(0, 15)),
                                 "read-only");
      env.apb.write_expect_error(addresses[i], '1, 4'b0000, "read-only, no strobe");
    end
    check_reset_values("after refused writes");

    // Reserved bits read as zero
    env.apb.write(RegIntEn, '1);
    env.apb.read_expect(RegIntEn, 32'h3F, '1, "INT_EN, reserved bits");
    env.apb.write(RegIntEn, 32'h0);
    env.apb.write(stage_shadow_addr(0), '1);
    env.apb.read_expect(stage_shadow_addr(0), 32'h0001_FFFF, '1, "stage shadow, reserved bits");
    env.apb.write(pulse_shadow_addr(1), '1);
    env.apb.read_expect(pulse_shadow_addr(1), 32'h0000_FFFF, '1, "pulse shadow, bits 31:16");
    env.apb.read_expect(pulse_active_addr(1), 32'h0, '1, "pulse active unchanged");
    env.apb.read_expect(stage_active_addr(0), 32'h0000_FFFF, '1, "stage active unchanged");

    // Byte strobes
    env.apb.write(stage_shadow_addr(0), 32'h0000_0000);
    env.apb.write(stage_shadow_addr(0), 32'hFFFF_FFFF, 4'b0001);
    env.apb.read_expect(stage_shadow_addr(0), 32'h0000_00FF, '1, "lane 0 only");
    env.apb.write(stage_shadow_addr(0), 32'hFFFF_12FF, 4'b0010);
    env.apb.read_expect(stage_shadow_addr(0), 32'h0000_12FF, '1, "lane 1 only");
    env.apb.write(stage_shadow_addr(0), 32'hFFFF_FFFF, 4'b0100);
    env.apb.read_expect(stage_shadow_addr(0), 32'h0001_12FF, '1, "lane 2, ENABLE");
    env.apb.write(stage_shadow_addr(0), 32'h0000_0000, 4'b1000);
    env.apb.read_expect(stage_shadow_addr(0), 32'h0001_12FF, '1, "lane 3 writes nothing");
    env.apb.write(stage_shadow_addr(0), 32'h0000_0000, 4'b0000);
    env.apb.read_expect(stage_shadow_addr(0), 32'h0001_12FF, '1, "no lane writes nothing");
    env.apb.write(pulse_shadow_addr(3), 32'hFFFF_ABCD, 4'b0010);
    env.apb.read_expect(pulse_shadow_addr(3), 32'h0000_AB00, '1, "pulse lane 1");
    env.apb.write(RegIntEn, 32'h3F, 4'b1110);
    env.apb.read_expect(RegIntEn, 32'h0, '1, "INT_EN without lane 0");

    // Commands: ARM and DISARM read as zero, both set arms
    env.apb.write(RegCtrl, CtrlArm);
    env.apb.read_expect(RegCtrl, 32'h0, '1, "ARM reads as zero");
    env.apb.read_expect(RegBankStatus, 32'h4, '1, "armed");
    env.apb.write(RegCtrl, CtrlDisarm);
    env.apb.read_expect(RegBankStatus, 32'h0, '1, "disarmed");
    env.apb.write(RegCtrl, CtrlArm | CtrlDisarm);
    env.apb.read_expect(RegBankStatus, 32'h4, '1, "ARM and DISARM arm");
    env.apb.write(RegCtrl, CtrlDisarm, 4'b1110);
    env.apb.read_expect(RegBankStatus, 32'h4, '1, "DISARM without lane 0");
    env.apb.write(RegCtrl, CtrlDisarm);
    env.apb.write(RegCtrl, CtrlEnable | 32'hFFFF_FFF0);
    env.apb.read_expect(RegCtrl, CtrlEnable, '1, "ENABLE alone reads back");
    env.apb.read_expect(RegBankStatus, 32'h0, '1, "no arm from reserved bits");
    env.apb.write(RegCtrl, 32'h0);

    // STATUS is write one to clear: an underflow sets it
    env.set_enable(1'b1);
    env.source.push(hds_cfr_stimulus::pack(100, 100));
    env.wait_cycles(8);
    env.apb.read_expect(RegStatus, 32'h1, '1, "UNDERFLOW after a beat and a gap");
    env.set_enable(1'b0);
    env.wait_cycles(2);
    env.apb.write(RegStatus, 32'h3F, 4'b1110);
    env.apb.read_expect(RegStatus, 32'h1, '1, "W1C without lane 0");
    env.apb.write(RegStatus, 32'h3E);
    env.apb.read_expect(RegStatus, 32'h1, '1, "W1C of other bits");
    env.apb.write(RegStatus, 32'h1);
    env.apb.read_expect(RegStatus, 32'h0, '1, "W1C of UNDERFLOW");

    // Random accesses, each read checked by the register model
    errors_before = int'(env.regs.apb_errors);
    repeat (400) begin
      index = $urandom_range(0, 9);
      addr  = index == 0 ? 12'($urandom_range(0, 4095)) : random_mapped();
      data  = $urandom();
      strb  = $urandom_range(0, 3) == 0 ? 4'($urandom_range(0, 15)) : 4'b1111;
      // Keep the input port and the strobe commands out of the random writes
      if (addr == RegCtrl) data[3:0] = 4'b0000;
      if ($urandom_range(0, 1) == 0) begin
        bit [31:0] rdata;
        bit        error;
        bit        aborted;
        env.apb.transfer(1'b0, addr, '0, 4'b0000, rdata, error, aborted);
      end else begin
        bit [31:0] rdata;
        bit        error;
        bit        aborted;
        env.apb.transfer(1'b1, addr, data, strb, rdata, error, aborted);
      end
    end
    note($sformatf("%0d APB errors in the random accesses",
                   int'(env.regs.apb_errors) - errors_before));
    check(int'(env.regs.apb_errors) > errors_before, "no random access ended with an error");
    env.reset();
    env.wait_cycles(1);
    check_reset_values("after the second reset");
  endtask
endclass

// ----------------------------------------------------------------------------
// strobe_closed: a strobe while the bank is closed sets MISSED and stays
// armed, and the requests that meet a strobe at one edge
// ----------------------------------------------------------------------------
class hds_cfr_strobe_closed_test extends hds_cfr_reg_test;
  function new();
    super.new("strobe_closed");
  endfunction

  task expect_bank(bit ptr, bit closed, bit armed, string what);
    env.apb.read_expect(RegBankStatus, {29'h0, armed, closed, ptr}, '1, what);
  endtask

  task expect_status(bit [5:0] bits, bit [5:0] mask, string what);
    env.apb.read_expect(RegStatus, {26'h0, bits}, {26'h0, mask}, what);
  endtask

  virtual task run();
    hds_cfr_random_source traffic = new(3000.0);
    hds_cfr_setting       setting;
    longint unsigned      swap_edge;
    longint unsigned      strobe_edge;
    int unsigned          swaps;
    bit                   ptr;

    start_enabled();
    load_pulse_file();
    env.source.source = traffic;
    traffic.running   = 1'b1;
    setting = cascade(hds_cfr_stimulus::threshold_db(3000.0, 5.0));

    // A strobe soon after a swap is missed and stays armed
    env.program_bank(setting);
    swap_edge = env.regs.last_swap_edge;
    expect_bank(1'b1, 1'b1, 1'b0, "after the swap");
    clear_status();
    env.arm();
    env.strobe.pulse();
    env.wait_cycles(1);
    check(env.regs.missed == 1, "the strobe in the closure was not missed");
    expect_bank(1'b1, 1'b1, 1'b1, "missed strobe stays armed");
    expect_status(6'h20, 6'h20, "MISSED after a strobe in the closure");

    // The strobe at s + C is missed, the one at s + C + 1 swaps
    clear_status();
    env.wait_until_edge(swap_edge + env.cfg.closure);
    env.strobe.pulse(2);
    env.wait_cycles(1);
    check(env.regs.missed == 2, "the strobe at s + C was not missed");
    check(env.regs.last_swap_edge == swap_edge + env.cfg.closure + 1,
          $sformatf("swap at edge %0d, expected s + C + 1 = %0d", env.regs.last_swap_edge,
                    swap_edge + env.cfg.closure + 1));
    expect_bank(1'b0, 1'b1, 1'b0, "after the swap at s + C + 1");
    expect_status(6'h30, 6'h30, "MISSED and SWAP_DONE");

    // A strobe without ARM does nothing
    env.wait_open();
    swaps = env.regs.swaps;
    env.strobe.pulse();
    env.wait_cycles(2);
    check(env.regs.swaps == swaps, "a strobe swapped without ARM");
    expect_bank(1'b0, 1'b0, 1'b0, "strobe without ARM");

    // ARM written at the strobe edge arms it
    strobe_edge = env.drive_edge() + 4;
    fork
      env.apb.write_at(strobe_edge, RegCtrl, CtrlEnable | CtrlArm);
      env.strobe.pulse_at(strobe_edge);
    join
    check(env.apb.last_done_edge == strobe_edge, "ARM did not complete at the strobe edge");
    env.wait_cycles(1);
    check(env.regs.last_swap_edge == strobe_edge, "ARM at the strobe edge did not swap");
    expect_bank(1'b1, 1'b1, 1'b0, "swap armed at the strobe edge");

    // DISARM written at the strobe edge: no swap and no MISSED
    env.wait_open();
    env.arm();
    clear_status();
    swaps       = env.regs.swaps;
    strobe_edge = env.drive_edge() + 4;
    fork
      env.apb.write_at(strobe_edge, RegCtrl, CtrlEnable | CtrlDisarm);
      env.strobe.pulse_at(strobe_edge);
    join
    env.wait_cycles(1);
    check(env.regs.swaps == swaps && env.regs.strobe_disarm_meets > 0,
          "DISARM at the strobe edge did not hold the swap back");
    expect_bank(1'b1, 1'b0, 1'b0, "disarmed at the strobe edge");
    expect_status(6'h00, 6'h30, "no MISSED and no SWAP_DONE after DISARM at the strobe edge");

    // A shadow write that lands at the strobe edge is published by the swap
    env.arm();
    ptr         = env.regs.ptr;
    strobe_edge = env.drive_edge() + 4;
    fork
      env.apb.write_at(strobe_edge, stage_shadow_addr(0), 32'h0001_0ABC);
      env.strobe.pulse_at(strobe_edge);
    join
    check(env.apb.last_done_edge == strobe_edge, "shadow write not done at the strobe edge");
    env.wait_cycles(1);
    check(env.regs.last_swap_edge == strobe_edge, "the strobe with a shadow write did not swap");
    env.apb.read_expect(stage_active_addr(0), 32'h0001_0ABC, '1, "published shadow write");
    expect_bank(!ptr, 1'b1, 1'b0, "after the swap with a shadow write");

    // A strobe at the reload edge with ARM written at that edge is still missed
    strobe_edge = env.regs.last_swap_edge + env.cfg.closure;
    clear_status();
    env.wait_until_edge(strobe_edge - 3);
    fork
      env.apb.write_at(strobe_edge, RegCtrl, CtrlEnable | CtrlArm);
      env.strobe.pulse_at(strobe_edge);
    join
    env.wait_cycles(1);
    expect_bank(!ptr, 1'b0, 1'b1, "ARM and strobe at the reload edge");
    expect_status(6'h20, 6'h20, "MISSED at the reload edge");
    env.disarm();
    traffic.running = 1'b0;
    env.drain();
  endtask
endclass

// ----------------------------------------------------------------------------
// held_writes: shadow writes in the closure wait and land on the reloaded copy
// ----------------------------------------------------------------------------
class hds_cfr_held_writes_test extends hds_cfr_reg_test;
  function new();
    super.new("held_writes");
  endfunction

  // Arms, strobes at an edge a few cycles ahead and starts a shadow write
  // whose access phase is sampled offset edges after the strobe
  task swap_with_write(int offset, bit [11:0] addr, bit [31:0] data, bit [3:0] strb,
                       output longint unsigned strobe_edge);
    env.wait_open();
    env.arm();
    strobe_edge = env.drive_edge() + 4;
    fork
      env.strobe.pulse_at(strobe_edge);
      env.apb.write_at(strobe_edge + longint'(offset), addr, data, strb);
    join
  endtask

  virtual task run();
    hds_cfr_random_source traffic = new(3000.0);
    hds_cfr_setting       setting;
    longint unsigned      s;
    bit [31:0]            old_value;
    bit [31:0]            value;
    longint unsigned      done_edge;

    start_enabled();
    load_pulse_file();
    env.source.source = traffic;
    traffic.running   = 1'b1;
    setting = cascade(hds_cfr_stimulus::threshold_db(3000.0, 5.0));
    env.program_bank(setting, 1'b1);

    // A write that completes at the swap edge lands first and is published
    swap_with_write(0, stage_shadow_addr(0), 32'h0001_1234, 4'b1111, s);
    check(env.apb.last_done_edge == s && env.apb.last_wait_states == 0,
          $sformatf("write at the swap edge done at %0d after %0d wait states, expected %0d and 0",
                    env.apb.last_done_edge, env.apb.last_wait_states, s));
    env.wait_cycles(1);
    env.apb.read_expect(stage_active_addr(0), 32'h0001_1234, '1, "published by the swap");

    // Access phase in the cycle that ends at s + 1: held until s + C + 1
    env.apb.read(pulse_active_addr(2), old_value);
    swap_with_write(1, pulse_shadow_addr(2), 32'h0000_7777, 4'b1111, s);
    done_edge = env.apb.last_done_edge;
    check(done_edge == s + env.cfg.closure + 1,
          $sformatf("held write done at edge %0d, expected s + C + 1 = %0d", done_edge,
                    s + env.cfg.closure + 1));
    check(env.apb.last_wait_states == env.cfg.closure,
          $sformatf("held write waited %0d cycles, expected C = %0d", env.apb.last_wait_states,
                    env.cfg.closure));
    env.apb.read_expect(pulse_shadow_addr(2), 32'h0000_7777, '1, "held write landed");
    env.apb.read_expect(pulse_active_addr(2), old_value, '1, "active untouched by the held write");
    env.apb.read_expect(stage_shadow_addr(0), 32'h0001_1234, '1, "reloaded beside the held write");

    // A held write that lands at s + C + 1 meets a strobe armed in the
    // closure: the swap publishes it
    env.wait_open();
    env.arm();
    s = env.drive_edge() + 4;
    fork
      env.strobe.pulse_at(s);
      begin
        env.apb.write_at(s + 2, RegCtrl, CtrlEnable | CtrlArm);
        env.apb.write(pulse_shadow_addr(9), 32'h0000_0999);
      end
      env.strobe.pulse_at(s + env.cfg.closure + 1);
    join
    check(env.apb.last_done_edge == s + env.cfg.closure + 1,
          $sformatf("held write done at edge %0d, expected %0d", env.apb.last_done_edge,
                    s + env.cfg.closure + 1));
    check(env.regs.last_swap_edge == s + env.cfg.closure + 1, "no swap at s + C + 1");
    env.wait_cycles(2);
    env.apb.read_expect(pulse_active_addr(9), 32'h0000_0999, '1, "published at s + C + 1");

    // Later in the closure: reads do not wait and return the old active set;
    // other registers do not wait; a write without strobes is held too
    env.apb.read(stage_active_addr(0), old_value);
    env.wait_open();
    env.write_stage(0, 1'b1, 16'd2222);
    env.arm();
    env.strobe.pulse();
    env.wait_cycles(3);
    s = env.regs.last_swap_edge;
    check(env.regs.closed, "bank not closed after the swap");
    env.apb.read_expect(stage_shadow_addr(0), old_value, '1, "shadow in the closure, old active");
    check(env.apb.last_wait_states == 0, "a shadow read waited in the closure");
    env.apb.read_expect(stage_active_addr(0), 32'h0001_08AE, '1, "new active set");
    env.apb.write(RegIntEn, 32'h0);
    check(env.apb.last_wait_states == 0, "an INT_EN write waited in the closure");
    env.apb.write_expect_error(stage_active_addr(0), 32'h0001_0001, 4'b1111,
                               "active in the closure");
    check(env.apb.last_wait_states == 0, "a write to an active register waited in the closure");
    env.apb.write_expect_error(pulse_shadow_addr(env.cfg.half_length + 1), 32'h1, 4'b1111,
                               "unmapped in the closure");
    check(env.apb.last_wait_states == 0, "a write to an unmapped address waited in the closure");
    env.apb.write(stage_shadow_addr(0), 32'hFFFF_FFFF, 4'b0000);
    check(env.apb.last_done_edge == s + env.cfg.closure + 1,
          $sformatf("write without strobes done at edge %0d, expected %0d", env.apb.last_done_edge,
                    s + env.cfg.closure + 1));
    env.apb.read_expect(stage_shadow_addr(0), 32'h0001_08AE, '1, "write without strobes");

    // Writes queued one after another in the closure land in order after it
    env.wait_open();
    env.arm();
    env.strobe.pulse();
    env.wait_cycles(2);
    s = env.regs.last_swap_edge;
    for (int k = 4; k < 8; k++) begin
      env.apb.write(pulse_shadow_addr(k), {16'h0, 16'(k * 1000)});
      if (k == 4) begin
        check(env.apb.last_done_edge == s + env.cfg.closure + 1,
              $sformatf("first queued write done at edge %0d, expected %0d", env.apb.last_done_edge,
                        s + env.cfg.closure + 1));
      end else begin
        check(env.apb.last_wait_states == 0, "a write after the reload waited");
      end
    end
    for (int k = 4; k < 8; k++) begin
      env.apb.read(pulse_shadow_addr(k), value);
      check(value == {16'h0, 16'(k * 1000)}, $sformatf("PULSE%0d_SHADOW 0x%08h", k, value));
    end
    traffic.running = 1'b0;
    env.drain();
  endtask
endclass

// ----------------------------------------------------------------------------
// irq: every STATUS bit on the interrupt, enables, clears and meets
// ----------------------------------------------------------------------------
class hds_cfr_irq_test extends hds_cfr_reg_test;
  function new();
    super.new("irq");
  endfunction

  task expect_irq(bit level, string what);
    env.wait_cycles(2);
    check(env.monitor.irq_vif.irq === level, $sformatf("irq %0b, expected %0b: %s",
                                                      env.monitor.irq_vif.irq, level, what));
  endtask

  // Raises one flag; the status model checks the edge, this checks the level
  task raise(int unsigned flag);
    hds_cfr_setting  setting;
    longint unsigned edge_index;
    case (flag)
      StUnderflow: begin
        env.source.push(hds_cfr_stimulus::pack(10, 10));
        env.drain();
      end
      StSaturated: begin
        // A negative tap beside the peak pushes its neighbours past full scale
        setting = cascade(16'd1000, 1);
        setting.taps[1] = 16'hC000;
        env.program_bank(setting, 1'b1);
        for (int index = 0; index < 80; index++) env.source.push(hds_cfr_stimulus::pack(0, 0));
        env.source.push(hds_cfr_stimulus::pack(20000, 0));
        env.source.push(hds_cfr_stimulus::pack(30000, 0));
        env.source.push(hds_cfr_stimulus::pack(20000, 0));
        for (int index = 0; index < 80; index++) env.source.push(hds_cfr_stimulus::pack(0, 0));
        env.drain();
      end
      StSkipped: begin
        setting = cascade(16'd500, 1);
        env.program_bank(setting, 1'b1);
        for (int index = 0; index < 200; index++) begin
          env.source.push(index % 2 == 0 ? hds_cfr_stimulus::polar(4000.0, 4000.0) :
                                           hds_cfr_stimulus::pack(0, 0));
        end
        env.drain();
      end
      StOverflow: begin
        edge_index = env.drive_edge() + 20 + env.cfg.latency;
        env.sink.low_window(edge_index, 5);
        for (int index = 0; index < 40; index++) env.source.push(hds_cfr_stimulus::pack(index, 0));
        env.drain();
      end
      StSwapDone: begin
        env.program_bank(cascade(16'hFFFF), 1'b1);
      end
      default: begin
        env.arm();
        env.strobe.pulse();
        env.wait_cycles(4);
        env.arm();
        env.strobe.pulse();
        env.wait_cycles(4);
        env.disarm();
        env.wait_open();
      end
    endcase
  endtask

  virtual task run();
    longint unsigned edge_index;
    bit [31:0]       value;

    start_enabled();
    load_pulse_file();
    clear_status();
    for (int unsigned flag = 0; flag < StatusBits; flag++) begin
      env.apb.write(RegIntEn, 32'h1 << flag);
      clear_status();
      expect_irq(1'b0, $sformatf("bit %0d enabled, status clear", flag));
      raise(flag);
      env.apb.read(RegStatus, value);
      check(value[flag], $sformatf("STATUS bit %0d not set by its event (0x%02h)", flag, value));
      expect_irq(1'b1, $sformatf("STATUS bit %0d set and enabled", flag));

      // Disabling the bit drops irq, enabling it again raises it
      env.apb.write(RegIntEn, ~(32'h1 << flag) & 32'h3F);
      expect_irq(|(value[5:0] & ~(6'h1 << flag)), $sformatf("bit %0d disabled", flag));
      env.apb.write(RegIntEn, 32'h1 << flag);
      expect_irq(1'b1, $sformatf("bit %0d enabled again", flag));

      // A clear of the other bits keeps it, its own clear drops it
      env.apb.write(RegStatus, ~(32'h1 << flag) & 32'h3F);
      if (flag != StUnderflow) begin
        expect_irq(1'b1, $sformatf("other bits cleared, bit %0d kept", flag));
      end
      env.set_enable(1'b0);
      env.apb.write(RegStatus, 32'h1 << flag);
      expect_irq(1'b0, $sformatf("bit %0d cleared", flag));
      env.set_enable(1'b1);
    end
    check(env.scoreboard.irq_rises >= StatusBits,
          $sformatf("irq rose %0d times for %0d flags", env.scoreboard.irq_rises, StatusBits));

    // An event and the W1C of its flag at one edge: the flag stays set
    env.apb.write(RegIntEn, 32'h20);
    clear_status();
    env.program_bank(cascade(16'hFFFF));
    env.arm();
    edge_index = env.drive_edge() + 4;
    fork
      env.strobe.pulse_at(edge_index);
      env.apb.write_at(edge_index, RegStatus, 32'h20);
    join
    env.wait_cycles(1);
    check(env.regs.last_missed_edge == edge_index, "no MISSED at the W1C edge");
    env.apb.read_expect(RegStatus, 32'h20, 32'h20, "MISSED set at the edge of its W1C");
    expect_irq(1'b1, "MISSED kept at the edge of its W1C");
    env.disarm();

    // Every flag at once
    env.apb.write(RegIntEn, 32'h3F);
    env.set_enable(1'b0);
    clear_status();
    expect_irq(1'b0, "everything cleared");
    env.apb.write(RegIntEn, 32'h0);
    env.wait_open();
  endtask
endclass
