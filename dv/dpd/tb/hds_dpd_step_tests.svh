// ============================================================================
// hds_dpd_step_tests.svh : pass steps at the saturation of int()
// ============================================================================

// ----------------------------------------------------------------------------
// Steps of every bin of every pass, before int(), by exponent and sign
// ----------------------------------------------------------------------------
class hds_dpd_step_log extends hds_dpd_model_observer;
  localparam int     EdgeExp  = 26;  // first exponent that saturates
  localparam int     MantTop  = 17;
  localparam longint EdgeSize = longint'(1) << EdgeExp;

  int unsigned passes;
  int unsigned by_exp[int];   // non-zero steps by X
  int unsigned at_edge[2];    // X = 26 that only the saturation clamps, by sign
  int unsigned past_edge;     // other steps at X = 26
  int unsigned below[2];      // X = 25, by sign
  int unsigned above[2];      // X of 27 or more, by sign

  virtual function void passed(chandle model, longint unsigned edge_index, int step_exp,
                               int limit, int table1[Entries], int table2[Entries],
                               int clamped);
    int          c_sign;
    int          c_mant;
    int          c_exp;
    int          d_sign;
    int          d_mant;
    int          d_exp;
    int unsigned edge_start = at_edge[0] + at_edge[1];
    passes++;
    for (int b = 0; b < Entries; b++) begin
      hds_dpd_model_pass_steps(model, b, c_sign, c_mant, c_exp, d_sign, d_mant, d_exp);
      count(c_sign, c_mant, c_exp, longint'(table1[b]) + longint'(table2[b]), limit);
      count(d_sign, d_mant, d_exp, longint'(table1[b]) - longint'(table2[b]), limit);
    end
    hds_log::info($sformatf("steps: pass at edge %0d, m %0d, %0d bins clamped, %0d at the edge",
                            edge_index, step_exp, clamped, at_edge[0] + at_edge[1] - edge_start));
  endfunction

  // An edge step exceeds 2^26 by at most 512 L_c, and that excess alone would
  // leave c2' (or d2') within the limit, so only the saturation clamps it
  function void count(int sign, int mant, int exponent, longint value, int limit);
    longint bound = 512 * longint'(limit);
    longint excess;
    longint moved;
    if (mant == 0) return;
    if (by_exp.exists(exponent)) by_exp[exponent]++;
    else by_exp[exponent] = 1;
    if (exponent == EdgeExp - 1) begin
      below[sign != 0]++;
    end else if (exponent > EdgeExp) begin
      above[sign != 0]++;
    end else if (exponent == EdgeExp) begin
      excess = (longint'(mant) << (EdgeExp - MantTop)) - EdgeSize;
      moved  = sign != 0 ? value + excess : value - excess;
      if (excess <= bound && moved >= -bound && moved <= bound) at_edge[sign != 0]++;
      else past_edge++;
    end
  endfunction

  // At least the given number of steps, of both signs
  function bit both_signs(int unsigned counts[2], int unsigned minimum);
    return counts[0] + counts[1] >= minimum && counts[0] > 0 && counts[1] > 0;
  endfunction

  function string summary();
    string text = "";
    foreach (by_exp[exponent]) begin
      text = {text, $sformatf(" %0d (x%0d)", exponent, by_exp[exponent])};
    end
    return $sformatf({"steps: %0d passes; X reached:%s; X = 26 at the edge %0d positive and %0d ",
                      "negative, %0d others; X = 25 %0d positive and %0d negative; X of 27 ",
                      "or more %0d positive and %0d negative"},
                     passes, text, at_edge[0], at_edge[1], past_edge, below[0], below[1],
                     above[0], above[1]);
  endfunction
endclass

// ----------------------------------------------------------------------------
// step_edge: h measured at a receiver gain of 1/64 meets feedback at 8, so the
// errors lie at the limits of sat_20 and, at m = 0, the steps of most bins
// come out near 2^26. A block at 1/64 follows each one. From one such pass to
// the next, m takes 0, 1 and 2 in turn, so that other bins fall at X = 26.
// ----------------------------------------------------------------------------
class hds_dpd_step_edge_test extends hds_dpd_gain_test;
  localparam real         LowGain   = 1.0 / 64.0;
  localparam real         HighGain  = 8.0;
  localparam int unsigned KappaExp  = 7;  // least damping of the bins with little energy
  localparam int unsigned EdgeMin   = 16;
  localparam int unsigned SideMin   = 8;
  localparam int unsigned RoundsMin = 3;  // m of 0, 1 and 2
  localparam int unsigned RoundsMax = 12;

  hds_dpd_step_log steps;

  function new();
    super.new("step_edge");
  endfunction

  // At most 2 * RoundsMax + 1 blocks of about 11,700 cycles each
  virtual function int unsigned watchdog_cycles();
    return 400_000;
  endfunction

  function bit targets_met();
    return steps.both_signs(steps.at_edge, EdgeMin) && steps.both_signs(steps.below, SideMin) &&
           steps.both_signs(steps.above, SideMin);
  endfunction

  virtual task run();
    hds_dpd_random_source source = new(0);
    int unsigned          rounds = 0;
    start();
    env.set_ctrl(1'b1);
    steps = new();
    env.regs.observers.push_back(steps);

    // A QMIN of zero, because the saturated beats at the high gain keep the
    // quality low
    setup(source, 50.0, 16'h0000, 0, 15'h7FFF);
    scaler.scale = LowGain;
    env.start_adaptation();
    block(HighGain);
    do begin
      env.set_block(12, rounds % 3, KappaExp);
      block(LowGain);
      rounds++;
      env.set_block(12, 0, KappaExp);
      block(HighGain);
    end while ((rounds < RoundsMin || !targets_met()) && rounds < RoundsMax);
    finish_blocks();
    note(steps.summary());

    check(gains.refused == 0, $sformatf("%0d blocks refused with a QMIN of zero", gains.refused));
    check(steps.both_signs(steps.at_edge, EdgeMin),
          $sformatf({"steps at X = 26 that only the saturation clamps: %0d positive, %0d ",
                     "negative, %0d of both signs expected"}, steps.at_edge[0],
                    steps.at_edge[1], EdgeMin));
    check(steps.both_signs(steps.below, SideMin),
          $sformatf("steps at X = 25: %0d positive, %0d negative, %0d of both signs expected",
                    steps.below[0], steps.below[1], SideMin));
    check(steps.both_signs(steps.above, SideMin),
          $sformatf({"steps at X of 27 or more: %0d positive, %0d negative, %0d of both ",
                     "signs expected"}, steps.above[0], steps.above[1], SideMin));
  endtask
endclass
