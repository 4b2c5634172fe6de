// ============================================================================
// hds_dpd_cycle.svh : predistorter port values seen at one rising edge
// ============================================================================

class hds_dpd_cycle;
  longint unsigned edge_index;
  bit              rst_n;          // at the falling edge, for the outputs seen
  bit              edge_in_reset;  // reset at the falling edge or at the rising edge

  // Phase input and outputs
  bit              in_valid;
  bit [15:0]       in_phase1;
  bit [15:0]       in_phase2;
  bit              out_valid;
  bit [15:0]       out_phase1;
  bit [15:0]       out_phase2;
  bit [13:0]       out_i1;
  bit [13:0]       out_q1;
  bit [13:0]       out_i2;
  bit [13:0]       out_q2;

  // Feedback and strobe
  bit              fb_tvalid;
  bit              fb_tready;
  bit [31:0]       fb_tdata;
  bit              frame_strobe;

  // APB and interrupt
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

  // Unknown bits on control outputs, on presented data and on read data
  bit              control_unknown;
  bit              data_unknown;
  bit              prdata_unknown;

  function bit beat();
    return fb_tvalid && fb_tready;
  endfunction
endclass

// Listeners see every cycle record as soon as it is taken
class hds_dpd_cycle_listener;
  virtual function void observe(hds_dpd_cycle cycle);
  endfunction
endclass
