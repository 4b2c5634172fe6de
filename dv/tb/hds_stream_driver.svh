// ============================================================================
// hds_stream_driver.svh : AXI4-Stream source of samples or feedback
// ============================================================================

// The driver only offers beats. A beat stays on offer, with tvalid high and
// tdata unchanged, until an edge finds tready high.
class hds_stream_driver;
  string                name;
  virtual hds_stream_if vif;
  hds_sample_beat       queue[$];
  hds_stream_source     source;

  int unsigned          accepted_beats;
  bit                   offering;
  bit [31:0]            offer_data;
  bit                   front_started;
  int unsigned          gap_left;
  bit                   ready_before_edge;

  function new(string name, virtual hds_stream_if vif);
    this.name = name;
    this.vif  = vif;
  endfunction

  // --------------------------------------------------------------------------
  // Queue
  // --------------------------------------------------------------------------
  function void push(bit [31:0] tdata, int unsigned gap = 0);
    hds_sample_beat beat = new(tdata, gap, 1'b0);
    queue.push_back(beat);
  endfunction

  function void push_gap(int unsigned cycles);
    hds_sample_beat beat = new('0, cycles, 1'b1);
    if (cycles > 0) queue.push_back(beat);
  endfunction

  function void push_beat(hds_sample_beat beat);
    queue.push_back(beat);
  endfunction

  // Drops the queue and the beat on offer, as a source does on its own reset
  function void flush();
    queue.delete();
    offering      = 1'b0;
    front_started = 1'b0;
    gap_left      = 0;
  endfunction

  function bit busy();
    return offering || queue.size() > 0;
  endfunction

  function int unsigned queued();
    return queue.size();
  endfunction

  // --------------------------------------------------------------------------
  // Next beat: gap of the queue's front, then the front itself
  // --------------------------------------------------------------------------
  function void load_next(longint unsigned edge_index);
    while (!offering && queue.size() > 0) begin
      if (!front_started) begin
        front_started = 1'b1;
        gap_left      = queue[0].gap;
      end
      if (gap_left > 0) begin
        gap_left--;
        return;
      end
      front_started = 1'b0;
      if (!queue[0].gap_only) begin
        offering   = 1'b1;
        offer_data = queue[0].tdata;
      end
      void'(queue.pop_front());
    end
    if (!offering && queue.size() == 0 && source != null) begin
      offering = source.next_beat(edge_index, offer_data);
    end
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (offering && ready_before_edge) begin
        offering = 1'b0;
        accepted_beats++;
      end
      #1;
      load_next(edge_now() + 1);
      vif.tvalid = offering;
      vif.tdata  = offering ? offer_data : $urandom();
      @(negedge vif.clk);
      ready_before_edge = vif.tready === 1'b1;
    end
  endtask
endclass
