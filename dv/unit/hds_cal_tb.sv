// ============================================================================
// hds_cal_tb.sv : unit testbench of the calibration unit
// ============================================================================

// Scenario variables are wider than the fields they drive, and tests read only
// part of the reference state.
/* verilator lint_off UNUSEDSIGNAL */
module hds_cal_tb;
  timeunit 1ns;
  timeprecision 1ps;
  import hds_pkg::*;
  import hds_cal_model_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam int     RegsLatency   = 119;  // sample path latency of the default build
  localparam int     PrepareCycles = 50;
  localparam longint WatchdogEdges = 3_000_000;

  typedef enum int {
    RefPhases,     // independent unit-amplitude phases, amplitude phase_amplitude
    RefFull,       // full 14-bit range with many extremes
    RefCorner,     // every component -8192
    RefConstant,   // constant envelope: s2 a fixed rotation of s1
    RefZeroOne,    // branch 1 silent
    RefZeroTwo,    // branch 2 silent
    RefSmall,      // amplitude of a few LSB, sums far below the mantissa width
    RefNearSingular,  // s2 close to a fixed rotation of s1
    RefPeriodic,   // one stored period of 4,096 phase pairs
    RefRepeated,   // phase pairs as RefPhases, each held from an even edge to the next
    RefCycle       // branch 1 at full scale, branch 2 the four small vectors of cycle_two
  } ref_mode_e;

  typedef enum int {
    FbPlant,       // plant output of the paired reference
    FbRandom,      // uniform over the full 16-bit range
    FbZero,        // silent receiver
    FbCorner,      // every component -32768
    FbAlternate,   // noise at even edges, negated at the next edge
    FbNegTwo       // exactly -s2
  } fb_mode_e;

  // --------------------------------------------------------------------------
  // Ports of the unit
  // --------------------------------------------------------------------------
  logic             clk;
  logic             rst_n;
  logic [31:0]      fb_axis_tdata;
  logic             fb_axis_tvalid;
  logic             fb_axis_tready;
  hds_branch_out_t  combine_cal_branch;
  hds_cal_config_t  regs_cal_config;
  logic             regs_cal_branch_ptr;
  hds_branch_bank_t [1:0] regs_cal_branch_bank;
  hds_cal_update_t  cal_regs_update;
  logic             cal_regs_update_valid;
  logic             regs_cal_update_ready;
  hds_cal_result_t  cal_regs_result;
  hds_cal_event_t   cal_regs_event;
  hds_cal_sums_t    cal_regs_sums;

  hds_cal u_dut (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .fb_axis_tdata         (fb_axis_tdata),
    .fb_axis_tvalid        (fb_axis_tvalid),
    .fb_axis_tready        (fb_axis_tready),
    .combine_cal_branch    (combine_cal_branch),
    .regs_cal_config       (regs_cal_config),
    .regs_cal_branch_ptr   (regs_cal_branch_ptr),
    .regs_cal_branch_bank  (regs_cal_branch_bank),
    .cal_regs_update       (cal_regs_update),
    .cal_regs_update_valid (cal_regs_update_valid),
    .regs_cal_update_ready (regs_cal_update_ready),
    .cal_regs_result       (cal_regs_result),
    .cal_regs_event        (cal_regs_event),
    .cal_regs_sums         (cal_regs_sums)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // --------------------------------------------------------------------------
  // Scenario state, written by the test and read every cycle
  // --------------------------------------------------------------------------
  string        test_name;
  string        base_name;
  bit           random_start;
  bit           verbose;
  event         cycle_checked;
  longint       edge_now;
  int unsigned  errors;
  int unsigned  checks;

  bit           drive_reset;
  bit           cal_enable;
  int           cal_delay;
  int           cal_step;
  int           cal_quality;
  int           cal_nominal;
  int           plant_latency;
  real          gap_rate;
  real          idle_rate;
  ref_mode_e    ref_mode;
  fb_mode_e     fb_mode;
  bit           hold_ready;

  hds_cal_rng   stimulus_rng;
  hds_cal_plant plant;
  real          constant_turns;
  real          phase_amplitude;   // amplitude of the phase reference modes
  real          near_angle;
  int           cycle_two[4][2];   // i2 and q2 of RefCycle, by edge modulo 4

  // Stored period for fixed targets
  ref_word_t    period_ref[BlockPairs];
  int unsigned  period_fb[BlockPairs];

  // Generated stream, indexed by the edge at which the reference is presented
  localparam int StreamDepth = 1024;

  function automatic int slot(longint n);
    return int'(n % longint'(StreamDepth));
  endfunction
  ref_word_t    stream_ref[StreamDepth];
  int unsigned  stream_fb[StreamDepth];
  longint       stream_edge[StreamDepth];

  // --------------------------------------------------------------------------
  // Emulated register unit: branch bank copies and the update handshake
  // --------------------------------------------------------------------------
  bank_fields_t bank_copy[2];
  bank_fields_t bank_driven[2];
  bit           bank_ptr;
  bit           upd_pending;
  longint       upd_prepare_end;
  bit           bank_closed;
  longint       bank_reload;
  longint       ptr_flip;
  bit           regs_ready;
  longint       commits;
  longint       handshakes;

  // --------------------------------------------------------------------------
  // Reference state
  // --------------------------------------------------------------------------
  hds_cal_sums_model sums_model;
  cal_state_t        state;

  // Inputs as the unit samples them at the next edge
  bit           next_reset;
  bit           next_beat;
  int           next_yi;
  int           next_yq;
  bit           next_enable;
  int           next_delay;
  bit           next_handshake;
  bank_fields_t next_active;
  bit           ready_expected;   // feedback ready predicted for this cycle

  // Outputs seen in the previous cycle
  bit           prev_valid;
  hds_cal_update_t prev_update;
  hds_cal_result_t prev_result;

  // Solve tracking
  bit           solve_open;
  longint       solve_end;
  sums_t        solve_sums;
  longint       last_end_edge;

  // Counts
  longint       outcomes;
  longint       accepted_count;
  longint       refused_count;
  longint       overruns;
  longint       reason_count[4];
  longint       solve_cycles_max;
  longint       abandoned;
  longint       unsolved;
  int           expected_accepted;
  int           expected_refused;
  hds_cal_result_t last_outcome;
  hds_cal_exact    last_exact;    // solver model of the last outcome
  bank_fields_t last_update;
  bank_fields_t last_offered;

  // --------------------------------------------------------------------------
  // Errors
  // --------------------------------------------------------------------------
  function automatic void fail(string message);
    errors++;
    if (errors <= 40) $error("[edge %0d] %s", edge_now, message);
    else if (errors == 41) $error("further errors are counted only");
  endfunction

  function automatic void expect_true(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  // --------------------------------------------------------------------------
  // Derived bank constants, as the interface section defines them
  // --------------------------------------------------------------------------
  function automatic hds_branch_bank_t full_bank(bank_fields_t fields);
    hds_branch_bank_t bank;
    longint a1;
    longint a2;
    int     shift;
    a1 = longint'(fields.a1);
    a2 = longint'(fields.a2);
    bank.a1      = fields.a1;
    bank.a2      = fields.a2;
    bank.offset1 = fields.offset1;
    bank.offset2 = fields.offset2;
    bank.upper   = LimitWidth'((a1 + a2) * (a1 + a2));
    bank.lower   = LimitWidth'((a1 - a2) * (a1 - a2));
    bank.diff    = DiffWidth'(a1 * a1 - a2 * a2);
    shift = 0;
    while (a1 != 0 && ((2 * a1) << shift) < 65536) shift++;
    bank.recip1_shift = ShiftWidth'(shift);
    bank.recip1 = a1 == 0 ? '0 : RecipWidth'(((64'd1 << 40) - 1) / ((2 * a1) << shift));
    shift = 0;
    while (a2 != 0 && ((2 * a2) << shift) < 65536) shift++;
    bank.recip2_shift = ShiftWidth'(shift);
    bank.recip2 = a2 == 0 ? '0 : RecipWidth'(((64'd1 << 40) - 1) / ((2 * a2) << shift));
    return bank;
  endfunction

  function automatic bank_fields_t fields_of(hds_cal_update_t update);
    bank_fields_t fields;
    fields.a1      = update.a1;
    fields.a2      = update.a2;
    fields.offset1 = update.offset1;
    fields.offset2 = update.offset2;
    return fields;
  endfunction

  function automatic bank_fields_t bank_fields(int a1, int a2, int offset1, int offset2);
    bank_fields_t fields;
    fields.a1      = 16'(a1);
    fields.a2      = 16'(a2);
    fields.offset1 = 16'(offset1);
    fields.offset2 = 16'(offset2);
    return fields;
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  function automatic logic [13:0] to14(int value);
    if (value > 8191) value = 8191;
    if (value < -8192) value = -8192;
    return 14'(value);
  endfunction

  function automatic int extreme14();
    case (stimulus_rng.below(4))
      0:       return -8192;
      1:       return 8191;
      default: return int'(stimulus_rng.below(16384)) - 8192;
    endcase
  endfunction

  function automatic ref_word_t phase_word(real turns1, real turns2);
    ref_word_t word;
    cplx_t     s1;
    cplx_t     s2;
    s1 = polar(phase_amplitude, turns1);
    s2 = polar(phase_amplitude, turns2);
    word.valid = 1'b1;
    word.i1    = to14(round_sat16(s1.re));
    word.q1    = to14(round_sat16(s1.im));
    word.i2    = to14(round_sat16(s2.re));
    word.q2    = to14(round_sat16(s2.im));
    return word;
  endfunction

  function automatic int unsigned feedback_of(ref_word_t word);
    case (fb_mode)
      FbRandom: return 32'(stimulus_rng.next());
      FbZero:   return 32'h0;
      FbCorner: return 32'h8000_8000;
      FbNegTwo: return {16'(-s14(word.q2)), 16'(-s14(word.i2))};
      default: begin
        cplx_t value;
        real   sigma;
        value = plant.clean(s14(word.i1), s14(word.q1), s14(word.i2), s14(word.q2));
        if (plant.noise_on) begin
          sigma = plant.path.re * plant.path.re + plant.path.im * plant.path.im;
          sigma = $sqrt(sigma * (cabs2(plant.gain1) + cabs2(plant.gain2)) *
                        phase_amplitude * phase_amplitude
                        / $pow(10.0, plant.snr_db / 10.0) / 2.0);
          value.re += sigma * plant.noise_rng.gauss();
          value.im += sigma * plant.noise_rng.gauss();
        end
        return plant.quantize(value);
      end
    endcase
  endfunction

  function automatic ref_word_t make_ref(longint n);
    ref_word_t word;
    real       turns;
    case (ref_mode)
      RefFull: begin
        word.valid = 1'b1;
        word.i1 = to14(extreme14());
        word.q1 = to14(extreme14());
        word.i2 = to14(extreme14());
        word.q2 = to14(extreme14());
      end
      RefCorner: begin
        word.valid = 1'b1;
        word.i1 = 14'h2000;
        word.q1 = 14'h2000;
        word.i2 = 14'h2000;
        word.q2 = 14'h2000;
      end
      RefConstant: begin
        turns = stimulus_rng.uniform();
        word  = phase_word(turns, turns + constant_turns);
      end
      RefZeroTwo: begin
        word = phase_word(stimulus_rng.uniform(), 0.0);
        word.i2 = '0;
        word.q2 = '0;
      end
      RefSmall: begin
        word.valid = 1'b1;
        word.i1 = to14(int'(stimulus_rng.below(13)) - 6);
        word.q1 = to14(int'(stimulus_rng.below(13)) - 6);
        word.i2 = to14(int'(stimulus_rng.below(13)) - 6);
        word.q2 = to14(int'(stimulus_rng.below(13)) - 6);
      end
      RefNearSingular: begin
        cplx_t s1;
        cplx_t s2;
        turns = stimulus_rng.uniform();
        s1 = polar(8000.0, turns);
        s2 = cadd(polar(8000.0 * $cos(near_angle), turns + constant_turns),
                  polar(8000.0 * $sin(near_angle), stimulus_rng.uniform()));
        word.valid = 1'b1;
        word.i1 = to14(round_sat16(s1.re));
        word.q1 = to14(round_sat16(s1.im));
        word.i2 = to14(round_sat16(s2.re));
        word.q2 = to14(round_sat16(s2.im));
      end
      RefZeroOne: begin
        word = phase_word(0.0, stimulus_rng.uniform());
        word.i1 = '0;
        word.q1 = '0;
      end
      RefPeriodic: begin
        word = period_ref[int'(n % longint'(BlockPairs))];
      end
      RefCycle: begin
        word.valid = 1'b1;
        word.i1    = to14(8191);
        word.q1    = '0;
        word.i2    = to14(cycle_two[int'(n % 4)][0]);
        word.q2    = to14(cycle_two[int'(n % 4)][1]);
      end
      default: begin
        word = phase_word(stimulus_rng.uniform(), stimulus_rng.uniform());
      end
    endcase
    if (ref_mode != RefPeriodic && idle_rate > 0.0 && stimulus_rng.uniform() < idle_rate) begin
      word.valid = 1'b0;
    end
    return word;
  endfunction

  // Feedback of the alternating mode: noise of 3,000 LSB, limited to
  // +-32767 so that its negation is exact
  function automatic int unsigned alternate_feedback(longint m);
    int unsigned previous;
    int          i;
    int          q;
    if (m % 2 == 1 && stream_edge[slot(m - 1)] == m - 1) begin
      previous = stream_fb[slot(m - 1)];
      i = -int'($signed(previous[15:0]));
      q = -int'($signed(previous[31:16]));
    end else begin
      i = round_sat16(3000.0 * stimulus_rng.gauss());
      q = round_sat16(3000.0 * stimulus_rng.gauss());
    end
    return {q[15:0], i[15:0]};
  endfunction

  // Reference presented at edge n and its feedback, made once
  function automatic void generate_upto(longint n);
    for (longint m = n - 1; m <= n; m++) begin
      if (m >= 0 && stream_edge[slot(m)] != m) begin
        stream_edge[slot(m)] = m;
        if (ref_mode == RefRepeated && m % 2 == 1 && stream_edge[slot(m - 1)] == m - 1) begin
          stream_ref[slot(m)] = stream_ref[slot(m - 1)];
        end else begin
          stream_ref[slot(m)] = make_ref(m);
        end
        if (fb_mode == FbAlternate) begin
          stream_fb[slot(m)] = alternate_feedback(m);
        end else if (ref_mode == RefPeriodic && fb_mode == FbPlant) begin
          stream_fb[slot(m)] = period_fb[int'(m % longint'(BlockPairs))];
        end else begin
          stream_fb[slot(m)] = feedback_of(stream_ref[slot(m)]);
        end
      end
    end
  endfunction

  // One block's worth of phase pairs, repeated for fixed targets
  function automatic void make_period();
    for (int index = 0; index < BlockPairs; index++) begin
      period_ref[index] = phase_word(stimulus_rng.uniform(), stimulus_rng.uniform());
    end
    for (int index = 0; index < BlockPairs; index++) begin
      period_fb[index] = feedback_of(period_ref[index]);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Cycle engine
  // --------------------------------------------------------------------------
  // Reset falls at 1 ns, so that asynchronous resets see an edge before the
  // first clock from any initial state
  initial begin
    rst_n                 = 1'b1;
    fb_axis_tvalid        = 1'b0;
    fb_axis_tdata         = '0;
    combine_cal_branch    = '0;
    regs_cal_config       = '0;
    regs_cal_branch_ptr   = 1'b0;
    regs_cal_update_ready = 1'b0;
    bank_copy[0]          = bank_fields(32'h4000, 32'h4000, 0, 0);
    bank_copy[1]          = bank_copy[0];
    regs_cal_branch_bank[0] = full_bank(bank_copy[0]);
    regs_cal_branch_bank[1] = full_bank(bank_copy[1]);
    bank_driven             = bank_copy;
    foreach (stream_edge[index]) stream_edge[index] = -1;
    #1;
    rst_n = 1'b0;
  end

  // Register unit emulation at edge n, from the handshake decided at n
  function automatic void regs_edge(longint n, bit handshake, bit enable_changed);
    if (drive_reset) begin
      bank_copy[0] = bank_fields(32'h4000, 32'h4000, 0, 0);
      bank_copy[1] = bank_copy[0];
      bank_ptr     = 1'b0;
      upd_pending  = 1'b0;
      bank_closed  = 1'b0;
      ptr_flip     = -1;
      return;
    end
    if (ptr_flip == n) bank_ptr = !bank_ptr;
    if (bank_closed && bank_reload == n) begin
      bank_closed            = 1'b0;
      bank_copy[!bank_ptr]   = bank_copy[bank_ptr];
    end
    if (upd_pending && upd_prepare_end == n) begin
      upd_pending = 1'b0;
      bank_closed = 1'b1;
      bank_reload = n + longint'(RegsLatency) + 2;
      ptr_flip    = n + 1;
      commits++;
    end
    if (handshake) begin
      handshakes++;
      if (!enable_changed) begin
        bank_copy[!bank_ptr] = fields_of(cal_regs_update);
        upd_pending          = 1'b1;
        upd_prepare_end      = n + longint'(PrepareCycles);
      end
    end
    if (enable_changed) begin
      upd_pending = 1'b0;
      if (!bank_closed) bank_copy[!bank_ptr] = bank_copy[bank_ptr];
    end
  endfunction

  always begin
    bit               enable_changed;
    bit               handshake_now;
    ref_word_t        word;
    int unsigned      beat_data;
    longint           m;

    @(posedge clk);
    edge_now++;
    #1;

    // Inputs sampled at this edge
    handshake_now  = next_handshake;
    enable_changed = (cal_enable != regs_cal_config.enable);

    regs_edge(edge_now, handshake_now, enable_changed);

    // Drive the cycle after this edge
    rst_n = !drive_reset;
    generate_upto(edge_now + 1);
    word = stream_ref[slot(edge_now)];
    combine_cal_branch.valid  = word.valid;
    combine_cal_branch.phase1 = '0;
    combine_cal_branch.phase2 = '0;
    combine_cal_branch.i1     = word.i1;
    combine_cal_branch.q1     = word.q1;
    combine_cal_branch.i2     = word.i2;
    combine_cal_branch.q2     = word.q2;

    m = edge_now + 1 - longint'(plant_latency);
    fb_axis_tvalid = 1'b0;
    if (!drive_reset && m >= 0 && stream_edge[slot(m)] == m &&
        !(gap_rate > 0.0 && stimulus_rng.uniform() < gap_rate)) begin
      fb_axis_tvalid = 1'b1;
      beat_data      = stream_fb[slot(m)];
      fb_axis_tdata  = beat_data;
    end

    regs_cal_config.enable      = cal_enable;
    regs_cal_config.delay       = DelayWidth'(cal_delay);
    regs_cal_config.step        = StepWidth'(cal_step);
    regs_cal_config.min_quality = 16'(cal_quality);
    regs_cal_config.nominal     = 16'(cal_nominal);
    regs_cal_branch_ptr         = bank_ptr;
    for (int copy = 0; copy < 2; copy++) begin
      if (bank_copy[copy] != bank_driven[copy]) begin
        regs_cal_branch_bank[copy] = full_bank(bank_copy[copy]);
        bank_driven[copy]          = bank_copy[copy];
      end
    end
    regs_ready = cal_enable && !bank_closed && !upd_pending && !hold_ready && !drive_reset;
    regs_cal_update_ready = regs_ready;

    @(negedge clk);
    check_cycle();
    ->cycle_checked;

    // Inputs that the unit samples at the next edge
    next_reset     = !rst_n;
    next_beat      = fb_axis_tvalid === 1'b1 && ready_expected;
    next_yi        = int'($signed(fb_axis_tdata[15:0]));
    next_yq        = int'($signed(fb_axis_tdata[31:16]));
    next_enable    = regs_cal_config.enable;
    next_delay     = int'(regs_cal_config.delay);
    next_handshake = cal_regs_update_valid === 1'b1 && regs_cal_update_ready;
    next_active    = bank_copy[bank_ptr];
  end

  // --------------------------------------------------------------------------
  // Checks of one cycle, after edge edge_now
  // --------------------------------------------------------------------------
  bit           cur_reset;
  bit           cur_beat;
  int           cur_yi;
  int           cur_yq;
  bit           cur_enable;
  int           cur_delay;
  bit           cur_handshake;
  bank_fields_t cur_active;
  bit           enable_before_edge;
  int           delay_before_edge;
  bit           started;

  function automatic void check_cycle();
    ref_word_t word;
    bit        overrun_expected;
    bit        abandon;
    sums_t     dut_sums;

    // What the unit sampled at this edge was driven in the cycle before
    cur_reset     = next_reset;
    cur_beat      = next_beat;
    cur_yi        = next_yi;
    cur_yq        = next_yq;
    cur_enable    = next_enable;
    cur_delay     = next_delay;
    cur_handshake = next_handshake;
    cur_active    = next_active;

    word = stream_ref[slot(edge_now)];
    void'(sums_model.at_edge(edge_now, cur_reset, word, cur_beat, cur_yi, cur_yq, cur_enable,
                              cur_delay));

    // Feedback ready is low in reset and rises at the first edge after it
    ready_expected = rst_n === 1'b1 && !cur_reset;

    if (!rst_n) started = 1'b1;
    if (!started) return;

    expect_true(fb_axis_tready === ready_expected,
                $sformatf("fb_axis_tready %b with rst_n %b, reset sampled at this edge %b",
                          fb_axis_tready, rst_n, cur_reset));

    if (cur_reset || !rst_n) begin
      expect_true(cal_regs_sums === '0, "sums not zero in reset");
      expect_true(cal_regs_event === '0, "events not zero in reset");
      expect_true(cal_regs_result === '0, "results not zero in reset");
      expect_true(cal_regs_update_valid === 1'b0, "update offered in reset");
      solve_open         = 1'b0;
      expected_accepted  = 0;
      expected_refused   = 0;
      enable_before_edge = 1'b0;
      delay_before_edge  = 0;
      prev_valid         = 1'b0;
      prev_result        = '0;
      return;
    end

    // Calibration state loads from the active bank after a disabled edge
    if (!enable_before_edge) begin
      state       = state_from_bank(cur_active);
    end

    // Block sums, by segment, every cycle
    dut_sums[SumR11]   = longint'(cal_regs_sums.r11);
    dut_sums[SumR22]   = longint'(cal_regs_sums.r22);
    dut_sums[SumR12Re] = longint'(cal_regs_sums.r12_re);
    dut_sums[SumR12Im] = longint'(cal_regs_sums.r12_im);
    dut_sums[SumP1Re]  = longint'(cal_regs_sums.p1_re);
    dut_sums[SumP1Im]  = longint'(cal_regs_sums.p1_im);
    dut_sums[SumP2Re]  = longint'(cal_regs_sums.p2_re);
    dut_sums[SumP2Im]  = longint'(cal_regs_sums.p2_im);
    dut_sums[SumEyy]   = longint'(cal_regs_sums.eyy);
    for (int index = 0; index < NumSums; index++) begin
      checks++;
      if ($isunknown(cal_regs_sums) ||
          (dut_sums[index] & SumMask) != (sums_model.visible[index] & SumMask)) begin
        fail($sformatf("sum %s: unit 0x%012h, model 0x%012h", sum_name(index),
                       dut_sums[index] & SumMask, sums_model.visible[index] & SumMask));
      end
    end

    // Abandon of a solve in progress
    abandon = !cur_enable || (cur_delay != delay_before_edge);
    if (solve_open && abandon) begin
      solve_open = 1'b0;
      abandoned++;
    end

    // A block ended at this edge
    overrun_expected = 1'b0;
    while (sums_model.ended.size() != 0) begin
      block_t ended;
      ended = sums_model.ended.pop_front();
      expect_true(ended.f == edge_now, "block end bookkeeping");
      last_end_edge = ended.f;
      if (!ended.solved) begin
        unsolved++;
      end else if (solve_open || prev_valid) begin
        overrun_expected = 1'b1;
        overruns++;
      end else if (cur_enable) begin
        solve_open = 1'b1;
        solve_end  = edge_now;
        solve_sums = ended.sums;
      end
    end
    expect_true(cal_regs_event.overrun === overrun_expected,
                $sformatf("overrun pulse %b, expected %b", cal_regs_event.overrun,
                          overrun_expected));

    check_outcome();
    check_update();

    enable_before_edge = cur_enable;
    delay_before_edge  = cur_delay;
    prev_result        = cal_regs_result;
  endfunction

  // Outcome pulses and result fields
  function automatic void check_outcome();
    bit              accepted;
    bit              refused;
    hds_cal_solution solution;
    hds_cal_exact    exact;
    int              reason;
    int              model_reason;
    real             scale;
    real             ratio_unit;
    real             ratio_model;
    int              angle;

    accepted = cal_regs_event.accepted === 1'b1;
    refused  = cal_regs_event.refused === 1'b1;
    expect_true(!$isunknown(cal_regs_event), "unknown event bits");
    expect_true(!(accepted && refused), "accepted and refused together");

    if (!accepted && !refused) begin
      checks++;
      if (cal_regs_result !== prev_result) fail("result fields changed without an outcome");
      if (solve_open && edge_now - solve_end > longint'(SolveLimit)) begin
        fail($sformatf("no outcome %0d edges after the block end", edge_now - solve_end));
        solve_open = 1'b0;
      end
      return;
    end

    outcomes++;
    if (!solve_open) begin
      fail("outcome pulse without a solve in progress");
      return;
    end
    solve_open = 1'b0;
    if (edge_now - solve_end > solve_cycles_max) solve_cycles_max = edge_now - solve_end;
    expect_true(edge_now - solve_end <= longint'(SolveLimit),
                $sformatf("solve took %0d edges", edge_now - solve_end));

    solution = new();
    solution.compute(solve_sums, cal_quality);
    exact = new();
    exact.solve_block(solve_sums, cal_quality, cal_nominal);
    last_exact   = exact;
    model_reason = exact.reason;
    reason = accepted ? 0 : int'(cal_regs_result.reason);
    if (verbose) begin
      $display("[edge %0d] solver model: %s", edge_now, exact.describe());
      $display("[edge %0d] outcome %0d after %0d edges: reason %0d (model %0d), quality %0d (model %0d), det %f of r11 r22, shift %0d, mags %0d %0d, angles %0d %0d",
               edge_now, outcomes, edge_now - solve_end, reason, solution.reason,
               cal_regs_result.quality, solution.quality_code,
               solution.conditioning == 0.0 ? 0.0 : 1.0 / solution.conditioning, solution.shift,
               cal_regs_result.gain1_mag, cal_regs_result.gain2_mag, cal_regs_result.gain1_angle,
               cal_regs_result.gain2_angle);
    end
    if (accepted) accepted_count++;
    else refused_count++;
    reason_count[reason]++;
    expect_true(edge_now - solve_end == longint'(outcome_delay(reason)),
                $sformatf("outcome (reason %0d) %0d edges after the block end, specified %0d",
                          reason, edge_now - solve_end, outcome_delay(reason)));

    // Counters follow the solver model's outcome, then resume from the unit's
    // values so that one wrong outcome is reported once
    if (model_reason == 0) expected_accepted = (expected_accepted + 1) & 32'hFFFF;
    else expected_refused = (expected_refused + 1) & 32'hFFFF;
    expect_true(int'(cal_regs_result.accepted) == expected_accepted,
                $sformatf("accepted counter %0d, expected %0d", cal_regs_result.accepted,
                          expected_accepted));
    expect_true(int'(cal_regs_result.refused) == expected_refused,
                $sformatf("refused counter %0d, expected %0d", cal_regs_result.refused,
                          expected_refused));
    expected_accepted = int'(cal_regs_result.accepted);
    expected_refused  = int'(cal_regs_result.refused);

    // Bit-exact solver results
    expect_true(exact.range_errors == 0,
                $sformatf("solver model: %0d values outside their specified range, first: %s",
                          exact.range_errors, exact.range_note));
    expect_true(reason == model_reason,
                $sformatf("outcome reason %0d, solver model %0d: %s", reason, model_reason,
                          exact.describe()));
    if (model_reason <= 1) begin
      expect_true(int'(cal_regs_result.quality) == exact.quality &&
                  int'(cal_regs_result.gain1_mag) == exact.mag1 &&
                  int'(cal_regs_result.gain2_mag) == exact.mag2 &&
                  int'(cal_regs_result.gain1_angle) == exact.angle1 &&
                  int'(cal_regs_result.gain2_angle) == exact.angle2,
                  $sformatf("quality %0d, magnitudes %0d %0d, angles %0d %0d; solver model %s",
                            cal_regs_result.quality, cal_regs_result.gain1_mag,
                            cal_regs_result.gain2_mag, cal_regs_result.gain1_angle,
                            cal_regs_result.gain2_angle, exact.describe()));
    end
    if (model_reason == 0) begin
      expect_true(exact.target1 == update_target(cal_nominal, exact.mag1, exact.mag2) &&
                  exact.target2 == update_target(cal_nominal, exact.mag2, exact.mag1),
                  "solver model targets differ from the update rule's");
    end
    if (refused) begin
      expect_true(cal_regs_result.reason != RefuseNone, "refusal with reason none");
    end else begin
      expect_true(cal_regs_result.reason == prev_result.reason, "reason changed on acceptance");
    end

    if (solution.reason == 3 || solution.reason == 2) begin
      expect_true(reason == solution.reason,
                  $sformatf("outcome reason %0d, model %0d (shift %0d)", reason, solution.reason,
                            solution.shift));
    end else if (solution.exact_quality) begin
      expect_true(reason == solution.reason,
                  $sformatf("outcome reason %0d, model %0d (Q %f, Qmin %0d)", reason,
                            solution.reason, solution.quality, cal_quality));
    end else begin
      expect_true(reason == 0 || reason == 1,
                  $sformatf("outcome reason %0d near the quality threshold", reason));
    end

    // Fields kept by a singular or energy refusal
    if (refused && (reason == 2 || reason == 3)) begin
      expect_true(cal_regs_result.quality == prev_result.quality &&
                  cal_regs_result.gain1_mag == prev_result.gain1_mag &&
                  cal_regs_result.gain2_mag == prev_result.gain2_mag &&
                  cal_regs_result.gain1_angle == prev_result.gain1_angle &&
                  cal_regs_result.gain2_angle == prev_result.gain2_angle,
                  "singular or energy refusal changed the solved fields");
      last_outcome = cal_regs_result;
      return;
    end
    if (solution.reason == 2 || solution.reason == 3) return;

    // Quality: refused exactly when the reported quality is below the minimum
    if (int'(cal_regs_result.quality) < cal_quality) begin
      expect_true(refused, $sformatf("quality %0d below minimum %0d accepted",
                                     cal_regs_result.quality, cal_quality));
    end else if (solution.fit > 0.0) begin
      expect_true(accepted, $sformatf("quality %0d not below minimum %0d refused",
                                      cal_regs_result.quality, cal_quality));
    end
    if (refused) begin
      expect_true(cal_regs_result.reason == RefuseQuality, "quality refusal with another reason");
    end

    // The accuracy bounds hold for a good fit only
    if (solution.bounded()) begin
      expect_true(int'(cal_regs_result.quality) - solution.quality_code <= 4 &&
                  solution.quality_code - int'(cal_regs_result.quality) <= 4,
                  $sformatf("quality %0d, model %0d", cal_regs_result.quality,
                            solution.quality_code));

      // Magnitude ratio and angles
      // The weaker gain over the stronger, so that a zero gain has a ratio
      scale = solution.error_scale();
      if (cabs(solution.gain1) >= cabs(solution.gain2) && cal_regs_result.gain1_mag != 0) begin
        ratio_unit  = real'(cal_regs_result.gain2_mag) / real'(cal_regs_result.gain1_mag);
        ratio_model = cabs(solution.gain2) / cabs(solution.gain1);
      end else if (cabs(solution.gain2) > cabs(solution.gain1) &&
                   cal_regs_result.gain2_mag != 0) begin
        ratio_unit  = real'(cal_regs_result.gain1_mag) / real'(cal_regs_result.gain2_mag);
        ratio_model = cabs(solution.gain1) / cabs(solution.gain2);
      end else begin
        ratio_unit  = -1.0;
        ratio_model = 0.0;
        fail($sformatf("stronger gain reported with magnitude 0 (magnitudes %0d %0d)",
                       cal_regs_result.gain1_mag, cal_regs_result.gain2_mag));
      end
      if (ratio_unit >= 0.0) begin
        expect_true(solution.ratio_within(ratio_unit, ratio_model),
                    $sformatf("magnitude ratio %f, model %f", ratio_unit, ratio_model));
      end
      expect_true(cal_regs_result.gain1_mag[15] || cal_regs_result.gain2_mag[15],
                  "neither magnitude in 0x8000 to 0xFFFF");

      // A gain that is exactly zero has no angle
      if (cabs(solution.gain1) > 0.0) begin
        angle = int'($floor(wrap_turns(carg(solution.gain1)) * 65536.0 + 0.5)) & 32'hFFFF;
        expect_true(angle_distance(int'(cal_regs_result.gain1_angle), angle) <= 2.0 * scale,
                    $sformatf("angle of G1 %0d, model %0d", cal_regs_result.gain1_angle, angle));
      end
      if (cabs(solution.gain2) > 0.0) begin
        angle = int'($floor(wrap_turns(carg(solution.gain2)) * 65536.0 + 0.5)) & 32'hFFFF;
        expect_true(angle_distance(int'(cal_regs_result.gain2_angle), angle) <= 2.0 * scale,
                    $sformatf("angle of G2 %0d, model %0d", cal_regs_result.gain2_angle, angle));
      end
    end

    // Accepted: the state steps on the solver model's results, or on the
    // reported ones when the model refused the block
    if (accepted && model_reason == 0) begin
      state = state_step(state, exact.mag1, exact.mag2, exact.angle1, exact.angle2, cal_nominal,
                         cal_step);
    end else if (accepted) begin
      state = state_step(state, int'(cal_regs_result.gain1_mag), int'(cal_regs_result.gain2_mag),
                         int'(cal_regs_result.gain1_angle), int'(cal_regs_result.gain2_angle),
                         cal_nominal, cal_step);
    end
    if (accepted) begin
      last_update  = state_round(state);
      last_offered = fields_of(cal_regs_update);
      expect_true(cal_regs_update_valid === 1'b1, "accepted block without an update offer");
      expect_true(fields_of(cal_regs_update) == last_update,
                  $sformatf("update %h, model %h", fields_of(cal_regs_update), last_update));
    end
    last_outcome = cal_regs_result;
  endfunction

  function automatic int angle_distance(int a, int b);
    int difference;
    difference = (a - b) & 32'hFFFF;
    if (difference >= 32768) difference = 65536 - difference;
    return difference;
  endfunction

  // Offer, hold and withdrawal of the update
  function automatic void check_update();
    bit valid;
    valid = cal_regs_update_valid === 1'b1;
    expect_true(!$isunknown(cal_regs_update_valid), "unknown update valid");
    if (!cur_enable) expect_true(!valid, "update offered while calibration is disabled");
    if (valid && !prev_valid) begin
      expect_true(cal_regs_event.accepted === 1'b1, "update offered without an accepted outcome");
    end
    if (valid && prev_valid && !cur_handshake) begin
      expect_true(cal_regs_update == prev_update, "offered update changed before it was taken");
    end
    if (cur_handshake && !(cal_regs_event.accepted === 1'b1)) begin
      expect_true(!valid, "update still offered after the handshake");
    end
    if (valid) begin
      expect_true(cal_regs_update.a1 != 0 && cal_regs_update.a2 != 0, "update with zero amplitude");
    end
    prev_valid  = valid;
    prev_update = cal_regs_update;
  endfunction

  // --------------------------------------------------------------------------
  // Common test tasks
  // --------------------------------------------------------------------------
  task automatic wait_edges(longint count);
    for (longint index = 0; index < count; index++) @(posedge clk);
  endtask

  task automatic reset_unit(int cycles);
    @(posedge clk);
    #2;
    drive_reset = 1'b1;
    rst_n       = 1'b0;
    repeat (cycles) @(posedge clk);
    #2;
    drive_reset = 1'b0;
  endtask

  // Change settings right after the next edge, so that the unit sees them at
  // the edge after it
  task automatic at_next_edge();
    @(posedge clk);
    #2;
  endtask

  task automatic wait_outcomes(longint count, longint limit_edges);
    longint target;
    longint deadline;
    target   = outcomes + count;
    deadline = edge_now + limit_edges;
    while (outcomes < target && edge_now < deadline) @(cycle_checked);
    if (outcomes < target) fail($sformatf("waited %0d edges for %0d outcomes, saw %0d",
                                          limit_edges, count, count - (target - outcomes)));
    @(cycle_checked);
  endtask

  task automatic wait_block_ends(longint count, longint limit_edges);
    longint target;
    longint deadline;
    target   = sums_model.blocks_completed + count;
    deadline = edge_now + limit_edges;
    while (sums_model.blocks_completed < target && edge_now < deadline) @(cycle_checked);
    if (sums_model.blocks_completed < target) fail("blocks did not complete in time");
  endtask

  function automatic void defaults();
    cal_enable    = 1'b0;
    cal_delay     = 1;
    cal_step      = 1;
    cal_quality   = 32'hFD71;
    cal_nominal   = 32'h4000;
    plant_latency = 1;
    gap_rate      = 0.0;
    idle_rate     = 0.0;
    ref_mode      = RefPhases;
    fb_mode       = FbPlant;
    hold_ready    = 1'b0;
    phase_amplitude = 8000.0;
    plant.set_mismatch(0.6, 7.0);
    plant.set_path(1.1, 0.3);
    plant.snr_db  = 50.0;
    plant.noise_on = 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  `include "hds_cal_unit_tests.svh"

  initial begin
    longint unsigned seed;

    if (!$value$plusargs("HDS_TEST=%s", test_name)) test_name = "sums";
    // random_init_<test> runs <test> from the random initial state that the
    // runner gives the unit, after a reset of one edge
    random_start = test_name.len() > 12 && test_name.substr(0, 11) == "random_init_";
    base_name    = random_start ? test_name.substr(12, test_name.len() - 1) : test_name;
    verbose = $test$plusargs("HDS_VERBOSE");
    seed = {$urandom(), $urandom()};
    stimulus_rng = new(seed);
    plant        = new(seed ^ 64'h5A5A_0F0F_1234_8765);
    sums_model   = new();
    defaults();
    drive_reset  = 1'b1;
    $display("hds_cal_tb: test %s", test_name);

    repeat (random_start ? 1 : 4) @(posedge clk);
    #2;
    drive_reset = 1'b0;

    run_test(base_name);

    wait_edges(4);
    if (checks == 0) fail("nothing was checked");
    $display("hds_cal_tb: %0d checks, %0d errors, %0d outcomes (%0d accepted, %0d refused), %0d overruns, %0d abandoned, longest solve %0d edges, %0d pairs",
             checks, errors, outcomes, accepted_count, refused_count, overruns, abandoned,
             solve_cycles_max, sums_model.pairs_taken);
    if (errors == 0 && hds_sva_pkg::failures == 0) $display("HDS_RESULT PASS");
    else $display("HDS_RESULT FAIL");
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    if (edge_now > WatchdogEdges) begin
      $display("HDS_RESULT FAIL");
      $fatal(1, "hds_cal_tb: watchdog at edge %0d", edge_now);
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
