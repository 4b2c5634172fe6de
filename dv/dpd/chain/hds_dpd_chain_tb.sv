// ============================================================================
// hds_dpd_chain_tb.sv : engine, separator, predistorter and plant
// ============================================================================

module hds_dpd_chain_tb;
  timeunit 1ns;
  timeprecision 1ps;

  import hds_env_pkg::*;
  import hds_cfr_chain_pkg::*;
  import hds_dpd_chain_pkg::*;

  logic clk;

  // --------------------------------------------------------------------------
  // Interfaces
  // --------------------------------------------------------------------------
  // Engine
  hds_sys_if           engine_sys_if (.clk(clk));
  hds_stream_if        engine_in_if (.clk(clk));
  hds_strobe_if        engine_strobe_if (.clk(clk));
  hds_apb_if           engine_apb_if (.clk(clk));
  hds_cfr_chain_irq_if engine_irq_if (.clk(clk));

  // Engine output into the separator's sample input
  hds_stream_if        link_if (.clk(clk));

  // Separator
  hds_sys_if           separator_sys_if (.clk(clk));
  hds_stream_if        feedback_if (.clk(clk));
  hds_strobe_if        separator_strobe_if (.clk(clk));
  hds_apb_if           separator_apb_if (.clk(clk));
  hds_out_if           out_if (.clk(clk));

  // The separator's environment drives no sample input of its own here
  hds_stream_if        unused_sample_if (.clk(clk));

  // Predistorter, fed by the separator's outputs
  hds_sys_if           dpd_sys_if (.clk(clk));
  hds_dpd_in_if        dpd_in_if (.clk(clk));
  hds_dpd_out_if       dpd_out_if (.clk(clk));
  hds_dpd_fb_if        dpd_fb_if (.clk(clk));
  hds_strobe_if        dpd_strobe_if (.clk(clk));
  hds_apb_if           dpd_apb_if (.clk(clk));

  always @* begin
    dpd_in_if.in_valid  = out_if.out_valid;
    dpd_in_if.in_phase1 = out_if.out_phase1;
    dpd_in_if.in_phase2 = out_if.out_phase2;
  end

  // --------------------------------------------------------------------------
  // Engine, default build
  // --------------------------------------------------------------------------
  hds_cfr_top #(
    .STAGES     (CfrStages),
    .CPGS       (CfrCpgs),
    .HALF_LENGTH(CfrHalfLength)
  ) u_engine (
    .clk          (clk),
    .rst_n        (engine_sys_if.rst_n),
    .s_axis_tdata (engine_in_if.tdata),
    .s_axis_tvalid(engine_in_if.tvalid),
    .s_axis_tready(engine_in_if.tready),
    .m_axis_tdata (link_if.tdata),
    .m_axis_tvalid(link_if.tvalid),
    .m_axis_tready(link_if.tready),
    .frame_strobe (engine_strobe_if.frame_strobe),
    .psel         (engine_apb_if.psel),
    .penable      (engine_apb_if.penable),
    .pwrite       (engine_apb_if.pwrite),
    .paddr        (engine_apb_if.paddr),
    .pwdata       (engine_apb_if.pwdata),
    .pstrb        (engine_apb_if.pstrb),
    .pprot        (engine_apb_if.pprot),
    .pready       (engine_apb_if.pready),
    .prdata       (engine_apb_if.prdata),
    .pslverr      (engine_apb_if.pslverr),
    .irq          (engine_irq_if.irq)
  );

  // --------------------------------------------------------------------------
  // Separator, default build
  // --------------------------------------------------------------------------
  hds_top #(
    .CARTESIAN(1'b1),
    .CAL      (1'b1)
  ) u_separator (
    .clk           (clk),
    .rst_n         (separator_sys_if.rst_n),
    .s_axis_tdata  (link_if.tdata),
    .s_axis_tvalid (link_if.tvalid),
    .s_axis_tready (link_if.tready),
    .fb_axis_tdata (feedback_if.tdata),
    .fb_axis_tvalid(feedback_if.tvalid),
    .fb_axis_tready(feedback_if.tready),
    .frame_strobe  (separator_strobe_if.frame_strobe),
    .psel          (separator_apb_if.psel),
    .penable       (separator_apb_if.penable),
    .pwrite        (separator_apb_if.pwrite),
    .paddr         (separator_apb_if.paddr),
    .pwdata        (separator_apb_if.pwdata),
    .pstrb         (separator_apb_if.pstrb),
    .pprot         (separator_apb_if.pprot),
    .pready        (separator_apb_if.pready),
    .prdata        (separator_apb_if.prdata),
    .pslverr       (separator_apb_if.pslverr),
    .out_valid     (out_if.out_valid),
    .out_phase1    (out_if.out_phase1),
    .out_phase2    (out_if.out_phase2),
    .out_i1        (out_if.out_i1),
    .out_q1        (out_if.out_q1),
    .out_i2        (out_if.out_i2),
    .out_q2        (out_if.out_q2),
    .irq           (out_if.irq)
  );

  // --------------------------------------------------------------------------
  // Predistorter, default build
  // --------------------------------------------------------------------------
  hds_dpd_top #(
    .CARTESIAN(1'b1),
    .ADAPT    (1'b1)
  ) u_predistorter (
    .clk           (clk),
    .rst_n         (dpd_sys_if.rst_n),
    .in_valid      (dpd_in_if.in_valid),
    .in_phase1     (dpd_in_if.in_phase1),
    .in_phase2     (dpd_in_if.in_phase2),
    .out_valid     (dpd_out_if.out_valid),
    .out_phase1    (dpd_out_if.out_phase1),
    .out_phase2    (dpd_out_if.out_phase2),
    .out_i1        (dpd_out_if.out_i1),
    .out_q1        (dpd_out_if.out_q1),
    .out_i2        (dpd_out_if.out_i2),
    .out_q2        (dpd_out_if.out_q2),
    .fb_axis_tdata (dpd_fb_if.tdata),
    .fb_axis_tvalid(dpd_fb_if.tvalid),
    .fb_axis_tready(dpd_fb_if.tready),
    .frame_strobe  (dpd_strobe_if.frame_strobe),
    .psel          (dpd_apb_if.psel),
    .penable       (dpd_apb_if.penable),
    .pwrite        (dpd_apb_if.pwrite),
    .paddr         (dpd_apb_if.paddr),
    .pwdata        (dpd_apb_if.pwdata),
    .pstrb         (dpd_apb_if.pstrb),
    .pprot         (dpd_apb_if.pprot),
    .pready        (dpd_apb_if.pready),
    .prdata        (dpd_apb_if.prdata),
    .pslverr       (dpd_apb_if.pslverr),
    .irq           (dpd_out_if.irq)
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
    string                         test_name;
    string                         out_dir;
    hds_config                     cfg;
    hds_env                        separator;
    hds_cfr_chain_engine           engine;
    hds_dpd_env_pkg::hds_dpd_config dpd_cfg;
    hds_dpd_env_pkg::hds_dpd_env    predistorter;
    hds_dpd_chain_test             test;
    int unsigned                   checks;
    int unsigned                   errors;

    // Every reset falls at 1 ns, so that asynchronous resets see an edge before the first clock
    engine_sys_if.rst_n              = 1'b1;
    separator_sys_if.rst_n           = 1'b1;
    dpd_sys_if.rst_n                 = 1'b1;
    engine_in_if.tvalid              = 1'b0;
    engine_in_if.tdata               = '0;
    engine_strobe_if.frame_strobe    = 1'b0;
    feedback_if.tvalid               = 1'b0;
    feedback_if.tdata                = '0;
    separator_strobe_if.frame_strobe = 1'b0;
    unused_sample_if.tvalid          = 1'b0;
    unused_sample_if.tdata           = '0;
    unused_sample_if.tready          = 1'b0;
    dpd_fb_if.tvalid                 = 1'b0;
    dpd_fb_if.tdata                  = '0;
    dpd_strobe_if.frame_strobe       = 1'b0;
    engine_apb_if.psel               = 1'b0;
    engine_apb_if.penable            = 1'b0;
    engine_apb_if.pwrite             = 1'b0;
    engine_apb_if.paddr              = '0;
    engine_apb_if.pwdata             = '0;
    engine_apb_if.pstrb              = '0;
    engine_apb_if.pprot              = '0;
    separator_apb_if.psel            = 1'b0;
    separator_apb_if.penable         = 1'b0;
    separator_apb_if.pwrite          = 1'b0;
    separator_apb_if.paddr           = '0;
    separator_apb_if.pwdata          = '0;
    separator_apb_if.pstrb           = '0;
    separator_apb_if.pprot           = '0;
    dpd_apb_if.psel                  = 1'b0;
    dpd_apb_if.penable               = 1'b0;
    dpd_apb_if.pwrite                = 1'b0;
    dpd_apb_if.paddr                 = '0;
    dpd_apb_if.pwdata                = '0;
    dpd_apb_if.pstrb                 = '0;
    dpd_apb_if.pprot                 = '0;

    #1;
    engine_sys_if.rst_n    = 1'b0;
    separator_sys_if.rst_n = 1'b0;
    dpd_sys_if.rst_n       = 1'b0;

    if (!$value$plusargs("HDS_TEST=%s", test_name)) test_name = "chain";
    if (!$value$plusargs("HDS_OUT=%s", out_dir)) out_dir = ".";
    test = create_dpd_chain_test(test_name);
    if (test == null) begin
      print_result(1'b0);
      $fatal(1, "unknown test %s", test_name);
    end

    cfg              = new(1'b1, 1'b1);
    cfg.test_name    = test_name;
    cfg.out_dir      = out_dir;
    cfg.verbose      = $test$plusargs("HDS_VERBOSE");
    cfg.dump_samples = 1'b0;
    dpd_cfg          = new(1'b1, 1'b1);
    dpd_cfg.test_name = test_name;
    dpd_cfg.out_dir   = out_dir;
    dpd_cfg.verbose   = cfg.verbose;
    $display("test %s: engine (latency %0d), separator (%s build, latency %0d), predistorter (latency %0d)",
             test_name, CfrLatency, cfg.build_name(), cfg.latency, dpd_cfg.latency);

    separator = new(cfg, separator_sys_if, link_if, feedback_if, separator_strobe_if,
                    separator_apb_if, out_if);
    separator.sample = new("unused sample", unused_sample_if);
    engine = new(engine_sys_if, engine_in_if, link_if, engine_strobe_if, engine_apb_if,
                 engine_irq_if);
    predistorter = new(dpd_cfg, dpd_sys_if, dpd_in_if, dpd_out_if, dpd_fb_if, dpd_strobe_if,
                       dpd_apb_if);
    test.attach(cfg, separator, engine);
    test.attach_predistorter(predistorter);
    watchdog_limit = test.watchdog_cycles();

    separator.start();
    engine.start();
    test.start_predistorter();
    test.run();
    test.finish();
    separator.finish();
    test.finish_predistorter();

    // Let the checkers of the last edges report before the verdict
    @(negedge clk);
    #1;

    checks = hds_log::checks + hds_dpd_env_pkg::hds_log::checks;
    errors = hds_log::errors + hds_dpd_env_pkg::hds_log::errors;
    $display("%0d checks, %0d errors, %0d failed assertions, %0d simulator errors", checks, errors,
             checker_failures(), simulator_errors());
    if (checks == 0) $error("the test checked nothing");
    if (errors == 0 && checks > 0 && checker_failures() == 0 && simulator_errors() == 0) begin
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
