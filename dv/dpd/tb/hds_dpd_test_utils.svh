// ============================================================================
// hds_dpd_test_utils.svh : invariant checkers and helpers of the tests
// ============================================================================

// Compares each presented slot with its own input words, without the model:
// pass-through, or equal corrections on both branches
class hds_dpd_invariant_check extends hds_dpd_output_listener;
  bit              passthrough;  // corrected words equal the inputs
  bit              symmetric;    // both branches get the same correction
  longint unsigned checked;

  virtual function void presented(hds_dpd_slot slot, longint unsigned edge_index);
    bit [15:0] correction1 = slot.corrected1 - slot.phase1;
    bit [15:0] correction2 = slot.corrected2 - slot.phase2;
    bit [15:0] sum = slot.corrected1 + slot.corrected2 - slot.phase1 - slot.phase2;
    if (passthrough) begin
      checked++;
      hds_log::check(correction1 == 0 && correction2 == 0,
                     $sformatf("edge %0d: words %04h %04h left as %04h %04h with a pass-through",
                               edge_index, slot.phase1, slot.phase2, slot.corrected1,
                               slot.corrected2));
    end
    if (symmetric) begin
      checked++;
      hds_log::check(correction1 == correction2 && sum == 16'(2 * correction1),
                     $sformatf("edge %0d: corrections %04h and %04h with T1 = T2", edge_index,
                               correction1, correction2));
    end
  endfunction
endclass

// Holds the edges at which valid samples were presented, for latency tests
class hds_dpd_presentation_log extends hds_dpd_output_listener;
  longint unsigned edges[$];

  virtual function void presented(hds_dpd_slot slot, longint unsigned edge_index);
    if (slot.valid) edges.push_back(edge_index);
  endfunction
endclass

// ----------------------------------------------------------------------------
// Table makers
// ----------------------------------------------------------------------------
class hds_dpd_tables;
  int t1[Entries];
  int t2[Entries];

  // Entries uniform within +-span entry units
  function void randomize_entries(int span, bit equal = 1'b0);
    for (int b = 0; b < Entries; b++) begin
      t1[b] = $signed($urandom_range(2 * span)) - span;
      t2[b] = equal ? t1[b] : $signed($urandom_range(2 * span)) - span;
    end
  endfunction

  function void zero();
    for (int b = 0; b < Entries; b++) begin
      t1[b] = 0;
      t2[b] = 0;
    end
  endfunction
endclass

// Base of the tests that adapt: a plant on the outputs at d = 1 and small blocks
class hds_dpd_adapt_test extends hds_dpd_base_test;
  function new(string name);
    super.new(name);
  endfunction

  virtual function bit applies(hds_dpd_config cfg);
    return cfg.adapt;
  endfunction

  virtual function int unsigned watchdog_cycles();
    return 600_000;
  endfunction

  // Continuous uniform samples, the harsh plant, d = 1
  task traffic_with_plant(int variant = PlantHarsh, int unsigned delay = 1,
                          int unsigned gap_permille = 0);
    hds_dpd_random_source source = new(gap_permille);
    env.samples.source = source;
    if (delay == 0) env.fb.use_plant(FbPlantIn, variant, int'($urandom()), 0);
    else env.fb.use_plant(FbPlantOut, variant, int'($urandom()), delay);
    env.write(RegDelay, 32'(delay));
    env.poll = 1'b1;
  endtask

  // Waits for updates and compares the whole bank through APB
  task updates(int unsigned count);
    env.wait_updates(count, longint'(count + 2) * 20_000);
    env.wait_open();
    env.read_bank();
  endtask

  task wait_state(int value, longint unsigned limit_cycles);
    longint unsigned start = edge_now();
    while (env.regs.state != value && edge_now() - start < limit_cycles) env.next_cycle();
    check(env.regs.state == value, $sformatf("state %0d not reached within %0d cycles", value,
                                             limit_cycles));
  endtask
endclass
