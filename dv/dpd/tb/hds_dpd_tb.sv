// ============================================================================
// hds_dpd_tb.sv : top-level testbench of the adaptive predistorter
// ============================================================================

module hds_dpd_tb #(
  parameter bit CARTESIAN = 1'b1,
  parameter bit ADAPT     = 1'b1
);
  timeunit 1ns;
  timeprecision 1ps;

  import hds_dpd_env_pkg::*;

  logic clk;

  // --------------------------------------------------------------------------
  // Interfaces and the design
  // --------------------------------------------------------------------------
  hds_sys_if     sys_if (.clk(clk));
  hds_dpd_in_if  in_if (.clk(clk));
  hds_dpd_out_if out_if (.clk(clk));
  hds_dpd_fb_if  fb_if (.clk(clk));
  hds_strobe_if  strobe_if (.clk(clk));
  hds_apb_if     apb_if (.clk(clk));

  // A netlist has its build fixed and takes no parameters
`ifdef HDS_NETLIST
  hds_dpd_top u_dut (
`else
  hds_dpd_top #(
    .CARTESIAN(CARTESIAN),
    .ADAPT    (ADAPT)
  ) u_dut (
`endif
    .clk           (clk),
    .rst_n         (sys_if.rst_n),
    .in_valid      (in_if.in_valid),
    .in_phase1     (in_if.in_phase1),
    .in_phase2     (in_if.in_phase2),
    .out_valid     (out_if.out_valid),
    .out_phase1    (out_if.out_phase1),
    .out_phase2    (out_if.out_phase2),
    .out_i1        (out_if.out_i1),
    .out_q1        (out_if.out_q1),
    .out_i2        (out_if.out_i2),
    .out_q2        (out_if.out_q2),
    .fb_axis_tdata (fb_if.tdata),
    .fb_axis_tvalid(fb_if.tvalid),
    .fb_axis_tready(fb_if.tready),
    .frame_strobe  (strobe_if.frame_strobe),
    .psel          (apb_if.psel),
    .penable       (apb_if.penable),
    .pwrite        (apb_if.pwrite),
    .paddr         (apb_if.paddr),
    .pwdata        (apb_if.pwdata),
    .pstrb         (apb_if.pstrb),
    .pprot         (apb_if.pprot),
    .pready        (apb_if.pready),
    .prdata        (apb_if.prdata),
    .pslverr       (apb_if.pslverr),
    .irq           (out_if.irq)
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
    string                              test_name;
    string                              out_dir;
    hds_dpd_config                      cfg;
    hds_dpd_env                         env;
    hds_dpd_base_test                   test;

    // Reset falls at 1 ns, so that asynchronous resets see an edge before the first clock
    sys_if.rst_n           = 1'b1;
    in_if.in_valid         = 1'b0;
    in_if.in_phase1        = 16'h4000;
    in_if.in_phase2        = 16'hC000;
    fb_if.tvalid           = 1'b0;
    fb_if.tdata            = '0;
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
    cfg           = new(CARTESIAN, ADAPT);
    cfg.test_name = test_name;
    cfg.out_dir   = out_dir;
    cfg.verbose   = $test$plusargs("HDS_VERBOSE");
    $display("test %s, build %s (CARTESIAN %0d, ADAPT %0d, latency %0d)", test_name,
             cfg.build_name(), CARTESIAN, ADAPT, cfg.latency);

    test = hds_dpd_tests_pkg::create_test(test_name);
    if (test == null) begin
      print_result(1'b0);
      $fatal(1, "unknown test %s", test_name);
    end else if (!test.applies(cfg)) begin
      print_result(1'b0);
      $fatal(1, "test %s does not apply to the %s build", test_name, cfg.build_name());
    end

    env = new(cfg, sys_if, in_if, out_if, fb_if, strobe_if, apb_if);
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
