// ============================================================================
// hds_cal_top_env.svh : plant, block reference and top-level tasks
// ============================================================================

// ----------------------------------------------------------------------------
// Output prediction for a plant without delay
// ----------------------------------------------------------------------------
// The output register takes the slot whose beat was sampled at edge n at
// edge n + L - 1. A plant whose beat is sampled at the same edge as the
// reference (d = 0) needs those outputs one cycle early, so they are computed
// with the bit-exact model from the slot and the bank copies that its tags
// name.
class hds_cal_predictor extends hds_cycle_listener;
  hds_env          env;
  bit [31:0]       slot_tdata[longint unsigned];
  bit              slot_valid[longint unsigned];
  bit [15:0]       slot_gain[longint unsigned];
  hds_branch_set   slot_set[longint unsigned];
  longint unsigned live_edge;   // first edge after the last reset

  function new(hds_env environment);
    env = environment;
  endfunction

  virtual function void observe(hds_cycle cycle);
    longint unsigned edge_index = cycle.edge_index;
    if (!cycle.rst_n) begin
      slot_tdata.delete();
      slot_valid.delete();
      slot_gain.delete();
      slot_set.delete();
      live_edge = edge_index + 1;
      return;
    end
    // The register model has taken every edge before this one
    slot_valid[edge_index] = cycle.accepted();
    slot_tdata[edge_index] = cycle.accepted() ? cycle.s_tdata : 32'h0;
    slot_gain[edge_index]  = env.regs.active_gain();
    slot_set[edge_index]   = env.regs.active_branch();
    if (slot_valid.exists(edge_index - 1000)) begin
      slot_valid.delete(edge_index - 1000);
      slot_tdata.delete(edge_index - 1000);
      slot_gain.delete(edge_index - 1000);
      slot_set.delete(edge_index - 1000);
    end
  endfunction

  // Branch outputs that the output register takes at edge n
  function void outputs(longint unsigned n, output int i1, output int q1, output int i2,
                        output int q2);
    longint unsigned entry = n + 1 - env.cfg.latency;
    int              phase1;
    int              phase2;
    int              flags;
    hds_branch_set   set;
    if (entry < live_edge || !slot_valid.exists(entry)) begin
      i1 = 0;
      q1 = CartAmplitude;
      i2 = 0;
      q2 = -CartAmplitude;
      return;
    end
    set = slot_set[entry];
    if (!set.known) begin
      hds_log::error($sformatf("plant prediction for edge %0d: bank set not read back yet", n));
    end
    hds_model_sample(int'(slot_tdata[entry]), int'(slot_valid[entry]), int'(slot_gain[entry]),
                     int'(set.a1), int'(set.a2), int'(set.offset1), int'(set.offset2), phase1,
                     phase2, i1, q1, i2, q2, flags);
  endfunction
endclass

// ----------------------------------------------------------------------------
// Feedback source: the plant driven by the branch outputs
// ----------------------------------------------------------------------------
// The plant steps at 0.5 ns after every rising edge, when the outputs that
// the edge registered are visible, and prepares the beat that the stream
// driver offers for the next edge.
class hds_cal_feedback extends hds_stream_source;
  hds_env           env;
  hds_cal_plant     plant;
  hds_cal_predictor predictor;
  bit               predict;          // latency 0: outputs from the model
  bit               keep_line;        // the delay line runs on through a reset
  bit               silent;           // receiver returns zero
  bit               next_valid;
  bit [31:0]        next_data;
  bit               offered;
  int unsigned      max_queue;

  function new(hds_env environment, longint unsigned seed);
    env       = environment;
    plant     = new(seed);
    predictor = new(environment);
    env.monitor.add_listener(predictor);
  endfunction

  virtual function bit next_beat(longint unsigned edge_index, output bit [31:0] tdata);
    tdata   = next_valid ? next_data : 32'h0;
    offered = next_valid;
    return next_valid;
  endfunction

  task run();
    int  i1;
    int  q1;
    int  i2;
    int  q2;
    bit  in_reset;
    bit  accepted;
    forever begin
      @(posedge env.sys.clk);
      accepted = offered && env.feedback.ready_before_edge;
      #0.5ns;
      in_reset = env.sys.rst_n !== 1'b1;
      if (predict) begin
        predictor.outputs(edge_now() + 1, i1, q1, i2, q2);
        if (in_reset) plant.clear();
        plant.latency = 1;
      end else begin
        i1 = int'($signed(env.out_vif.out_i1));
        q1 = int'($signed(env.out_vif.out_q1));
        i2 = int'($signed(env.out_vif.out_i2));
        q2 = int'($signed(env.out_vif.out_q2));
      end
      if (silent) begin
        i1 = 0;
        q1 = 0;
        i2 = 0;
        q2 = 0;
      end
      plant.step(i1, q1, i2, q2, in_reset && !keep_line, accepted);
      next_valid = plant.tvalid && !in_reset;
      // A silent receiver returns exact zeros, without the plant's noise
      next_data  = silent ? 32'h0 : plant.tdata;
      if (plant.fifo.size() > max_queue) max_queue = plant.fifo.size();
    end
  endtask
