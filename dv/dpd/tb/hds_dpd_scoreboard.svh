// ============================================================================
// hds_dpd_scoreboard.svh : predicts and checks every output cycle and flag
// ============================================================================

// One slot of the correction path, from the edge at which it entered
class hds_dpd_slot;
  longint unsigned present_edge;
  bit              valid;
  bit              ptr;
  bit              enable;
  bit [15:0]       phase1;
  bit [15:0]       phase2;
  bit [15:0]       corrected1;
  bit [15:0]       corrected2;
  bit [13:0]       out_i1;
  bit [13:0]       out_q1;
  bit [13:0]       out_i2;
  bit [13:0]       out_q2;
  real             real1;
  real             real2;
endclass

// Tests follow the presented samples through this
class hds_dpd_output_listener;
  virtual function void presented(hds_dpd_slot slot, longint unsigned edge_index);
  endfunction
endclass

class hds_dpd_scoreboard;
  hds_dpd_config           cfg;
  hds_dpd_reg_model        regs;
  hds_dpd_coverage         cov;
  hds_dpd_window           window;
  mailbox #(hds_dpd_cycle) cycles;
  hds_dpd_output_listener  output_listeners[$];

  // Correction path
  hds_dpd_slot             pipeline[$];
  hds_dpd_slot             expected;      // outputs registered at the last modelled edge
  bit                      out_known;     // the outputs hold a modelled value
  bit                      in_reset;
  longint unsigned         last_edge;

  // Figures
  longint unsigned         edges_checked;
  longint unsigned         samples_in;
  longint unsigned         samples_out;
  longint unsigned         reset_edges;
  longint unsigned         corrected_nonzero;
  real                     phase_max;
  longint unsigned         cart_count;
  real                     cart_max;
  real                     cart_sum_sq;
  real                     amp_max_db;

  function new(hds_dpd_config cfg, hds_dpd_reg_model regs, hds_dpd_coverage cov,
               hds_dpd_window window, mailbox #(hds_dpd_cycle) cycles);
    this.cfg    = cfg;
    this.regs   = regs;
    this.cov    = cov;
    this.window = window;
    this.cycles = cycles;
    this.in_reset = 1'b1;
  endfunction

  function void add_output_listener(hds_dpd_output_listener listener);
    output_listeners.push_back(listener);
  endfunction

  task run();
    hds_dpd_cycle cycle;
    forever begin
      cycles.get(cycle);
      window.cycles[cycle.edge_index] = cycle;
      if (cycle.edge_index > Lookahead && window.cycles.exists(cycle.edge_index - Lookahead)) begin
        process(window.cycles[cycle.edge_index-Lookahead]);
        if (window.cycles.exists(cycle.edge_index - Lookahead - 4)) begin
          window.cycles.delete(cycle.edge_index - Lookahead - 4);
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // One edge: checks of the outputs registered at the edge before, then the
  // model of this edge
  // --------------------------------------------------------------------------
  function void process(hds_dpd_cycle cycle);
    last_edge = cycle.edge_index;
    check_cycle(cycle);
    if (cycle.edge_in_reset) begin
      if (!in_reset) regs.reset();
      in_reset = 1'b1;
      pipeline.delete();
      out_known = 1'b0;
      reset_edges++;
      regs.tready     = 1'b0;
      regs.irq        = 1'b0;
      regs.apb_open   = 1'b0;
      regs.resp_ready = 1'b0;
      return;
    end
    if (in_reset) begin
      if (cycle.psel && !cycle.penable) cov.event_seen(CovApbFirstCycle);
      if (cycle.in_valid) cov.event_seen(CovSampleFirstCycle);
    end
    in_reset = 1'b0;
    enter(cycle);
    present(cycle);
    regs.step(cycle);
    regs.check_reads(cycle.edge_index);
    if (regs.last_swap_edge == cycle.edge_index && !cycle.in_valid) cov.event_seen(CovSwapInGap);
  endfunction

  // --------------------------------------------------------------------------
  // Slot entering at this edge with the enable and pointer held before it
  // --------------------------------------------------------------------------
  function void enter(hds_dpd_cycle cycle);
    hds_dpd_slot slot = new();
    int          table1[Entries];
    int          table2[Entries];
    int          corrected1;
    int          corrected2;
    int          out_i;
    int          out_q;
    for (int b = 0; b < Entries; b++) begin
      table1[b] = regs.t1[regs.ptr][b];
      table2[b] = regs.t2[regs.ptr][b];
    end
    slot.present_edge = cycle.edge_index + cfg.latency;
    slot.valid        = cycle.in_valid;
    slot.ptr          = regs.ptr;
    slot.enable       = regs.enable;
    slot.phase1       = cycle.in_phase1;
    slot.phase2       = cycle.in_phase2;
    hds_dpd_model_correct(int'(slot.phase1), int'(slot.phase2), int'(slot.enable), table1, table2,
                          corrected1, corrected2);
    slot.corrected1 = 16'(corrected1);
    slot.corrected2 = 16'(corrected2);
    hds_dpd_real_correct(int'(slot.phase1), int'(slot.phase2), int'(slot.enable), table1, table2,
                         slot.real1, slot.real2);
    if (cfg.cartesian) begin
      hds_dpd_model_rotate(corrected1, out_i, out_q);
      slot.out_i1 = 14'(out_i);
      slot.out_q1 = 14'(out_q);
      hds_dpd_model_rotate(corrected2, out_i, out_q);
      slot.out_i2 = 14'(out_i);
      slot.out_q2 = 14'(out_q);
    end
    if (slot.valid) samples_in++;
    cov.slot(slot.phase1, slot.phase2, slot.enable, slot.valid);
    pipeline.push_back(slot);
  endfunction

  // --------------------------------------------------------------------------
  // Output registers at this edge and the record of the alignment line
  // --------------------------------------------------------------------------
  function void present(hds_dpd_cycle cycle);
    hds_dpd_record record = new();
    if (pipeline.size() > 0 && pipeline[0].present_edge == cycle.edge_index) begin
      expected = pipeline.pop_front();
      if (expected.valid) samples_out++;
      foreach (output_listeners[index]) output_listeners[index].presented(expected,
                                                                           cycle.edge_index);
    end else begin
      expected            = new();
      expected.valid      = 1'b0;
      expected.phase1     = 16'h4000;
      expected.phase2     = 16'hC000;
      expected.corrected1 = 16'h4000;
      expected.corrected2 = 16'hC000;
      expected.real1      = 16384.0;
      expected.real2      = 49152.0;
      expected.out_i1     = 14'd0;
      expected.out_q1     = cfg.cartesian ? 14'd8000 : 14'd0;
      expected.out_i2     = 14'd0;
      expected.out_q2     = cfg.cartesian ? 14'(-8000) : 14'd0;
      // The idle pair is not a record of a sample
      expected.ptr        = regs.ptr;
    end
    out_known         = 1'b1;
    record.valid      = expected.valid;
    record.ptr        = expected.ptr;
    record.phase1     = expected.phase1;
    record.phase2     = expected.phase2;
    record.corrected1 = expected.corrected1;
    record.corrected2 = expected.corrected2;
    regs.records[cycle.edge_index] = record;
  endfunction

  // --------------------------------------------------------------------------
  // Checks of the values registered at the edge before this one
  // --------------------------------------------------------------------------
  function void check_cycle(hds_dpd_cycle cycle);
    string where = $sformatf("cycle of edge %0d", cycle.edge_index);
    edges_checked++;
    if (cycle.control_unknown) hds_log::error($sformatf("%s: unknown control output", where));
    if (!cycle.rst_n || in_reset) begin
      // In reset, and in the cycle after the last edge in reset
      hds_log::check(!cycle.out_valid, $sformatf("%s: out_valid high in reset", where));
      hds_log::check(!cycle.fb_tready, $sformatf("%s: fb_axis_tready high in reset", where));
      hds_log::check(!cycle.irq, $sformatf("%s: irq high in reset", where));
      if (!cycle.rst_n) begin
        hds_log::check(!cycle.pready, $sformatf("%s: pready high in reset", where));
      end
      return;
    end
    if (cycle.fb_tready != regs.tready) begin
      hds_log::error($sformatf("%s: fb_axis_tready %0d, expected %0d", where, cycle.fb_tready,
                               regs.tready));
    end else hds_log::passed();
    if (!regs.irq_fuzzy) begin
      hds_log::check(cycle.irq == regs.irq,
                     $sformatf("%s: irq %0d, expected %0d (STATUS 0x%0h, INT_EN 0x%0h)", where,
                               cycle.irq, regs.irq, regs.status, regs.int_en));
    end
    check_apb(cycle, where);
    if (out_known) check_outputs(cycle, where);
  endfunction

  function void check_apb(hds_dpd_cycle cycle, string where);
    bit access = cycle.psel && cycle.penable && regs.apb_open;
    if (!access) begin
      hds_log::check(!cycle.pslverr, $sformatf("%s: pslverr high outside an access", where));
      return;
    end
    if (cycle.pready != regs.resp_ready) begin
      hds_log::error($sformatf("%s: pready %0d, expected %0d (APB %s 0x%03h, shadow %s)", where,
                               cycle.pready, regs.resp_ready, cycle.pwrite ? "write" : "read",
                               cycle.paddr, regs.closed ? "closed" : "open"));
      return;
    end
    hds_log::passed();
    if (!cycle.pready) begin
      hds_log::check(!cycle.pslverr, $sformatf("%s: pslverr high with pready low", where));
      return;
    end
    hds_log::check(cycle.pslverr == regs.resp_error,
                   $sformatf("%s: pslverr %0d, expected %0d (APB %s 0x%03h = 0x%08h, strobes %04b)",
                             where, cycle.pslverr, regs.resp_error, cycle.pwrite ? "write" : "read",
                             cycle.paddr, cycle.pwdata, cycle.pstrb));
    if (!cycle.pwrite && !regs.resp_error) begin
      if (cycle.prdata_unknown) begin
        hds_log::error($sformatf("%s: unknown read data at 0x%03h", where, cycle.paddr));
      end else regs.queue_read(cycle.paddr, cycle.prdata);
    end
  endfunction

  function void check_outputs(hds_dpd_cycle cycle, string where);
    bit [15:0] phase1 = expected.corrected1;
    bit [15:0] phase2 = expected.corrected2;
    bit        match;
    if (cycle.data_unknown) begin
      hds_log::error($sformatf("%s: unknown bits on the outputs", where));
      return;
    end
    match = cycle.out_valid == expected.valid && cycle.out_phase1 == phase1 &&
            cycle.out_phase2 == phase2;
    match &= cycle.out_i1 == expected.out_i1 && cycle.out_q1 == expected.out_q1 &&
             cycle.out_i2 == expected.out_i2 && cycle.out_q2 == expected.out_q2;
    if (!match) begin
      hds_log::error($sformatf({"%s: out valid %0d phases %04h %04h I/Q (%0d, %0d) (%0d, %0d), ",
                                "expected valid %0d phases %04h %04h I/Q (%0d, %0d) (%0d, %0d) ",
                                "from input %04h %04h, enable %0d, copy %0d"},
                               where, cycle.out_valid, cycle.out_phase1, cycle.out_phase2,
                               $signed(cycle.out_i1), $signed(cycle.out_q1),
                               $signed(cycle.out_i2), $signed(cycle.out_q2), expected.valid,
                               phase1, phase2, $signed(expected.out_i1),
                               $signed(expected.out_q1), $signed(expected.out_i2),
                               $signed(expected.out_q2), expected.phase1, expected.phase2,
                               expected.enable, expected.ptr));
    end else hds_log::passed();
    if (expected.corrected1 != expected.phase1 || expected.corrected2 != expected.phase2) begin
      corrected_nonzero++;
    end
    check_real(cycle, where);
  endfunction

  // Bounds against the double-precision model, on the values seen
  function void check_real(hds_dpd_cycle cycle, string where);
    real error1 = phase_distance(real'(cycle.out_phase1), expected.real1);
    real error2 = phase_distance(real'(cycle.out_phase2), expected.real2);
    if (error1 > phase_max) phase_max = error1;
    if (error2 > phase_max) phase_max = error2;
    if (error1 > PhaseBoundLsb || error2 > PhaseBoundLsb) begin
      hds_log::error($sformatf({"%s: corrected phases %04h %04h are %.3f and %.3f LSB from ",
                                "the double-precision %.3f and %.3f"},
                               where, cycle.out_phase1, cycle.out_phase2, error1, error2,
                               expected.real1, expected.real2));
    end
    if (!cfg.cartesian) begin
      hds_log::check(cycle.out_i1 == 0 && cycle.out_q1 == 0 && cycle.out_i2 == 0 &&
                     cycle.out_q2 == 0, $sformatf("%s: I/Q not zero in the phase build", where));
      return;
    end
    check_rotation(cycle.out_phase1, cycle.out_i1, cycle.out_q1, where);
    check_rotation(cycle.out_phase2, cycle.out_i2, cycle.out_q2, where);
  endfunction

  function void check_rotation(bit [15:0] phase, bit [13:0] out_i, bit [13:0] out_q,
                               string where);
    real ideal_i;
    real ideal_q;
    real error_i;
    real error_q;
    real seen_i = real'($signed(out_i));
    real seen_q = real'($signed(out_q));
    real amplitude;
    real amplitude_db;
    hds_dpd_real_rotate(int'(phase), ideal_i, ideal_q);
    error_i = seen_i - ideal_i;
    error_q = seen_q - ideal_q;
    if (error_i < 0.0) error_i = -error_i;
    if (error_q < 0.0) error_q = -error_q;
    cart_count += 2;
    cart_sum_sq += error_i * error_i + error_q * error_q;
    if (error_i > cart_max) cart_max = error_i;
    if (error_q > cart_max) cart_max = error_q;
    amplitude    = $sqrt(seen_i * seen_i + seen_q * seen_q);
    amplitude_db = 20.0 * $log10(amplitude / CartAmplitude);
    if (amplitude_db < 0.0) amplitude_db = -amplitude_db;
    if (amplitude_db > amp_max_db) amp_max_db = amplitude_db;
    if (error_i > CartMaxLsb || error_q > CartMaxLsb || amplitude_db > AmplitudeBoundDb) begin
      hds_log::error($sformatf({"%s: rotation of %04h gives (%.0f, %.0f), double precision ",
                                "(%.3f, %.3f), amplitude %.4f dB off"},
                               where, phase, seen_i, seen_q, ideal_i, ideal_q, amplitude_db));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Figures at the end of a test
  // --------------------------------------------------------------------------
  function real cart_rms();
    return cart_count == 0 ? 0.0 : $sqrt(cart_sum_sq / real'(cart_count));
  endfunction

  function void final_checks();
    if (cart_count >= 256) begin
      hds_log::check(cart_rms() <= CartRmsLsb,
                     $sformatf("Cartesian error %.3f LSB RMS over %0d rails, bound %.1f",
                               cart_rms(), cart_count, CartRmsLsb));
    end
  endfunction

  function string summary();
    return $sformatf({"scoreboard: %0d edges checked, %0d reset edges, %0d samples in, %0d out, ",
                      "%0d presented with a correction; phase error max %.3f LSB; ",
                      "Cartesian error max %.3f LSB, RMS %.3f LSB over %0d rails, ",
                      "amplitude max %.5f dB"},
                     edges_checked, reset_edges, samples_in, samples_out, corrected_nonzero,
                     phase_max, cart_max, cart_rms(), cart_count, amp_max_db);
  endfunction
endclass
