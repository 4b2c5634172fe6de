// ============================================================================
// hds_asin_tb.sv : unit testbench of the arcsine CORDICs
// ============================================================================

module hds_asin_tb;

  import hds_pkg::*;
  import hds_unit_pkg::*;

  localparam int unsigned Latency = AsinLatency;
  localparam int unsigned RandomCycles = 300000;
  localparam int unsigned SweepCycles = ArgBound + 1;
  localparam int unsigned MaxCycles = 2000000;
  localparam int unsigned DetailLimit = 10;

  typedef struct packed {
    logic              check_data;
    logic              from_chain;
    logic              small_input;
    hds_polar_arg_t    origin;
    hds_arg_asin_t     stimulus;
    hds_branch_bank_t  bank;
    hds_asin_combine_t value;
  } expect_t;

  // --------------------------------------------------------------------------
  // Unit under test
  // --------------------------------------------------------------------------
  logic                    clk;
  logic                    rst_n;
  hds_arg_asin_t           arg_asin_slot;
  hds_branch_bank_t  [1:0] regs_asin_branch_bank;
  hds_asin_combine_t       asin_combine_slot;

  hds_asin u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .arg_asin_slot        (arg_asin_slot),
      .regs_asin_branch_bank(regs_asin_branch_bank),
      .asin_combine_slot    (asin_combine_slot)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // --------------------------------------------------------------------------
  // Testbench state
  // --------------------------------------------------------------------------
  expect_t pending[$];
  hds_bank_schedule banks;
  hds_slot_coverage coverage;
  longint unsigned cycle;
  int unsigned errors;
  int unsigned details;
  int unsigned resets;
  int unsigned swept;
  int unsigned rules[2][4];  // branch, {sine_mode, negative}
  int unsigned forced[4];  // upper, lower with D > 0, D < 0, D = 0
  int unsigned ends[2];  // argument 0, argument at the bound
  string test;

  // --------------------------------------------------------------------------
  // Output check, one slot a cycle
  // --------------------------------------------------------------------------
  function automatic void report_mismatch(
      hds_arg_asin_t stimulus, logic signed [DiffWidth-1:0] diff, hds_asin_combine_t expected);
    errors++;
    $error("hds_asin mismatch at cycle %0d: expected %h, seen %h", cycle, expected,
           asin_combine_slot);
    if (details < DetailLimit) begin
      details++;
      $display("  input: live %0b valid %0b tag %0b upper %0b lower %0b zero %0b theta %0d",
               stimulus.side.live, stimulus.side.valid, stimulus.side.branch_tag,
               stimulus.side.upper, stimulus.side.lower, stimulus.side.zero, stimulus.theta);
      $display("  input: sine_mode %b negative %b arg1 %0d arg2 %0d (bank D %0d)",
               stimulus.sine_mode, stimulus.negative, stimulus.arg[0], stimulus.arg[1], diff);
      $display("  expected: side %b theta %0d alpha1 %0d alpha2 %0d", expected.side,
               expected.theta, expected.alpha1, expected.alpha2);
      $display("  seen:     side %b theta %0d alpha1 %0d alpha2 %0d", asin_combine_slot.side,
               asin_combine_slot.theta, asin_combine_slot.alpha1, asin_combine_slot.alpha2);
    end
  endfunction

  function automatic void sample_rules(logic upper, logic lower, logic [1:0] sine_mode,
                                       logic [1:0] negative, logic [1:0][ArgWidth-1:0] arg,
                                       logic signed [DiffWidth-1:0] diff);
    if (upper) begin
      forced[0]++;
      return;
    end
    if (lower) begin
      if (diff > 0) forced[1]++;
      else if (diff < 0) forced[2]++;
      else forced[3]++;
      return;
    end
    for (int branch = 0; branch < 2; branch++) begin
      rules[branch][{sine_mode[branch], negative[branch]}]++;
      if (arg[branch] == '0) ends[0]++;
      if (arg[branch] == ArgWidth'(ArgBound)) ends[1]++;
    end
  endfunction

  function automatic void check_output();
    expect_t entry;

    // sideband is reset asynchronously
    if (!rst_n) begin
      if (asin_combine_slot.side !== '0) begin
        errors++;
        $error("hds_asin sideband %b in reset at cycle %0d", asin_combine_slot.side, cycle);
      end
      return;
    end

    if (pending.size() == 0) begin
      errors++;
      $error("hds_asin testbench lost track of the pipeline at cycle %0d", cycle);
      return;
    end
    entry = pending.pop_front();

    if (entry.check_data) begin
      if (asin_combine_slot !== entry.value)
        report_mismatch(entry.stimulus, entry.bank.diff, entry.value);
      sample_rules(entry.stimulus.side.upper, entry.stimulus.side.lower, entry.stimulus.sine_mode,
                   entry.stimulus.negative, entry.stimulus.arg, entry.bank.diff);
      if (entry.from_chain) begin
        coverage.sample(entry.origin, entry.stimulus, entry.bank, entry.small_input);
      end else begin
        swept++;
      end
    end else if (asin_combine_slot.side !== '0) begin
      errors++;
      $error("hds_asin sideband %b of a slot left from reset at cycle %0d", asin_combine_slot.side,
             cycle);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  // Slot left from reset: sideband clear, data undefined
  function automatic hds_arg_asin_t stale_slot();
    hds_arg_asin_t slot;
    slot      = hds_arg_asin_t'($bits(hds_arg_asin_t)'({$urandom, $urandom, $urandom}));
    slot.side = '0;
    return slot;
  endfunction

  task automatic step(hds_arg_asin_t slot, hds_branch_bank_t bank, bit from_chain,
                      hds_polar_arg_t origin, bit small_input);
    expect_t entry;

    @(negedge clk);
    cycle++;
    check_output();

    arg_asin_slot         = slot;
    regs_asin_branch_bank = {banks.copies[1], banks.copies[0]};

    entry.check_data      = slot.side.live;
    entry.from_chain      = from_chain;
    entry.small_input     = small_input;
    entry.origin          = origin;
    entry.stimulus        = slot;
    entry.bank            = bank;
    entry.value           = '0;
    if (slot.side.live) entry.value = asin_expect(slot, bank);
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
    arg_asin_slot = stale_slot();
    resets++;
    repeat (cycles) begin
      @(negedge clk);
      cycle++;
      check_output();
      arg_asin_slot = stale_slot();
    end

    rst_n      = 1'b1;
    stale      = '0;
    stale.bank = banks.copies[0];
    repeat (Latency - 1) pending.push_back(stale);
    // release edge: compare the reset content, then drive
    pending.push_back(stale);
    check_output();
    arg_asin_slot = stale_slot();
    pending.push_back(stale);

    repeat (urange(
        0, int'(InLatency + PolarLatency + ArgLatency)
    )) begin
      step(stale_slot(), banks.copies[0], 1'b0, '0, 1'b0);
    end
  endtask

  // Slots from the model of the upstream units
  task automatic run_segment(hds_scenario scenario);
    hds_branch_bank_t bank;
    hds_polar_arg_t   origin;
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
      origin = polar_slot(tdata, gain, valid, coin(), tag, banks.copies[tag], small_input);
      step(arg_expect(origin, banks.copies[tag]), banks.copies[tag], 1'b1, origin, small_input);
    end
  endtask

  // Arguments driven directly, with random modes and signs: every code from
  // 0 to the bound on branch 1 and the same codes in reverse on branch 2, or
  // random codes with a few limit slots whose arguments must be ignored
  task automatic run_sweep(int unsigned length, bit ordered);
    hds_arg_asin_t slot;
    bit            tag;
    int unsigned   code;

    for (int unsigned index = 0; index < length; index++) begin
      tag = banks.pick_tag(cycle, 1'b1);
      if (ordered) code = index % (ArgBound + 1);
      else if (urange(0, 7) == 0) code = coin() ? urange(0, 255) : ArgBound - urange(0, 255);
      else code = urange(0, int'(ArgBound));
      slot                 = '0;
      slot.side.live       = 1'b1;
      slot.side.valid      = 1'b1;
      slot.side.branch_tag = tag;
      slot.side.gain_tag   = coin();
      slot.theta           = ThetaWidth'($urandom);
      slot.sine_mode       = 2'($urandom);
      slot.negative        = 2'($urandom);
      slot.arg[0]          = ArgWidth'(code);
      slot.arg[1]          = ArgWidth'(ordered ? ArgBound - code : urange(0, int'(ArgBound)));
      if (!ordered && urange(0, 31) == 0) begin
        slot.side.upper = coin();
        slot.side.lower = !slot.side.upper;
        slot.side.zero  = slot.side.lower && coin();
      end
      step(slot, banks.copies[tag], 1'b0, '0, 1'b0);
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
      if (urange(0, 7) == 0) run_sweep(scenario.length, 1'b0);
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

    banks                 = new(Latency);
    coverage              = new();
    cycle                 = 0;
    errors                = 0;
    details               = 0;
    resets                = 0;
    swept                 = 0;
    rules                 = '{default: 0};
    forced                = '{default: 0};
    ends                  = '{default: 0};
    rst_n                 = 1'b0;
    arg_asin_slot         = stale_slot();
    regs_asin_branch_bank = {banks.copies[1], banks.copies[0]};
    if (!$value$plusargs("HDS_TEST=%s", test)) test = "random";
    $display("hds_asin_tb: test %s, latency %0d", test, Latency);

    reset_for(3);
    case (test)
      "random": begin
        run_directed(150);
        run_sweep(20000, 1'b0);
        run_random(RandomCycles);
      end
      "directed": begin
        run_directed(600);
        run_sweep(SweepCycles, 1'b1);
        run_directed(100);
        reset_for(2);
        run_directed(200);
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
    $display("coverage: swept %0d, rules b1 %0d %0d %0d %0d, b2 %0d %0d %0d %0d", swept,
             rules[0][0], rules[0][1], rules[0][2], rules[0][3], rules[1][0], rules[1][1],
             rules[1][2], rules[1][3]);
    $display("coverage: forced upper %0d lower D>0 %0d D<0 %0d D=0 %0d, argument 0 %0d bound %0d",
             forced[0], forced[1], forced[2], forced[3], ends[0], ends[1]);
    holes = coverage.holes();
    for (int branch = 0; branch < 2; branch++) begin
      for (int rule = 0; rule < 4; rule++) if (rules[branch][rule] == 0) holes++;
    end
    for (int kind = 0; kind < 4; kind++) if (forced[kind] == 0) holes++;
    if (ends[0] == 0 || ends[1] == 0 || swept == 0) holes++;
    if (holes != 0) begin
      errors++;
      $error("%0d required cases were not reached", holes);
    end
    // Let the checkers of the last edge report before the verdict
    #1;
    $display("hds_asin_tb: %0d cycles, %0d slots checked, %0d resets, %0d errors", cycle,
             coverage.checked + swept, resets, errors);
    $display("hds_asin_tb: %0d failed assertions", hds_sva_pkg::failures);
    if (errors == 0 && hds_sva_pkg::failures == 0 && coverage.checked > 0) begin
      $display("HDS_RESULT PASS");
      $finish;
    end else begin
      $display("HDS_RESULT FAIL");
      $fatal(1, "hds_asin_tb: test %s failed", test);
    end
  end

  // --------------------------------------------------------------------------
  // Watchdog
  // --------------------------------------------------------------------------
  initial begin
    repeat (MaxCycles) @(posedge clk);
    $display("HDS_RESULT FAIL");
    $fatal(1, "hds_asin_tb: watchdog after %0d cycles", MaxCycles);
  end

endmodule
