// ============================================================================
// hds_cfr_chain_cycle.svh : engine port values at one rising edge
// ============================================================================

class hds_cfr_chain_cycle;
  longint unsigned edge_index;
  bit              rst_n;

  // Input port
  bit              s_tvalid;
  bit              s_tready;
  bit [31:0]       s_tdata;

  // Output port, which is the separator's input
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

  // Unknown bits on the control outputs, the output data and the read data
  bit              control_unknown;
  bit              data_unknown;
  bit              prdata_unknown;

  // Register effects at this edge, filled in by the register model
  bit [5:0]        status_set;
  bit [5:0]        status_clear;
  bit [5:0]        int_en_after;
  bit              read_setup;
  bit              read_setup_deferred;  // STATUS or a counter, predicted with the slots
  bit [31:0]       read_setup_value;
  bit              read_done;

  function bit accepted();
    return s_tvalid && s_tready;
  endfunction

  function bit delivered();
    return m_tvalid && m_tready;
  endfunction
endclass
