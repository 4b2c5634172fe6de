// ============================================================================
// hds_arg_tb.sv : unit testbench of the argument solver
// ============================================================================

module hds_arg_tb;

  import hds_pkg::*;
  import hds_unit_pkg::*;

  localparam int unsigned Latency = ArgLatency;
  localparam int unsigned RandomCycles = 300000;
  localparam int unsigned MaxCycles = 1000000;
  localparam int unsigned DetailLimit = 10;

  typedef struct packed {
    logic             check_data;
    logic             small_input;
    hds_polar_arg_t   stimulus;
    hds_branch_bank_t bank;
    hds_arg_asin_t    value;
  } expect_t;

  // --------------------------------------------------------------------------
  // Unit under test
  // --------------------------------------------------------------------------
  logic                   clk;
  logic                   rst_n;
  hds_polar_arg_t         polar_arg_slot;
  hds_branch_bank_t [1:0] regs_arg_branch_bank;
  hds_arg_asin_t          arg_asin_slot;

  hds_arg u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .polar_arg_slot      (polar_arg_slot),
      .regs_arg_branch_bank(regs_arg_branch_bank),
      .arg_asin_slot       (arg_asin_slot)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // --------------------------------------------------------------------------
  // Testbench state
  // --------------------------------------------------------------------------
  expect_t          pending  [$];
  hds_bank_schedule banks;
  hds_slot_coverage coverage;
  longint unsigned  cycle;
  int unsigned      errors;
  int unsigned      details;
  int unsigned      resets;
  string            test;

  // --------------------------------------------------------------------------
  // Output check, one slot a cycle
  // --------------------------------------------------------------------------
  function automatic void report_mismatch(hds_polar_arg_t stimulus, hds_branch_bank_t bank,
                                          hds_arg_asin_t expected);
    errors++;
    $error("hds_arg mismatch at cycle %0d: expected %h, seen %h", cycle, expected, arg_asin_slot);
    if (details < DetailLimit) begin
      details++;
      $display("  input: live %0b valid %0b tag %0b upper %0b lower %0b zero %0b theta %0d",
               stimulus.side.live, stimulus.side.valid, stimulus.side.branch_tag,
               stimulus.side.upper, stimulus.side.lower, stimulus.side.zero, stimulus.theta);
      $display("  input: mag %0d shift %0d energy %0d", stimulus.mag, stimulus.shift,
               stimulus.energy);
      $display("  bank: a1 %0d a2 %0d offsets %0d %0d", bank.a1, bank.a2, bank.offset1,
               bank.offset2);
      $display("  bank: S %0d T %0d D %0d m1 %0d n1 %0d m2 %0d n2 %0d", bank.upper, bank.lower,
               bank.diff, bank.recip1, bank.recip1_shift, bank.recip2, bank.recip2_shift);
      $display("  expected: side %b theta %0d sine_mode %b negative %b arg1 %0d arg2 %0d",
               expected.side, expected.theta, expected.sine_mode, expected.negative,
               expected.arg[0], expected.arg[1]);
      $display("  seen:     side %b theta %0d sine_mode %b negative %b arg1 %0d arg2 %0d",
               arg_asin_slot.side, arg_asin_slot.theta, arg_asin_slot.sine_mode,
               arg_asin_slot.negative, arg_asin_slot.arg[0], arg_asin_slot.arg[1]);
    end
  endfunction

  function automatic void check_output();
    expect_t entry;

    // sideband is reset asynchronously
    if (!rst_n) begin
      if (arg_asin_slot.side !== '0) begin
        errors++;
        $error("hds_arg sideband %b in reset at cycle %0d", arg_asin_slot.side, cycle);
      end
      return;
    end

    if (pending.size() == 0) begin
      errors++;
      $error("hds_arg testbench lost track of the pipeline at cycle %0d", cycle);
      return;
    end
    entry = pending.pop_front();

    if (entry.check_data) begin
      if (arg_asin_slot !== entry.value) report_mismatch(entry.stimulus, entry.bank, entry.value);
      coverage.sample(entry.stimulus, entry.value, entry.bank, entry.small_input);
    end else if (arg_asin_slot.side !== '0) begin
      errors++;
      $error("hds_arg sideband %b of a slot left from reset at cycle %0d", arg_asin_slot.side,
             cycle);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  // Slot left from reset: sideband clear, data undefined
  function automatic hds_polar_arg_t stale_slot();
    hds_polar_arg_t slot;
    slot      = hds_polar_arg_t'($bits(hds_polar_arg_t)'({$urandom, $urandom, $urandom}));
    slot.side = '0;
    return slot;
  endfunction

  task automatic step(hds_polar_arg_t slot, hds_branch_bank_t bank, bit small_input);
    expect_t entry;

    @(negedge clk);
    cycle++;
    check_output();

    polar_arg_slot       = slot;
    regs_arg_branch_bank = {banks.copies[1], banks.copies[0]};

    entry.check_data     = slot.side.live;
    entry.small_input    = small_input;
    entry.stimulus       = slot;
    entry.bank           = bank;
    entry.value          = '0;
    if (slot.side.live) entry.value = arg_expect(slot, bank);
    if (rst_n) pending.push_back(entry);
  endtask

  // Reset for a few cycles, then the slots that the upstream units still
  // hold from reset
  task automatic reset_for(int unsigned cycles);
    expect_t stale;

    @(negedge clk);
    cycle++;
    rst_n = 1'b0;
    pending.delete();
    polar_arg_slot = stale_slot();
    resets++;
    repeat (cycles) begin
      @(negedge clk);
      cycle++;
      check_output();
      polar_arg_slot = stale_slot();
    end

    rst_n      = 1'b1;
    stale      = '0;
    stale.bank = banks.copies[0];
    repeat (Latency - 1) pending.push_back(stale);
    // release edge: compare the reset content, then drive
    pending.push_back(stale);
    check_output();
    polar_arg_slot = stale_slot();
    pending.push_back(stale);

    repeat (urange(0, int'(InLatency + PolarLatency))) step(stale_slot(), banks.copies[0], 1'b0);
  endtask

  task automatic run_segment(hds_scenario scenario);
    hds_branch_bank_t bank;
    hds_polar_arg_t   slot;
    bit               loaded;
    bit               tag;
    bit               valid;
    bit               small_input;
    int               tdata;
    int               gain;

    bank   = random_bank(scenario.bank_kind);
    loaded = 1'b0;
    repeat (scenario.length) begin
      if (!loaded && banks.can_load(cycle)) begin
        banks.load(bank);
        loaded = 1'b1;
      end
      tag   = banks.pick_tag(cycle, loaded && scenario.mix_tags);
      valid = urange(0, 99) >= int'(scenario.idle_percent);
      make_beat(scenario, banks.copies[tag], tdata, gain);
      slot = polar_slot(tdata, gain, valid, coin(), tag, banks.copies[tag], small_input);
      step(slot, banks.copies[tag], small_input);
    end
  endtask

  // Every input kind with the banks it needs
  task automatic run_directed(int unsigned length);
    hds_scenario scenario;
    scenario = new();
    for (int kind = 0; kind <= int'(InputCorner); kind++) begin
      for (int bank_kind = 0; bank_kind <= int'(BankWide); bank_kind++) begin
        scenario.input_kind   = input_kind_e'(kind);
        scenario.bank_kind    = bank_kind_e'(bank_kind);
        scenario.length       = length;
        scenario.idle_percent = 3;
        scenario.mix_tags     = 1'(bank_kind % 2);
        scenario.random_gain  = 1'(kind == int'(InputUniform) && bank_kind == 1);
        if (kind == int'(InputSmall) && !(bank_kind inside {BankTiny, BankMatched})) continue;
        if (kind == int'(InputNegative) && bank_kind inside {BankMatched, BankTiny}) continue;
        run_segment(scenario);
      end
    end
  endtask

  task automatic run_random(int unsigned cycles);
    hds_scenario scenario;
    bit          reset_done;
    scenario   = new();
    reset_done = 1'b0;
    while (cycle < longint'(cycles)) begin
      if (scenario.randomize() != 1) begin
        errors++;
        $error("scenario randomization failed");
        return;
      end
      $display("cycle %0d: segment %s", cycle, scenario.describe());
      run_segment(scenario);
      if (!reset_done && cycle > longint'(cycles) / 2) begin
        reset_for(int'(urange(1, 3)));
        reset_done = 1'b1;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------
  initial begin
    hds_scenario idle;
    int unsigned holes;

    banks                = new(Latency);
    coverage             = new();
    cycle                = 0;
    errors               = 0;
    details              = 0;
    resets               = 0;
    rst_n                = 1'b0;
    polar_arg_slot       = stale_slot();
    regs_arg_branch_bank = {banks.copies[1], banks.copies[0]};
    if (!$value$plusargs("HDS_TEST=%s", test)) test = "random";
    $display("hds_arg_tb: test %s, latency %0d", test, Latency);

    reset_for(3);
    case (test)
      "random": begin
        run_directed(150);
        run_random(RandomCycles);
      end
      "directed": begin
        run_directed(1200);
        reset_for(2);
        run_directed(300);
      end
      default: begin
        errors++;
        $error("unknown test %s", test);
      end
    endcase

    // drain with idle slots
    idle              = new();
    idle.input_kind   = InputSmall;
    idle.bank_kind    = BankMatched;
    idle.length       = Latency;
    idle.idle_percent = 100;
    idle.mix_tags     = 1'b0;
    idle.random_gain  = 1'b0;
    run_segment(idle);

    coverage.report();
    holes = coverage.holes();
    if (holes != 0) begin
      errors++;
      $error("%0d required cases were not reached", holes);
    end
    // Let the checkers of the last edge report before the verdict
    #1;
    $display("hds_arg_tb: %0d cycles, %0d slots checked, %0d resets, %0d errors", cycle,
             coverage.checked, resets, errors);
    $display("hds_arg_tb: %0d failed assertions", hds_sva_pkg::failures);
    if (errors == 0 && hds_sva_pkg::failures == 0 && coverage.checked > 0) begin
      $display("HDS_RESULT PASS");
      $finish;
    end else begin
      $display("HDS_RESULT FAIL");
      $fatal(1, "hds_arg_tb: test %s failed", test);
    end
  end

  // --------------------------------------------------------------------------
  // Watchdog
  // --------------------------------------------------------------------------
  initial begin
    repeat (MaxCycles) @(posedge clk);
    $display("HDS_RESULT FAIL");
    $fatal(1, "hds_arg_tb: watchdog after %0d cycles", MaxCycles);
  end

endmodule
