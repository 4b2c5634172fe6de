// ============================================================================
// hds_dpd_monitor.svh : samples every predistorter port once per cycle
// ============================================================================

// Drivers change inputs one nanosecond after a rising edge and every output
// is registered, so the values at the falling edge are those that the next
// rising edge samples, and the outputs that the previous edge registered.
// The feedback driver moves first, at the same falling edge.
class hds_dpd_monitor;
  virtual hds_sys_if       sys;
  virtual hds_dpd_in_if    in_vif;
  virtual hds_dpd_out_if   out_vif;
  virtual hds_dpd_fb_if    fb_vif;
  virtual hds_strobe_if    strobe_vif;
  virtual hds_apb_if       apb_vif;
  hds_dpd_fb_driver        fb;

  mailbox #(hds_dpd_cycle) cycles;
  hds_dpd_cycle_listener   listeners[$];

  function new(virtual hds_sys_if sys, virtual hds_dpd_in_if in_vif,
               virtual hds_dpd_out_if out_vif, virtual hds_dpd_fb_if fb_vif,
               virtual hds_strobe_if strobe_vif, virtual hds_apb_if apb_vif,
               hds_dpd_fb_driver fb);
    this.sys        = sys;
    this.in_vif     = in_vif;
    this.out_vif    = out_vif;
    this.fb_vif     = fb_vif;
    this.strobe_vif = strobe_vif;
    this.apb_vif    = apb_vif;
    this.fb         = fb;
    this.cycles     = new();
  endfunction

  function void add_listener(hds_dpd_cycle_listener listener);
    listeners.push_back(listener);
  endfunction

  function hds_dpd_cycle sample();
    hds_dpd_cycle cycle = new();
    cycle.edge_index   = edge_now() + 1;
    cycle.rst_n        = sys.rst_n === 1'b1;

    cycle.in_valid     = in_vif.in_valid === 1'b1;
    cycle.in_phase1    = in_vif.in_phase1;
    cycle.in_phase2    = in_vif.in_phase2;
    cycle.out_valid    = out_vif.out_valid === 1'b1;
    cycle.out_phase1   = out_vif.out_phase1;
    cycle.out_phase2   = out_vif.out_phase2;
    cycle.out_i1       = out_vif.out_i1;
    cycle.out_q1       = out_vif.out_q1;
    cycle.out_i2       = out_vif.out_i2;
    cycle.out_q2       = out_vif.out_q2;

    cycle.fb_tvalid    = fb_vif.tvalid === 1'b1;
    cycle.fb_tready    = fb_vif.tready === 1'b1;
    cycle.fb_tdata     = fb_vif.tdata;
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
    cycle.irq          = out_vif.irq === 1'b1;

    cycle.control_unknown = $isunknown({out_vif.out_valid, fb_vif.tready, apb_vif.pready,
                                        apb_vif.pslverr, out_vif.irq});
    cycle.data_unknown    = $isunknown({out_vif.out_phase1, out_vif.out_phase2, out_vif.out_i1,
                                        out_vif.out_q1, out_vif.out_i2, out_vif.out_q2});
    cycle.prdata_unknown  = $isunknown(apb_vif.prdata);
    return cycle;
  endfunction

  task run();
    hds_dpd_cycle cycle;
    forever begin
      @(negedge sys.clk);
      fb.step(edge_now() + 1);
      cycle = sample();

      // A reset asserted in the second half of the cycle still takes the edge
      @(posedge sys.clk);
      cycle.edge_in_reset = !cycle.rst_n || sys.rst_n !== 1'b1;
      foreach (listeners[index]) listeners[index].observe(cycle);
      cycles.put(cycle);
    end
  endtask
endclass