endclass

// ----------------------------------------------------------------------------
// Block reference at the ports
// ----------------------------------------------------------------------------
// Runs one edge behind the monitor, since the reference presented at edge e
// is seen in the cycle after it.
class hds_cal_block_listener extends hds_cycle_listener;
  hds_env            env;
  hds_cal_sums_model sums;
  hds_cycle          previous;
  bit                previous_enable;   // settings that the unit sampled at the previous edge
  int                previous_delay;
  block_t            blocks[$];         // completed blocks, f holding the end edge
  longint unsigned   restarts;
  longint unsigned   last_restart_edge;
  bit                synced;            // a reset has been taken, so the sums follow the unit

  function new(hds_env environment);
    env  = environment;
    sums = new();
  endfunction

  virtual function void observe(hds_cycle cycle);
    ref_word_t word;
    if (previous != null) begin
      word.valid = cycle.out_valid;
      word.i1    = cycle.i1;
      word.q1    = cycle.q1;
      word.i2    = cycle.i2;
      word.q2    = cycle.q2;
      if (sums.at_edge(longint'(previous.edge_index), !previous.rst_n, word,
                       previous.fb_accepted(), int'($signed(previous.f_tdata[15:0])),
                       int'($signed(previous.f_tdata[31:16])), previous_enable,
                       previous_delay)) begin
        restarts++;
        last_restart_edge = previous.edge_index;
      end
      if (!previous.rst_n) synced = 1'b1;
      while (sums.ended.size() != 0) blocks.push_back(sums.ended.pop_front());
    end
    // The register model has taken the edges before this cycle, so its
    // settings are those that the unit samples at this cycle's edge
    previous        = cycle;
    previous_enable = env.regs.cal_en;
    previous_delay  = int'(env.regs.cal_delay);
  endfunction
endclass

// Block sums of the reference after the edge that the listener last took,
// which is the edge before the one that the register model takes next
class hds_cal_sum_view extends hds_sum_view;
  hds_cal_block_listener listener;

  function new(hds_cal_block_listener listener);
    this.listener = listener;
  endfunction

  virtual function bit ready();
    return listener.synced;
  endfunction

  virtual function bit [47:0] value(int index);
    return 48'(listener.sums.visible[index]);
  endfunction
endclass

// ----------------------------------------------------------------------------
// Looping sample source
// ----------------------------------------------------------------------------
class hds_cal_loop_source extends hds_stream_source;
  bit [31:0]   words[$];
  int unsigned position;
  bit          running;
  real         gap_rate;

  virtual function bit next_beat(longint unsigned edge_index, output bit [31:0] tdata);
    tdata = '0;
    if (!running || words.size() == 0) return 1'b0;
    if (gap_rate > 0.0 && hds_stimulus::uniform() < gap_rate) return 1'b0;
    tdata = words[position];
    position = (position + 1) % words.size();
    return 1'b1;
  endfunction
endclass
