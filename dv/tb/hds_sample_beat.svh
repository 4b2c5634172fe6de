// ============================================================================
// hds_sample_beat.svh : one stream beat with the gap before it
// ============================================================================

class hds_sample_beat;
  bit [31:0]   tdata;
  int unsigned gap;       // cycles without tvalid before the beat is offered
  bit          gap_only;  // a gap with no beat after it

  function new(bit [31:0] tdata = '0, int unsigned gap = 0, bit gap_only = 1'b0);
    this.tdata    = tdata;
    this.gap      = gap;
    this.gap_only = gap_only;
  endfunction
endclass

// Per-cycle beat source, asked whenever the driver's queue is empty
class hds_stream_source;
  virtual function bit next_beat(longint unsigned edge_index, output bit [31:0] tdata);
    tdata = '0;
    return 1'b0;
  endfunction
endclass
