// ============================================================================
// hds_cfr_sink_driver.svh : m_axis_tready of the receiver
// ============================================================================

// Ready is high unless an edge is listed low or a random window is open
class hds_cfr_sink_driver;
  virtual hds_stream_if vif;
  bit                   low_edges[longint unsigned];
  int unsigned          random_permille;  // chance that a window opens at an edge
  int unsigned          random_max_run;
  int unsigned          run_left;
  longint unsigned      low_cycles;

  function new(virtual hds_stream_if vif);
    this.vif            = vif;
    this.random_max_run = 1;
  endfunction

  // Ready low at the edges first to first + cycles - 1
  function void low_window(longint unsigned first, int unsigned cycles);
    for (longint unsigned index = first; index < first + cycles; index++) begin
      low_edges[index] = 1'b1;
    end
  endfunction

  function void random_windows(int unsigned permille, int unsigned max_run);
    random_permille = permille;
    random_max_run  = max_run == 0 ? 1 : max_run;
  endfunction

  function void stop_random();
    random_permille = 0;
    run_left        = 0;
  endfunction

  function bit ready_for(longint unsigned edge_index);
    if (low_edges.exists(edge_index)) begin
      low_edges.delete(edge_index);
      return 1'b0;
    end
    if (run_left == 0 && random_permille > 0 && $urandom_range(999) < random_permille) begin
      run_left = $urandom_range(1, random_max_run);
    end
    if (run_left > 0) begin
      run_left--;
      return 1'b0;
    end
    return 1'b1;
  endfunction

  task run();
    bit ready;
    forever begin
      @(posedge vif.clk);
      #1;
      ready = ready_for(edge_now() + 1);
      if (!ready) low_cycles++;
      vif.tready = ready;
    end
  endtask
endclass
