// ============================================================================
// hds_cal_case_tests.svh : gain edit armed while calibration commits
// ============================================================================

// A gain edit armed just after a frame strobe, with calibration committing
// branch updates in the meantime, swaps at the next frame strobe. The build
// without calibration runs the same sequence without commits.
class hds_cal_gain_edit_test extends hds_reg_test;
  function new();
    super.new("cal_gain_edit");
  endfunction

  virtual function int unsigned watchdog_cycles();
    return 120_000;
  endfunction

  virtual task run();
    hds_sum_plant       plant;
    hds_sum_plant_probe plant_probe;
    longint unsigned    strobe_edge;
    longint unsigned    commit_edge;
    int unsigned        commits;
    int unsigned        swaps;
    bit [31:0]          value;
    start_enabled();
    start_source();

    if (env.cfg.cal) begin
      // Feedback: the sum of the two branches, three cycles later
      plant       = new(3);
      plant_probe = new(plant);
      env.monitor.add_listener(plant_probe);
      env.feedback.source = plant;
      env.apb.write(RegIntEn, 32'h1 << StCalAccept);
      env.start_tracker();
      env.apb.write(RegCalCfg, 32'h0000_0103);
      env.write_ctrl(1'b1, 1'b1);
      // Two commits before the first frame strobe
      while (env.regs.commit_count < 2) env.wait_cycles(100);
      note($sformatf("%0d calibration commits before the edit", env.regs.commit_count));
    end else begin
      env.wait_cycles(10_000);
    end

    // Frame strobe with nothing armed, then the edit and the arm
    env.strobe.pulse();
    env.wait_cycles(3);
    env.write_gain(16'h3000);
    env.arm();
    commits = env.regs.commit_count;
    swaps   = env.regs.strobe_swaps;
    env.apb.read(RegBankStatus, value);
    check(value[BankArmed], "the gain edit is not armed");

    // A frame later: several commits have passed, the arm holds
    if (env.cfg.cal) begin
      while (env.regs.commit_count < commits + 2) begin
        env.wait_cycles(100);
        env.apb.read(RegBankStatus, value);
        check(value[BankArmed], "a calibration commit cleared the armed state");
      end
    end else begin
      env.wait_cycles(10_000);
      env.apb.read(RegBankStatus, value);
      check(value[BankArmed], "the armed state was lost");
    end
    env.wait_open();
    strobe_edge = env.drive_edge();
    env.strobe.pulse();
    env.wait_cycles(3);
    check(env.regs.strobe_swaps == swaps + 1 && env.regs.last_strobe_swap_edge == strobe_edge,
          "the frame strobe after the commits did not swap the gain bank");
    env.apb.read_expect(RegGainActive, 32'h3000, '1, "gain edit published at the strobe");
    env.apb.read_expect(RegStatus, 32'h10, 32'h30, "SWAP_DONE without MISSED");
    env.apb.read(RegBankStatus, value);
    check(!value[BankArmed], "the swap did not clear the armed state");
    if (env.cfg.cal) begin
      note($sformatf("%0d commits while the edit was armed", env.regs.commit_count - commits));
      check(env.regs.commit_count >= commits + 2, "no commit while the edit was armed");

      // A frame strobe at the edge of a calibration commit: one swap of each bank
      env.wait_open();
      env.write_gain(16'h3400);
      env.arm();
      while (!env.regs.cal_pending) env.next_cycle();
      commit_edge = env.regs.prepare_store_edge;
      note($sformatf("strobe placed at the commit edge %0d", commit_edge));
      env.strobe.pulse_at(commit_edge);
      env.wait_cycles(3);
      check(env.regs.last_strobe_swap_edge == commit_edge && env.regs.last_commit_edge == commit_edge,
            "the strobe and the commit did not meet at one edge");
      env.apb.read_expect(RegGainActive, 32'h3400, '1, "gain swapped with the commit");
      env.apb.read_expect(RegStatus, 32'h10, 32'h30, "SWAP_DONE without MISSED");
      env.apb.read(RegBankStatus, value);
      check(!value[BankArmed] && !value[BankCalPending], $sformatf("BANK_STATUS 0x%02h", value));
    end
    env.wait_cycles(300);
    stop_source();
    env.drain();
  endtask
endclass
