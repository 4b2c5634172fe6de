// ============================================================================
// hds_strobe_driver.svh : frame strobe pulses
// ============================================================================

class hds_strobe_driver;
  virtual hds_strobe_if vif;
  int unsigned          pulses;

  function new(virtual hds_strobe_if vif);
    this.vif = vif;
  endfunction

  // High for the given number of edges from the next one; each edge is one event
  task pulse(int unsigned cycles = 1);
    next_drive();
    vif.frame_strobe = 1'b1;
    repeat (cycles) @(posedge vif.clk);
    #1;
    vif.frame_strobe = 1'b0;
    pulses += cycles;
  endtask

  // High at edge edge_index exactly; returns one nanosecond after that edge
  task pulse_at(longint unsigned edge_index);
    if (edge_now() + 1 > edge_index) begin
      hds_log::error($sformatf("strobe for edge %0d asked too late", edge_index));
      return;
    end
    while (edge_now() + 1 < edge_index) begin
      @(posedge vif.clk);
      #1;
    end
    vif.frame_strobe = 1'b1;
    @(posedge vif.clk);
    #1;
    vif.frame_strobe = 1'b0;
    pulses++;
  endtask

  function void clear();
    vif.frame_strobe = 1'b0;
  endfunction

  // Waits for the next drive point unless already one nanosecond after an edge
  local task next_drive();
    if (!at_drive_point()) begin
      @(posedge vif.clk);
      #1;
    end
  endtask
endclass
