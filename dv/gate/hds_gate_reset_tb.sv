// ============================================================================
// hds_gate_reset_tb.sv : control outputs of a netlist started from X
// ============================================================================

module hds_gate_reset_tb #(
  parameter bit          CAL          = 1'b1,
  parameter int unsigned ResetCycles  = 8,
  parameter int unsigned RunCycles    = 400,
  parameter int unsigned StreamCycles = 150
);
  timeunit 1ns;
  timeprecision 1ps;

  localparam real ClockPeriod = 12.5;

  localparam logic [11:0] AddrId      = 12'h000;
  localparam logic [11:0] AddrVersion = 12'h004;
  localparam logic [11:0] AddrBuild   = 12'h008;
  localparam logic [11:0] AddrCtrl    = 12'h010;
  localparam logic [11:0] AddrStatus  = 12'h014;
  localparam logic [11:0] AddrIntEn   = 12'h018;
  localparam logic [31:0] IdValue     = 32'h4844_5343;
  localparam logic [31:0] CtrlEnable  = 32'h0000_0001;
  localparam logic [31:0] Underflow   = 32'h0000_0001;

  // Cycles allowed from the first underflow to the interrupt
  localparam int unsigned IrqCycles = 8;

  logic        clk = 1'b0;
  logic        rst_n;
  logic [31:0] s_axis_tdata;
  logic        s_axis_tvalid;
  logic        s_axis_tready;
  logic [31:0] fb_axis_tdata;
  logic        fb_axis_tvalid;
  logic        fb_axis_tready;
  logic        frame_strobe;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;
  logic        out_valid;
  logic [15:0] out_phase1;
  logic [15:0] out_phase2;
  logic [13:0] out_i1;
  logic [13:0] out_q1;
  logic [13:0] out_i2;
  logic [13:0] out_q2;
  logic        irq;

  // --------------------------------------------------------------------------
  // Netlist
  // --------------------------------------------------------------------------
  hds_top u_dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axis_tdata  (s_axis_tdata),
    .s_axis_tvalid (s_axis_tvalid),
    .s_axis_tready (s_axis_tready),
    .fb_axis_tdata (fb_axis_tdata),
    .fb_axis_tvalid(fb_axis_tvalid),
    .fb_axis_tready(fb_axis_tready),
    .frame_strobe  (frame_strobe),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .paddr         (paddr),
    .pwdata        (pwdata),
    .pstrb         (pstrb),
    .pprot         (pprot),
    .pready        (pready),
    .prdata        (prdata),
    .pslverr       (pslverr),
    .out_valid     (out_valid),
    .out_phase1    (out_phase1),
    .out_phase2    (out_phase2),
    .out_i1        (out_i1),
    .out_q1        (out_q1),
    .out_i2        (out_i2),
    .out_q2        (out_q2),
    .irq           (irq)
  );

  // --------------------------------------------------------------------------
  // Clock, 80 MHz from time 0
  // --------------------------------------------------------------------------
  // The clock starts low without an event, so the first falling edge checked
  // is that at the end of the first cycle.
  initial begin
    forever #(ClockPeriod / 2.0) clk = ~clk;
  end

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  int unsigned checks;
  int unsigned errors;
  int unsigned cycle;
  bit          in_reset = 1'b1;
  int unsigned valid_seen;

  function automatic void expect_value(string name, logic actual, logic expected);
    checks++;
    if (actual !== expected) begin
      errors++;
      $error("cycle %0d: %s is %b, expected %b%s", cycle, name, actual, expected,
             in_reset ? " in reset" : "");
    end
  endfunction

  function automatic void expect_known(string name, logic actual);
    checks++;
    if ($isunknown(actual)) begin
      errors++;
      $error("cycle %0d: %s is %b%s", cycle, name, actual, in_reset ? " in reset" : "");
    end
  endfunction

  // Outputs are registered, so the falling edge sees what the next rising
  // edge samples. Reset values are those of the reset section.
  always @(negedge clk) begin
    cycle++;
    if (in_reset) begin
      expect_value("s_axis_tready", s_axis_tready, 1'b0);
      expect_value("fb_axis_tready", fb_axis_tready, 1'b0);
      expect_value("pready", pready, 1'b0);
      expect_value("out_valid", out_valid, 1'b0);
      expect_value("irq", irq, 1'b0);
      if ($isunknown(pslverr)) $display("cycle %0d: pslverr is %b in reset", cycle, pslverr);
    end else begin
      expect_known("s_axis_tready", s_axis_tready);
      expect_known("fb_axis_tready", fb_axis_tready);
      expect_known("pready", pready);
      expect_known("pslverr", pslverr);
      expect_known("out_valid", out_valid);
      expect_known("irq", irq);
      if (out_valid === 1'b1) valid_seen++;
    end
  end

  // --------------------------------------------------------------------------
  // APB transfer, started at a falling edge with the setup phase
  // --------------------------------------------------------------------------
  task automatic apb_transfer(input bit write, input logic [11:0] address,
                              input logic [31:0] data, output logic [31:0] read_data,
                              output logic error);
    int unsigned waits;

    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address;
    pwdata  = data;
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;

    // A held write keeps pready low, at most a few cycles here
    waits = 0;
    while (pready !== 1'b1) begin
      if (waits == 16) begin
        errors++;
        $error("cycle %0d: transfer to 0x%03h not completed after %0d cycles", cycle,
               address, waits);
        break;
      end
      waits++;
      @(negedge clk);
    end
    read_data = prdata;
    error     = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin : sequence_flow
    logic [31:0] read_data;
    logic        error;
    int unsigned irq_wait;

    rst_n          = 1'b0;
    s_axis_tdata   = '0;
    s_axis_tvalid  = 1'b0;
    fb_axis_tdata  = '0;
    fb_axis_tvalid = 1'b0;
    frame_strobe   = 1'b0;
    psel           = 1'b0;
    penable        = 1'b0;
    pwrite         = 1'b0;
    paddr          = '0;
    pwdata         = '0;
    pstrb          = '0;
    pprot          = '0;

    repeat (ResetCycles) @(negedge clk);

    // Release, with the setup phase of a read in the same cycle
    rst_n    = 1'b1;
    in_reset = 1'b0;
    apb_transfer(1'b0, AddrId, '0, read_data, error);
    checks++;
    if (read_data !== IdValue || error !== 1'b0) begin
      errors++;
      $error("ID read 0x%08h with pslverr %b, expected 0x%08h", read_data, error, IdValue);
    end
    expect_value("fb_axis_tready after reset", fb_axis_tready, CAL);
    expect_value("s_axis_tready while disabled", s_axis_tready, 1'b0);

    // Back-to-back accesses
    apb_transfer(1'b1, AddrIntEn, Underflow, read_data, error);
    apb_transfer(1'b0, AddrVersion, '0, read_data, error);
    apb_transfer(1'b0, AddrBuild, '0, read_data, error);
    apb_transfer(1'b1, AddrId, 32'hFFFF_FFFF, read_data, error);
    checks++;
    if (error !== 1'b1) begin
      errors++;
      $error("write to ID ended with pslverr %b, expected 1", error);
    end
    apb_transfer(1'b1, AddrCtrl, CtrlEnable, read_data, error);
    expect_value("s_axis_tready when enabled", s_axis_tready, 1'b1);

    // Samples and feedback beats
    repeat (StreamCycles) begin
      s_axis_tvalid  = 1'b1;
      s_axis_tdata   = $urandom;
      fb_axis_tvalid = 1'b1;
      fb_axis_tdata  = $urandom;
      @(negedge clk);
    end
    s_axis_tvalid  = 1'b0;
    fb_axis_tvalid = 1'b0;

    // The underflow raises the enabled interrupt
    irq_wait = 0;
    while (irq !== 1'b1 && irq_wait < IrqCycles) begin
      irq_wait++;
      @(negedge clk);
    end
    expect_value("irq after an underflow", irq, 1'b1);
    apb_transfer(1'b1, AddrStatus, Underflow, read_data, error);

    while (cycle < ResetCycles + RunCycles) @(negedge clk);

    checks++;
    if (valid_seen == 0) begin
      errors++;
      $error("out_valid never rose");
    end

    $display("%0d cycles after reset, %0d checks, %0d errors, %0d valid outputs",
             cycle - ResetCycles, checks, errors, valid_seen);
    if (errors == 0) begin
      $display("HDS_RESULT PASS");
      $finish;
    end else begin
      $display("HDS_RESULT FAIL");
      $fatal(1, "control outputs of the netlist are not known out of reset");
    end
  end

endmodule
