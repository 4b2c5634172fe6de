// ============================================================================
// hds_cfr_scoreboard.svh : predicts and checks every output cycle and flag
// ============================================================================

// One slot of the sample path, from the edge at which it entered
class hds_cfr_slot;
  longint unsigned edge_index;
  int unsigned     generation;   // resets seen before the slot entered
  bit              filler;       // a gap pushed only to empty the model
  bit              valid;
  bit [31:0]       tdata;
  bit              tag;
  bit [3:0]        epoch;

  // Results of the models
  bit              returned;
  bit              out_valid;
  int              out_i;
  int              out_q;
  int              events;
  real             real_i;
  real             real_q;

  // Fate at the output register
  bit              presented;
  bit              dropped;
  bit [31:0]       seen;

  function int in_i();
    return int'(word_i(tdata));
  endfunction

  function int in_q();
    return int'(word_q(tdata));
  endfunction

  function bit [31:0] expected_word();
    return {16'(out_q), 16'(out_i)};
  endfunction
endclass

// Status events of sample slots at one edge
class hds_cfr_event_set;
  int unsigned generation;
  int unsigned peaks[MaxStages];
  int unsigned skips[MaxStages];
  bit          saturated;
endclass

// Tests follow the presented beats through this
class hds_cfr_output_listener;
  virtual function void presented(hds_cfr_slot slot, longint unsigned edge_index);
  endfunction
endclass

