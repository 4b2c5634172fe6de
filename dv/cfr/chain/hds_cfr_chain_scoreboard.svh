// ============================================================================
// hds_cfr_chain_scoreboard.svh : engine ports against the bit-exact model
// ============================================================================

// Events that the model's slots cause at one edge
typedef struct packed {
  bit [CfrMaxStages-1:0] peak;
  bit [CfrMaxStages-1:0] skip;
  bit [5:0]              status;
} hds_cfr_chain_events_t;

// Every slot that enters the engine goes to the model at its edge. The model
// returns it a fixed number of slots later, so the checks of an edge wait
// until every slot that entered up to that edge has come back: by then the
// slot that reaches the output register at that edge and every event of that
// edge are known. The output register, the sticky status, the counters and
// the interrupt are then predicted cycle by cycle from the specification's
// rules and compared with the ports.
class hds_cfr_chain_scoreboard;
  virtual hds_sys_if           sys;
  virtual hds_stream_if        in_vif;
  virtual hds_stream_if        out_vif;
  virtual hds_strobe_if        strobe_vif;
  virtual hds_apb_if           apb_vif;
  virtual hds_cfr_chain_irq_if irq_vif;
  hds_cfr_chain_regs           regs;

  // Model
  int                          model_delay;
  longint unsigned             pushes;
  bit                          pushed_valid[$];
  bit                          in_reset;

  // Edges
  longint unsigned             first_active_edge;
  longint unsigned             active_edges;
  longint unsigned             last_edge;
  longint                      ready_edge;
  longint unsigned             checked_edge;
  hds_cfr_chain_cycle          pending[$];
  bit [32:0]                   arrivals[longint unsigned];  // {valid, tdata} by loading edge
  hds_cfr_chain_events_t       events[longint unsigned];

  // Port observation of the previous edge
  bit                          held_before;
  bit [31:0]                   held_data_before;

  // Predicted state after the last checked edge
  bit                          out_full;
  bit [31:0]                   out_data;
  bit [5:0]                    status;
  bit                          irq_expected;
  bit [15:0]                   overflow_count;
  bit [15:0]                   peaks[CfrMaxStages];
  bit [15:0]                   skips[CfrMaxStages];
  bit                          stash_valid;
  bit [11:0]                   stash_addr;
  bit [31:0]                   stash_value;

  // Hold episodes: the beat that was on offer when the receiver stopped
  bit                          holding;
  bit [31:0]                   held_beats[$];
  longint unsigned             held_edges[$];

  // Statistics
  int unsigned                 beats_in;
  int unsigned                 beats_out;
  int unsigned                 drops;
  int unsigned                 hold_cycles;
  int unsigned                 longest_hold;
  int unsigned                 hold_run;
  int unsigned                 slots_checked;
  int unsigned                 valid_checked;
  int unsigned                 reads_checked;
  int unsigned                 peak_total[CfrMaxStages];
  int unsigned                 skip_total[CfrMaxStages];
  int unsigned                 saturated_total;
  real                         max_magnitude;

  function new(virtual hds_sys_if sys, virtual hds_stream_if in_vif,
               virtual hds_stream_if out_vif, virtual hds_strobe_if strobe_vif,
               virtual hds_apb_if apb_vif, virtual hds_cfr_chain_irq_if irq_vif,
               hds_cfr_chain_regs regs);
    this.sys        = sys;
    this.in_vif     = in_vif;
    this.out_vif    = out_vif;
    this.strobe_vif = strobe_vif;
    this.apb_vif    = apb_vif;
    this.irq_vif    = irq_vif;
    this.regs       = regs;
    this.in_reset   = 1'b1;
    start_model();
  endfunction

  function void start_model();
    hds_cfr_model_init(CfrStages, CfrCpgs, CfrHalfLength);
    model_delay = hds_cfr_model_delay();
    if (model_delay < 0) hds_log::error($sformatf("model delay %0d", model_delay));
    regs.reset();
    pushes = 0;
    pushed_valid.delete();
  endfunction

  // --------------------------------------------------------------------------
  // Port sampling at the falling edge: the inputs that the next rising edge
  // samples and the outputs that the previous one registered
  // --------------------------------------------------------------------------
  function hds_cfr_chain_cycle sample();
    hds_cfr_chain_cycle cycle = new();
    cycle.edge_index   = edge_now() + 1;
    cycle.rst_n        = sys.rst_n === 1'b1;
    cycle.s_tvalid     = in_vif.tvalid === 1'b1;
    cycle.s_tready     = in_vif.tready === 1'b1;
    cycle.s_tdata      = in_vif.tdata;
    cycle.m_tvalid     = out_vif.tvalid === 1'b1;
    cycle.m_tready     = out_vif.tready === 1'b1;
    cycle.m_tdata      = out_vif.tdata;
    cycle.frame_strobe = strobe_vif.frame_strobe === 1'b1;
    cycle.psel         = apb_vif.psel === 1'b1;
    cycle.penable      = apb_vif.penable === 1'b1;
    cycle.pwrite       = apb_vif.pwrite === 1'b1;
    cycle.paddr        = apb_vif.paddr;
    cycle.pwdata       = apb_vif.pwdata;
    cycle.pstrb        = apb_vif.pstrb;
    cycle.pready       = apb_vif.pready === 1'b1;
    cycle.prdata       = apb_vif.prdata;
    cycle.pslverr      = apb_vif.pslverr === 1'b1;
    cycle.irq          = irq_vif.irq === 1'b1;
    cycle.control_unknown = $isunknown({in_vif.tready, out_vif.tvalid, apb_vif.pready,
                                        irq_vif.irq});
    cycle.data_unknown    = $isunknown(out_vif.tdata);
    cycle.prdata_unknown  = $isunknown({apb_vif.prdata, apb_vif.pslverr});
    return cycle;
  endfunction

  task run();
    forever begin
      @(negedge sys.clk);
      observe(sample());
    end
  endtask

  // --------------------------------------------------------------------------
  // One rising edge, at once: port rules, the slot into the model, registers
  // --------------------------------------------------------------------------
  function void observe(hds_cfr_chain_cycle cycle);
    longint unsigned x = cycle.edge_index;

    if (!cycle.rst_n) begin
      check_in_reset(cycle);
      if (!in_reset) begin
        flush_model();
        start_model();
        arrivals.delete();
        events.delete();
        pending.delete();
        clear_prediction();
        in_reset = 1'b1;
      end
      active_edges = 0;
      held_before  = 1'b0;
      return;
    end

    if (in_reset) begin
      in_reset          = 1'b0;
      first_active_edge = x;
    end
    active_edges++;
    last_edge = x;

    check_ports(cycle);
    enter_slot(cycle);
    regs.step(x, cycle);
    pending.push_back(cycle);
    ready_edge = longint'(x) - longint'(model_delay);
    check_ready_edges();
  endfunction

  function void clear_prediction();
    out_full       = 1'b0;
    out_data       = '0;
    status         = '0;
    irq_expected   = 1'b0;
    overflow_count = '0;
    foreach (peaks[stage]) begin
      peaks[stage] = '0;
      skips[stage] = '0;
    end
    stash_valid = 1'b0;
    holding     = 1'b0;
    hold_run    = 0;
  endfunction

  function void check_in_reset(hds_cfr_chain_cycle cycle);
    hds_log::check(!cycle.s_tready, "engine s_axis_tready high in reset");
    hds_log::check(!cycle.m_tvalid, "engine m_axis_tvalid high in reset");
    hds_log::check(!cycle.pready, "engine pready high in reset");
    hds_log::check(!cycle.irq, "engine irq high in reset");
  endfunction

  // Rules that hold whatever the model says
  function void check_ports(hds_cfr_chain_cycle cycle);
    hds_log::check(!cycle.control_unknown,
                   "unknown value on the engine's s_axis_tready, m_axis_tvalid, pready or irq");
    if (cycle.m_tvalid) begin
      hds_log::check(!cycle.data_unknown, "unknown value on the engine's m_axis_tdata");
    end
    hds_log::check(cycle.s_tready == regs.enable,
                   $sformatf("engine s_axis_tready %0d with ENABLE %0d", cycle.s_tready,
                             regs.enable));

    // A beat on offer that was not accepted stays on offer unchanged
    if (held_before) begin
      hds_log::check(cycle.m_tvalid && cycle.m_tdata == held_data_before,
                     $sformatf({"engine output beat 0x%08h not accepted at the edge before, ",
                                "now valid %0d data 0x%08h"}, held_data_before, cycle.m_tvalid,
                               cycle.m_tdata));
    end
    held_before      = cycle.m_tvalid && !cycle.m_tready;
    held_data_before = cycle.m_tdata;
  endfunction

  // --------------------------------------------------------------------------
  // Model
  // --------------------------------------------------------------------------
  function void enter_slot(hds_cfr_chain_cycle cycle);
    bit valid = cycle.accepted();
    int i     = valid ? int'($signed(cycle.s_tdata[15:0])) : 0;
    int q     = valid ? int'($signed(cycle.s_tdata[31:16])) : 0;
    if (valid) beats_in++;
    push(valid, regs.ptr, regs.epoch, i, q, cycle.edge_index);
  endfunction

  function void push(bit valid, bit tag, bit [3:0] epoch, int i, int q, longint unsigned x);
    int out_valid;
    int out_i;
    int out_q;
    int out_events;
    int returned;
    returned = hds_cfr_model_push(int'(valid), int'(tag), int'(epoch), i, q, out_valid, out_i,
                                  out_q, out_events);
    pushes++;
    pushed_valid.push_back(valid);
    if ((returned != 0) != (pushes > longint'(model_delay))) begin
      hds_log::error($sformatf("model returned %0d after %0d pushes with a delay of %0d",
                               returned, pushes, model_delay));
    end
    if (returned == 0) return;
    take(x - longint'(model_delay), out_valid != 0, out_i, out_q, out_events);
  endfunction

  // A slot that the model returns, with the edge at which it entered
  function void take(longint unsigned entry, bit valid, int i, int q, int slot_events);
    bit                    entered_valid = pushed_valid.pop_front();
    longint unsigned       load_edge = entry + CfrLatency - 1;
    longint unsigned       event_edge;
    hds_cfr_chain_events_t record;

    if (valid != entered_valid) begin
      hds_log::error($sformatf("model returned the slot of edge %0d with valid %0d, it entered %0d",
                               entry, valid, entered_valid));
    end
    arrivals[load_edge] = {valid, 16'(q), 16'(i)};

    for (int stage = 0; stage < CfrStages; stage++) begin
      if (slot_events[3 * stage + CfrEventPeak] || slot_events[3 * stage + CfrEventSkipped]) begin
        event_edge = entry + longint'(stage) * CfrStageLatency + CfrPeakEventEdge;
        record     = events.exists(event_edge) ? events[event_edge] : '0;
        record.peak[stage] = 1'b1;
        if (slot_events[3 * stage + CfrEventSkipped]) begin
          record.skip[stage] = 1'b1;
          record.status[CfrStSkipped] = 1'b1;
        end
        events[event_edge] = record;
      end
      if (slot_events[3 * stage + CfrEventSaturated]) begin
        event_edge = entry + longint'(stage + 1) * CfrStageLatency;
        record     = events.exists(event_edge) ? events[event_edge] : '0;
        record.status[CfrStSaturated] = 1'b1;
        events[event_edge] = record;
        saturated_total++;
      end
    end
  endfunction

  // At reset the model is run on with gap slots until it has returned every
  // slot that entered, so that the edges before the reset are checked too
  function void flush_model();
    longint unsigned x = last_edge;
    for (int index = 0; index < model_delay; index++) begin
      x++;
      push(1'b0, regs.ptr, regs.epoch, 0, 0, x);
    end
    ready_edge = longint'(last_edge);
    check_ready_edges();
  endfunction

  // --------------------------------------------------------------------------
  // Checks of the edges whose slots are all known
  // --------------------------------------------------------------------------
  function void check_ready_edges();
    while (pending.size() > 0 && longint'(pending[0].edge_index) <= ready_edge) begin
      check_edge(pending.pop_front());
    end
  endfunction

  function bit [31:0] deferred_value(bit [11:0] addr);
    int stage;
    if (addr == CfrRegStatus) return {26'h0, status};
    if (addr == CfrRegOverflowCount) return {16'h0, overflow_count};
    void'(hds_cfr_chain_regs::is_stage(addr, CfrRegStageCount, stage));
    if (stage >= CfrStages) return 32'h0;
    return {skips[stage], peaks[stage]};
  endfunction

  function void check_edge(hds_cfr_chain_cycle cycle);
    longint unsigned       y = cycle.edge_index;
    bit [32:0]             arrival = '0;
    bit                    overflow = 1'b0;
    hds_cfr_chain_events_t record = '0;
    real                   magnitude;

    checked_edge = y;

    // Output register and interrupt, registered at the edge before
    slots_checked++;
    if (cycle.m_tvalid != out_full || (out_full && cycle.m_tdata != out_data)) begin
      hds_log::error($sformatf({"engine output in the cycle before edge %0d: valid %0d data ",
                                "0x%08h, expected valid %0d data 0x%08h"}, y, cycle.m_tvalid,
                               cycle.m_tdata, out_full, out_data));
    end else begin
      hds_log::passed();
      if (out_full) valid_checked++;
    end
    hds_log::check(cycle.irq == irq_expected,
                   $sformatf("engine irq %0d before edge %0d, expected %0d (STATUS 0x%02h, INT_EN 0x%02h)",
                             cycle.irq, y, irq_expected, status, cycle.int_en_after));

    // APB read data, as it was after the edge before the setup phase
    if (cycle.read_setup) begin
      stash_valid = 1'b1;
      stash_addr  = cycle.paddr;
      stash_value = cycle.read_setup_deferred ? deferred_value(cycle.paddr)
                                              : cycle.read_setup_value;
    end
    if (cycle.read_done) begin
      if (!stash_valid || stash_addr != cycle.paddr) begin
        hds_log::error($sformatf("engine APB read of 0x%03h without its setup phase", cycle.paddr));
      end else if (!cycle.pslverr) begin
        reads_checked++;
        hds_log::check(!cycle.prdata_unknown, "unknown engine prdata at the end of a read");
        hds_log::check(cycle.prdata == stash_value,
                       $sformatf("engine APB read 0x%03h: 0x%08h, expected 0x%08h", cycle.paddr,
                                 cycle.prdata, stash_value));
      end
      stash_valid = 1'b0;
    end

    // The slot that reaches the output register at this edge
    if (arrivals.exists(y)) begin
      arrival = arrivals[y];
      arrivals.delete(y);
    end else if (y + 1 >= first_active_edge + CfrLatency) begin
      hds_log::error($sformatf("no model slot for the output register at edge %0d", y));
    end

    // Output register: loads unless it is full and not accepted
    if (!out_full || cycle.m_tready) begin
      if (out_full) begin
        beats_out++;
        if (holding) holding = 1'b0;
      end
      hold_run = 0;
      out_full = arrival[32];
      out_data = arrival[31:0];
      if (out_full) begin
        magnitude = $sqrt(real'($signed(out_data[15:0])) ** 2 + real'($signed(out_data[31:16])) ** 2);
        if (magnitude > max_magnitude) max_magnitude = magnitude;
      end
    end else begin
      hold_cycles++;
      hold_run++;
      if (hold_run > longest_hold) longest_hold = hold_run;
      if (!holding) begin
        holding = 1'b1;
        held_beats.push_back(out_data);
        held_edges.push_back(y);
      end
      if (arrival[32]) begin
        overflow = 1'b1;
        drops++;
        overflow_count++;
      end
    end

    // Status, counters and interrupt after this edge
    if (events.exists(y)) begin
      record = events[y];
      events.delete(y);
    end
    status = (status & ~cycle.status_clear) | cycle.status_set | record.status |
             (6'(overflow) << CfrStOverflow);
    for (int stage = 0; stage < CfrStages; stage++) begin
      if (record.peak[stage]) begin
        peaks[stage]++;
        peak_total[stage]++;
      end
      if (record.skip[stage]) begin
        skips[stage]++;
        skip_total[stage]++;
      end
    end
    irq_expected = (status & cycle.int_en_after) != 0;
  endfunction

  // --------------------------------------------------------------------------
  // End of test
  // --------------------------------------------------------------------------
  function void final_checks();
    if (pending.size() > longint'(model_delay) + 2) begin
      hds_log::error($sformatf("%0d engine edges were never checked", pending.size()));
    end
    for (int stage = 0; stage < CfrStages; stage++) begin
      hds_log::check(int'(peaks[stage]) == (hds_cfr_model_peaks(stage) & 16'hFFFF),
                     $sformatf("stage %0d: %0d peaks counted at their edges, the model counts %0d",
                               stage + 1, peaks[stage], hds_cfr_model_peaks(stage)));
      hds_log::check(int'(skips[stage]) == (hds_cfr_model_skips(stage) & 16'hFFFF),
                     $sformatf("stage %0d: %0d skips counted at their edges, the model counts %0d",
                               stage + 1, skips[stage], hds_cfr_model_skips(stage)));
    end
  endfunction

  function string summary();
    return $sformatf({"engine: %0d beats in, %0d out, %0d dropped, %0d hold cycles (longest %0d); ",
                      "%0d output cycles checked (%0d beats), %0d reads; peaks %0d/%0d, skips ",
                      "%0d/%0d, saturated slots %0d; largest output magnitude %.1f LSB"},
                     beats_in, beats_out, drops, hold_cycles, longest_hold, slots_checked,
                     valid_checked, reads_checked, peak_total[0], peak_total[1], skip_total[0],
                     skip_total[1], saturated_total, max_magnitude);
  endfunction
endclass
