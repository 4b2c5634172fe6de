// ============================================================================
// hds_dpd_accum_tb.sv : unit testbench of the bin sums
// ============================================================================

module hds_dpd_accum_tb;

  import hds_dpd_pkg::*;

  localparam int unsigned Latency = BinReadLatency;
  localparam int unsigned MaxEdges = 2_000_000;
  localparam int unsigned DetailLimit = 10;
  localparam int unsigned Distances = 5;  // same-bin distance 1 to 4, and 5 or more

  typedef enum int unsigned {
    ValueRandom,
    ValueSmall,
    ValueHigh,
    ValueLow,
    ValueMixed
  } value_kind_e;

  typedef struct {
    longint unsigned due;
    logic [IndexWidth-1:0] bin;
    hds_dpd_bin_t value;
  } pending_t;

  // --------------------------------------------------------------------------
  // Unit under test
  // --------------------------------------------------------------------------
  logic                clk;
  logic                rst_n;
  hds_dpd_accum_feed_t capture_accum_feed;
  hds_dpd_bin_read_t   update_accum_read;
  hds_dpd_bin_t        accum_update_bin;

  hds_dpd_accum u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .capture_accum_feed(capture_accum_feed),
      .update_accum_read (update_accum_read),
      .accum_update_bin  (accum_update_bin)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // --------------------------------------------------------------------------
  // Plain per-bin sums
  // --------------------------------------------------------------------------
  // Sums of the contributions since the last clear or reset, at full width,
  // with the spacing of the updates of each bin
  class bin_sums;
    logic signed [BinProjWidth-1:0] rc[Entries];
    logic signed [BinProjWidth-1:0] rd[Entries];
    logic [BinPowerWidth-1:0] scc[Entries];
    logic [BinPowerWidth-1:0] sdd[Entries];
    logic [BinCountWidth-1:0] count[Entries];
    longint last_edge[Entries];
    int unsigned distance_hits[Distances];
    int unsigned first_hits;
    int unsigned contributions;

    function new();
      distance_hits = '{default: 0};
      first_hits    = 0;
      contributions = 0;
      clear();
    endfunction

    function void clear();
      for (int unsigned bin = 0; bin < Entries; bin++) begin
        rc[bin]        = '0;
        rd[bin]        = '0;
        scc[bin]       = '0;
        sdd[bin]       = '0;
        count[bin]     = '0;
        last_edge[bin] = -1;
      end
    endfunction

    function hds_dpd_bin_t read(logic [IndexWidth-1:0] bin);
      hds_dpd_bin_t value;
      value.rc    = rc[bin];
      value.rd    = rd[bin];
      value.scc   = scc[bin];
      value.sdd   = sdd[bin];
      value.count = count[bin];
      return value;
    endfunction

    function void add(hds_dpd_contrib_t contrib, longint unsigned at_edge);
      longint distance;
      rc[contrib.bin]    = rc[contrib.bin] + BinProjWidth'(contrib.rc);
      rd[contrib.bin]    = rd[contrib.bin] + BinProjWidth'(contrib.rd);
      scc[contrib.bin]   = scc[contrib.bin] + BinPowerWidth'(contrib.scc);
      sdd[contrib.bin]   = sdd[contrib.bin] + BinPowerWidth'(contrib.sdd);
      count[contrib.bin] = count[contrib.bin] + 1'b1;
      if (last_edge[contrib.bin] < 0) begin
        first_hits++;
      end else begin
        distance = longint'(at_edge) - last_edge[contrib.bin];
        distance_hits[(distance>longint'(Distances))?Distances-1 : int'(distance)-1]++;
      end
      last_edge[contrib.bin] = longint'(at_edge);
      contributions++;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Read results
  // --------------------------------------------------------------------------
  // A read presented before edge t is due in the register after edge
  // t + Latency. At every other edge the register holds its value.
  class read_scoreboard;
    pending_t pending[$];
    hds_dpd_bin_t seen;
    bit seen_known;
    int unsigned errors;
    int unsigned details;
    int unsigned reads_checked;
    int unsigned holds_checked;

    function new();
      seen_known    = 1'b0;
      errors        = 0;
      details       = 0;
      reads_checked = 0;
      holds_checked = 0;
    endfunction

    function void fail(longint unsigned at_edge, string message);
      errors++;
      $error("edge %0d: %s", at_edge, message);
    endfunction

    function void expect_read(longint unsigned due, logic [IndexWidth-1:0] bin,
                              hds_dpd_bin_t value);
      pending_t entry;
      entry.due   = due;
      entry.bin   = bin;
      entry.value = value;
      pending.push_back(entry);
    endfunction

    function void drop();
      pending.delete();
    endfunction

    function void check(hds_dpd_bin_t result, longint unsigned at_edge);
      pending_t entry;
      if (pending.size() != 0 && pending[0].due == at_edge) begin
        entry = pending.pop_front();
        reads_checked++;
        if (result !== entry.value) begin
          fail(at_edge, $sformatf(
               "read of bin %0d returned %h, expected %h", entry.bin, result, entry.value));
          if (details < DetailLimit) begin
            details++;
            $display("  seen:     rc %0d rd %0d scc %0d sdd %0d n %0d", result.rc, result.rd,
                     result.scc, result.sdd, result.count);
            $display("  expected: rc %0d rd %0d scc %0d sdd %0d n %0d", entry.value.rc,
                     entry.value.rd, entry.value.scc, entry.value.sdd, entry.value.count);
          end
        end
      end else if (seen_known) begin
        holds_checked++;
        if (result !== seen) begin
          fail(at_edge, $sformatf("result register changed to %h with no read due", result));
        end
      end
      if (pending.size() != 0 && pending[0].due <= at_edge) begin
        fail(at_edge, "testbench lost track of a read");
        void'(pending.pop_front());
      end
      seen       = result;
      seen_known = seen_known || (reads_checked != 0);
    endfunction
  endclass

  bin_sums         model;
  read_scoreboard  scoreboard;
  longint unsigned edge_count;
  int unsigned     clears;
  int unsigned     resets;
  int unsigned     untouched_reads;
  int unsigned     inflight_reads;
  string           test;

  function automatic void fail(string message);
    scoreboard.fail(edge_count, message);
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  function automatic logic [63:0] random64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic hds_dpd_contrib_t make_contrib(logic [IndexWidth-1:0] bin, value_kind_e kind);
    hds_dpd_contrib_t contrib;
    value_kind_e      pick;
    contrib.valid = 1'b1;
    contrib.bin   = bin;
    pick          = kind;
    if (kind == ValueMixed) pick = value_kind_e'($urandom_range(0, 3));
    case (pick)
      ValueSmall: begin
        contrib.rc  = ProjWidth'($signed($urandom_range(0, 200)) - 100);
        contrib.rd  = ProjWidth'($signed($urandom_range(0, 200)) - 100);
        contrib.scc = PowerWidth'($urandom_range(0, 100));
        contrib.sdd = PowerWidth'($urandom_range(0, 100));
      end
      ValueHigh: begin
        contrib.rc  = {1'b0, {(ProjWidth - 1) {1'b1}}};
        contrib.rd  = {1'b0, {(ProjWidth - 1) {1'b1}}};
        contrib.scc = '1;
        contrib.sdd = '1;
      end
      ValueLow: begin
        contrib.rc  = {1'b1, {(ProjWidth - 1) {1'b0}}};
        contrib.rd  = {1'b1, {(ProjWidth - 1) {1'b0}}};
        contrib.scc = '1;
        contrib.sdd = '0;
      end
      default: begin
        contrib.rc  = ProjWidth'(random64());
        contrib.rd  = ProjWidth'(random64());
        contrib.scc = PowerWidth'(random64());
        contrib.sdd = PowerWidth'(random64());
      end
    endcase
    return contrib;
  endfunction

  // One cycle: the inputs are set after the falling edge, the unit takes them
  // at the next rising edge, and its result is checked after that edge
  task automatic cycle(logic clear, logic contribute, hds_dpd_contrib_t contrib, logic read,
                       logic [IndexWidth-1:0] read_bin);
    capture_accum_feed.clear = clear;
    capture_accum_feed.contrib = contrib;
    capture_accum_feed.contrib.valid = contribute;
    update_accum_read.read = read;
    update_accum_read.bin = read_bin;

    if (rst_n) begin
      if (read) begin
        scoreboard.expect_read(edge_count + 1 + Latency, read_bin,
                               clear ? hds_dpd_bin_t'('0) : model.read(read_bin));
        if (!clear && model.count[read_bin] == '0) untouched_reads++;
        if (!clear && model.last_edge[read_bin] >= 0 &&
            longint'(edge_count) + 1 - model.last_edge[read_bin] <= 4) begin
          inflight_reads++;
        end
      end
      if (clear) begin
        model.clear();
        clears++;
      end
      if (contribute) model.add(contrib, edge_count + 1);
    end

    @(posedge clk);
    edge_count++;
    @(negedge clk);
    scoreboard.check(accum_update_bin, edge_count);
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) cycle(1'b0, 1'b0, make_contrib(0, ValueRandom), 1'b0, '0);
  endtask

  task automatic contribute(logic [IndexWidth-1:0] bin, value_kind_e kind);
    cycle(1'b0, 1'b1, make_contrib(bin, kind), 1'b0, '0);
  endtask

  task automatic clear_block(logic with_contribution, logic [IndexWidth-1:0] bin,
                             value_kind_e kind);
    cycle(1'b1, with_contribution, make_contrib(bin, kind), 1'b0, '0);
  endtask

  task automatic read_bin(logic [IndexWidth-1:0] bin);
    cycle(1'b0, 1'b0, make_contrib(0, ValueRandom), 1'b1, bin);
  endtask

  // The pass: every bin in order once the sums have settled, with a gap
  // between reads
  task automatic pass(int unsigned spacing);
    idle(8);
    for (int unsigned bin = 0; bin < Entries; bin++) begin
      read_bin(IndexWidth'(bin));
      idle(spacing);
    end
    idle(Latency + 1);
  endtask

  // Reset with random contributions, clears and reads at the ports, which the
  // unit must ignore
  task automatic reset_for(int unsigned cycles);
    rst_n = 1'b0;
    resets++;
    scoreboard.drop();
    model.clear();
    repeat (cycles) begin
      cycle($urandom_range(0, 1), 1'b1, make_contrib(IndexWidth'($urandom), ValueRandom),
            $urandom_range(0, 1), IndexWidth'($urandom));
    end
    rst_n = 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  // Every cycle to one bin, then a block of another bin over stale data
  task automatic test_same_bin();
    logic [IndexWidth-1:0] bin;
    for (int unsigned block = 0; block < 6; block++) begin
      bin = IndexWidth'($urandom);
      clear_block(1'b0, '0, ValueRandom);
      repeat (500 + $urandom_range(0, 500)) contribute(bin, value_kind_e'(block % 5));
      pass(block % 3);
    end
  endtask

  // Alternating bins at the distances of the forwarding paths
  task automatic test_alternate();
    logic [IndexWidth-1:0] chosen[4];
    for (int unsigned period = 2; period <= 5; period++) begin
      for (int unsigned k = 0; k < 4; k++) chosen[k] = IndexWidth'($urandom);
      clear_block(1'b0, '0, ValueRandom);
      for (int unsigned n = 0; n < 400; n++) begin
        contribute(chosen[(n%period)%4], ValueMixed);
      end
      // A A B A B B: same-bin distances of one, two and three edges in turn
      repeat (100) begin
        contribute(chosen[0], ValueMixed);
        contribute(chosen[0], ValueMixed);
        contribute(chosen[1], ValueMixed);
        contribute(chosen[0], ValueMixed);
        contribute(chosen[1], ValueMixed);
        contribute(chosen[1], ValueMixed);
      end
      pass(period - 2);
    end
  endtask

  // Bursts over a few bins with gaps between them
  task automatic test_burst();
    logic        [IndexWidth-1:0] base;
    int unsigned                  length;
    for (int unsigned block = 0; block < 5; block++) begin
      base = IndexWidth'($urandom);
      clear_block(1'b0, '0, ValueRandom);
      repeat (60) begin
        length = $urandom_range(1, 24);
        repeat (length) contribute(base + IndexWidth'($urandom_range(0, 3)), ValueMixed);
        idle($urandom_range(0, 5));
      end
      pass(1);
    end
  endtask

  // Clears with updates in flight, with and without a contribution
  task automatic test_clear();
    logic [IndexWidth-1:0] bin;
    for (int unsigned round = 0; round < 40; round++) begin
      bin = IndexWidth'($urandom_range(0, 7));
      repeat ($urandom_range(1, 40)) contribute(IndexWidth'($urandom_range(0, 7)), ValueMixed);
      contribute(bin, ValueMixed);
      case (round % 4)
        0: clear_block(1'b1, bin, ValueMixed);
        1: clear_block(1'b0, '0, ValueRandom);
        2: begin
          clear_block(1'b0, '0, ValueRandom);
          contribute(bin, ValueMixed);
        end
        default: begin
          clear_block(1'b1, bin + 1'b1, ValueMixed);
          clear_block(1'b1, bin, ValueMixed);
        end
      endcase
      repeat ($urandom_range(0, 12)) contribute(IndexWidth'($urandom_range(0, 7)), ValueMixed);
      if (round % 5 == 0) begin
        pass(0);
      end else begin
        idle(4);
        for (int unsigned k = 0; k < 8; k++) read_bin(IndexWidth'(k));
        idle(Latency + 1);
      end
    end
  endtask

  // Resets in mid-stream and in mid-read, then traffic from the first cycle
  task automatic test_reset();
    logic        [IndexWidth-1:0] bin;
    int unsigned                  reads;
    for (int unsigned round = 0; round < 30; round++) begin
      bin = IndexWidth'($urandom_range(0, 7));
      clear_block(1'b0, '0, ValueRandom);
      repeat ($urandom_range(1, 30)) contribute(IndexWidth'($urandom_range(0, 7)), ValueMixed);
      if (round % 2 == 1) begin
        reads = $urandom_range(1, 5);
        for (int unsigned k = 0; k < reads; k++) read_bin(IndexWidth'(k));
      end
      reset_for($urandom_range(1, 3));
      case (round % 3)
        0: contribute(bin, ValueMixed);
        1: read_bin(bin);
        default: clear_block(1'b1, bin, ValueMixed);
      endcase
      repeat ($urandom_range(0, 30)) contribute(IndexWidth'($urandom_range(0, 7)), ValueMixed);
      pass(0);
    end
  endtask

  // Reads right behind updates of the same bin, and reads every cycle
  task automatic test_read_forward();
    logic [IndexWidth-1:0] bin;
    clear_block(1'b0, '0, ValueRandom);
    for (int unsigned round = 0; round < 200; round++) begin
      bin = IndexWidth'($urandom_range(0, 3));
      repeat ($urandom_range(1, 6)) contribute(bin, ValueMixed);
      idle(round % 4);
      read_bin(bin);
      read_bin(bin + 1'b1);
      contribute(bin, ValueMixed);
      read_bin(bin);
    end
    idle(Latency + 1);
    for (int unsigned k = 0; k < 3 * Entries; k++) read_bin(IndexWidth'(k));
    idle(Latency + 1);
  endtask

  // Largest blocks of extreme contributions, which fill every segment and
  // carry: 2^16 pairs to one bin and to two bins
  task automatic test_full_scale();
    logic [IndexWidth-1:0] bin;
    for (int unsigned kind = int'(ValueHigh); kind <= int'(ValueLow); kind++) begin
      bin = IndexWidth'($urandom);
      clear_block(1'b0, '0, ValueRandom);
      repeat (1 << BlockLog2Max) contribute(bin, value_kind_e'(kind));
      pass(0);
    end
    clear_block(1'b0, '0, ValueRandom);
    for (int unsigned n = 0; n < (1 << BlockLog2Max); n++) begin
      contribute(IndexWidth'(n % 2), (n % 3 == 0) ? ValueLow : ValueHigh);
    end
    pass(0);
  endtask

  // Random scenarios: block length, bins in use, gaps, clears, resets
  task automatic test_random();
    int unsigned                  span;
    int unsigned                  gap_percent;
    int unsigned                  length;
    logic        [IndexWidth-1:0] base;
    for (int unsigned block = 0; block < 60; block++) begin
      span        = 1 << $urandom_range(0, 6);
      gap_percent = $urandom_range(0, 3) * 15;
      length      = $urandom_range(10, 3000);
      base        = IndexWidth'($urandom);
      if ($urandom_range(0, 9) == 0) reset_for($urandom_range(1, 3));
      clear_block($urandom_range(0, 1), base, ValueMixed);
      repeat (length) begin
        if ($urandom_range(0, 99) < gap_percent) begin
          idle(1);
        end else begin
          contribute(base + IndexWidth'($urandom_range(0, span - 1)), ValueMixed);
        end
        if ($urandom_range(0, 999) == 0) clear_block(1'b0, '0, ValueRandom);
        if ($urandom_range(0, 1999) == 0) reset_for($urandom_range(1, 3));
        if ($urandom_range(0, 99) == 0) read_bin(base + IndexWidth'($urandom_range(0, span - 1)));
      end
      pass($urandom_range(0, 3));
    end
  endtask

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------
  initial begin
    bit pass_ok;

    model              = new();
    scoreboard         = new();
    edge_count         = 0;
    clears             = 0;
    resets             = 0;
    untouched_reads    = 0;
    inflight_reads     = 0;
    capture_accum_feed = '0;
    update_accum_read  = '0;

    // A falling reset edge ahead of the first clock edge, so that a unit that
    // starts from a random state is reset asynchronously
    rst_n              = 1'b1;
    #1;
    rst_n = 1'b0;
    if (!$value$plusargs("HDS_TEST=%s", test)) test = "random";
    $display("hds_dpd_accum_tb: test %s", test);

    // random_init_<test> runs <test>, from the random initial state that the
    // runner gives the unit
    if (test.len() > 12 && test.substr(0, 11) == "random_init_") begin
      test = test.substr(12, test.len() - 1);
    end

    @(negedge clk);
    reset_for(3);
    case (test)
      "same_bin":     test_same_bin();
      "alternate":    test_alternate();
      "burst":        test_burst();
      "clear":        test_clear();
      "reset":        test_reset();
      "read_forward": test_read_forward();
      "full_scale":   test_full_scale();
      "random":       test_random();
      default:        fail($sformatf("unknown test %s", test));
    endcase
    idle(Latency + 2);

    // Every forwarding distance and the first update of a bin must be met
    for (int unsigned distance = 0; distance < Distances; distance++) begin
      if (model.distance_hits[distance] == 0 && test inside {"alternate", "random", "clear"}) begin
        fail($sformatf("no two updates of one bin %0d edges apart", distance + 1));
      end
    end
    if (scoreboard.reads_checked == 0) fail("no read was checked");
    if (model.first_hits == 0) fail("no first update of a bin");

    // Let the checkers of the last edge report before the verdict
    #1;
    $display("hds_dpd_accum_tb: %0d edges, %0d contributions, %0d clears, %0d resets", edge_count,
             model.contributions, clears, resets);
    $display("hds_dpd_accum_tb: %0d reads checked (%0d untouched, %0d behind updates), %0d holds",
             scoreboard.reads_checked, untouched_reads, inflight_reads, scoreboard.holds_checked);
    $display("hds_dpd_accum_tb: same-bin distances 1..4, 5+: %0d %0d %0d %0d %0d, first %0d",
             model.distance_hits[0], model.distance_hits[1], model.distance_hits[2],
             model.distance_hits[3], model.distance_hits[4], model.first_hits);
    $display("hds_dpd_accum_tb: %0d errors, %0d failed assertions", scoreboard.errors,
             hds_sva_pkg::failures);
    pass_ok = (scoreboard.errors == 0) && (hds_sva_pkg::failures == 0);
    if (pass_ok) begin
      $display("HDS_RESULT PASS");
      $finish;
    end else begin
      $display("HDS_RESULT FAIL");
      $fatal(1, "hds_dpd_accum_tb: test %s failed", test);
    end
  end

  // --------------------------------------------------------------------------
  // Watchdog
  // --------------------------------------------------------------------------
  initial begin
    repeat (MaxEdges) @(posedge clk);
    $display("HDS_RESULT FAIL");
    $fatal(1, "hds_dpd_accum_tb: watchdog after %0d edges", MaxEdges);
  end

endmodule
