// ============================================================================
// hds_cycle.svh : port values seen by the design at one rising edge
// ============================================================================

class hds_cycle;
  longint unsigned edge_index;
  bit              rst_n;

  // Sample and feedback streams
  bit              s_tvalid;
  bit              s_tready;
  bit [31:0]       s_tdata;
  bit              f_tvalid;
  bit              f_tready;
  bit [31:0]       f_tdata;
  bit              frame_strobe;

  // APB
  bit              psel;
  bit              penable;
  bit              pwrite;
  bit [11:0]       paddr;
  bit [31:0]       pwdata;
  bit [3:0]        pstrb;
  bit              pready;
  bit [31:0]       prdata;
  bit              pslverr;

  // Outputs registered at the previous edge
  bit              out_valid;
  bit [15:0]       phase1;
  bit [15:0]       phase2;
  bit [13:0]       i1;
  bit [13:0]       q1;
  bit [13:0]       i2;
  bit [13:0]       q2;
  bit              irq;

  // Unknown bits on the control outputs and on the branch outputs
  bit              control_unknown;
  bit              data_unknown;
  bit              prdata_unknown;

  function bit accepted();
    return s_tvalid && s_tready;
  endfunction

  function bit apb_done();
    return psel && penable && pready;
  endfunction

  function bit fb_accepted();
    return f_tvalid && f_tready;
  endfunction
endclass
