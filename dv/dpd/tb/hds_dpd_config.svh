// ============================================================================
// hds_dpd_config.svh : build and run settings of the predistorter's bench
// ============================================================================

class hds_dpd_config;
  bit              cartesian;
  bit              adapt;
  longint unsigned latency;
  string           test_name;
  string           out_dir;
  bit              verbose;

  function new(bit cartesian, bit adapt);
    this.cartesian = cartesian;
    this.adapt     = adapt;
    this.latency   = cartesian ? 31 : 12;
    this.test_name = "smoke";
    this.out_dir   = ".";
  endfunction

  function string build_name();
    if (cartesian && adapt) return "default";
    if (!cartesian && !adapt) return "phase";
    return $sformatf("C%0d_A%0d", cartesian, adapt);
  endfunction

  function bit [31:0] build_value();
    return {16'(latency), 14'h0, adapt, cartesian};
  endfunction
endclass