class hds_cfr_scoreboard;
  hds_cfr_config           cfg;
  hds_cfr_reg_model        regs;
  mailbox #(hds_cfr_cycle) cycles;
  hds_cfr_output_listener  output_listeners[$];

  // Slots and the bit-exact model, at the edge of the monitor
  int unsigned             generation;
  bit                      active_before;
  int                      model_delay;
  hds_cfr_slot             pending[$];
  hds_cfr_slot             slots[longint unsigned];
  hds_cfr_event_set        event_sets[longint unsigned];
  hds_cfr_note             notes[$];
  int unsigned             lag;

  // Status, counters, interrupt and output register, some edges behind
  longint unsigned         back_edge;
  bit [5:0]                status;
  bit [15:0]               overflow_count;
  bit [15:0]               peak_count[MaxStages];
  bit [15:0]               skip_count[MaxStages];
  bit [5:0]                int_en;
  bit                      irq_expected;
  bit                      out_full;
  hds_cfr_slot             out_slot;
  bit                      stash_valid;
  bit [11:0]               stash_addr;
  bit [31:0]               stash_value;

  // Statistics
  longint unsigned         edges_checked;
  longint unsigned         reset_cycles;
  longint unsigned         beats_in;
  longint unsigned         beats_out;
  longint unsigned         empty_cycles;
  longint unsigned         receiver_accepts;
  longint unsigned         drops;
  longint unsigned         held_cycles;
  longint unsigned         peaks_total[MaxStages];
  longint unsigned         skips_total[MaxStages];
  longint unsigned         saturated_slots;
  longint unsigned         status_events[StatusBits];
  longint unsigned         irq_rises;
  int unsigned             real_count;
  real                     real_max[2];
  real                     real_sum_sq[2];
  int                      io_fd;

  function new(hds_cfr_config cfg, hds_cfr_reg_model regs, mailbox #(hds_cfr_cycle) cycles);
    this.cfg    = cfg;
    this.regs   = regs;
    this.cycles = cycles;
    hds_cfr_model_init(int'(cfg.stages), int'(cfg.cpgs), int'(cfg.half_length));
    this.model_delay = hds_cfr_model_delay();
    this.lag         = model_delay < 0 ? 2 : model_delay + 2;
    reset_back();
  endfunction

  function void add_output_listener(hds_cfr_output_listener listener);
    output_listeners.push_back(listener);
  endfunction

  // --------------------------------------------------------------------------
  // Dump of the accepted beats for the check scripts
  // --------------------------------------------------------------------------
  function void open_dump();
    string path = {cfg.out_dir, "/cfr_io.txt"};
    io_fd = $fopen(path, "w");
    if (io_fd == 0) begin
      hds_log::error($sformatf("cannot write %s", path));
      return;
    end
    $fdisplay(io_fd, "# in_i in_q out_i out_q real_i real_q");
  endfunction

  function void close_dump();
    if (io_fd != 0) $fclose(io_fd);
    io_fd = 0;
  endfunction

  task run();
    hds_cfr_cycle cycle;
    forever begin
      cycles.get(cycle);
      process(cycle);
    end
  endtask

  // --------------------------------------------------------------------------
  // One edge: the register model and the slot that enters, then the checks of
  // the edge that is lag edges older
  // --------------------------------------------------------------------------
  function void process(hds_cfr_cycle cycle);
    hds_cfr_note note = new();
    hds_cfr_slot slot;
    bit          valid;
    bit          tag;
    bit [3:0]    epoch;

    note.cycle = cycle;
    if (!cycle.rst_n) begin
      if (active_before) begin
        flush_model();
        generation++;
      end
      active_before   = 1'b0;
      regs.reset();
      note.generation = generation;
    end else begin
      active_before   = 1'b1;
      note.generation = generation;
      regs.step(cycle, note, valid, tag, epoch);
      slot            = new();
      slot.edge_index = cycle.edge_index;
      slot.generation = generation;
      slot.valid      = valid;
      slot.tdata      = valid ? cycle.s_tdata : 32'h0;
      slot.tag        = tag;
      slot.epoch      = epoch;
      if (valid) beats_in++;
      slots[cycle.edge_index] = slot;
      push_model(slot);
    end
    notes.push_back(note);
    while (notes.size() > lag) check_edge(notes.pop_front());
  endfunction

  // --------------------------------------------------------------------------
  // Bit-exact and double-precision models
  // --------------------------------------------------------------------------
  function void push_model(hds_cfr_slot slot);
    int          out_valid;
    int          out_i;
    int          out_q;
    int          events;
    real         real_i;
    real         real_q;
    hds_cfr_slot done;
    pending.push_back(slot);
    if (hds_cfr_model_push(int'(slot.valid), int'(slot.tag), int'(slot.epoch), slot.in_i(),
                           slot.in_q(), out_valid, out_i, out_q, events) == 0) begin
      return;
    end
    hds_cfr_real_last(real_i, real_q);
    if (pending.size() == 0) begin
      hds_log::error("the bit-exact model returned a slot that was never pushed");
      return;
    end
    done           = pending.pop_front();
    done.returned  = 1'b1;
    done.out_valid = out_valid != 0;
    done.out_i     = out_i;
    done.out_q     = out_q;
    done.events    = events;
    done.real_i    = real_i;
    done.real_q    = real_q;
    if (done.filler) return;
    if (done.out_valid != done.valid || (!done.valid && (out_i != 0 || out_q != 0 ||
                                                        events != 0))) begin
      hds_log::error($sformatf({"bit-exact model: slot of edge %0d (valid %0d) returned ",
                                "valid %0d (%0d, %0d) events 0x%0h"},
                               done.edge_index, done.valid, out_valid, out_i, out_q, events));
    end
    schedule_events(done);
  endfunction

  // Pushes gaps until every slot pushed so far has returned, then empties the model
  function void flush_model();
    hds_cfr_slot filler;
    for (int index = 0; index < model_delay; index++) begin
      filler        = new();
      filler.filler = 1'b1;
      push_model(filler);
    end
    foreach (pending[index]) begin
      if (!pending[index].filler) begin
        hds_log::error($sformatf("slot of edge %0d never returned by the bit-exact model",
                                 pending[index].edge_index));
      end
    end
    pending.delete();
    hds_cfr_model_init(int'(cfg.stages), int'(cfg.cpgs), int'(cfg.half_length));
  endfunction

  static function longint unsigned event_key(longint unsigned edge_index, int unsigned generation);
    return edge_index * 4096 + longint'(generation % 4096);
  endfunction

  function hds_cfr_event_set event_set(longint unsigned edge_index, int unsigned generation);
    longint unsigned key = event_key(edge_index, generation);
    if (edge_index <= back_edge && edges_checked > 0) begin
      hds_log::error($sformatf("event of edge %0d known only after the edge was checked",
                               edge_index));
    end
    if (!event_sets.exists(key)) begin
      event_sets[key] = new();
      event_sets[key].generation = generation;
    end
    return event_sets[key];
  endfunction

  // Edges of the slot's events in each stage
  function void schedule_events(hds_cfr_slot slot);
    hds_cfr_event_set set;
    longint unsigned  peak_edge;
    for (int stage = 0; stage < int'(cfg.stages); stage++) begin
      peak_edge = slot.edge_index + longint'(stage) * cfg.stage_latency + PeakEventEdges;
      if (slot.events[3 * stage + EventPeak]) begin
        set = event_set(peak_edge, slot.generation);
        set.peaks[stage]++;
        if (slot.events[3 * stage + EventSkipped]) set.skips[stage]++;
      end else if (slot.events[3 * stage + EventSkipped]) begin
        hds_log::error($sformatf("bit-exact model: slot of edge %0d skipped in stage %0d, no peak",
                                 slot.edge_index, stage + 1));
      end
      if (slot.events[3 * stage + EventSaturated]) begin
        set = event_set(slot.edge_index + longint'(stage + 1) * cfg.stage_latency,
                        slot.generation);
        set.saturated = 1'b1;
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Checks of one edge
  // --------------------------------------------------------------------------
  function void reset_back();
    status         = '0;
    overflow_count = '0;
    foreach (peak_count[stage]) peak_count[stage] = '0;
    foreach (skip_count[stage]) skip_count[stage] = '0;
    int_en         = '0;
    irq_expected   = 1'b0;
    out_full       = 1'b0;
    out_slot       = null;
    stash_valid    = 1'b0;
  endfunction

  function bit [31:0] back_value(bit [11:0] addr);
    int index;
    case (regs.kind(addr, index))
      KindStatus:     return {26'h0, status};
      KindOverflow:   return {16'h0, overflow_count};
      KindStageCount: return {skip_count[index], peak_count[index]};
      default:        return '0;
    endcase
  endfunction

  // Messages of the checks name the edge checked, not the monitor's
  function void back_check(bit condition, string message);
    hds_log::check(condition, $sformatf("at edge %0d: %s", back_edge, message));
  endfunction

  function void back_error(string message);
    hds_log::error($sformatf("at edge %0d: %s", back_edge, message));
  endfunction

  function void check_edge(hds_cfr_note note);
    hds_cfr_cycle     cycle = note.cycle;
    longint unsigned  x = cycle.edge_index;
    longint unsigned  key;
    bit [5:0]         set_mask = note.set_mask;
    hds_cfr_slot      arriving;
    hds_cfr_event_set set;

    back_edge = x;
    key = x - cfg.latency + 1;
    arriving = null;
    if (x + 1 >= cfg.latency && slots.exists(key)) begin
      if (slots[key].generation == note.generation) arriving = slots[key];
      slots.delete(key);
    end

    if (!cycle.rst_n) begin
      reset_cycles++;
      back_check(!cycle.s_tready, "s_axis_tready high in reset");
      back_check(!cycle.m_tvalid, "m_axis_tvalid high in reset");
      back_check(!cycle.pready, "pready high in reset");
      back_check(!cycle.pslverr, "pslverr high in reset");
      back_check(!cycle.irq, "irq high in reset");
      reset_back();
      return;
    end
    edges_checked++;
    back_check(!cycle.control_unknown,
                   "unknown value on s_axis_tready, m_axis_tvalid, pready, pslverr or irq");

    // Interrupt registered at the edge before
    back_check(cycle.irq == irq_expected,
                   $sformatf("irq %0d, expected %0d (STATUS 0x%02h, INT_EN 0x%02h)", cycle.irq,
                             irq_expected, status, int_en));

    check_output(cycle);

    // Reads of STATUS and the counters
    if (cycle.setup_phase()) begin
      stash_valid = 1'b1;
      stash_addr  = cycle.paddr;
      stash_value = back_value(cycle.paddr);
    end
    if (note.back_read_done) begin
      if (!stash_valid || stash_addr != cycle.paddr) begin
        back_error($sformatf("status read of %s without its setup phase",
                                 regs.reg_name(cycle.paddr)));
      end else begin
        back_check(cycle.prdata == stash_value,
                       $sformatf("APB read %s: 0x%08h, expected 0x%08h",
                                 regs.reg_name(cycle.paddr), cycle.prdata, stash_value));
      end
      stash_valid = 1'b0;
    end

    // Output register at this edge
    if (!out_full || cycle.m_tready) begin
      if (out_full) receiver_accepts++;
      out_full = arriving != null && arriving.valid;
      out_slot = out_full ? arriving : null;
    end else begin
      held_cycles++;
      if (arriving != null && arriving.valid) begin
        arriving.dropped       = 1'b1;
        set_mask[StOverflow]   = 1'b1;
        overflow_count++;
        drops++;
      end
    end

    // Events of the sample slots
    key = event_key(x, note.generation);
    if (event_sets.exists(key)) begin
      set = event_sets[key];
      for (int stage = 0; stage < int'(cfg.stages); stage++) begin
        peak_count[stage] += 16'(set.peaks[stage]);
        skip_count[stage] += 16'(set.skips[stage]);
        peaks_total[stage] += set.peaks[stage];
        skips_total[stage] += set.skips[stage];
        if (set.skips[stage] > 0) set_mask[StSkipped] = 1'b1;
      end
      if (set.saturated) begin
        set_mask[StSaturated] = 1'b1;
        saturated_slots++;
      end
      event_sets.delete(key);
    end
    foreach (status_events[index]) if (set_mask[index]) status_events[index]++;

    // Sticky status: an event wins over a clear at the same edge
    status = (status & ~note.clear_mask) | set_mask;
    int_en = note.int_en;
    if (!irq_expected && (status & int_en) != 0) irq_rises++;
    irq_expected = (status & int_en) != 0;
    if (cfg.verbose && (set_mask != 0 || note.clear_mask != 0)) begin
      hds_log::info($sformatf("status events 0x%02h clear 0x%02h: STATUS 0x%02h", set_mask,
                              note.clear_mask, status));
    end
  endfunction

  // Output register after the edge before, seen in this cycle
  function void check_output(hds_cfr_cycle cycle);
    bit [31:0] expected;
    if (!out_full) begin
      empty_cycles++;
      back_check(!cycle.m_tvalid, "m_axis_tvalid high with the output register empty");
      return;
    end
    if (!out_slot.returned) begin
      back_error($sformatf("slot of edge %0d reached the output before the model returned it",
                               out_slot.edge_index));
      return;
    end
    expected = out_slot.expected_word();
    if (!cycle.m_tvalid || cycle.data_unknown || cycle.m_tdata != expected) begin
      back_error($sformatf({"beat of edge %0d (in %0d, %0d; tag %0d epoch %0d): seen valid %0d ",
                                "(%0d, %0d), expected (%0d, %0d)%s"},
                               out_slot.edge_index, out_slot.in_i(), out_slot.in_q(),
                               out_slot.tag, out_slot.epoch, cycle.m_tvalid,
                               word_i(cycle.m_tdata), word_q(cycle.m_tdata),
                               out_slot.out_i, out_slot.out_q,
                               out_slot.presented ? ", held" : ""));
    end else begin
      hds_log::passed();
    end
    if (out_slot.presented) return;
    out_slot.presented = 1'b1;
    out_slot.seen      = cycle.m_tdata;
    beats_out++;
    compare_real(out_slot, cycle.m_tdata);
    if (io_fd != 0) begin
      $fdisplay(io_fd, "%0d %0d %0d %0d %.6f %.6f", out_slot.in_i(), out_slot.in_q(),
                word_i(cycle.m_tdata), word_q(cycle.m_tdata), out_slot.real_i,
                out_slot.real_q);
    end
    foreach (output_listeners[index]) output_listeners[index].presented(out_slot, cycle.edge_index);
  endfunction

  // Each rail within 4 LSB of the double-precision model
  function void compare_real(hds_cfr_slot slot, bit [31:0] word);
    real seen[2];
    real expected[2];
    real error;
    seen[0]     = real'(word_i(word));
    seen[1]     = real'(word_q(word));
    expected[0] = slot.real_i;
    expected[1] = slot.real_q;
    real_count++;
    for (int rail = 0; rail < 2; rail++) begin
      error = seen[rail] - expected[rail];
      if (error < 0.0) error = -error;
      if (error > real_max[rail]) real_max[rail] = error;
      real_sum_sq[rail] += error * error;
      if (error > RealMaxLsb) begin
        back_error($sformatf({"beat of edge %0d rail %s: %0d is %.3f LSB from the double model ",
                              "(%.3f), input (%0d, %0d)"},
                                 slot.edge_index, rail == 0 ? "I" : "Q", int'(seen[rail]), error,
                                 expected[rail], slot.in_i(), slot.in_q()));
      end
    end
  endfunction

  function real rms(int rail);
    if (real_count == 0) return 0.0;
    return $sqrt(real_sum_sq[rail] / real'(real_count));
  endfunction

  // --------------------------------------------------------------------------
  // End of test: every slot returns, and the edges still waiting are checked
  // --------------------------------------------------------------------------
  function void final_checks();
    if (active_before) flush_model();
    while (notes.size() > 0) check_edge(notes.pop_front());
    if (real_count >= RmsMinimumSamples) begin
      for (int rail = 0; rail < 2; rail++) begin
        hds_log::check(rms(rail) <= RealRmsLsb,
                       $sformatf("rail %s is %.3f LSB RMS from the double model",
                                 rail == 0 ? "I" : "Q", rms(rail)));
      end
    end
    if (edges_checked == 0) hds_log::error("no edge out of reset was checked");
  endfunction

  function string summary();
    string text;
    text = $sformatf({"%0d edges checked, %0d in reset; beats in %0d, out %0d, dropped %0d, ",
                      "held cycles %0d; double model: %0d beats, I max %.3f rms %.3f, ",
                      "Q max %.3f rms %.3f LSB"},
                     edges_checked, reset_cycles, beats_in, beats_out, drops, held_cycles,
                     real_count, real_max[0], rms(0), real_max[1], rms(1));
    for (int stage = 0; stage < int'(cfg.stages); stage++) begin
      text = {text, $sformatf("; stage %0d: %0d peaks, %0d skipped", stage + 1,
                              peaks_total[stage], skips_total[stage])};
    end
    return {text, $sformatf("; saturated slots %0d, irq rises %0d", saturated_slots, irq_rises)};
  endfunction
endclass
