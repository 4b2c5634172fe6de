// ============================================================================
// hds_cfr_tb.sv : top-level testbench of the crest-factor reduction engine
// ============================================================================

module hds_cfr_tb #(
  parameter int unsigned STAGES      = 2,
  parameter int unsigned CPGS        = 8,
  parameter int unsigned HALF_LENGTH = 32
);
  timeunit 1ns;
  timeprecision 1ps;

  import hds_cfr_env_pkg::*;

  logic clk;

  // --------------------------------------------------------------------------
  // Interfaces and the design
  // --------------------------------------------------------------------------
  hds_sys_if     sys_if (.clk(clk));
  hds_stream_if  source_if (.clk(clk));
  hds_stream_if  sink_if (.clk(clk));
  hds_strobe_if  strobe_if (.clk(clk));
  hds_apb_if     apb_if (.clk(clk));
  hds_cfr_irq_if irq_if (.clk(clk));

  // A netlist has its build fixed and takes no parameters
`ifdef HDS_NETLIST
  hds_cfr_top u_dut (
`else
  hds_cfr_top #(
    .STAGES     (STAGES),
    .CPGS       (CPGS),
    .HALF_LENGTH(HALF_LENGTH)
  ) u_dut (
`endif
    .clk          (clk),
    .rst_n        (sys_if.rst_n),
    .s_axis_tdata (source_if.tdata),
    .s_axis_tvalid(source_if.tvalid),
    .s_axis_tready(source_if.tready),
    .m_axis_tdata (sink_if.tdata),
    .m_axis_tvalid(sink_if.tvalid),
    .m_axis_tready(sink_if.tready),
    .frame_strobe (strobe_if.frame_strobe),
    .psel         (apb_if.psel),
    .penable      (apb_if.penable),
    .pwrite       (apb_if.pwrite),
    .paddr        (apb_if.paddr),
    .pwdata       (apb_if.pwdata),
    .pstrb        (apb_if.pstrb),
    .pprot        (apb_if.pprot),
    .pready       (apb_if.pready),
    .prdata       (apb_if.prdata),
    .pslverr      (apb_if.pslverr),
    .irq          (irq_if.irq)
  );

  // --------------------------------------------------------------------------
  // Clock, 80 MHz
  // --------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2.0) clk = ~clk;
  end

  `include "hds_tb_result.svh"

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  initial begin : test_flow
    string                           test_name;
    string                           out_dir;
    string                           cases_dir;
    hds_cfr_config                   cfg;
    hds_cfr_env                      env;
    hds_cfr_base_test                test;

    // Reset falls at 1 ns, so that asynchronous resets see an edge before the first clock
    sys_if.rst_n           = 1'b1;
    source_if.tvalid       = 1'b0;
    source_if.tdata        = '0;
    sink_if.tready         = 1'b1;
    strobe_if.frame_strobe = 1'b0;
    apb_if.psel            = 1'b0;
    apb_if.penable         = 1'b0;
    apb_if.pwrite          = 1'b0;
    apb_if.paddr           = '0;
    apb_if.pwdata          = '0;
    apb_if.pstrb           = '0;
    apb_if.pprot           = '0;

    #1;
    sys_if.rst_n = 1'b0;

    if (!$value$plusargs("HDS_TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("HDS_OUT=%s", out_dir)) out_dir = ".";
    cfg           = new(STAGES, CPGS, HALF_LENGTH);
    cfg.test_name = test_name;
    cfg.out_dir   = out_dir;
    if ($value$plusargs("HDS_CASES=%s", cases_dir)) cfg.cases_dir = cases_dir;
    cfg.verbose = $test$plusargs("HDS_VERBOSE");
    $display("test %s, build %s (STAGES %0d, CPGS %0d, HALF_LENGTH %0d, latency %0d)",
             test_name, cfg.build_name(), STAGES, CPGS, HALF_LENGTH, cfg.latency);

    test = hds_cfr_tests_pkg::create_test(test_name);
    if (test == null) begin
      print_result(1'b0);
      $fatal(1, "unknown test %s", test_name);
    end else if (!test.applies(cfg)) begin
      print_result(1'b0);
      $fatal(1, "test %s does not apply to the %s build", test_name, cfg.build_name());
    end

    env = new(cfg, sys_if, source_if, sink_if, strobe_if, apb_if, irq_if);
    test.attach(env);
    watchdog_limit = test.watchdog_cycles();
    env.start();
    test.run();
    env.finish();

    // Let the checkers of the last edges report before the verdict
    @(negedge clk);
    #1;

    $display("%0d checks, %0d errors, %0d failed assertions, %0d simulator errors",
             hds_log::checks, hds_log::errors, checker_failures(), simulator_errors());
    if (hds_log::checks == 0) $error("the test checked nothing");
    if (hds_log::errors == 0 && hds_log::checks > 0 && checker_failures() == 0 &&
        simulator_errors() == 0) begin
      print_result(1'b1);
      $finish;
    end else begin
      print_result(1'b0);
      $fatal(1, "test %s failed", test_name);
    end
  end

  // --------------------------------------------------------------------------
  // Watchdog
  // --------------------------------------------------------------------------
  `include "hds_tb_watchdog.svh"

endmodule

// Cover points bind to RTL signals, which a netlist does not have
`ifndef HDS_NETLIST
`include "hds_cfr_coverage.svh"
`endif
