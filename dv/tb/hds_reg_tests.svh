// ============================================================================
// hds_reg_tests.svh : register, bank swap, interrupt and reset tests
// ============================================================================

// ----------------------------------------------------------------------------
// Shared steps
// ----------------------------------------------------------------------------
class hds_reg_test extends hds_sample_test;
  hds_schedule_source source;

  function new(string name);
    super.new(name);
  endfunction

  // Reset values of the register document, for the build under test
  function bit [31:0] reset_value(bit [11:0] addr);
    case (addr)
      RegId:            return IdValue;
      RegVersion:       return VersionValue;
      RegBuild:         return env.cfg.cartesian ? 32'h0000_7703 : 32'h0000_6400;
      RegBankStatus:    return 32'h0000_0020;
      RegGainShadow, RegGainActive, RegA1Shadow, RegA2Shadow, RegA1Active,
      RegA2Active:      return 32'h0000_4000;
      RegCalCfg:        return env.cfg.cal ? 32'h0000_0100 : 32'h0;
      RegCalQmin:       return env.cfg.cal ? 32'h0000_FD71 : 32'h0;
      RegCalNom:        return env.cfg.cal ? 32'h0000_4000 : 32'h0;
      default:          return 32'h0;
    endcase
  endfunction

  function void mapped_addresses(ref bit [11:0] addresses[$]);
    addresses = '{RegId, RegVersion, RegBuild, RegCtrl, RegStatus, RegIntEn, RegBankStatus,
                  RegGainShadow, RegGainActive, RegA1Shadow, RegA2Shadow, RegOffset1Shadow,
                  RegOffset2Shadow, RegA1Active, RegA2Active, RegOffset1Active,
                  RegOffset2Active, RegCalCfg, RegCalQmin, RegCalNom, RegCalQuality,
                  RegCalGain1, RegCalGain2, RegCalCount};
    for (bit [11:0] addr = RegSumFirst; addr <= RegSumLast; addr += 4) addresses.push_back(addr);
  endfunction

  task check_reset_values(string when);
    bit [11:0] addresses[$];
    mapped_addresses(addresses);
    foreach (addresses[index]) begin
      env.apb.read_expect(addresses[index], reset_value(addresses[index]), '1,
                          {reg_name(addresses[index]), " reset value ", when});
    end
  endtask

  // Continuous random stream whose gaps fall at chosen edges
  task start_source();
    if (source == null) begin
      source = new();
      env.sample.source = source;
    end
    source.running   = 1'b1;
    source.stop_edge = 0;
  endtask

  task stop_source();
    source.running = 1'b0;
  endtask

  // Writes a new shadow set, arms and waits until the branch shadow is ready
  task prepare_swap(bit [15:0] gain, bit [15:0] a1, bit [15:0] a2, bit [15:0] offset1,
                    bit [15:0] offset2);
    env.wait_open();
    env.write_gain(gain);
    env.write_branch(a1, a2, offset1, offset2);
    env.arm();
    env.wait_ready();
  endtask

  task read_bank_status(output bit [31:0] value);
    env.apb.read(RegBankStatus, value);
  endtask
endclass

