// ============================================================================
// hds_sva_pkg.sv : failure count of the bound checkers
// ============================================================================

package hds_sva_pkg;

  // Every assertion of the checkers calls failed() before its $error, so that
  // a testbench can fold the count into its own result
  int unsigned failures;

  function automatic void failed();
    failures++;
  endfunction

endpackage
