// ============================================================================
// hds_dpd_random_tests.svh : constrained-random scenarios
// ============================================================================

typedef enum int {
  ScTables,      // new tables through the shadow, traffic
  ScAdapt,       // adaptation with swaps at the end of each pass
  ScStrobeMode,  // adaptation with swaps on the frame strobe
  ScRegisters,   // random register accesses and strobes
  ScReset        // reset in mid-traffic
} hds_dpd_scenario_e;

class hds_dpd_scenario;
  rand hds_dpd_scenario_e kind;
  rand int unsigned       gap_permille;
  rand int unsigned       fb_gap_permille;
  rand int unsigned       table_span_log2;
  rand int unsigned       delay;
  rand int unsigned       step_exp;
  rand int unsigned       kappa_exp;
  rand int unsigned       eta_exp;
  rand int unsigned       limit;
  rand int unsigned       variant;
  rand int unsigned       cycles;
  rand bit                enable;
  rand bit                drop_waiting;
  bit                     adapt_build;

  constraint c_kind {
    kind dist {ScTables := 3, ScAdapt := 3, ScStrobeMode := 2, ScRegisters := 2, ScReset := 1};
  }
  constraint c_settings {
    gap_permille dist {0 := 2, [1:100] := 2, [500:900] := 1};
    fb_gap_permille dist {0 := 3, [1:300] := 1};
    table_span_log2 inside {[4:23]};
    delay dist {0 := 1, 1 := 3, [2:254] := 2, 255 := 1};
    step_exp inside {[0:7]};
    kappa_exp inside {[0:7]};
    eta_exp inside {[0:15]};
    limit dist {[1:64] := 1, [65:32767] := 3};
    variant inside {[0:2]};
    cycles inside {[500:4000]};
  }

  // Without the estimator the adaptation scenarios become table scenarios
  function void post_randomize();
    if (!adapt_build && kind inside {ScAdapt, ScStrobeMode}) kind = ScTables;
  endfunction
endclass

class hds_dpd_constrained_random_test extends hds_dpd_adapt_test;
  function new();
    super.new("random");
  endfunction

  virtual function bit applies(hds_dpd_config cfg);
    return cfg != null;
  endfunction

  virtual function int unsigned watchdog_cycles();
    return 1_500_000;
  endfunction

  virtual task run();
    hds_dpd_scenario scenario = new();
    scenario.adapt_build = env.cfg.adapt;
    start();
    for (int index = 0; index < 8; index++) begin
      if (!scenario.randomize()) begin
        fail("scenario randomization failed");
        return;
      end
      note($sformatf("scenario %0d: %s, gaps %0d/1000, d %0d", index, scenario.kind.name(),
                     scenario.gap_permille, scenario.delay));
      run_scenario(scenario);
    end
    env.read_status();
    env.read_bank();
  endtask

  task run_scenario(hds_dpd_scenario scenario);
    hds_dpd_random_source source = new(scenario.gap_permille, scenario.enable);
    hds_dpd_tables        tables = new();
    bit [31:0]            data;
    env.samples.source = source;
    case (scenario.kind)
      ScTables: begin
        env.set_ctrl(scenario.enable);
        tables.randomize_entries(1 << scenario.table_span_log2);
        env.program_tables(tables.t1, tables.t2);
        env.wait_cycles(scenario.cycles);
      end
      ScAdapt, ScStrobeMode: begin
        bit strobe_mode = scenario.kind == ScStrobeMode;
        env.set_ctrl(1'b1);

        // Small tables, the plant's reference amplitudes and no offsets, so
        // that the blocks pass the quality test after random writes
        tables.randomize_entries(1 << (scenario.table_span_log2 % 12));
        env.write_shadow_tables(tables.t1, tables.t2);
        env.write_shadow_scalars(16'(AmpReset), 16'(AmpReset), 16'h0, 16'h0);
        env.swap_in();
        env.write(RegBlock, {4'h0, 4'(scenario.eta_exp), 5'h0, 3'(scenario.kappa_exp), 5'h0,
                             3'(scenario.step_exp), 8'h0C});
        env.write(RegLimit, 32'(scenario.limit));
        source.gap_permille = scenario.gap_permille > 300 ? 100 : scenario.gap_permille;
        traffic_with_plant(int'(scenario.variant), scenario.delay);
        env.fb.gap_permille = scenario.fb_gap_permille;
        env.start_adaptation(strobe_mode);
        if (!strobe_mode) begin
          updates(1);
        end else begin
          wait_state(StWait, 40_000);
          env.wait_cycles($urandom_range(500));
          if (scenario.drop_waiting) begin
            env.disarm();
            env.wait_cycles(200);
          end else begin
            int unsigned count = env.regs.published;
            env.strobe.pulse();
            env.wait_cycles(Lookahead + 3);
            env.settle();
            check(env.regs.published == count + 1, "the strobe did not publish the waiting update");
          end
        end
        env.set_ctrl(1'b1);
        env.fb.gap_permille = 0;
        env.wait_open();
        env.read_bank();
      end
      ScRegisters: begin
        for (int k = 0; k < 60; k++) begin
          bit [11:0] addr = 12'($urandom_range(12'h4FF)) & 12'hFFC;
          if (addr == RegCtrl) addr = RegQmin;
          if ($urandom_range(3) == 0) env.strobe.pulse();
          env.access($urandom_range(1), addr, $urandom(), 4'($urandom()));
        end
        env.write(RegBlock, BlockReset);
        env.write(RegQmin, QminReset);
        env.wait_cycles(scenario.cycles / 4);
      end
      default: begin
        env.set_ctrl(scenario.enable);
        env.wait_cycles(scenario.cycles / 4);
        env.reset_async($urandom_range(12400), $urandom_range(4, 1));
        env.samples.push(1'b1, 16'($urandom()), 16'($urandom()));
        env.read(RegBuild, data);
        env.wait_cycles(100);
      end
    endcase
  endtask
endclass
