// ============================================================================
// hds_cal_unit_tests.svh : directed tests of the calibration unit bench
// ============================================================================

// ----------------------------------------------------------------------------
// Common tasks
// ----------------------------------------------------------------------------
task automatic enable_cal(int delay, int latency);
  at_next_edge();
  cal_delay     = delay;
  plant_latency = latency;
  cal_enable    = 1'b1;
endtask

task automatic disable_cal();
  at_next_edge();
  cal_enable = 1'b0;
endtask

// Software load of the active branch copy while calibration is disabled
task automatic load_active(bank_fields_t fields);
  at_next_edge();
  bank_copy[0] = fields;
  bank_copy[1] = fields;
endtask

function automatic int wrap16(int value);
  value = value & 32'hFFFF;
  return value >= 32768 ? value - 65536 : value;
endfunction

function automatic int abs_int(int value);
  return value < 0 ? -value : value;
endfunction

// Edge at which the latest restart happened (block start)
function automatic longint block_start();
  return sums_model.block_start;
endfunction

function automatic void expect_reasons(longint energy, longint singular, longint quality,
                                       longint accepted);
  expect_true(reason_count[3] >= energy && reason_count[2] >= singular &&
              reason_count[1] >= quality && reason_count[0] >= accepted,
              $sformatf("outcomes: energy %0d/%0d, singular %0d/%0d, quality %0d/%0d, accepted %0d/%0d",
                        reason_count[3], energy, reason_count[2], singular, reason_count[1],
                        quality, reason_count[0], accepted));
endfunction

// ----------------------------------------------------------------------------
// Block sums with full-amplitude references, gaps and idle slots
// ----------------------------------------------------------------------------
// A mode change is made with calibration disabled, so that every block holds
// pairs of one kind
task automatic change_modes(ref_mode_e references, fb_mode_e feedback, real gaps, real idles);
  disable_cal();
  ref_mode  = references;
  fb_mode   = feedback;
  gap_rate  = gaps;
  idle_rate = idles;
  wait_edges(3);
endtask

