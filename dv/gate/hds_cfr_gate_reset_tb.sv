// ============================================================================
// hds_cfr_gate_reset_tb.sv : engine netlist started from X
// ============================================================================

module hds_cfr_gate_reset_tb #(
  parameter int unsigned ResetCycles  = 4,
  parameter int unsigned StreamCycles = 600,
  parameter int unsigned GapPercent   = 20
);
  timeunit 1ns;
  timeprecision 1ps;

  localparam real ClockPeriod = 12.5;
  localparam real DriveDelay  = 1.0;

  // Default build
  localparam int unsigned Latency    = 180;
  localparam logic [31:0] BuildValue = 32'h00B4_2082;

  localparam logic [11:0] AddrId      = 12'h000;
  localparam logic [11:0] AddrVersion = 12'h004;
  localparam logic [11:0] AddrBuild   = 12'h008;
  localparam logic [11:0] AddrCtrl    = 12'h010;
  localparam logic [11:0] AddrStatus  = 12'h014;
  localparam logic [11:0] AddrIntEn   = 12'h018;
  localparam logic [11:0] AddrBank    = 12'h01C;
  localparam logic [31:0] IdValue     = 32'h4844_4346;
  localparam logic [31:0] CtrlEnable  = 32'h0000_0001;
  localparam logic [31:0] Underflow   = 32'h0000_0001;
  localparam logic [31:0] StatusAll   = 32'h0000_003F;

  // Longest APB transfer accepted here, in cycles of the access phase
  localparam int unsigned ApbWaitLimit = 16;

  logic        clk = 1'b0;
  logic        rst_n;
  logic [31:0] s_axis_tdata;
  logic        s_axis_tvalid;
  logic        s_axis_tready;
  logic [31:0] m_axis_tdata;
  logic        m_axis_tvalid;
  logic        m_axis_tready;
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
  logic        irq;

  // --------------------------------------------------------------------------
  // Netlist
  // --------------------------------------------------------------------------
  hds_cfr_top u_dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tdata (s_axis_tdata),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .frame_strobe (frame_strobe),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .paddr        (paddr),
    .pwdata       (pwdata),
    .pstrb        (pstrb),
    .pprot        (pprot),
    .pready       (pready),
    .prdata       (prdata),
    .pslverr      (pslverr),
    .irq          (irq)
  );

  // --------------------------------------------------------------------------
  // Clock, 80 MHz from time 0
  // --------------------------------------------------------------------------
  // The clock starts low without an event. Edge n is its n-th rising edge,
  // and inputs change DriveDelay after an edge.
  longint unsigned edge_count;

  initial begin
    forever #(ClockPeriod / 2.0) clk = ~clk;
  end

  always @(posedge clk) edge_count++;

  task automatic next_drive_point();
    @(posedge clk);
    #(DriveDelay);
  endtask

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  int unsigned checks;
  int unsigned errors;

  function automatic void fail(string text);
    errors++;
    $error("edge %0d: %s", edge_count + 1, text);
  endfunction

  function automatic void expect_value(string name, logic actual, logic expected);
    checks++;
    if (actual !== expected) fail($sformatf("%s is %b, expected %b", name, actual, expected));
  endfunction

  function automatic void expect_known(string name, logic actual);
    checks++;
    if ($isunknown(actual)) fail($sformatf("%s is %b", name, actual));
  endfunction

  // Asynchronous reset drives these low with or without a clock
  function automatic void expect_reset_outputs(string when);
    expect_value({"s_axis_tready ", when}, s_axis_tready, 1'b0);
    expect_value({"m_axis_tvalid ", when}, m_axis_tvalid, 1'b0);
    expect_value({"pready ", when}, pready, 1'b0);
    expect_value({"pslverr ", when}, pslverr, 1'b0);
    expect_value({"irq ", when}, irq, 1'b0);
  endfunction

  function automatic void expect_word(string name, logic [31:0] actual, logic [31:0] expected);
    checks++;
    if (actual !== expected) fail($sformatf("%s is 0x%08h, expected 0x%08h", name, actual, expected));
  endfunction

  // --------------------------------------------------------------------------
  // Monitor and scoreboard
  // --------------------------------------------------------------------------
  // Every stage is disabled after reset, so each beat leaves exactly as it
  // entered, Latency edges after its acceptance, and m_axis_tready stays high.
  // The falling edge sees the values of the cycle that ends at the next edge.
  typedef struct {
    longint unsigned accepted_edge;
    logic [31:0]     data;
  } beat_t;

  beat_t           in_flight[$];
  bit              accept_pending;
  longint unsigned first_accept_edge;
  int unsigned     beats_in;
  int unsigned     beats_out;
  int unsigned     reset_cycles_seen;

  always @(negedge clk) begin : monitor
    automatic longint unsigned end_edge = edge_count + 1;

    accept_pending = 1'b0;
    if (rst_n !== 1'b1) begin
      reset_cycles_seen++;
      expect_reset_outputs("in reset");
      in_flight.delete();
    end else begin
      expect_known("s_axis_tready", s_axis_tready);
      expect_known("m_axis_tvalid", m_axis_tvalid);
      expect_known("pready", pready);
      expect_known("pslverr", pslverr);
      expect_known("irq", irq);

      // Input
      if (s_axis_tvalid === 1'b1 && s_axis_tready === 1'b1) begin
        in_flight.push_back('{accepted_edge: end_edge, data: s_axis_tdata});
        accept_pending = 1'b1;
        beats_in++;
        if (first_accept_edge == 0) first_accept_edge = end_edge;
      end

      // Output
      if (in_flight.size() > 0 && in_flight[0].accepted_edge + Latency == end_edge) begin
        expect_value("m_axis_tvalid of a beat", m_axis_tvalid, 1'b1);
        expect_word($sformatf("m_axis_tdata of the beat accepted at edge %0d",
                              in_flight[0].accepted_edge), m_axis_tdata, in_flight[0].data);
        void'(in_flight.pop_front());
        beats_out++;
      end else begin
        expect_value("m_axis_tvalid with no beat due", m_axis_tvalid, 1'b0);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stream source
  // --------------------------------------------------------------------------
  // Beats are offered from the drive point of edge stream_from on, while
  // stream_on is set, and each is held until it is accepted. Nothing is
  // offered before that drive point, so none is offered in reset, and a beat
  // is always offered at it.
  bit              stream_on;
  longint unsigned stream_from;
  int unsigned     gap_percent;

  initial begin : source
    s_axis_tvalid = 1'b0;
    s_axis_tdata  = '0;
    forever begin
      next_drive_point();
      if (edge_count < stream_from) begin
        s_axis_tvalid = 1'b0;
        s_axis_tdata  = '0;
        continue;
      end
      if (s_axis_tvalid === 1'b1 && !accept_pending) continue;
      if (stream_on && (edge_count == stream_from || $urandom_range(99) >= gap_percent)) begin
        s_axis_tvalid = 1'b1;
        s_axis_tdata  = $urandom;
      end else begin
        s_axis_tvalid = 1'b0;
        s_axis_tdata  = '0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // APB transfer, set up at a drive point, returns at the drive point of the
  // edge that completes it
  // --------------------------------------------------------------------------
  longint unsigned apb_done_edge;

  task automatic apb_transfer(input bit write, input logic [11:0] address,
                              input logic [31:0] data, output logic [31:0] read_data,
                              output logic error);
    int unsigned waits = 0;

    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address;
    pwdata  = data;
    pstrb   = 4'hF;
    next_drive_point();
    penable = 1'b1;

    @(negedge clk);
    while (pready !== 1'b1 && waits < ApbWaitLimit) begin
      waits++;
      @(negedge clk);
    end
    if (pready !== 1'b1) fail($sformatf("transfer to 0x%03h not completed", address));
    read_data     = prdata;
    error         = pslverr;
    apb_done_edge = edge_count + 1;
    next_drive_point();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] address, input logic [31:0] data,
                           input logic expected_error = 1'b0);
    logic [31:0] read_data;
    logic        error;
    apb_transfer(1'b1, address, data, read_data, error);
    expect_value($sformatf("pslverr of the write to 0x%03h", address), error, expected_error);
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] read_data);
    logic error;
    apb_transfer(1'b0, address, '0, read_data, error);
    expect_value($sformatf("pslverr of the read of 0x%03h", address), error, 1'b0);
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) next_drive_point();
  endtask

  // --------------------------------------------------------------------------
  // Release with an APB setup phase and a beat in the first cycle
  // --------------------------------------------------------------------------
  // rst_n rises at the drive point of edge release_edge, so the cycle that
  // ends at edge release_edge + 1 is the first after reset. The write of
  // ENABLE completes at the next edge, and the beat offered since the first
  // cycle is accepted at the edge after that.
  task automatic release_with_enable(input longint unsigned release_edge);
    longint unsigned first;
    stream_from = release_edge;
    while (edge_count < release_edge) next_drive_point();
    rst_n = 1'b1;
    first = edge_count + 1;
    apb_write(AddrCtrl, CtrlEnable);
    checks++;
    if (apb_done_edge != first + 1) begin
      fail($sformatf("write set up in the first cycle completed at edge %0d, expected %0d",
                     apb_done_edge, first + 1));
    end
    wait_cycles(2);
    checks++;
    if (first_accept_edge != first + 2) begin
      fail($sformatf("first beat accepted at edge %0d, expected %0d", first_accept_edge,
                     first + 2));
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin : sequence_flow
    logic [31:0] value;
    int unsigned irq_wait;

    rst_n         = 1'b0;
    m_axis_tready = 1'b1;
    frame_strobe  = 1'b0;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
    pstrb         = '0;
    pprot         = '0;
    stream_on     = 1'b1;
    gap_percent   = GapPercent;

    // Power-up reset from X
    #(ClockPeriod / 4.0);
    expect_reset_outputs("before the first edge");
    release_with_enable(ResetCycles);

    // Identification and a refused write
    apb_read(AddrId, value);
    expect_word("ID", value, IdValue);
    apb_read(AddrBuild, value);
    expect_word("BUILD", value, BuildValue);
    apb_read(AddrVersion, value);
    checks++;
    if ($isunknown(value)) fail($sformatf("VERSION is 0x%08h", value));
    apb_read(AddrBank, value);
    expect_word("BANK_STATUS", value, 32'h0);
    apb_write(AddrId, 32'hFFFF_FFFF, 1'b1);

    // Traffic with gaps, which are underflows
    wait_cycles(StreamCycles);
    expect_value("irq with INT_EN clear", irq, 1'b0);
    apb_write(AddrIntEn, Underflow);
    expect_value("irq at the INT_EN write, UNDERFLOW set", irq, 1'b1);

    // Back to back, so no new underflow, then the flag is cleared
    gap_percent = 0;
    wait_cycles(4);
    apb_write(AddrStatus, StatusAll);
    expect_value("irq after UNDERFLOW cleared", irq, 1'b0);
    wait_cycles(StreamCycles / 2);
    expect_value("irq under back-to-back traffic", irq, 1'b0);

    // The stream stops, an underflow
    stream_on = 1'b0;
    irq_wait  = 0;
    while (irq !== 1'b1 && irq_wait < 4) begin
      irq_wait++;
      wait_cycles(1);
    end
    expect_value("irq after the stream stopped", irq, 1'b1);
    apb_write(AddrIntEn, '0);
    expect_value("irq after INT_EN cleared", irq, 1'b0);
    apb_write(AddrStatus, StatusAll);

    // Reset in mid-traffic over one edge, asserted between drive points, with
    // beats in flight whose slots must never leave
    stream_on   = 1'b1;
    gap_percent = GapPercent;
    wait_cycles(Latency / 2);
    #(ClockPeriod / 4.0);
    rst_n = 1'b0;
    #(DriveDelay);
    expect_reset_outputs("after reset falls, before the next edge");
    first_accept_edge = 0;
    release_with_enable(edge_count + 1);
    apb_read(AddrId, value);
    expect_word("ID after the second reset", value, IdValue);
    wait_cycles(StreamCycles);

    // Drain
    stream_on = 1'b0;
    wait_cycles(Latency + 8);
    checks++;
    if (in_flight.size() != 0) fail($sformatf("%0d beats never left", in_flight.size()));
    checks++;
    if (beats_out < StreamCycles) fail($sformatf("only %0d beats left the engine", beats_out));

    $display("%0d edges, %0d in reset, %0d beats in, %0d out, %0d checks, %0d errors",
             edge_count, reset_cycles_seen, beats_in, beats_out, checks, errors);
    if (errors == 0) begin
      $display("HDS_RESULT PASS");
      $finish;
    end else begin
      $display("HDS_RESULT FAIL");
      $fatal(1, "the engine's netlist failed its start from X");
    end
  end

endmodule
