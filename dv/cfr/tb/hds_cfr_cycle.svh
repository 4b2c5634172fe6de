// ============================================================================
// hds_cfr_cycle.svh : engine port values seen at one rising edge
// ============================================================================

class hds_cfr_cycle;
  longint unsigned edge_index;
  bit              rst_n;

  // Input and output streams
  bit              s_tvalid;
  bit              s_tready;
  bit [31:0]       s_tdata;
  bit              m_tvalid;
  bit              m_tready;
  bit [31:0]       m_tdata;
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
  bit              irq;

  // Unknown bits on the control outputs, on presented data and on read data
  bit              control_unknown;
  bit              data_unknown;
  bit              prdata_unknown;

  function bit accepted();
    return s_tvalid && s_tready;
  endfunction

  function bit setup_phase();
    return psel && !penable;
  endfunction

  function bit access_phase();
    return psel && penable;
  endfunction
endclass

// Listeners see every cycle record as soon as it is taken
class hds_cfr_cycle_listener;
  virtual function void observe(hds_cfr_cycle cycle);
  endfunction
endclass
