// ============================================================================
// hds_dpd_path_tests.svh : correction path, registers and bank tests
// ============================================================================

// ----------------------------------------------------------------------------
// smoke: identification, bypass, tables, a few register errors
// ----------------------------------------------------------------------------
class hds_dpd_smoke_test extends hds_dpd_base_test;
  function new();
    super.new("smoke");
  endfunction

  virtual task run();
    hds_dpd_random_source source = new(100);
    hds_dpd_tables        tables = new();
    start();
    env.read_status();
    env.samples.source = source;
    env.wait_cycles(300);
    env.set_ctrl(1'b1);
    env.wait_cycles(300);
    tables.randomize_entries(1 << 20);
    env.program_tables(tables.t1, tables.t2);
    env.wait_cycles(1000);
    env.apb.read_expect_error(12'h00C, "unmapped");
    env.apb.write_expect_error(RegId, 32'h0, 4'hF, "read-only");
    env.read_bank();
    env.read_status();
  endtask
endclass

// ----------------------------------------------------------------------------
// latency: BUILD and the edge of every presented sample
// ----------------------------------------------------------------------------
class hds_dpd_latency_test extends hds_dpd_base_test;
  function new();
    super.new("latency");
  endfunction

  virtual task run();
    hds_dpd_presentation_log log = new();
    longint unsigned         entered[$];
    bit [31:0]               build;
    start();
    env.scoreboard.add_output_listener(log);
    env.read(RegBuild, build);
    check(build[31:16] == env.cfg.latency, $sformatf("BUILD latency %0d, the bench expects %0d",
                                                     build[31:16], env.cfg.latency));
    check(build[31:16] <= LatencyMax, $sformatf("latency %0d above %0d", build[31:16], LatencyMax));
    env.set_ctrl(1'b1);

    // Lone samples, then a burst, each at a known edge
    for (int k = 0; k < 8; k++) begin
      env.wait_cycles(50);
      entered.push_back(edge_now() + 1);
      env.samples.push(1'b1, 16'($urandom()), 16'($urandom()));
    end
    env.wait_cycles(5);
    for (int k = 0; k < 64; k++) begin
      entered.push_back(edge_now() + 1 + k);
      env.samples.push(1'b1, 16'($urandom()), 16'($urandom()));
    end
    env.wait_cycles(100);
    env.settle();
    check(log.edges.size() == entered.size(), $sformatf("%0d samples presented, %0d entered",
                                                        log.edges.size(), entered.size()));
    foreach (entered[index]) begin
      if (index < log.edges.size()) begin
        check(log.edges[index] == entered[index] + env.cfg.latency,
              $sformatf("sample entered at edge %0d presented at %0d", entered[index],
                        log.edges[index]));
      end
    end
  endtask
endclass

// ----------------------------------------------------------------------------
// bypass: ENABLE clear with tables, then zero tables with ENABLE set
// ----------------------------------------------------------------------------
class hds_dpd_bypass_test extends hds_dpd_base_test;
  function new();
    super.new("bypass");
  endfunction

  virtual task run();
    hds_dpd_random_source   source = new(200);
    hds_dpd_tables          tables = new();
    hds_dpd_invariant_check invariant = new();
    start();
    env.samples.source = source;
    tables.randomize_entries(1 << 23 - 1);
    env.program_tables(tables.t1, tables.t2);
    env.wait_cycles(env.cfg.latency + 4);
    invariant.passthrough = 1'b1;
    env.scoreboard.add_output_listener(invariant);
    env.wait_cycles(3000);

    // Zero tables with ENABLE set; the swap of the zero shadow is decided
    // with ENABLE clear, then every slot after the enable passes through
    invariant.passthrough = 1'b0;
    tables.zero();
    env.program_tables(tables.t1, tables.t2);
    env.set_ctrl(1'b1);
    env.wait_cycles(env.cfg.latency + 4);
    invariant.passthrough = 1'b1;
    env.wait_cycles(3000);
    invariant.passthrough = 1'b0;
    check(invariant.checked > 4000, $sformatf("%0d slots checked", invariant.checked));
  endtask
endclass

// ----------------------------------------------------------------------------
// symmetry: T1 = T2, the sum of the corrections is twice the common one
// ----------------------------------------------------------------------------
class hds_dpd_symmetry_test extends hds_dpd_base_test;
  function new();
    super.new("symmetry");
  endfunction

  virtual task run();
    hds_dpd_random_source   source = new(50);
    hds_dpd_tables          tables = new();
    hds_dpd_invariant_check invariant = new();
    start();
    env.samples.source = source;
    tables.randomize_entries(1 << 22, 1'b1);
    env.program_tables(tables.t1, tables.t2);
    env.set_ctrl(1'b1);
    env.wait_cycles(env.cfg.latency + 4);
    invariant.symmetric = 1'b1;
    env.scoreboard.add_output_listener(invariant);
    env.wait_cycles(4000);
    tables.randomize_entries(1 << 12, 1'b1);
    invariant.symmetric = 1'b0;
    env.program_tables(tables.t1, tables.t2);
    env.wait_cycles(env.cfg.latency + 4);
    invariant.symmetric = 1'b1;
    env.wait_cycles(4000);
    check(invariant.checked > 7000, $sformatf("%0d slots checked", invariant.checked));
  endtask
endclass

// ----------------------------------------------------------------------------
// interpolation: entry boundaries, zero, the wrap 63 to 0, a half turn
// ----------------------------------------------------------------------------
class hds_dpd_interpolation_test extends hds_dpd_base_test;
  function new();
    super.new("interpolation");
  endfunction

  virtual task run();
    hds_dpd_delta_source source = new();
    hds_dpd_tables       tables = new();
    start();
    for (int b = 0; b < Entries; b++) begin
      source.deltas.push_back(16'(b << 10));
      source.deltas.push_back(16'((b << 10) + 1));
      source.deltas.push_back(16'((b << 10) + 1023));
      source.deltas.push_back(16'((b << 10) + 512));
    end
    source.deltas.push_back(16'h0000);
    source.deltas.push_back(16'hFFFF);
    source.deltas.push_back(16'hFC00);
    source.deltas.push_back(16'hFE00);
    source.deltas.push_back(16'h8000);
    source.deltas.push_back(16'h7FFF);
    source.deltas.push_back(16'h8001);
    env.samples.source = source;
    env.set_ctrl(1'b1);

    // Tables of large, random and extreme neighbours, so that the wrap and the
    // rounding are seen with both signs
    repeat (3) begin
      tables.randomize_entries((1 << 23) - 1);
      tables.t1[63] = (1 << 23) - 1;
      tables.t1[0]  = -(1 << 23);
      tables.t2[63] = -(1 << 23);
      tables.t2[0]  = (1 << 23) - 1;
      env.program_tables(tables.t1, tables.t2);
      env.wait_cycles(2 * source.deltas.size());
    end
    tables.randomize_entries(300);
    env.program_tables(tables.t1, tables.t2);
    env.wait_cycles(2 * source.deltas.size());
  endtask
endclass

// ----------------------------------------------------------------------------
// clamp_limits: entries at both ends of their range; in the default build a
// pass that clamps
// ----------------------------------------------------------------------------
class hds_dpd_clamp_limits_test extends hds_dpd_adapt_test;
  function new();
    super.new("clamp_limits");
  endfunction

  virtual function bit applies(hds_dpd_config cfg);
    return cfg != null;
  endfunction

  virtual task run();
    hds_dpd_random_source source = new(20);
    hds_dpd_tables        tables = new();
    bit [31:0]            data;
    start();
    env.samples.source = source;
    env.set_ctrl(1'b1);
    for (int b = 0; b < Entries; b++) begin
      tables.t1[b] = b % 2 == 0 ? (1 << 23) - 1 : -(1 << 23);
      tables.t2[b] = b % 2 == 0 ? -(1 << 23) : (1 << 23) - 1;
    end
    env.program_tables(tables.t1, tables.t2);
    env.wait_cycles(3000);
    env.read_bank();
    if (!env.cfg.adapt) return;

    // Tables beyond a small limit: the first pass clamps every bin
    env.write(RegLimit, 32'd2);
    tables.randomize_entries(1 << 14);
    env.program_tables(tables.t1, tables.t2);
    traffic_with_plant();
    env.start_adaptation();
    updates(2);
    env.read(RegStatus, data);
    env.read(RegLastPass, data);
    env.read(RegClampCount, data);
    check(env.regs.clamp_count >= 2, "no pass clamped");
    env.write(RegLimit, 32'h7FFF);
    updates(1);
    env.read_status();
  endtask
endclass

// ----------------------------------------------------------------------------
// swap_gap: the pointer changes at the edges of input gaps
// ----------------------------------------------------------------------------
class hds_dpd_swap_gap_test extends hds_dpd_base_test;
  function new();
    super.new("swap_gap");
  endfunction

  virtual task run();
    hds_dpd_random_source source = new(0);
    hds_dpd_tables        tables = new();
    start();
    env.samples.source = source;
    env.set_ctrl(1'b1);
    for (int round = 0; round < 12; round++) begin
      longint unsigned strobe_edge;
      tables.randomize_entries(1 << 18);
      env.write_shadow_tables(tables.t1, tables.t2);
      env.arm();
      env.wait_cycles(2);
      strobe_edge = edge_now() + 4;

      // Gaps around the decision edge s and the pointer edge s + 1
      env.samples.flush();
      for (longint unsigned e = edge_now() + 1; e < strobe_edge + 4; e++) begin
        bit gap = (e == strobe_edge + longint'(round % 3)) ||
                  (e == strobe_edge + 1 && round % 2 == 0);
        env.samples.push(!gap, 16'($urandom()), 16'($urandom()));
      end
      env.strobe.pulse_at(strobe_edge);
      env.wait_cycles(ClosureEdges + Lookahead + 4);
      env.settle();
      env.wait_open();
      env.wait_cycles(env.cfg.latency);
    end
    check(env.regs.swaps >= 12, $sformatf("%0d swaps", env.regs.swaps));
  endtask
endclass

// ----------------------------------------------------------------------------
// strobe_closed: strobes while closed, held writes, ARM and DISARM at a strobe
// ----------------------------------------------------------------------------
class hds_dpd_strobe_closed_test extends hds_dpd_base_test;
  function new();
    super.new("strobe_closed");
  endfunction

  virtual task run();
    hds_dpd_random_source source = new(100);
    bit [31:0]            data;
    start();
    env.samples.source = source;
    env.set_ctrl(1'b1);
    env.write(RegIntEn, 32'hF);
    for (int offset = 1; offset <= 5; offset++) begin
      longint unsigned s;
      env.write(RegT1Shadow + 12'(4 * offset), 32'($urandom()));
      env.arm();
      env.wait_cycles(1);
      s = edge_now() + 2;
      env.strobe.pulse_at(s);

      // Arm again and strobe while the shadow is closed
      env.arm();
      env.strobe.pulse_at(s + longint'(offset) > edge_now() + 1 ? s + longint'(offset) :
                          edge_now() + 1);
      env.write(RegStatus, 32'hF);
      env.wait_cycles(8);
      env.read(RegBankStatus, data);
      env.disarm();
    end

    // A write held by the closure lands at s + 5 at the earliest
    for (int k = 0; k < 6; k++) begin
      longint unsigned s;
      env.arm();
      env.wait_cycles(1);
      s = edge_now() + 2;
      fork
        env.strobe.pulse_at(s);
        begin
          env.wait_cycles(k);
          env.write(RegScalarShadow + 12'(4 * (k % 4)), 32'($urandom_range(65535)));
          env.write(RegT2Shadow + 12'(4 * k), 32'($urandom()));
        end
      join
      env.wait_cycles(8);
      env.read_bank();
    end

    // Strobe at the edge of an ARM write, and of a DISARM write
    env.wait_open();
    fork
      env.apb.write_at(edge_now() + 3, RegCtrl, CtrlEnable | CtrlArm);
      env.strobe.pulse_at(edge_now() + 3);
    join
    env.wait_cycles(8);
    env.wait_open();
    env.arm();
    fork
      env.apb.write_at(edge_now() + 3, RegCtrl, CtrlEnable | CtrlDisarm);
      env.strobe.pulse_at(edge_now() + 3);
    join
    env.wait_cycles(8);
    env.read_status();
  endtask
endclass

// ----------------------------------------------------------------------------
// registers: map, access types, strobes, range checks, W1C against events
// ----------------------------------------------------------------------------
class hds_dpd_registers_test extends hds_dpd_base_test;
  function new();
    super.new("registers");
  endfunction

  virtual task run();
    bit [31:0] data;
    start();
    env.read_status();
    env.read_bank();
    for (int k = 0; k < 400; k++) begin
      bit [11:0] addr = 12'($urandom_range(12'h4FF)) & (k % 3 == 0 ? 12'hFFF : 12'hFFC);
      env.access($urandom_range(1), addr, $urandom(), 4'($urandom()));
    end

    // L on both sides of its range, and a strobe that leaves L alone
    for (int l = 10; l <= 18; l++) env.access(1'b1, RegBlock, 32'h0602_0100 | l);
    env.access(1'b1, RegBlock, 32'h0000_0011, 4'h2);
    env.read_status();
    env.read_bank();
  endtask
endclass
