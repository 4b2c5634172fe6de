// ============================================================================
// hds_monitor.svh : samples every port once per cycle
// ============================================================================

// Listeners see every cycle record as soon as it is taken
class hds_cycle_listener;
  virtual function void observe(hds_cycle cycle);
  endfunction
endclass

// Drivers change inputs one nanosecond after a rising edge and every output
// is registered, so the values at the falling edge are those that the next
// rising edge samples, and the outputs that the previous edge registered.
class hds_monitor;
  virtual hds_sys_if    sys;
  virtual hds_stream_if sample_vif;
  virtual hds_stream_if feedback_vif;
  virtual hds_strobe_if strobe_vif;
  virtual hds_apb_if    apb_vif;
  virtual hds_out_if    out_vif;

  mailbox #(hds_cycle)  cycles;
  hds_cycle_listener    listeners[$];
  hds_cycle             last;

  function new(virtual hds_sys_if sys, virtual hds_stream_if sample_vif,
               virtual hds_stream_if feedback_vif, virtual hds_strobe_if strobe_vif,
               virtual hds_apb_if apb_vif, virtual hds_out_if out_vif);
    this.sys          = sys;
    this.sample_vif   = sample_vif;
    this.feedback_vif = feedback_vif;
    this.strobe_vif   = strobe_vif;
    this.apb_vif      = apb_vif;
    this.out_vif      = out_vif;
    this.cycles       = new();
  endfunction

  function void add_listener(hds_cycle_listener listener);
    listeners.push_back(listener);
  endfunction

  function hds_cycle sample();
    hds_cycle cycle = new();
    cycle.edge_index   = edge_now() + 1;
    cycle.rst_n        = sys.rst_n === 1'b1;

    cycle.s_tvalid     = sample_vif.tvalid === 1'b1;
    cycle.s_tready     = sample_vif.tready === 1'b1;
    cycle.s_tdata      = sample_vif.tdata;
    cycle.f_tvalid     = feedback_vif.tvalid === 1'b1;
    cycle.f_tready     = feedback_vif.tready === 1'b1;
    cycle.f_tdata      = feedback_vif.tdata;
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

    cycle.out_valid    = out_vif.out_valid === 1'b1;
    cycle.phase1       = out_vif.out_phase1;
    cycle.phase2       = out_vif.out_phase2;
    cycle.i1           = out_vif.out_i1;
    cycle.q1           = out_vif.out_q1;
    cycle.i2           = out_vif.out_i2;
    cycle.q2           = out_vif.out_q2;
    cycle.irq          = out_vif.irq === 1'b1;

    cycle.control_unknown = $isunknown({sample_vif.tready, feedback_vif.tready, apb_vif.pready,
                                        out_vif.out_valid, out_vif.irq});
    cycle.prdata_unknown  = $isunknown({apb_vif.prdata, apb_vif.pslverr});
    cycle.data_unknown    = $isunknown({out_vif.out_phase1, out_vif.out_phase2, out_vif.out_i1,
                                        out_vif.out_q1, out_vif.out_i2, out_vif.out_q2});
    return cycle;
  endfunction

  task run();
    forever begin
      @(negedge sys.clk);
      last = sample();
      foreach (listeners[index]) listeners[index].observe(last);
      cycles.put(last);
    end
  endtask
endclass