task automatic test_sums();
  plant.set_path(0.95, 0.61);
  change_modes(RefFull, FbPlant, 0.1, 0.05);
  enable_cal(37, 37);
  wait_outcomes(2, 14000);

  // Largest sums: every reference and feedback component at its negative end
  change_modes(RefCorner, FbCorner, 0.0, 0.0);
  enable_cal(37, 37);
  wait_outcomes(1, 7000);
  expect_true(sums_model.last_sums[SumR11] == (64'sd1 <<< 39) &&
              sums_model.last_sums[SumEyy] == (64'sd1 <<< 43) &&
              sums_model.last_sums[SumP2Re] == (64'sd1 <<< 41),
              "corner block did not reach the bounds of the sums");

  change_modes(RefFull, FbRandom, 0.02, 0.0);
  enable_cal(200, 200);
  wait_outcomes(1, 7000);

  change_modes(RefPhases, FbPlant, 0.0, 0.0);
  enable_cal(200, 200);
  wait_outcomes(2, 12000);
  expect_reasons(0, 1, 1, 4);
endtask

// ----------------------------------------------------------------------------
// Every refusal reason and its counter
// ----------------------------------------------------------------------------
task automatic test_refuse();
  change_modes(RefPhases, FbZero, 0.0, 0.0);
  enable_cal(3, 3);
  wait_outcomes(1, 6000);
  expect_true(reason_count[3] == 1, "silent feedback not refused for energy");

  change_modes(RefZeroOne, FbPlant, 0.0, 0.0);
  enable_cal(3, 3);
  wait_outcomes(1, 6000);
  expect_true(reason_count[3] == 2, "silent branch 1 not refused for energy");

  constant_turns = 0.17;
  change_modes(RefConstant, FbPlant, 0.0, 0.0);
  enable_cal(3, 3);
  wait_outcomes(1, 6000);
  expect_true(reason_count[2] == 1, "constant envelope not refused as singular");

  change_modes(RefPhases, FbRandom, 0.0, 0.0);
  enable_cal(3, 3);
  wait_outcomes(1, 6000);
  expect_true(reason_count[1] == 1, "random feedback not refused for quality");

  change_modes(RefPhases, FbPlant, 0.0, 0.0);
  enable_cal(3, 3);
  wait_outcomes(2, 10000);
  expect_reasons(2, 1, 1, 2);
  expect_true(outcomes == 6, $sformatf("%0d outcomes instead of 6", outcomes));
endtask

// ----------------------------------------------------------------------------
// Quality threshold on one repeated block, and the singularity threshold
// ----------------------------------------------------------------------------
task automatic test_thresholds();
  int     quality;
  longint seen;
  real    ratios[4] = '{0.5, 0.9, 1.15, 2.0};

  // Identical blocks report identical quality, so the threshold is exact
  plant.snr_db = 38.0;
  make_period();
  change_modes(RefPeriodic, FbPlant, 0.0, 0.0);
  cal_quality = 0;
  enable_cal(2, 2);
  wait_outcomes(1, 6000);
  quality = int'(last_outcome.quality);
  expect_true(quality > 1000 && quality < 65535, $sformatf("quality %0d of the repeated block",
                                                           quality));
  for (int offset = -1; offset <= 2; offset++) begin
    disable_cal();
    cal_quality = quality + offset;
    wait_edges(3);
    seen = reason_count[1];
    enable_cal(2, 2);
    wait_outcomes(1, 6000);
    expect_true((reason_count[1] > seen) == (offset > 0),
                $sformatf("quality %0d with minimum %0d: refused %0d", quality, cal_quality,
                          reason_count[1] - seen));
  end

  // Determinant near 2^-12 r11 r22; the model decides each block exactly
  cal_quality    = 32'hFD71;
  constant_turns = 0.31;
  foreach (ratios[index]) begin
    near_angle = $asin($sqrt(ratios[index] / 4096.0));
    change_modes(RefNearSingular, FbPlant, 0.0, 0.0);
    enable_cal(2, 2);
    wait_outcomes(1, 6000);
  end
  expect_true(reason_count[2] >= 1 && reason_count[2] <= 3,
              $sformatf("%0d of 4 near-singular blocks refused as singular", reason_count[2]));

  // Silent branch 2 and references of a few LSB
  change_modes(RefZeroTwo, FbPlant, 0.0, 0.0);
  enable_cal(2, 2);
  wait_outcomes(1, 6000);
  expect_true(reason_count[3] == 1, "silent branch 2 not refused for energy");
  plant.snr_db = 80.0;
  change_modes(RefSmall, FbPlant, 0.0, 0.0);
  enable_cal(2, 2);
  wait_outcomes(1, 6000);
endtask

// ----------------------------------------------------------------------------
// Damped update settling on fixed targets
// ----------------------------------------------------------------------------
task automatic test_update_settle(int step, int start_lsb);
  int           target_a1;
  int           target_a2;
  int           target_o1;
  int           target_o2;
  int           difference;
  int           limit_blocks;
  int           settled;
  longint       target1;
  longint       target2;
  bank_fields_t written;

  plant.noise_on = 1'b0;
  plant.set_mismatch(-0.7, -6.0);
  plant.set_path(1.05, -0.41);
  make_period();
  ref_mode = RefPeriodic;

  // One block with k = 0 reports the fixed targets
  cal_step = 0;
  enable_cal(2, 2);
  wait_outcomes(1, 6000);
  expect_true(cal_regs_event.accepted === 1'b1 || last_outcome.accepted != 0,
              "first fixed block not accepted");
  target1 = update_target(cal_nominal, int'(last_outcome.gain1_mag), int'(last_outcome.gain2_mag));
  target2 = update_target(cal_nominal, int'(last_outcome.gain2_mag), int'(last_outcome.gain1_mag));
  target_a1  = int'((target1 + 128) >>> 8);
  target_a2  = int'((target2 + 128) >>> 8);
  difference = wrap16(int'(last_outcome.gain2_angle) - int'(last_outcome.gain1_angle));
  target_o1  = difference / 2;
  target_o2  = target_o1 - difference;

  // Start a few bank LSB away, below the 2^k LSB at which a truncated step stalls
  disable_cal();
  wait_edges(400);
  load_active(bank_fields(target_a1 + start_lsb, target_a2 - start_lsb,
                          target_o1 - start_lsb, target_o2 + start_lsb));
  wait_edges(4);
  cal_step = step;
  enable_cal(2, 2);

  limit_blocks = int'($ceil(real'(1 << step) * $ln(real'(start_lsb) * 2.0))) + 12;
  settled = 0;
  for (int block = 0; block < limit_blocks && settled < 3; block++) begin
    wait_outcomes(1, 6000);
    written = last_update;
    if (abs_int(int'(written.a1) - target_a1) <= 1 && abs_int(int'(written.a2) - target_a2) <= 1 &&
        abs_int(wrap16(int'(written.offset1) - target_o1)) <= 1 &&
        abs_int(wrap16(int'(written.offset2) - target_o2)) <= 1) begin
      settled++;
    end else begin
      settled = 0;
    end
  end
  expect_true(settled >= 3,
              $sformatf("k = %0d: update %h not within one LSB of %h %h %h %h after %0d blocks",
                        step, written, 16'(target_a1), 16'(target_a2), 16'(target_o1),
                        16'(target_o2), limit_blocks));
  $display("hds_cal_tb: k = %0d settled to %h, targets %h %h %h %h", step, written,
           16'(target_a1), 16'(target_a2), 16'(target_o1), 16'(target_o2));
endtask

// ----------------------------------------------------------------------------
// Offsets that start at half a turn each move as a pair
// ----------------------------------------------------------------------------
task automatic test_offset_half_turn();
  int previous_error;
  int error;
  int target;
  int first_error;

  plant.set_mismatch(0.0, 7.2);
  plant.set_path(0.9, 0.27);
  load_active(bank_fields(32'h4000, 32'h4000, 32'h8000, 32'h8000));
  wait_edges(4);
  cal_step = 1;
  enable_cal(5, 5);

  first_error    = 0;
  previous_error = 0;
  for (int block = 0; block < 4; block++) begin
    wait_outcomes(1, 6000);
    if (int'(last_outcome.accepted) != block + 1) begin
      fail($sformatf("block %0d not accepted", block));
      continue;
    end
    target = wrap16(int'(last_outcome.gain2_angle) - int'(last_outcome.gain1_angle));
    if (block == 0) first_error = abs_int(target);
    error = abs_int(wrap16(int'(last_update.offset1) - int'(last_update.offset2) - target));
    $display("hds_cal_tb: block %0d offsets %h %h, difference error %0d LSB", block,
             last_update.offset1, last_update.offset2, error);
    expect_true(error <= first_error / 2 + 2,
                $sformatf("offset difference error %0d LSB after block %0d (started at %0d)",
                          error, block, first_error));
    if (block > 0) begin
      expect_true(error <= previous_error,
                  $sformatf("offset difference error grew from %0d to %0d", previous_error, error));
    end
    expect_true(abs_int(wrap16(int'(last_update.offset1) + int'(last_update.offset2))) <= 1,
                "common phase of the offsets moved");
    previous_error = error;
  end
  expect_true(first_error > 1000, "plant phase difference not seen");
endtask

// ----------------------------------------------------------------------------
// Both ends of the delay range, and one sample off
// ----------------------------------------------------------------------------
task automatic test_delay_ends();
  gap_rate = 0.03;
  enable_cal(0, 0);
  wait_outcomes(2, 12000);
  expect_reasons(0, 0, 0, 2);

  at_next_edge();
  cal_delay     = 255;
  plant_latency = 255;
  wait_outcomes(2, 12000);
  expect_reasons(0, 0, 0, 4);

  at_next_edge();
  cal_delay = 254;
  wait_outcomes(1, 7000);
  expect_reasons(0, 0, 1, 4);

  at_next_edge();
  cal_delay     = 1;
  plant_latency = 0;
  wait_outcomes(1, 7000);
  expect_reasons(0, 0, 2, 4);
  expect_true(accepted_count == 4, "off-by-one delay accepted");
endtask

// ----------------------------------------------------------------------------
// Delay 255 from the first cycle after a reset in mid-traffic
// ----------------------------------------------------------------------------
task automatic test_fill_d255();
  enable_cal(255, 255);
  wait_edges(3000);
  reset_unit(2);
  // Settings are unchanged across the reset, so the unit sees calibration
  // enabled with d = 255 at the first edge after it
  wait_outcomes(2, 12000);
  expect_reasons(0, 0, 0, 2);
  expect_true(sums_model.blocks_completed == 2, "blocks after reset");
  expect_true(sums_model.early_beats >= 250,
              $sformatf("only %0d beats arrived before the delay line was filled",
                        sums_model.early_beats));
endtask

// ----------------------------------------------------------------------------
// A re-enabled block holds only pairs taken after the enable
// ----------------------------------------------------------------------------
task automatic test_enable_clears();
  longint restart_edge;
  longint end_edge;

  enable_cal(9, 9);
  wait_edges(4000);
  disable_cal();
  wait_edges(50);
  plant.set_mismatch(0.6, 17.0);
  wait_edges(50);
  enable_cal(9, 9);
  wait_edges(3);
  restart_edge = block_start();
  wait_outcomes(1, 7000);
  end_edge = last_end_edge;
  expect_true(end_edge >= restart_edge + longint'(BlockPairs) + 9 + 8 - 1,
              $sformatf("block ended at edge %0d, %0d edges after the enable", end_edge,
                        end_edge - restart_edge));
  expect_true(sums_model.blocks_completed == 1, "block before the disable completed");
  expect_reasons(0, 0, 0, 1);
endtask

// ----------------------------------------------------------------------------
// A block that ends while the update is still offered
// ----------------------------------------------------------------------------
task automatic test_overrun();
  hold_ready = 1'b1;
  enable_cal(4, 4);
  wait_outcomes(1, 6000);
  wait_block_ends(1, 6000);
  wait_edges(3);
  expect_true(overruns == 1, $sformatf("%0d overruns instead of 1", overruns));
  expect_true(handshakes == 0, "update taken while ready was held low");
  at_next_edge();
  hold_ready = 1'b0;
  wait_edges(200);
  expect_true(handshakes == 1, "held update not taken");
  wait_outcomes(1, 7000);
  expect_reasons(0, 0, 0, 2);
endtask

// ----------------------------------------------------------------------------
// Calibration disabled in mid-block, in mid-solve and with an update offered
// ----------------------------------------------------------------------------
task automatic test_disable_mid();
  longint solve_time;
  longint seen_outcomes;
  longint seen_handshakes;
  longint seen_commits;

  // Mid-block
  enable_cal(6, 6);
  wait_edges(2500);
  disable_cal();
  wait_edges(300);
  enable_cal(6, 6);
  wait_outcomes(1, 7000);
  solve_time = solve_cycles_max;
  expect_true(solve_time > 4, "solve too short to disable in its middle");

  // Mid-solve
  wait_edges(200);
  wait_block_ends(1, 6000);
  wait_edges(solve_time / 2);
  seen_outcomes   = outcomes;
  seen_handshakes = handshakes;
  disable_cal();
  wait_edges(1200);
  expect_true(outcomes == seen_outcomes, "outcome after a disable in mid-solve");
  expect_true(handshakes == seen_handshakes, "update taken after a disable in mid-solve");
  expect_true(abandoned >= 1, "no solve was abandoned");

  // Offered update withdrawn
  hold_ready = 1'b1;
  enable_cal(6, 6);
  wait_outcomes(1, 7000);
  wait_edges(20);
  seen_commits = commits;
  disable_cal();
  wait_edges(3);
  expect_true(cal_regs_update_valid === 1'b0, "update still offered after the disable");
  at_next_edge();
  hold_ready = 1'b0;
  wait_edges(100);
  enable_cal(6, 6);
  wait_edges(300);
  expect_true(commits == seen_commits, "withdrawn update committed");
  expect_true(handshakes == seen_handshakes, "withdrawn update taken");
  wait_outcomes(1, 7000);
  wait_edges(300);
  expect_true(commits == seen_commits + 1, "update after re-enable not committed");
endtask

// ----------------------------------------------------------------------------
// Delay changed in mid-block, in mid-solve and with an update offered
// ----------------------------------------------------------------------------
task automatic test_delay_change();
  longint solve_time;
  longint seen_outcomes;
  longint seen_handshakes;

  enable_cal(12, 12);
  wait_edges(3000);
  at_next_edge();
  cal_delay     = 13;
  plant_latency = 13;
  wait_outcomes(1, 7000);
  solve_time = solve_cycles_max;
  expect_reasons(0, 0, 0, 1);

  // Mid-solve
  wait_block_ends(1, 6000);
  wait_edges(solve_time / 2);
  seen_outcomes = outcomes;
  at_next_edge();
  cal_delay     = 12;
  plant_latency = 12;
  wait_edges(1200);
  expect_true(outcomes == seen_outcomes, "outcome after a delay change in mid-solve");

  // Offered update stays offered across a delay change
  hold_ready = 1'b1;
  wait_outcomes(1, 7000);
  seen_handshakes = handshakes;
  at_next_edge();
  cal_delay     = 14;
  plant_latency = 14;
  wait_edges(10);
  expect_true(cal_regs_update_valid === 1'b1, "offered update withdrawn by a delay change");
  at_next_edge();
  hold_ready = 1'b0;
  wait_edges(10);
  expect_true(handshakes == seen_handshakes + 1, "offered update not taken after a delay change");
  wait_outcomes(1, 7000);
  expect_reasons(0, 0, 0, 3);
endtask

// ----------------------------------------------------------------------------
// Restarts and a disable just after a block's last pair
// ----------------------------------------------------------------------------
// Returns once the model has taken 4,095 pairs of the current block. With no
// gaps and no idle slots the next edge takes the last pair, so f is returned.
task automatic wait_last_pair(output longint f);
  @(cycle_checked);
  while (sums_model.pairs != BlockPairs - 1) @(cycle_checked);
  f = edge_now + 1;
endtask

// Setting written now is seen by the unit at the given edge
task automatic settle_at(longint target);
  while (edge_now < target - 2) @(cycle_checked);
  if (edge_now != target - 2) fail("settle_at: edge already passed");
endtask

task automatic test_restart_window();
  longint f;
  longint discarded;
  longint completed;
  longint seen_outcomes;
  longint offsets[4] = '{5, 6, 8, 9};
  longint disables[2] = '{3, 7};

  enable_cal(3, 3);

  // Delay changes: f + 5 discards, f + 6 and f + 8 copy without a solve, and
  // f + 9 abandons the solve that started at f + 8
  foreach (offsets[index]) begin
    wait_last_pair(f);
    discarded     = sums_model.blocks_discarded;
    completed     = sums_model.blocks_completed;
    seen_outcomes = outcomes;
    settle_at(f + offsets[index]);
    cal_delay     = 4 + index;
    plant_latency = 4 + index;
    wait_edges(1200);
    expect_true(sums_model.block_start == f + offsets[index],
                $sformatf("restart at f + %0d instead of f + %0d", sums_model.block_start - f,
                          offsets[index]));
    if (offsets[index] <= 5) begin
      expect_true(sums_model.blocks_discarded == discarded + 1 &&
                  sums_model.blocks_completed == completed,
                  $sformatf("block with a restart at f + %0d kept", offsets[index]));
    end else begin
      expect_true(sums_model.blocks_completed == completed + 1,
                  $sformatf("block with a restart at f + %0d lost", offsets[index]));
    end
    expect_true(outcomes == seen_outcomes,
                $sformatf("outcome of a block with a restart at f + %0d", offsets[index]));
  end

  // Disables act like restarts: f + 3 discards, f + 7 copies without a solve
  foreach (disables[index]) begin
    wait_last_pair(f);
    discarded     = sums_model.blocks_discarded;
    completed     = sums_model.blocks_completed;
    seen_outcomes = outcomes;
    settle_at(f + disables[index]);
    cal_enable = 1'b0;
    wait_edges(1200);
    expect_true(sums_model.blocks_completed == completed + longint'(index) &&
                sums_model.blocks_discarded == discarded + 1 - longint'(index),
                $sformatf("block with a disable at f + %0d: %0d completed, %0d discarded",
                          disables[index], sums_model.blocks_completed - completed,
                          sums_model.blocks_discarded - discarded));
    expect_true(outcomes == seen_outcomes, "outcome of a block ended while disabled");
    enable_cal(3, 3);
  end

  wait_outcomes(1, 7000);
  expect_reasons(0, 0, 0, 1);
  expect_true(unsolved == 3 && abandoned == 1,
              $sformatf("%0d blocks copied without a solve (3 expected), %0d solves abandoned (1)",
                        unsolved, abandoned));
endtask

// ----------------------------------------------------------------------------
// Reset in mid-block and in mid-solve
// ----------------------------------------------------------------------------
task automatic test_reset_traffic();
  enable_cal(20, 20);
  wait_edges(2000);
  reset_unit(3);
  wait_outcomes(1, 7000);
  wait_block_ends(1, 6000);
  wait_edges(5);
  reset_unit(1);
  wait_edges(1200);
  expect_true(outcomes == 1, "outcome after a reset in mid-solve");
  wait_outcomes(1, 7000);
  expect_reasons(0, 0, 0, 2);
endtask

// ----------------------------------------------------------------------------
// Delay 0 through a reset: the beat offered in the first cycle after reset
// pairs with a valid reference at the restart edge, but ready is still low
// ----------------------------------------------------------------------------
task automatic test_reset_d0();
  bit offered;

  enable_cal(0, 0);
  wait_edges(1500);
  reset_unit(2);
  while (!(rst_n === 1'b1)) @(cycle_checked);
  offered = fb_axis_tvalid === 1'b1 && stream_ref[slot(edge_now + 1)].valid;
  expect_true(offered, "no beat and valid reference in the first cycle after reset");
  wait_outcomes(1, 7000);
  expect_reasons(0, 0, 0, 1);
  expect_true(sums_model.blocks_completed == 1, "blocks after reset");
endtask

// ----------------------------------------------------------------------------
// Rounding edges of the damped update
// ----------------------------------------------------------------------------
// Identical blocks report identical results, so the nominal and step of the
// next block decide its targets. Each block is planned from the reference
// state so that a written amplitude code depends on bit 0 of its target, for
// both target parities and every step from 1 to 7. Steps of 1 to 7 need an
// odd state, so a block without such a plan makes both states odd.
localparam int EdgeNominalLow  = 32'h0100;
localparam int EdgeNominalHigh = 32'h7FFF;
localparam int EdgeBlockLimit  = 240;

function automatic longint amplitude_code(longint value);
  value = (value + 128) >>> StateFraction;
  return value > 65535 ? 64'sd65535 : value;
endfunction

// The code written after one step changes when bit 0 of the target flips
function automatic bit target_edge(longint amplitude, longint target, int step);
  longint other;
  longint kept;
  longint flipped;
  other   = target ^ 64'sd1;
  kept    = amplitude + ((target - amplitude) >>> step);
  flipped = amplitude + ((other - amplitude) >>> step);
  return amplitude_code(kept) != amplitude_code(flipped);
endfunction

// Nominal and step that put a target with a parity not yet covered on an edge
function automatic bit plan_target_edge(bit covered[2][8][2], int mag1, int mag2,
                                        output int nominal, output int step);
  longint amplitude[2];
  longint target[2];
  amplitude[0] = state.a1;
  amplitude[1] = state.a2;
  for (int value = EdgeNominalLow; value <= EdgeNominalHigh; value++) begin
    target[0] = update_target(value, mag1, mag2);
    target[1] = update_target(value, mag2, mag1);
    for (int k = 7; k >= 1; k--) begin
      for (int branch = 0; branch < 2; branch++) begin
        if (!covered[branch][k][target[branch][0]] &&
            target_edge(amplitude[branch], target[branch], k)) begin
          nominal = value;
          step    = k;
          return 1'b1;
        end
      end
    end
  end
  return 1'b0;
endfunction

// Nominal for a step of 1 that leaves both amplitude states odd
function automatic int plan_odd_states(int mag1, int mag2);
  int     value;
  longint next1;
  longint next2;
  value = EdgeNominalLow;
  for (int attempt = 0; attempt < 4000; attempt++) begin
    value = EdgeNominalLow + int'(stimulus_rng.below(EdgeNominalHigh - EdgeNominalLow + 1));
    next1 = state.a1 + ((update_target(value, mag1, mag2) - state.a1) >>> 1);
    next2 = state.a2 + ((update_target(value, mag2, mag1) - state.a2) >>> 1);
    if (next1[0] && next2[0]) return value;
  end
  return value;
endfunction

// One block with the settings in force, counted when it is accepted
task automatic edge_block(output bit accepted);
  longint seen;
  seen = accepted_count;
  wait_outcomes(1, 7000);
  accepted = accepted_count == seen + 1;
  expect_true(accepted, $sformatf("edge block %0d not accepted (reason %0d)", outcomes,
                                  last_outcome.reason));
endtask

// Offset states of the last step on the 0x7F or 0x80 edge
function automatic void note_offset_edges(ref bit covered[2][2]);
  longint low;
  low = state.o1 & 64'hFF;
  if (low == 64'h7F || low == 64'h80) covered[0][low[0] ? 0 : 1] = 1'b1;
  low = state.o2 & 64'hFF;
  if (low == 64'h7F || low == 64'h80) covered[1][low[0] ? 0 : 1] = 1'b1;
endfunction

task automatic test_update_edges();
  bit         target_covered[2][8][2];
  bit         offset_covered[2][2];
  int         offset_errors[3] = '{32'h7F, 32'h80, 32'h81};
  int         targets_hit;
  int         offsets_hit;
  int         prepared;
  int         blocks;
  int         mag1;
  int         mag2;
  int         difference;
  int         offset2;
  int         nominal;
  int         step;
  bit         accepted;
  bit         planned;
  longint     amplitude[2];
  longint     target[2];

  foreach (target_covered[branch, k, parity]) target_covered[branch][k][parity] = 1'b0;
  foreach (offset_covered[branch, edge_index]) offset_covered[branch][edge_index] = 1'b0;

  // Branch 1 1.3 dB above branch 2, so the targets do not move in steps of 256
  plant.noise_on = 1'b0;
  plant.set_mismatch(-1.3, 11.0);
  plant.set_path(0.93, 0.18);
  make_period();
  ref_mode = RefPeriodic;
  cal_step = 1;
  enable_cal(2, 2);
  edge_block(accepted);
  blocks     = 1;
  mag1       = int'(last_outcome.gain1_mag);
  mag2       = int'(last_outcome.gain2_mag);
  difference = int'(last_outcome.gain2_angle) - int'(last_outcome.gain1_angle);

  // Offset edges: one step of 7 from bank offsets whose wrapped error is
  // 0x7F, 0x80 or 0x81 bank LSB leaves the states on both edges
  foreach (offset_errors[index]) begin
    wait_edges(400);
    disable_cal();
    wait_edges(400);
    offset2 = int'(stimulus_rng.below(65536));
    load_active(bank_fields(int'(last_update.a1), int'(last_update.a2),
                            difference + offset2 - offset_errors[index], offset2));
    wait_edges(4);
    cal_step = 7;
    enable_cal(2, 2);
    edge_block(accepted);
    blocks++;
    if (accepted) note_offset_edges(offset_covered);
  end

  // Amplitude edges, one planned block at a time
  targets_hit = 0;
  prepared    = 0;
  while (targets_hit < 28 && blocks < EdgeBlockLimit) begin
    mag1    = int'(last_outcome.gain1_mag);
    mag2    = int'(last_outcome.gain2_mag);
    planned = plan_target_edge(target_covered, mag1, mag2, nominal, step);
    if (!planned) begin
      nominal = plan_odd_states(mag1, mag2);
      step    = 1;
      prepared++;
    end
    at_next_edge();
    cal_nominal = nominal;
    cal_step     = step;
    amplitude[0] = state.a1;
    amplitude[1] = state.a2;

    edge_block(accepted);
    blocks++;
    if (!accepted) continue;

    // Edges of the block as reported, whatever the plan was
    target[0] = update_target(cal_nominal, int'(last_outcome.gain1_mag),
                              int'(last_outcome.gain2_mag));
    target[1] = update_target(cal_nominal, int'(last_outcome.gain2_mag),
                              int'(last_outcome.gain1_mag));
    for (int branch = 0; branch < 2; branch++) begin
      if (target_edge(amplitude[branch], target[branch], cal_step) &&
          !target_covered[branch][cal_step][target[branch][0]]) begin
        target_covered[branch][cal_step][target[branch][0]] = 1'b1;
        targets_hit++;
      end
    end
    note_offset_edges(offset_covered);
    if (verbose) begin
      $display("hds_cal_tb: block %0d, nominal %h, k = %0d, planned %0b, targets %h %h, states %h %h, %0d edges",
               blocks, 16'(cal_nominal), cal_step, planned, 24'(target[0]), 24'(target[1]),
               24'(state.a1), 24'(state.a2), targets_hit);
    end
  end

  offsets_hit = 0;
  foreach (offset_covered[branch, edge_index]) begin
    offsets_hit += int'(offset_covered[branch][edge_index]);
  end
  $display("hds_cal_tb: %0d of 28 target edges and %0d of 4 offset edges in %0d blocks (%0d to make the states odd)",
           targets_hit, offsets_hit, blocks, prepared);
  for (int branch = 0; branch < 2; branch++) begin
    for (int k = 1; k <= 7; k++) begin
      for (int parity = 0; parity < 2; parity++) begin
        expect_true(target_covered[branch][k][parity],
                    $sformatf("no block put the a%0d code on an edge of an %s target with k = %0d",
                              branch + 1, parity != 0 ? "odd" : "even", k));
      end
    end
    for (int edge_index = 0; edge_index < 2; edge_index++) begin
      expect_true(offset_covered[branch][edge_index],
                  $sformatf("no block left offset%0d on the 0x%s edge", branch + 1,
                            edge_index != 0 ? "80" : "7F"));
    end
  end
endtask

// ----------------------------------------------------------------------------
// A fit of zero: each phase pair is held for two pairs, with the feedback y on
// the first and -y on the second, so P1 = P2 = 0 while Eyy > 0
// ----------------------------------------------------------------------------
task automatic test_fit_zero();
  longint seen_quality;
  longint seen_refused;
  longint seen_blocks;

  change_modes(RefRepeated, FbAlternate, 0.0, 0.0);
  seen_quality = reason_count[1];
  seen_refused = refused_count;
  seen_blocks  = sums_model.blocks_completed;

  // A block of 4,096 pairs that starts on an even edge holds whole pairs
  at_next_edge();
  if (edge_now % 2 != 0) at_next_edge();
  cal_delay     = 3;
  plant_latency = 3;
  cal_enable    = 1'b1;
  wait_edges(4);
  expect_true(block_start() % 2 == 0,
              $sformatf("block starts at odd edge %0d", block_start()));

  for (int block = 0; block < 2; block++) begin
    wait_outcomes(1, 7000);
    expect_true(sums_model.blocks_completed == seen_blocks + block + 1,
                $sformatf("%0d blocks completed, expected %0d",
                          sums_model.blocks_completed - seen_blocks, block + 1));
    expect_true(sums_model.last_sums[SumP1Re] == 0 && sums_model.last_sums[SumP1Im] == 0 &&
                sums_model.last_sums[SumP2Re] == 0 && sums_model.last_sums[SumP2Im] == 0 &&
                sums_model.last_sums[SumEyy] > 0 && sums_model.last_sums[SumR11] > 0 &&
                sums_model.last_sums[SumR22] > 0,
                "block sums not those of a fit of zero");
    expect_true(cal_regs_result.reason == RefuseQuality && cal_regs_result.quality == 16'h0,
                $sformatf("block %0d: reason %0d quality %0d, expected a quality refusal with quality 0",
                          block, cal_regs_result.reason, cal_regs_result.quality));

    // Zero vectors: both magnitudes 0, both angles the CORDIC's 0x4707
    expect_true(cal_regs_result.gain1_mag == 16'h0 && cal_regs_result.gain2_mag == 16'h0,
                $sformatf("block %0d: magnitudes %0d %0d, expected 0 and 0 for a fit of zero",
                          block, cal_regs_result.gain1_mag, cal_regs_result.gain2_mag));
    expect_true(int'(cal_regs_result.gain1_angle) == SolverZeroAngle &&
                int'(cal_regs_result.gain2_angle) == SolverZeroAngle,
                $sformatf("block %0d: angles 0x%04h 0x%04h, expected 0x4707 for a fit of zero",
                          block, cal_regs_result.gain1_angle, cal_regs_result.gain2_angle));
  end
  expect_true(reason_count[1] == seen_quality + 2 && refused_count == seen_refused + 2 &&
              accepted_count == 0,
              $sformatf("%0d quality refusals and %0d accepted blocks, expected 2 and 0",
                        reason_count[1] - seen_quality, accepted_count));
  expect_true(handshakes == 0, "an update taken after a fit of zero");
endtask

// ----------------------------------------------------------------------------
// Saturated amplitude code: nominal at the top of its range, the stronger
// branch's target limits at 2^24 - 1, k = 0 puts the state on it and its
// rounding overflows to 0x10000, written as 0xFFFF
// ----------------------------------------------------------------------------
task automatic test_update_saturate();
  real          mismatch_db[2] = '{-1.0, 1.0};
  longint       seen;
  longint       target;
  longint       amplitude;
  int           stronger;
  int           weaker;
  bank_fields_t offered;

  plant.noise_on = 1'b0;
  plant.set_path(1.05, 0.22);
  cal_nominal = 32'hFFFF;
  cal_step    = 0;
  foreach (mismatch_db[index]) begin
    disable_cal();
    plant.set_mismatch(mismatch_db[index], 6.0);
    wait_edges(3);
    seen = accepted_count;
    enable_cal(4, 4);
    wait_outcomes(1, 7000);
    expect_true(accepted_count == seen + 1,
                $sformatf("block with branch %0d stronger not accepted (reason %0d)", index + 1,
                          last_outcome.reason));
    if (accepted_count != seen + 1) continue;

    // Branch index + 1 is the stronger one
    stronger  = index == 0 ? int'(last_outcome.gain1_mag) : int'(last_outcome.gain2_mag);
    weaker    = index == 0 ? int'(last_outcome.gain2_mag) : int'(last_outcome.gain1_mag);
    target    = update_target(cal_nominal, stronger, weaker);
    amplitude = index == 0 ? state.a1 : state.a2;
    offered   = last_offered;
    $display("hds_cal_tb: branch %0d stronger, magnitudes %0d %0d, target 0x%06h, state 0x%06h, update a1 0x%04h a2 0x%04h",
             index + 1, last_outcome.gain1_mag, last_outcome.gain2_mag, target, amplitude,
             offered.a1, offered.a2);
    expect_true(stronger > weaker,
                $sformatf("magnitudes %0d %0d: branch %0d not the stronger",
                          last_outcome.gain1_mag, last_outcome.gain2_mag, index + 1));
    expect_true(target == SolverTargetHigh,
                $sformatf("target of branch %0d is 0x%06h, not limited at 0xFFFFFF", index + 1,
                          target));
    expect_true(amplitude == SolverTargetHigh && ((amplitude + 128) >>> StateFraction) == 65536,
                $sformatf("state of branch %0d is 0x%06h, its rounding does not overflow",
                          index + 1, amplitude));
    expect_true((index == 0 ? offered.a1 : offered.a2) == 16'hFFFF,
                $sformatf("branch %0d amplitude written as 0x%04h, expected 0xFFFF", index + 1,
                          index == 0 ? offered.a1 : offered.a2));
    expect_true((index == 0 ? offered.a2 : offered.a1) < 16'hFFFF,
                "the weaker branch's amplitude saturated too");
  end
  expect_reasons(0, 0, 0, 2);
endtask

// ----------------------------------------------------------------------------
// Solver results over varied blocks: branch gains up to mismatch_db apart, any
// phase, a feedback path from path_low_db to 0 dB, every reference mode that
// solves, a determinant of at least 2^-4 r11 r22, and random settings. Every
// outcome is compared with the solver model bit for bit, and with the
// double-precision solve within the accuracy table. Three blocks fit noise or
// a feedback that hardly correlates, so that refused blocks are compared too.
// ----------------------------------------------------------------------------
localparam int SweepBlocks = 40;

task automatic test_solver_sweep(real mismatch_db, real path_low_db);
  ref_mode_e modes[4] = '{RefPhases, RefFull, RefSmall, RefNearSingular};
  real       path_db;
  int        delay;

  constant_turns = 0.23;
  for (int block = 0; block < SweepBlocks; block++) begin
    disable_cal();
    plant.set_mismatch(stimulus_rng.uniform_range(-mismatch_db, mismatch_db),
                       stimulus_rng.uniform_range(-180.0, 180.0),
                       stimulus_rng.uniform_range(0.5, 1.0));
    path_db = stimulus_rng.uniform_range(path_low_db, 0.0);
    plant.set_path($pow(10.0, path_db / 20.0), stimulus_rng.uniform());
    plant.snr_db   = stimulus_rng.uniform_range(10.0, 80.0);
    plant.noise_on = stimulus_rng.below(8) != 0;
    ref_mode       = modes[block < 4 ? block : stimulus_rng.below(3) == 0 ?
                           stimulus_rng.below(4) : 0];
    near_angle     = $asin($sqrt(stimulus_rng.uniform_range(256.0, 1024.0) / 4096.0));
    // Blocks 4 and 5 fit noise, block 6 a feedback with a fit near zero
    fb_mode        = block == 4 || block == 5 ? FbRandom : block == 6 ? FbAlternate : FbPlant;
    gap_rate       = stimulus_rng.below(4) == 0 ? 0.05 : 0.0;
    idle_rate      = stimulus_rng.below(4) == 0 ? 0.05 : 0.0;
    case (stimulus_rng.below(3))
      0:       cal_quality = 0;
      1:       cal_quality = 32'hF000 + int'(stimulus_rng.below(32'h1000));
      default: cal_quality = 32'hFD71;
    endcase
    cal_step    = int'(stimulus_rng.below(8));
    cal_nominal = 32'h0100 + int'(stimulus_rng.below(32'hFF00));
    delay       = 1 + int'(stimulus_rng.below(40));
    wait_edges(3);
    enable_cal(delay, delay);
    wait_outcomes(1, 7000);
    if (verbose) begin
      $display("hds_cal_tb: sweep block %0d, mode %0d, path %.1f dB, counts %0d %0d, quality %0d, magnitudes %0d %0d, angles %0d %0d",
               block, ref_mode, path_db, last_outcome.accepted, last_outcome.refused,
               last_outcome.quality, last_outcome.gain1_mag, last_outcome.gain2_mag,
               last_outcome.gain1_angle, last_outcome.gain2_angle);
    end
  end
  $display("hds_cal_tb: sweep outcomes: %0d accepted, %0d quality, %0d singular, %0d energy",
           reason_count[0], reason_count[1], reason_count[2], reason_count[3]);
  expect_true(outcomes == SweepBlocks, $sformatf("%0d outcomes of %0d blocks", outcomes,
                                                 SweepBlocks));
  expect_reasons(0, 0, 2, 10);
endtask

// ----------------------------------------------------------------------------
// Weak feedback: a path of -60 dB leaves a feedback of about 16 LSB, branch
// gains within 1 dB, good fits well away from singular. The results are
// compared bit for bit, and with the double-precision solve within the
// accuracy table.
// ----------------------------------------------------------------------------
task automatic test_weak_feedback();
  for (int block = 0; block < 6; block++) begin
    disable_cal();
    plant.set_mismatch(stimulus_rng.uniform_range(-1.0, 1.0),
                       stimulus_rng.uniform_range(-10.0, 10.0));
    plant.set_path($pow(10.0, -60.0 / 20.0), stimulus_rng.uniform());
    plant.snr_db   = 60.0;
    plant.noise_on = 1'b1;
    cal_quality    = 0;
    wait_edges(3);
    enable_cal(3, 3);
    wait_outcomes(1, 7000);
  end
  expect_reasons(0, 0, 0, 6);
endtask

// ----------------------------------------------------------------------------
// Left-shift limit of the quality exponent. Branch 1 is at full scale and
// branch 2 cycles through four vectors of a few LSB, with the feedback -s2. c
// is 15, so r22 keeps one or two bits, and a truncated r22 beside an r12re
// close to sqrt(r11 r22) overstates G2 and the fit. The second cycle puts the
// fixed-point fit above twice EYY, which needs t = 18. The first keeps t below
// 17 and gives G1 = 0 exactly, a zero vector for the CORDIC.
// ----------------------------------------------------------------------------
localparam int ShiftLimitBlocks = 3;

function automatic sums_t cycle_sums();
  sums_t total;
  int    i2;
  int    q2;
  foreach (total[index]) total[index] = 0;
  for (int phase = 0; phase < 4; phase++) begin
    i2 = cycle_two[phase][0];
    q2 = cycle_two[phase][1];
    total[SumR11]   += 64'sd1024 * 8191 * 8191;
    total[SumR22]   += 64'sd1024 * (i2 * i2 + q2 * q2);
    total[SumR12Re] += 64'sd1024 * 8191 * i2;
    total[SumR12Im] += 64'sd1024 * 8191 * q2;
    total[SumP1Re]  -= 64'sd1024 * 8191 * i2;
    total[SumP1Im]  -= 64'sd1024 * 8191 * q2;
    total[SumP2Re]  -= 64'sd1024 * (i2 * i2 + q2 * q2);
    total[SumEyy]   += 64'sd1024 * (i2 * i2 + q2 * q2);
  end
  return total;
endfunction

task automatic shift_limit_blocks(int blocks, bit limit_needed, ref int limited);
  sums_t  expected;
  longint seen;

  change_modes(RefCycle, FbNegTwo, 0.0, 0.0);
  expected = cycle_sums();
  seen     = outcomes;
  enable_cal(2, 2);
  for (int block = 0; block < blocks; block++) begin
    wait_outcomes(1, 7000);
    if (outcomes != seen + block + 1 || last_exact == null) continue;
    expect_true(sums_model.last_sums == expected,
                $sformatf("block %0d: sums not those of the stimulus", block));
    $display("hds_cal_tb: cycle %0d %0d, %0d %0d, %0d %0d, %0d %0d, block %0d, solver model %s",
             cycle_two[0][0], cycle_two[0][1], cycle_two[1][0], cycle_two[1][1],
             cycle_two[2][0], cycle_two[2][1], cycle_two[3][0], cycle_two[3][1], block,
             last_exact.describe());
    if (last_exact.left_limited) limited++;
    if (limit_needed) begin
      expect_true(last_exact.exponent > SolverLeftLimit && last_exact.left_limited,
                  $sformatf("block %0d: quality exponent t = %0d, not above %0d", block,
                            last_exact.exponent, SolverLeftLimit));

      // Every t of 17 or more reports 0xFFFF
      expect_true(last_exact.reason == 0 && last_exact.quality == 32'hFFFF,
                  $sformatf("block %0d: solver model reason %0d quality 0x%04h, expected accepted with 0xFFFF",
                            block, last_exact.reason, last_exact.quality));
    end
  end
  expect_true(outcomes == seen + blocks,
              $sformatf("%0d outcomes of %0d blocks", outcomes - seen, blocks));
endtask

task automatic test_quality_shift_limit();
  int limited;

  limited = 0;
  cycle_two = '{'{2, 2}, '{-2, 2}, '{-2, -2}, '{3, -2}};
  shift_limit_blocks(2, 1'b0, limited);
  cycle_two = '{'{-4, 1}, '{-2, 0}, '{4, 0}, '{1, -5}};
  shift_limit_blocks(ShiftLimitBlocks, 1'b1, limited);
  expect_true(limited >= 1, "no block reached the left-shift limit of the quality exponent");
  expect_reasons(0, 0, 0, ShiftLimitBlocks + 2);
endtask

// ----------------------------------------------------------------------------
// Strong and very weak feedback: references of amplitude 1000 with a
// feedback of about 10,000 and 20,000 LSB rms, and of amplitude 250 and 100
// with 20,000 LSB rms, so that EYY is 2^6 to 2^15 times R11, and one block
// of full-scale references with a noiseless
// feedback of about 2 LSB rms, whose fit is limited by the receiver's
// rounding to Q of about 0.96. Branch gains are within 1 dB and every block
// is well away from singular. The results are compared bit for bit, and with
// the double-precision solve within the accuracy table.
// ----------------------------------------------------------------------------
localparam int StrongBlocks = 3;
localparam int StrongLevels = 4;

task automatic strong_feedback_block(real amplitude, real rms, bit noise, int min_quality,
                                     int expected_reason, string what);
  longint seen;
  real    path;
  real    ratio;
  disable_cal();
  phase_amplitude = amplitude;
  plant.set_mismatch(stimulus_rng.uniform_range(-1.0, 1.0),
                     stimulus_rng.uniform_range(-30.0, 30.0));
  path = rms / (amplitude * $sqrt(cabs2(plant.gain1) + cabs2(plant.gain2)));
  plant.set_path(path, stimulus_rng.uniform());
  plant.snr_db   = 50.0;
  plant.noise_on = noise;
  cal_quality    = min_quality;
  wait_edges(3);
  seen = outcomes;
  enable_cal(3, 3);
  wait_outcomes(1, 7000);
  if (outcomes != seen + 1) return;
  ratio = real'(sums_model.last_sums[SumEyy]) / real'(sums_model.last_sums[SumR11]);
  $display("hds_cal_tb: %s block, path %.3g, EYY %0d (%.3g R11), feedback %.1f LSB rms, reason %0d, quality %0d",
           what, path, sums_model.last_sums[SumEyy], ratio,
           $sqrt(real'(sums_model.last_sums[SumEyy]) / real'(BlockPairs)),
           last_exact == null ? -1 : last_exact.reason, cal_regs_result.quality);
  expect_true(last_exact != null && last_exact.reason == expected_reason,
              $sformatf("%s block: solver model reason %0d, expected %0d", what,
                        last_exact == null ? -1 : last_exact.reason, expected_reason));
endtask

task automatic test_strong_feedback();
  real amplitudes[StrongLevels] = '{1000.0, 1000.0, 250.0, 100.0};
  real rms_levels[StrongLevels] = '{10000.0, 20000.0, 20000.0, 20000.0};
  real ratio;
  real quality;

  foreach (rms_levels[level]) begin
    for (int block = 0; block < StrongBlocks; block++) begin
      strong_feedback_block(amplitudes[level], rms_levels[level], 1'b1, 0, 0,
                            $sformatf("strong %0.0f over %0.0f", rms_levels[level],
                                      amplitudes[level]));
      ratio = real'(sums_model.last_sums[SumEyy]) / real'(sums_model.last_sums[SumR11]);
      expect_true(ratio >= 64.0, $sformatf("EYY only %.1f times R11", ratio));
    end
  end

  // Weak feedback: not refused for energy, and refused for quality below 0xFD71
  strong_feedback_block(8191.0, 2.0, 1'b0, 32'hFD71, 1, "weak");
  quality = real'(cal_regs_result.quality) / 65536.0;
  expect_true(cal_regs_result.reason == RefuseQuality && quality >= 0.9 && quality < 0.99,
              $sformatf("weak block: reason %0d, quality %.4f, expected a quality refusal with Q near 0.96",
                        cal_regs_result.reason, quality));
  expect_true(sums_model.last_sums[SumEyy] < 64'sd4096 * 16,
              $sformatf("weak block: EYY %0d, not about 2 LSB rms", sums_model.last_sums[SumEyy]));
  expect_reasons(0, 0, 1, StrongLevels * StrongBlocks);
  expect_true(outcomes == StrongLevels * StrongBlocks + 1,
              $sformatf("%0d outcomes of %0d blocks", outcomes, StrongLevels * StrongBlocks + 1));
endtask

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------
task automatic run_test(string name);
  case (name)
    "sums":             test_sums();
    "refuse":           test_refuse();
    "update_k5":        test_update_settle(5, 6);
    "update_k7":        test_update_settle(7, 3);
    "offset_half_turn": test_offset_half_turn();
    "delay_ends":       test_delay_ends();
    "fill_d255":        test_fill_d255();
    "enable_clears":    test_enable_clears();
    "overrun":          test_overrun();
    "disable_mid":      test_disable_mid();
    "delay_change":     test_delay_change();
    "reset_traffic":    test_reset_traffic();
    "reset_d0":         test_reset_d0();
    "restart_window":   test_restart_window();
    "thresholds":       test_thresholds();
    "update_edges":     test_update_edges();
    "fit_zero":         test_fit_zero();
    "update_saturate":  test_update_saturate();
    "solver_sweep":     test_solver_sweep(6.0, -40.0);
    "solver_sweep_wide": test_solver_sweep(12.0, -70.0);
    "weak_feedback":    test_weak_feedback();
    "quality_shift_limit": test_quality_shift_limit();
    "strong_feedback":  test_strong_feedback();
    default:            fail($sformatf("unknown test %s", name));
  endcase
endtask
