// ============================================================================
// hds_tb_result.svh : result line, error counts and watchdog of a bench top
// ============================================================================

// Included inside the top module of a testbench, which sets watchdog_limit
// from its test. The watchdog itself is in hds_tb_watchdog.svh.

// --------------------------------------------------------------------------
// Result, printed once
// --------------------------------------------------------------------------
bit result_printed;
int unsigned watchdog_limit = 400_000;

function automatic void print_result(bit pass);
  if (result_printed) return;
  result_printed = 1'b1;
  $display("HDS_RESULT %s", pass ? "PASS" : "FAIL");
endfunction

// Errors that the simulator itself counted, from $error in any scope. The
// count can be read only in a Verilator build, which runs on past an error.
function automatic int unsigned simulator_errors();
`ifdef VERILATOR
  return $c32("Verilated::threadContextp()->errorCount()");
`else
  return 0;
`endif
endfunction

// Failed assertions of the bound checkers, of which a netlist has none
function automatic int unsigned checker_failures();
`ifdef HDS_NETLIST
  return 0;
`else
  return hds_sva_pkg::failures;
`endif
endfunction
