// ============================================================================
// hds_test_utils.svh : probes and sources shared by the tests
// ============================================================================

// Finds the edge that accepts the first beat and the edge that samples the
// first valid output
class hds_latency_probe extends hds_cycle_listener;
  bit              armed;
  longint unsigned accept_edge;
  longint unsigned output_edge;

  function void start();
    armed       = 1'b1;
    accept_edge = 0;
    output_edge = 0;
  endfunction

  virtual function void observe(hds_cycle cycle);
    if (!armed || !cycle.rst_n) return;
    if (accept_edge == 0 && cycle.accepted()) accept_edge = cycle.edge_index;
    if (accept_edge != 0 && output_edge == 0 && cycle.out_valid) output_edge = cycle.edge_index;
  endfunction

  function bit done();
    return output_edge != 0;
  endfunction

  function int latency();
    return int'(output_edge - accept_edge);
  endfunction
endclass

// Sample source with gaps at chosen edges; random payload otherwise
class hds_schedule_source extends hds_stream_source;
  bit              gap_edges[longint unsigned];
  longint unsigned stop_edge;
  bit              running;

  virtual function bit next_beat(longint unsigned edge_index, output bit [31:0] tdata);
    tdata = hds_stimulus::polar(0.0, 32000.0);
    if (!running || (stop_edge != 0 && edge_index >= stop_edge)) return 1'b0;
    return !gap_edges.exists(edge_index);
  endfunction
endclass

// Plant of the calibration tests: the feedback beat at edge m + delay is the
// sum of the two Cartesian branch samples registered at edge m, so the
// branch gains are equal and the fit is exact
class hds_sum_plant extends hds_stream_source;
  longint unsigned delay;
  bit [31:0]   words[longint unsigned];

  function new(longint unsigned delay);
    this.delay = delay;
  endfunction

  virtual function bit next_beat(longint unsigned edge_index, output bit [31:0] tdata);
    tdata = '0;
    if (!words.exists(edge_index - delay)) return 1'b1;
    tdata = words[edge_index - delay];
    words.delete(edge_index - delay);
    return 1'b1;
  endfunction
endclass

class hds_sum_plant_probe extends hds_cycle_listener;
  hds_sum_plant plant;

  function new(hds_sum_plant plant);
    this.plant = plant;
  endfunction

  virtual function void observe(hds_cycle cycle);
    int i_sum;
    int q_sum;
    if (!cycle.rst_n) begin
      plant.words.delete();
      return;
    end
    i_sum = int'($signed(cycle.i1)) + int'($signed(cycle.i2));
    q_sum = int'($signed(cycle.q1)) + int'($signed(cycle.q2));
    plant.words[cycle.edge_index - 1] = hds_stimulus::pack(i_sum, q_sum);
  endfunction
endclass
