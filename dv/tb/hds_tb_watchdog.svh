// ============================================================================
// hds_tb_watchdog.svh : cycle watchdog of a bench top
// ============================================================================

// Included at the end of the top module, after its test process, because the
// order of the initial blocks seeds each one's random numbers.

initial begin : watchdog
  automatic int unsigned cycles = 0;
  forever begin
    @(posedge clk);
    cycles++;
    if (cycles > watchdog_limit) begin
      print_result(1'b0);
      $fatal(1, "watchdog: no end after %0d cycles", watchdog_limit);
    end
  end
end
