// ============================================================================
// hds_log.svh : error and check counting of the testbench
// ============================================================================

class hds_log;
  static int unsigned errors;
  static int unsigned checks;
  static int unsigned warnings;

  // Every mismatch is an $error, so the simulator exits non-zero. The text of
  // errors past the limit is left out to keep the log readable.
  static function void error(string message);
    errors++;
    if (errors <= ErrorTextLimit) begin
      $error("[edge %0d] %s", edge_label(), message);
    end else begin
      $error("error %0d (text left out)", errors);
    end
  endfunction

  static function void check(bit condition, string message);
    checks++;
    if (!condition) error(message);
  endfunction

  static function void passed();
    checks++;
  endfunction

  static function void info(string message);
    $display("[edge %0d] %s", edge_label(), message);
  endfunction

  static function void warn(string message);
    warnings++;
    $display("[edge %0d] warning: %s", edge_label(), message);
  endfunction
endclass
