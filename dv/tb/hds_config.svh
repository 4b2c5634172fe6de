// ============================================================================
// hds_config.svh : build and run settings
// ============================================================================

class hds_config;
  bit              cartesian;
  bit              cal;
  longint unsigned latency;
  longint unsigned output_delay;   // accepting edge to the edge that loads the output register
  bit              diagnostic;
  string           test_name;
  string           out_dir;
  bit              dump_samples;
  bit              verbose;

  function new(bit cartesian, bit cal);
    this.cartesian       = cartesian;
    this.cal             = cal;
    this.latency         = cartesian ? LatencyCartesian : LatencyPhaseOnly;
    this.output_delay    = this.latency - 1;
    this.test_name       = "smoke";
    this.out_dir         = ".";
    this.dump_samples    = 1'b1;
  endfunction

  function string build_name();
    return cartesian ? "default" : "phase";
  endfunction
endclass
