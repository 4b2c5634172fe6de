// ============================================================================
// hds_cfr_config.svh : build and run settings of the engine's bench
// ============================================================================

class hds_cfr_config;
  int unsigned     stages;
  int unsigned     cpgs;
  int unsigned     half_length;
  longint unsigned stage_latency;
  longint unsigned latency;
  longint unsigned closure;
  string           test_name;
  string           out_dir;
  string           cases_dir;
  bit              verbose;

  function new(int unsigned stages, int unsigned cpgs, int unsigned half_length);
    this.stages        = stages;
    this.cpgs          = cpgs;
    this.half_length   = half_length;
    this.stage_latency = StageBaseLatency + half_length;
    this.latency       = 2 + stages * this.stage_latency;
    this.closure       = this.latency + half_length + 2;
    this.test_name     = "smoke";
    this.out_dir       = ".";
    this.cases_dir     = "dv/tests/cases";
  endfunction

  // Shipped builds by their parameters
  function string build_name();
    if (stages == 2 && cpgs == 8 && half_length == 32) return "default";
    if (stages == 1 && cpgs == 4 && half_length == 32) return "single";
    return $sformatf("S%0d_C%0d_M%0d", stages, cpgs, half_length);
  endfunction

  function bit [31:0] build_value();
    return {16'(latency), 2'b00, 6'(half_length), 4'(cpgs), 2'b00, 2'(stages)};
  endfunction
endclass