// ----------------------------------------------------------------------------
// reg_access: reset values, access types, PSTRB and every PSLVERR case
// ----------------------------------------------------------------------------
class hds_reg_access_test extends hds_reg_test;
  function new();
    super.new("reg_access");
  endfunction

  virtual task run();
    bit [11:0] addresses[$];
    bit [11:0] read_only[$];
    bit [11:0] unmapped[$];
    bit [31:0] value;
    env.reset();
    env.wait_cycles(1);
    check_reset_values("after reset");

    // Read-only registers: any data, any strobes, end in error and change nothing
    read_only = '{RegId, RegVersion, RegBuild, RegBankStatus, RegGainActive, RegA1Active,
                  RegA2Active, RegOffset1Active, RegOffset2Active, RegCalQuality, RegCalGain1,
                  RegCalGain2, RegCalCount, RegSumFirst, 12'h0A4, RegSumLast};
    foreach (read_only[index]) begin
      env.apb.write_expect_error(read_only[index], $urandom(), 4'b1111, "read-only");
      env.apb.write_expect_error(read_only[index], $urandom(), 4'b0000, "read-only, no strobes");
      env.apb.write_expect_error(read_only[index], $urandom(), 4'(1 << (index % 4)),
                                 "read-only, one lane");
      env.apb.read_expect(read_only[index], reset_value(read_only[index]), '1,
                          {reg_name(read_only[index]), " after a refused write"});
    end

    // Unmapped and unaligned addresses
    unmapped = '{12'h00C, 12'h028, 12'h02C, 12'h050, 12'h05C, 12'h06C, 12'h0C8, 12'h100,
                 12'h800, 12'hFFC, 12'h011, 12'h012, 12'h013, 12'h021, 12'h0C7, 12'hFFF};
    foreach (unmapped[index]) begin
      env.apb.read_expect_error(unmapped[index], "unmapped");
      env.apb.write_expect_error(unmapped[index], 32'hFFFF_FFFF, 4'b1111, "unmapped");
      env.apb.write_expect_error(unmapped[index], 32'h0, 4'b0000, "unmapped, no strobes");
    end
    check_reset_values("after refused writes");

    // Read and write registers, every lane alone
    for (int lane = 0; lane < 4; lane++) begin
      env.apb.write(RegIntEn, 32'hFFFF_FFFF, 4'(1 << lane));
      env.apb.read(RegIntEn, value);
      env.apb.write(RegGainShadow, $urandom(), 4'(1 << lane));
      env.apb.read(RegGainShadow, value);
      env.apb.write(RegOffset1Shadow, $urandom(), 4'(1 << lane));
      env.apb.read(RegOffset1Shadow, value);
      if (env.cfg.cal) begin
        env.apb.write(RegCalCfg, $urandom(), 4'(1 << lane));
        env.apb.write(RegCalQmin, $urandom(), 4'(1 << lane));
        env.apb.write(RegCalNom, $urandom(), 4'(1 << lane));
        env.apb.read(RegCalCfg, value);
        env.apb.read(RegCalQmin, value);
        env.apb.read(RegCalNom, value);
      end
    end
    env.apb.write(RegIntEn, 32'h0);
    env.apb.read_expect(RegIntEn, 32'h0, '1, "INT_EN cleared");
    env.apb.write(RegIntEn, 32'hFFFF_FFFF);
    env.apb.read_expect(RegIntEn, 32'h1FF, '1, "INT_EN reserved bits");
    env.apb.write(RegIntEn, 32'h0, 4'b0000);
    env.apb.read_expect(RegIntEn, 32'h1FF, '1, "INT_EN after a write without strobes");
    env.apb.write(RegIntEn, 32'h0);
    env.apb.write(RegGainShadow, 32'hABCD_1234);
    env.apb.read_expect(RegGainShadow, 32'h0000_1234, '1, "GAIN_SHADOW reserved bits");
    env.apb.write(RegGainShadow, 32'h0000_5678, 4'b0010);
    env.apb.read_expect(RegGainShadow, 32'h0000_5634, '1, "GAIN_SHADOW upper lane");
    env.apb.read_expect(RegGainActive, 32'h0000_4000, '1, "GAIN_ACTIVE untouched");
    env.apb.write(RegOffset2Shadow, 32'hFFFF_8001);
    env.apb.read_expect(RegOffset2Shadow, 32'h0000_8001, '1, "OFFSET2_SHADOW");
    env.apb.write(RegA1Shadow, 32'h0000_00FF, 4'b0001);
    env.apb.read_expect(RegA1Shadow, 32'h0000_40FF, '1, "A1_SHADOW lane 0");
    env.wait_ready();

    // Zero amplitude, whole and after merging lanes
    env.apb.write_expect_error(RegA1Shadow, 32'h0, 4'b1111, "a1 zero");
    env.apb.write_expect_error(RegA2Shadow, 32'hFFFF_0000, 4'b1111, "a2 zero, reserved bits set");
    env.apb.write(RegA2Shadow, 32'h0000_0100, 4'b0011);
    env.wait_ready();
    env.apb.write_expect_error(RegA2Shadow, 32'h0, 4'b0010, "a2 zero after merging lanes");
    env.apb.write(RegA2Shadow, 32'h0, 4'b0001);
    env.wait_ready();
    env.apb.read_expect(RegA2Shadow, 32'h0000_0100, '1, "A2_SHADOW after a refused write");
    env.apb.write(RegA1Shadow, 32'h0, 4'b0000);
    env.apb.read_expect(RegA1Shadow, 32'h0000_40FF, '1, "A1_SHADOW after a write without strobes");

    // STATUS: write one to clear, reserved bits
    env.apb.write(RegStatus, 32'hFFFF_FFFF);
    env.apb.read_expect(RegStatus, 32'h0, '1, "STATUS");

    // CTRL: ARM and DISARM read as zero, both together arm
    env.write_ctrl(1'b0, 1'b0, 1'b1, 1'b0);
    env.apb.read_expect(RegCtrl, 32'h0, '1, "CTRL after ARM");
    env.apb.read_expect(RegBankStatus, 32'h40, 32'h40, "armed");
    env.write_ctrl(1'b0, 1'b0, 1'b0, 1'b1);
    env.apb.read_expect(RegBankStatus, 32'h0, 32'h40, "disarmed");
    env.write_ctrl(1'b0, 1'b0, 1'b1, 1'b1);
    env.apb.read_expect(RegBankStatus, 32'h40, 32'h40, "ARM and DISARM together arm");
    env.apb.write(RegCtrl, CtrlDisarm, 4'b0000);
    env.apb.read_expect(RegBankStatus, 32'h40, 32'h40, "DISARM without strobes");
    env.write_ctrl(1'b1, 1'b0, 1'b0, 1'b1);
    env.apb.read_expect(RegCtrl, CtrlEnable, '1, "CTRL enable");
    env.apb.write(RegCtrl, 32'hFFFF_FFF1, 4'b1110);
    env.apb.read_expect(RegCtrl, CtrlEnable, '1, "CTRL upper lanes");
    env.write_ctrl(1'b0, 1'b0);

    // Calibration enable and the fields that calibration owns
    if (env.cfg.cal) begin
      env.write_ctrl(1'b0, 1'b1);
      env.apb.read_expect(RegCtrl, CtrlCalEn, '1, "CAL_EN");
      mapped_addresses(addresses);
      foreach (addresses[index]) begin
        if (addresses[index] inside {RegA1Shadow, RegA2Shadow, RegOffset1Shadow,
                                     RegOffset2Shadow}) begin
          env.apb.write_expect_error(addresses[index], 32'h0000_2000, 4'b1111, "calibration owns it");
          env.apb.write_expect_error(addresses[index], 32'h0000_2000, 4'b0000,
                                     "calibration owns it, no strobes");
          env.apb.write_expect_error(addresses[index], 32'h0, 4'b0001,
                                     "calibration owns it, zero");
        end
      end
      env.apb.write(RegGainShadow, 32'h0000_3000);
      env.write_ctrl(1'b0, 1'b0);
      env.wait_cycles(2);
      env.apb.write(RegA1Shadow, 32'h0000_3000);
    end else begin
      env.apb.write_expect_error(RegCtrl, CtrlCalEn, 4'b1111, "no calibration in this build");
      env.apb.write_expect_error(RegCtrl, CtrlCalEn | CtrlEnable | CtrlArm, 4'b0001,
                                 "no calibration in this build");
      env.apb.read_expect(RegCtrl, 32'h0, '1, "CTRL after a refused write");
      env.apb.read_expect(RegBankStatus, 32'h0, 32'h40, "not armed by a refused write");
      env.apb.write(RegCtrl, CtrlEnable);
      env.apb.read_expect(RegCtrl, CtrlEnable, '1, "CAL_EN zero accepted");
      env.apb.write_expect_error(RegCalCfg, 32'h0000_0105, 4'b1111, "no calibration");
      env.apb.write_expect_error(RegCalQmin, 32'h0000_1234, 4'b1111, "no calibration");
      env.apb.write_expect_error(RegCalNom, 32'h0000_1234, 4'b0000, "no calibration");
      env.apb.write(RegStatus, 32'h1C0);
      env.apb.read_expect(RegStatus, 32'h0, 32'h1C0, "calibration status never set");
      env.write_ctrl(1'b0, 1'b0);
    end
    env.wait_ready();

    // Everything back to the reset values by reset alone
    env.reset(2);
    env.wait_cycles(1);
    check_reset_values("after a second reset");
    note($sformatf("cover: %s", env.coverage.summary()));
    check(env.coverage.hits_apb_error[ApbErrorUnmapped] > 0 &&
          env.coverage.hits_apb_error[ApbErrorReadOnly] > 0 &&
          env.coverage.hits_apb_error[ApbErrorZero] > 0, "an error case was not reached");
    check(env.cfg.cal ? env.coverage.hits_apb_error[ApbErrorCalOwned] > 0 :
                        env.coverage.hits_apb_error[ApbErrorNoCal] > 0,
          "the calibration error case was not reached");
  endtask
endclass

// ----------------------------------------------------------------------------
// swap_traffic: strobe swaps under traffic, a swap at an underflow, a strobe
// while the shadow prepares
// ----------------------------------------------------------------------------
class hds_swap_traffic_test extends hds_reg_test;
  function new();
    super.new("swap_traffic");
  endfunction

  virtual task run();
    hds_bank_setting setting = new();
    longint unsigned strobe_edge;
    longint unsigned write_edge;
    bit [31:0]       value;
    int unsigned     missed;
    start_enabled();
    start_source();

    // Plain swaps under traffic
    repeat (3) begin
      if (setting.randomize() != 1) fail("bank randomize failed");
      prepare_swap(setting.gain, setting.amplitude1, setting.amplitude2, setting.offset1, setting.offset2);
      env.wait_cycles($urandom_range(0, 20));
      env.strobe.pulse();
      env.wait_cycles(5);
      env.apb.read_expect(RegStatus, 32'h10, 32'h10, "SWAP_DONE");
      env.apb.write(RegStatus, 32'h10);
      env.wait_cycles($urandom_range(10, 200));
    end

    // Swap decided in an underflow cycle, and pointers changing in one
    for (int shift = 0; shift < 2; shift++) begin
      if (setting.randomize() != 1) fail("bank randomize failed");
      prepare_swap(setting.gain, setting.amplitude1, setting.amplitude2, setting.offset1, setting.offset2);
      strobe_edge = env.drive_edge() + 10;
      source.gap_edges[strobe_edge + longint'(shift)] = 1'b1;
      env.strobe.pulse_at(strobe_edge);
      env.wait_cycles(32'(cfg_latency()) + 10);
    end

    // Strobe while preparing: missed, stays armed, then the first strobe
    // after preparation swaps; preparation lasts exactly 50 edges
    env.wait_open();
    env.write_gain(16'h5000);
    env.arm();
    write_edge = env.drive_edge() + 1;
    env.apb.write_at(write_edge, RegA1Shadow, 32'h0000_3C00);
    missed = env.regs.missed_count;
    env.strobe.pulse_at(write_edge + 10);
    env.apb.read(RegBankStatus, value);
    check(value[BankArmed] && value[BankPreparing] && !value[BankBranchReady],
          $sformatf("BANK_STATUS 0x%02h during preparation", value));
    env.strobe.pulse_at(write_edge + PrepareEdges);
    env.strobe.pulse_at(write_edge + PrepareEdges + 1);
    env.wait_cycles(3);
    check(env.regs.missed_count == missed + 2, "strobes during preparation were not missed");
    check(env.regs.last_strobe_swap_edge == write_edge + PrepareEdges + 1,
          "the first strobe after preparation did not swap");
    env.apb.read_expect(RegStatus, 32'h30, 32'h30, "MISSED and SWAP_DONE");
    env.apb.write(RegStatus, 32'h30);
    env.wait_cycles(300);
    stop_source();
    env.drain();
    note($sformatf("cover: %s", env.coverage.summary()));
    check(env.coverage.hits_swap_underflow >= 2, "no swap at an underflow");
    check(env.coverage.hits_missed_preparing >= 2, "no strobe while preparing");
  endtask

  function longint unsigned cfg_latency();
    return env.cfg.latency;
  endfunction
endclass

// ----------------------------------------------------------------------------
// swap_dr5: writes in the swap cycle, inside the closed window and in the
// reload cycle
// ----------------------------------------------------------------------------
class hds_swap_dr5_test extends hds_reg_test;
  function new();
    super.new("swap_dr5");
  endfunction

  // Makes a set active by a strobe and waits until both banks are open again
  task make_active(bit [15:0] gain, bit [15:0] a1, bit [15:0] a2);
    prepare_swap(gain, a1, a2, 16'd0, 16'd0);
    env.strobe.pulse();
    env.wait_cycles(2);
    env.wait_open();
  endtask

  virtual task run();
    longint unsigned strobe_edge;
    longint unsigned reload_edge;
    longint unsigned latency;
    bit [31:0]       value;
    start_enabled();
    start_source();
    latency = env.cfg.latency;

    // A write that completes at the strobe edge lands first and is published
    prepare_swap(16'h4800, 16'h4100, 16'h3F00, 16'd100, 16'd65400);
    strobe_edge = env.drive_edge() + 4;
    fork
      env.apb.write_at(strobe_edge, RegGainShadow, 32'h0000_3333);
      env.strobe.pulse_at(strobe_edge);
    join
    check(env.apb.last_done_edge == strobe_edge, "write at the strobe edge was held");
    env.wait_cycles(1);
    env.apb.read_expect(RegGainActive, 32'h3333, '1, "write at the strobe edge published");

    // A write whose access phase is the swap cycle is held until after the reload
    env.wait_open();
    prepare_swap(16'h4400, 16'h4000, 16'h4000, 16'd0, 16'd0);
    strobe_edge = env.drive_edge() + 4;
    reload_edge = strobe_edge + latency + 2;
    fork
      env.strobe.pulse_at(strobe_edge);
      env.apb.write_at(strobe_edge + 1, RegGainShadow, 32'h0000_3A00);
    join
    check(env.apb.last_done_edge == reload_edge + 1,
          $sformatf("write in the swap cycle completed at edge %0d, expected %0d",
                    env.apb.last_done_edge, reload_edge + 1));
    env.apb.read_expect(RegGainShadow, 32'h3A00, '1, "held write lands on the reloaded copy");
    env.apb.read_expect(RegGainActive, 32'h4400, '1, "held write not published");

    // Writes inside the closed window, branch fields included
    env.write_branch(16'h4400, 16'h3C00, 16'd2000, 16'd64000);
    env.arm();
    env.wait_ready();
    strobe_edge = env.drive_edge() + 2;
    env.strobe.pulse_at(strobe_edge);
    env.wait_until_edge(strobe_edge + 40);
    env.apb.write(RegOffset1Shadow, 32'h0000_1111);
    check(env.apb.last_done_edge == strobe_edge + latency + 3,
          $sformatf("write in the closed window completed at edge %0d, expected %0d",
                    env.apb.last_done_edge, strobe_edge + latency + 3));
    env.apb.read_expect(RegOffset1Shadow, 32'h1111, '1, "write in the closed window");
    env.apb.read_expect(RegOffset1Active, 32'd2000, '1, "active offset untouched");
    env.apb.read_expect(RegA2Shadow, 32'h3C00, '1, "branch shadow reloaded");

    // Access phase at the reload edge: completes one edge later, and the zero
    // check uses the reloaded a1 (0x4080), not the old one (0x4000)
    make_active(16'h4000, 16'h4000, 16'h4000);
    env.apb.write(RegA1Shadow, 32'h0000_4080);
    env.arm();
    env.wait_ready();
    strobe_edge = env.drive_edge() + 2;
    reload_edge = strobe_edge + latency + 2;
    env.strobe.pulse_at(strobe_edge);
    env.apb.write_at(reload_edge, RegA1Shadow, 32'h0, 4'b0010);
    check(env.apb.last_done_edge == reload_edge + 1,
          $sformatf("write at the reload edge completed at edge %0d, expected %0d",
                    env.apb.last_done_edge, reload_edge + 1));
    env.apb.read_expect(RegA1Shadow, 32'h0000_0080, '1, "a1 merged on the reloaded copy");
    env.wait_ready();

    // A held write whose merge gives zero only on the reloaded copy is refused
    make_active(16'h4000, 16'h4000, 16'h3F80);
    env.apb.write(RegA1Shadow, 32'h0000_4000);
    env.apb.write(RegA2Shadow, 32'h0000_4000);
    env.arm();
    env.wait_ready();
    strobe_edge = env.drive_edge() + 4;
    fork
      env.strobe.pulse_at(strobe_edge);
      env.apb.write_at(strobe_edge + 1, RegA2Shadow, 32'h0, 4'b0010, 1'b1);
    join
    check(env.apb.last_error, "a2 write that leaves zero on the reloaded copy was not refused");
    check(env.apb.last_done_edge == strobe_edge + latency + 3, "refused write was not held first");
    env.apb.read_expect(RegA2Shadow, 32'h4000, '1, "a2 unchanged after the refused write");

    env.wait_ready();
    env.apb.read(RegBankStatus, value);
    check(!value[BankGainClosed] && !value[BankBranchClosed], "banks still closed");
    env.wait_cycles(200);
    stop_source();
    env.drain();
    note($sformatf("cover: %s", env.coverage.summary()));
    check(longint'(env.coverage.hits_held) > 2 * latency, "writes were not held");
  endtask
endclass

// ----------------------------------------------------------------------------
// swap_random: random swaps and writes under traffic
// ----------------------------------------------------------------------------
class hds_random_action;
  rand int kind;
  rand int unsigned wait_cycles;
  rand bit [3:0] strobes;

  constraint c_kind { kind dist { 0 := 20, 1 := 15, 2 := 15, 3 := 10, 4 := 15, 5 := 10, 6 := 15, 7 := 8 }; }
  constraint c_wait { wait_cycles dist { [0:3] :/ 50, [4:60] :/ 40, [61:300] :/ 10 }; }
  constraint c_strobes { strobes dist { 4'b1111 := 80, 4'b0000 := 5, [4'b0001:4'b1110] :/ 15 }; }
endclass

class hds_swap_random_test extends hds_reg_test;
  function new();
    super.new("swap_random");
  endfunction

  virtual function int unsigned watchdog_cycles();
    return 400_000;
  endfunction

  virtual task run();
    hds_random_action action = new();
    hds_bank_setting  setting = new();
    bit [31:0]        value;
    bit [31:0]        data;
    bit [11:0]        registers[$];
    start_enabled();
    start_source();
    registers = '{RegStatus, RegBankStatus, RegGainShadow, RegGainActive, RegA1Shadow,
                  RegA2Shadow, RegOffset1Shadow, RegOffset2Shadow, RegA1Active, RegA2Active,
                  RegOffset1Active, RegOffset2Active, RegCtrl};
    repeat (600) begin
      if (action.randomize() != 1) fail("action randomize failed");
      if (setting.randomize() != 1) fail("bank randomize failed");
      case (action.kind)
        0: env.write_gain(setting.gain);
        1: begin
          // a1 and a2 with at least one low lane, so that the write lands in the field
          data = {16'($urandom()), setting.amplitude1};
          env.apb.write(RegA1Shadow, data, action.strobes[1:0] == 2'b00 ? 4'b1111 : action.strobes);
        end
        2: begin
          data = {16'($urandom()), setting.amplitude2};
          env.apb.write(RegA2Shadow, data, action.strobes[1:0] == 2'b00 ? 4'b1111 : action.strobes);
        end
        3: env.apb.write($urandom_range(0, 1) == 1 ? RegOffset1Shadow : RegOffset2Shadow,
                         {16'($urandom()), setting.offset1}, action.strobes);
        4: env.arm();
        5: env.apb.read(registers[$urandom_range(0, registers.size() - 1)], value);
        6: env.strobe.pulse();
        default: begin
          // Armed strobe soon after a write to a1: missed unless the bank was closed
          env.apb.write(RegA1Shadow, {16'h0, setting.amplitude1});
          env.arm();
          env.wait_cycles($urandom_range(0, 30));
          env.strobe.pulse();
        end
      endcase
      if ($urandom_range(0, 9) == 0) env.apb.write(RegStatus, 32'h1FF);
      if ($urandom_range(0, 40) == 0) begin
        source.gap_edges[env.drive_edge() + 1] = 1'b1;
        source.gap_edges[env.drive_edge() + 2] = 1'b1;
      end
      env.wait_cycles(action.wait_cycles);
    end
    stop_source();
    env.drain();
    note($sformatf("cover: %s", env.coverage.summary()));
    check(env.regs.strobe_swaps >= 5, "too few swaps");
    check(env.regs.missed_count >= 5, "too few missed strobes");
    check(env.coverage.hits_held > 0, "no held write");
  endtask
endclass

// ----------------------------------------------------------------------------
// irq: interrupt enable, status clear and the interrupt line
// ----------------------------------------------------------------------------
class hds_irq_test extends hds_reg_test;
  function new();
    super.new("irq");
  endfunction

  virtual task run();
    longint unsigned write_edge;
    start_enabled();

    // Underflow and saturation with their enables
    env.apb.write(RegIntEn, 32'h1);
    for (int index = 0; index < 40; index++) env.sample.push(hds_stimulus::polar(0.0, 30000.0));
    env.sample.push(hds_stimulus::pack(-32768, 0), 3);
    env.drain();
    check(env.out_vif.irq === 1'b1, "irq low with UNDERFLOW enabled");
    env.apb.write(RegIntEn, 32'h0);
    check(env.out_vif.irq === 1'b0, "irq high with nothing enabled");
    env.apb.write(RegIntEn, 32'h2);
    env.apb.read_expect(RegStatus, 32'h3, 32'h3, "UNDERFLOW and SATURATED");
    env.set_enable(1'b0);
    env.apb.write(RegStatus, 32'h1);
    env.apb.write(RegStatus, 32'h2);
    env.wait_cycles(2);
    check(env.out_vif.irq === 1'b0, "irq high after the clear");

    // Limits
    env.set_enable(1'b1);
    env.apb.write(RegIntEn, 32'hC);
    env.sample.push(hds_stimulus::pack(32767, 32767));
    env.sample.push(hds_stimulus::pack(0, 0));
    env.drain();
    env.set_enable(1'b0);
    env.wait_cycles(2);
    env.apb.write(RegStatus, 32'h1);
    env.apb.read_expect(RegStatus, 32'hC, 32'hC, "UPPER and LOWER");
    env.apb.write(RegStatus, 32'h4);
    env.apb.write(RegStatus, 32'h8);

    // Swap done and missed, each with its own enable
    env.apb.write(RegIntEn, 32'h30);
    prepare_swap(16'h4000, 16'h4100, 16'h3E00, 16'd0, 16'd0);
    env.strobe.pulse();
    env.wait_cycles(4);
    env.apb.write(RegStatus, 32'h10);

    // MISSED set by a strobe at the edge where a write clears it: it stays set
    env.apb.write(RegA2Shadow, 32'h3F00);
    env.wait_ready();
    env.apb.write(RegA2Shadow, 32'h3E80);
    env.arm();
    env.strobe.pulse();
    env.wait_cycles(2);
    env.apb.read_expect(RegStatus, 32'h20, 32'h20, "MISSED");
    env.apb.write(RegA1Shadow, 32'h4080);
    write_edge = env.drive_edge() + 2;
    fork
      env.apb.write_at(write_edge, RegStatus, 32'h20);
      env.strobe.pulse_at(write_edge);
    join
    env.apb.read_expect(RegStatus, 32'h20, 32'h20, "MISSED set and cleared at one edge");
    check(env.out_vif.irq === 1'b1, "irq low with MISSED set");
    env.apb.write(RegStatus, 32'h20);
    env.wait_ready();
    env.strobe.pulse();
    env.wait_cycles(4);
    env.apb.write(RegIntEn, 32'h0);
    env.apb.write(RegStatus, 32'h1FF);
    env.apb.write(RegIntEn, 32'h1FF);
    env.wait_cycles(4);
    check(env.out_vif.irq === 1'b0, "irq high with STATUS clear");
    env.apb.write(RegIntEn, 32'h0);
    env.wait_cycles(200);
  endtask
endclass

// ----------------------------------------------------------------------------
// reset_idle: reset alone, registers and outputs after it
// ----------------------------------------------------------------------------
class hds_reset_idle_test extends hds_reg_test;
  function new();
    super.new("reset_idle");
  endfunction

  virtual task run();
    start_enabled();
    for (int index = 0; index < 300; index++) env.sample.push(hds_stimulus::polar(0.0, 30000.0));
    env.program_banks(16'h3000, 16'h3000, 16'h4400, 16'd1234, 16'd4321);
    env.apb.write(RegIntEn, 32'h1FF);
    env.write_gain(16'h5555);
    env.drain();
    env.wait_cycles(200);

    // Reset with nothing in flight
    env.reset(6);
    env.wait_cycles(1);
    check_reset_values("after a reset alone");
    env.wait_cycles(32'(env.cfg.latency) + 10);
    start_enabled(1);
    for (int index = 0; index < 300; index++) env.sample.push(hds_stimulus::polar(0.0, 30000.0));
    env.drain();
  endtask
endclass

// ----------------------------------------------------------------------------
// reset_traffic: reset in mid-traffic, then an APB access and an input beat
// in the first cycle after reset
// ----------------------------------------------------------------------------
class hds_first_cycle_probe extends hds_cycle_listener;
  longint unsigned first_edge;
  longint unsigned accept_edge;
  bit              offered;
  bit              setup;

  function void start(longint unsigned first_edge);
    this.first_edge = first_edge;
    accept_edge     = 0;
    offered         = 1'b0;
    setup           = 1'b0;
  endfunction

  virtual function void observe(hds_cycle cycle);
    if (first_edge == 0 || !cycle.rst_n) return;
    if (cycle.edge_index == first_edge) begin
      offered = cycle.s_tvalid && !cycle.s_tready;
      setup   = cycle.psel && !cycle.penable;
    end
    if (accept_edge == 0 && cycle.edge_index >= first_edge && cycle.accepted()) begin
      accept_edge = cycle.edge_index;
    end
  endfunction
endclass

class hds_reset_traffic_test extends hds_reg_test;
  hds_first_cycle_probe first_probe;

  function new();
    super.new("reset_traffic");
    first_probe = new();
  endfunction

  // An APB write and a beat offered in the first cycle after reset: the write
  // enables the port, so the beat is accepted when tready rises
  task first_cycle_access();
    longint unsigned release_edge;
    env.next_cycle();
    env.assert_reset(1'b1);
    env.wait_cycles($urandom_range(1, 4));
    env.sample.push(hds_stimulus::polar(1000.0, 30000.0));
    env.wait_cycles(1);
    env.release_reset();
    release_edge = env.drive_edge();
    first_probe.start(release_edge);
    env.apb.write(RegCtrl, CtrlEnable);
    check(env.apb.last_done_edge == release_edge + 1,
          $sformatf("first APB access after reset completed at edge %0d, expected %0d",
                    env.apb.last_done_edge, release_edge + 1));
    env.wait_cycles(4);
    check(first_probe.offered && first_probe.setup,
          "no beat and no APB setup phase in the first cycle after reset");
    check(first_probe.accept_edge == release_edge + 2,
          $sformatf("the beat offered in the first cycle was accepted at edge %0d, expected %0d",
                    first_probe.accept_edge, release_edge + 2));
  endtask

  virtual task run();
    hds_bank_setting setting = new();
    env.monitor.add_listener(first_probe);
    start_enabled();
    for (int round = 0; round < 10; round++) begin
      if (setting.randomize() != 1) fail("bank randomize failed");
      env.program_banks(setting.gain, setting.amplitude1, setting.amplitude2, setting.offset1, setting.offset2);
      for (int index = 0; index < 400; index++) begin
        env.sample.push(hds_stimulus::polar(0.0, 33000.0), $urandom_range(0, 9) == 0 ? 2 : 0);
      end
      if (round % 2 == 1) begin
        env.write_gain(16'h2000);
        env.arm();
        env.apb.write(RegA1Shadow, 32'h3000);
        env.wait_cycles($urandom_range(60, 250));
      end else begin
        // A write held by the closed gain bank when reset comes; it is abandoned
        fork
          env.write_gain(16'h2345);
        join_none
        env.wait_cycles($urandom_range(10, 80));
      end
      // Reset at a random point of the cycle, in mid-traffic
      env.reset_async($urandom_range(1500, 5000), $urandom_range(1, 4));
      env.sample.push(hds_stimulus::polar(1000.0, 30000.0));
      env.apb.write(RegCtrl, CtrlEnable);
      env.wait_cycles(2);
      check_reset_values_after_enable();
      first_cycle_access();
      for (int index = 0; index < 200; index++) env.sample.push(hds_stimulus::polar(0.0, 30000.0));
      env.drain();
    end
    note($sformatf("cover: %s", env.coverage.summary()));
    check(env.coverage.hits_reset_traffic >= 10, "too few resets in mid-traffic");
    check(env.apb.aborted_transfers >= 5, "no held write was abandoned by reset");
  endtask

  task check_reset_values_after_enable();
    env.apb.read_expect(RegGainActive, 32'h4000, '1, "gain reset");
    env.apb.read_expect(RegGainShadow, 32'h4000, '1, "gain shadow reset, held write abandoned");
    env.apb.read_expect(RegA1Active, 32'h4000, '1, "a1 reset");
    env.apb.read_expect(RegBankStatus, 32'h20, '1, "bank status reset");
  endtask
endclass

// ----------------------------------------------------------------------------
// random_init: from random initial state, short reset, traffic and registers
// ----------------------------------------------------------------------------
class hds_random_init_test extends hds_reg_test;
  function new();
    super.new("random_init");
  endfunction

  virtual task run();
    hds_stream_scenario scenario = new();
    env.reset(1);
    env.apb.write(RegCtrl, CtrlEnable);
    env.wait_cycles(1);
    check_reset_values_enabled();
    if ((scenario.randomize() with { beats == 1500; }) != 1) fail("scenario randomize failed");
    push_stream(scenario, 0.0, 33000.0);
    env.drain();
  endtask

  task check_reset_values_enabled();
    bit [11:0] addresses[$];
    mapped_addresses(addresses);
    foreach (addresses[index]) begin
      env.apb.read_expect(addresses[index],
                          addresses[index] == RegCtrl ? CtrlEnable : reset_value(addresses[index]),
                          addresses[index] == RegStatus ? 32'hFFFF_FFFE : '1,
                          {reg_name(addresses[index]), " after reset"});
    end
  endtask
endclass

// ----------------------------------------------------------------------------
// requests_meet: a frame strobe and an APB write at the same edge
// ----------------------------------------------------------------------------
class hds_requests_meet_test extends hds_reg_test;
  function new();
    super.new("requests_meet");
  endfunction

  // A write whose access phase and a strobe share one edge, a few edges ahead
  task strobe_with_write(bit [11:0] addr, bit [31:0] data, bit expect_error = 1'b0);
    longint unsigned strobe_edge = env.drive_edge() + 4;
    fork
      env.apb.write_at(strobe_edge, addr, data, 4'b1111, expect_error);
      env.strobe.pulse_at(strobe_edge);
    join
    check(env.apb.last_done_edge == strobe_edge,
          $sformatf("write to %s did not complete at the strobe edge", reg_name(addr)));
    env.wait_cycles(2);
  endtask

  task expect_outcome(int unsigned swaps, int unsigned missed, bit armed, string what);
    bit [31:0] value;
    check(env.regs.strobe_swaps == swaps && env.regs.missed_count == missed,
          $sformatf("%s: %0d swaps and %0d missed, expected %0d and %0d", what,
                    env.regs.strobe_swaps, env.regs.missed_count, swaps, missed));
    env.apb.read(RegBankStatus, value);
    check(value[BankArmed] == armed, $sformatf("%s: armed %0d", what, value[BankArmed]));
  endtask

  virtual task run();
    int unsigned swaps;
    int unsigned missed;
    start_enabled();
    start_source();

    // ARM at the strobe edge: the strobe is armed and swaps
    prepare_swap(16'h4400, 16'h4100, 16'h3E00, 16'd10, 16'd20);
    env.write_ctrl(1'b1, 1'b0, 1'b0, 1'b1);
    swaps  = env.regs.strobe_swaps;
    missed = env.regs.missed_count;
    strobe_with_write(RegCtrl, CtrlEnable | CtrlArm);
    expect_outcome(swaps + 1, missed, 1'b0, "ARM at the strobe edge");
    env.apb.read_expect(RegGainActive, 32'h4400, '1, "ARM at the strobe edge");

    // DISARM at the strobe edge: nothing swaps, nothing is missed
    prepare_swap(16'h4800, 16'h4000, 16'h4000, 16'd0, 16'd0);
    strobe_with_write(RegCtrl, CtrlEnable | CtrlDisarm);
    expect_outcome(swaps + 1, missed, 1'b0, "DISARM at the strobe edge");

    // Offset write at the strobe edge: published by the swap
    env.arm();
    strobe_with_write(RegOffset2Shadow, 32'h0000_0777);
    expect_outcome(swaps + 2, missed, 1'b0, "offset write at the strobe edge");
    env.apb.read_expect(RegOffset2Active, 32'h0777, '1, "offset write at the strobe edge");

    // a1 write at the strobe edge, calibration disabled: missed, stays armed
    prepare_swap(16'h4000, 16'h4000, 16'h4000, 16'd0, 16'd0);
    strobe_with_write(RegA1Shadow, 32'h0000_4200);
    expect_outcome(swaps + 2, missed + 1, 1'b1, "a1 write at the strobe edge");

    // Strobe while the banks are closed after a swap: missed, stays armed
    env.wait_ready();
    env.strobe.pulse();
    env.wait_cycles(10);
    env.arm();
    env.strobe.pulse();
    env.wait_cycles(2);
    expect_outcome(swaps + 3, missed + 2, 1'b1, "strobe in the closed window");

    if (env.cfg.cal) begin
      // CAL_EN set at the strobe edge: the gain bank alone swaps
      env.wait_open();
      env.write_gain(16'h3C00);
      env.apb.write(RegA2Shadow, 32'h0000_3F00);
      env.wait_ready();
      strobe_with_write(RegCtrl, CtrlEnable | CtrlCalEn);
      expect_outcome(swaps + 4, missed + 2, 1'b0, "CAL_EN set at the strobe edge");
      check(env.regs.gain_swaps == env.regs.branch_swaps + 1, "CAL_EN set: the branch bank swapped");
      env.apb.read_expect(RegGainActive, 32'h3C00, '1, "CAL_EN set at the strobe edge");

      // a1 write at the strobe edge with calibration enabled: error, the gain bank swaps
      env.wait_open();
      env.write_gain(16'h3A00);
      env.arm();
      strobe_with_write(RegA1Shadow, 32'h0000_4100, 1'b1);
      expect_outcome(swaps + 5, missed + 2, 1'b0, "a1 write with CAL_EN at the strobe edge");

      // CAL_EN cleared at the strobe edge: the disabled rule, shadow not ready
      env.wait_open();
      env.arm();
      strobe_with_write(RegCtrl, CtrlEnable);
      expect_outcome(swaps + 5, missed + 3, 1'b1, "CAL_EN cleared at the strobe edge");
    end else begin
      // CAL_EN set at the strobe edge in a build without calibration: error, the disabled rule
      env.wait_ready();
      strobe_with_write(RegCtrl, CtrlEnable | CtrlCalEn, 1'b1);
      expect_outcome(swaps + 4, missed + 2, 1'b0, "CAL_EN refused at the strobe edge");
    end
    env.wait_cycles(200);
    stop_source();
    env.drain();
  endtask
endclass

// ----------------------------------------------------------------------------
// strobe_rules: a byte lane whose strobe is low writes nothing and takes no
// part in the error checks
// ----------------------------------------------------------------------------
class hds_strobe_rules_test extends hds_reg_test;
  bit [3:0]  unlanded[$];
  bit [11:0] amplitudes[$];

  function new();
    super.new("strobe_rules");
    unlanded   = '{4'b0000, 4'b1100, 4'b0100, 4'b1000};
    amplitudes = '{RegA1Shadow, RegA2Shadow};
  endfunction

  // An unlanded write to a1 or a2 that completes at a strobe edge starts no
  // preparation, so the armed strobe swaps and publishes the new gain
  task strobe_with_unlanded_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb,
                                  bit [15:0] gain);
    longint unsigned strobe_edge;
    env.wait_ready();
    env.write_gain(gain);
    env.arm();
    env.apb.write(RegStatus, 32'h30);
    strobe_edge = env.drive_edge() + 4;
    fork
      env.apb.write_at(strobe_edge, addr, data, strb);
      env.strobe.pulse_at(strobe_edge);
    join
    check(env.apb.last_done_edge == strobe_edge,
          $sformatf("%s write with strobes %4b did not complete at the strobe edge",
                    reg_name(addr), strb));
    env.wait_cycles(2);
    env.apb.read_expect(RegStatus, 32'h10, 32'h30,
                        $sformatf("%s strobes %4b at the strobe edge: SWAP_DONE without MISSED",
                                  reg_name(addr), strb));
    env.apb.read_expect(RegGainActive, {16'h0, gain}, '1, "gain published by the swap");
    env.apb.read_expect(RegBankStatus, 32'h0, 32'h40, "armed state cleared by the swap");
  endtask

  // An unlanded write to a closed branch shadow is held until after the
  // reload, then ends without error and changes nothing
  task held_unlanded_write(bit [11:0] addr, bit [3:0] strb, bit [15:0] a1, bit [15:0] a2);
    longint unsigned strobe_edge;
    longint unsigned latency = env.cfg.latency;
    env.wait_ready();
    env.write_branch(a1, a2, 16'd300, 16'd65000);
    env.arm();
    env.wait_ready();
    strobe_edge = env.drive_edge() + 2;
    env.strobe.pulse_at(strobe_edge);
    env.wait_until_edge(strobe_edge + 20);
    env.apb.write(addr, 32'h0, strb);
    check(env.apb.last_wait_states > 0 && env.apb.last_done_edge == strobe_edge + latency + 3,
          $sformatf("%s write, strobes %4b, in the closed window completed at edge %0d, not %0d",
                    reg_name(addr), strb, env.apb.last_done_edge, strobe_edge + latency + 3));
    env.apb.read_expect(RegA1Shadow, {16'h0, a1}, '1, "A1_SHADOW reloaded, held write ignored");
    env.apb.read_expect(RegA2Shadow, {16'h0, a2}, '1, "A2_SHADOW reloaded, held write ignored");
    env.apb.read_expect(RegBankStatus, 32'h20, 32'h3C, "no preparation after the held write");
  endtask

  virtual task run();
    longint unsigned write_edge;
    env.reset();
    env.wait_cycles(1);

    // CTRL without lane 0: no CAL_EN error, no enable, no arming, no disarming
    env.apb.write(RegCtrl, 32'hFFFF_FFFF, 4'b1110);
    env.apb.write(RegCtrl, CtrlCalEn, 4'b0000);
    env.apb.write(RegCtrl, CtrlCalEn | CtrlArm | CtrlEnable, 4'b0010);
    env.apb.read_expect(RegCtrl, 32'h0, '1, "CTRL after writes without lane 0");
    env.apb.read_expect(RegBankStatus, 32'h20, '1, "not armed by writes without lane 0");
    env.write_ctrl(1'b1, 1'b0, 1'b1);
    env.apb.write(RegCtrl, CtrlDisarm | CtrlCalEn, 4'b1110);
    env.apb.read_expect(RegBankStatus, 32'h60, '1, "DISARM without lane 0 keeps the armed state");
    env.apb.read_expect(RegCtrl, CtrlEnable, '1, "CTRL after DISARM without lane 0");
    if (!env.cfg.cal) begin
      env.apb.write_expect_error(RegCtrl, CtrlCalEn | CtrlEnable, 4'b0001, "CAL_EN with lane 0");
      env.apb.read_expect(RegCtrl, CtrlEnable, '1, "CTRL after a refused CAL_EN");
    end
    env.write_ctrl(1'b0, 1'b0, 1'b0, 1'b1);
    env.apb.read_expect(RegBankStatus, 32'h20, '1, "disarmed");

    // a1 and a2 without lanes 0 and 1: no zero check, nothing lands, no preparation
    foreach (amplitudes[reg_index]) begin
      foreach (unlanded[lane_index]) begin
        env.apb.write(amplitudes[reg_index], 32'h0, unlanded[lane_index]);
        env.apb.write(amplitudes[reg_index], 32'hFFFF_0000, unlanded[lane_index]);
        env.apb.read_expect(RegBankStatus, 32'h20, '1,
                            $sformatf("%s strobes %4b: no preparation",
                                      reg_name(amplitudes[reg_index]), unlanded[lane_index]));
        env.apb.read_expect(amplitudes[reg_index], 32'h4000, '1,
                            $sformatf("%s strobes %4b: unchanged",
                                      reg_name(amplitudes[reg_index]), unlanded[lane_index]));
      end
    end

    // Other writable registers: only strobed lanes change
    env.apb.write(RegGainShadow, 32'hFFFF_FFFF, 4'b1100);
    env.apb.write(RegOffset1Shadow, 32'hFFFF_FFFF, 4'b1100);
    env.apb.write(RegOffset2Shadow, 32'hFFFF_FFFF, 4'b0000);
    env.apb.write(RegIntEn, 32'hFFFF_FFFF, 4'b1100);
    env.apb.read_expect(RegGainShadow, 32'h4000, '1, "GAIN_SHADOW without lanes 0 and 1");
    env.apb.read_expect(RegOffset1Shadow, 32'h0, '1, "OFFSET1_SHADOW without lanes 0 and 1");
    env.apb.read_expect(RegOffset2Shadow, 32'h0, '1, "OFFSET2_SHADOW without strobes");
    env.apb.read_expect(RegIntEn, 32'h0, '1, "INT_EN without lanes 0 and 1");
    env.apb.write(RegIntEn, 32'hFFFF_FFFF, 4'b0010);
    env.apb.read_expect(RegIntEn, 32'h100, '1, "INT_EN lane 1 alone");
    env.apb.write(RegIntEn, 32'h0);
    if (env.cfg.cal) begin
      env.apb.write(RegCalCfg, 32'hFFFF_FFFF, 4'b1100);
      env.apb.write(RegCalQmin, 32'hFFFF_0000, 4'b1100);
      env.apb.write(RegCalNom, 32'h0, 4'b0000);
      env.apb.read_expect(RegCalCfg, 32'h100, '1, "CAL_CFG without lanes 0 and 1");
      env.apb.read_expect(RegCalQmin, 32'hFD71, '1, "CAL_QMIN without lanes 0 and 1");
      env.apb.read_expect(RegCalNom, 32'h4000, '1, "CAL_NOM without strobes");
      env.apb.write(RegCalCfg, 32'h0000_0705, 4'b0010);
      env.apb.read_expect(RegCalCfg, 32'h700, '1, "CAL_CFG lane 1 alone");
      env.apb.write(RegCalCfg, 32'h100);
    end else begin
      env.apb.write_expect_error(RegCalCfg, 32'hFFFF_FFFF, 4'b1100, "no calibration");
      env.apb.write_expect_error(RegCalQmin, 32'h0, 4'b0000, "no calibration");
    end

    // STATUS: a W1C bit in an unstrobed lane is not cleared
    env.set_enable(1'b1);
    env.sample.push(hds_stimulus::pack(1000, 1000));
    env.drain();
    env.set_enable(1'b0);
    env.wait_cycles(2);
    env.apb.write(RegStatus, 32'hFFFF_FFFF, 4'b1110);
    env.apb.read_expect(RegStatus, 32'h1, 32'h1, "UNDERFLOW kept by a clear without lane 0");
    env.apb.write(RegStatus, 32'h1, 4'b0001);
    env.apb.read_expect(RegStatus, 32'h0, 32'h1, "UNDERFLOW cleared with lane 0");

    // Unlanded a1 and a2 writes at a strobe edge: the strobe swaps
    strobe_with_unlanded_write(RegA1Shadow, 32'h0, 4'b1100, 16'h4400);
    strobe_with_unlanded_write(RegA2Shadow, 32'hFFFF_FFFF, 4'b0000, 16'h3C00);

    // An unlanded write during preparation does not restart it, so the first
    // strobe that finds the shadow ready is still sampled 51 edges after the
    // write that landed
    env.wait_ready();
    env.write_gain(16'h4800);
    env.arm();
    env.apb.write(RegStatus, 32'h30);
    write_edge = env.drive_edge() + 1;
    env.apb.write_at(write_edge, RegA1Shadow, 32'h0000_4100);
    env.apb.write_at(write_edge + 20, RegA1Shadow, 32'h0, 4'b1100);
    env.apb.write_at(write_edge + 30, RegA2Shadow, 32'hFFFF_FFFF, 4'b0000);
    env.apb.read_expect(RegBankStatus, 32'h50, 32'h70, "preparing after the a1 write");
    env.strobe.pulse_at(write_edge + PrepareEdges + 1);
    env.wait_cycles(2);
    env.apb.read_expect(RegStatus, 32'h10, 32'h30, "strobe 51 edges after the a1 write swaps");
    env.apb.read_expect(RegA1Active, 32'h4100, '1, "a1 published");
    env.apb.read_expect(RegA2Active, 32'h4000, '1, "a2 unchanged");

    // Held like any other shadow write while the branch bank is closed
    held_unlanded_write(RegA1Shadow, 4'b1100, 16'h4200, 16'h3E00);
    held_unlanded_write(RegA2Shadow, 4'b0000, 16'h3F00, 16'h4300);

    // With CAL_EN set the branch shadows refuse any strobes
    if (env.cfg.cal) begin
      env.wait_ready();
      env.write_ctrl(1'b0, 1'b1);
      foreach (amplitudes[reg_index]) begin
        foreach (unlanded[lane_index]) begin
          env.apb.write_expect_error(amplitudes[reg_index], 32'h0000_2000, unlanded[lane_index],
                                     "calibration owns it");
        end
      end
      env.apb.read_expect(RegBankStatus, 32'h20, 32'h30, "no preparation from refused writes");
      env.write_ctrl(1'b0, 1'b0);
      env.wait_cycles(2);
      env.apb.read_expect(RegA1Shadow, 32'h3F00, '1, "A1_SHADOW after refused writes");
      env.apb.read_expect(RegA2Shadow, 32'h4300, '1, "A2_SHADOW after refused writes");
    end
    env.wait_cycles(10);
  endtask
endclass
