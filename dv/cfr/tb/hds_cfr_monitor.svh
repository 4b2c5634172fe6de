// ============================================================================
// hds_cfr_monitor.svh : samples every engine port once per cycle
// ============================================================================

// Drivers change inputs one nanosecond after a rising edge and every output
// is registered, so the values at the falling edge are those that the next
// rising edge samples, and the outputs that the previous edge registered.
class hds_cfr_monitor;
  virtual hds_sys_if       sys;
  virtual hds_stream_if    source_vif;
  virtual hds_stream_if    sink_vif;
  virtual hds_strobe_if    strobe_vif;
  virtual hds_apb_if       apb_vif;
  virtual hds_cfr_irq_if   irq_vif;

  mailbox #(hds_cfr_cycle) cycles;
  hds_cfr_cycle_listener   listeners[$];

  function new(virtual hds_sys_if sys, virtual hds_stream_if source_vif,
               virtual hds_stream_if sink_vif, virtual hds_strobe_if strobe_vif,
               virtual hds_apb_if apb_vif, virtual hds_cfr_irq_if irq_vif);
    this.sys        = sys;
    this.source_vif = source_vif;
    this.sink_vif   = sink_vif;
    this.strobe_vif = strobe_vif;
    this.apb_vif    = apb_vif;
    this.irq_vif    = irq_vif;
    this.cycles     = new();
  endfunction

  function void add_listener(hds_cfr_cycle_listener listener);
    listeners.push_back(listener);
  endfunction

  function hds_cfr_cycle sample();
    hds_cfr_cycle cycle = new();
    cycle.edge_index   = edge_now() + 1;
    cycle.rst_n        = sys.rst_n === 1'b1;

    cycle.s_tvalid     = source_vif.tvalid === 1'b1;
    cycle.s_tready     = source_vif.tready === 1'b1;
    cycle.s_tdata      = source_vif.tdata;
    cycle.m_tvalid     = sink_vif.tvalid === 1'b1;
    cycle.m_tready     = sink_vif.tready === 1'b1;
    cycle.m_tdata      = sink_vif.tdata;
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

    cycle.control_unknown = $isunknown({source_vif.tready, sink_vif.tvalid, apb_vif.pready,
                                        apb_vif.pslverr, irq_vif.irq});
    cycle.data_unknown    = $isunknown(sink_vif.tdata);
    cycle.prdata_unknown  = $isunknown(apb_vif.prdata);
    return cycle;
  endfunction

  task run();
    hds_cfr_cycle cycle;
    forever begin
      @(negedge sys.clk);
      cycle = sample();
      foreach (listeners[index]) listeners[index].observe(cycle);
      cycles.put(cycle);
    end
  endtask
endclass
