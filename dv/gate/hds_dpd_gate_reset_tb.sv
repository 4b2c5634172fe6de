// ============================================================================
// hds_dpd_gate_reset_tb.sv : predistorter netlist started from X
// ============================================================================

module hds_dpd_gate_reset_tb #(
  parameter int unsigned ResetCycles    = 4,
  parameter int unsigned StreamCycles   = 300,
  parameter int unsigned RunCycles      = 400,
  parameter int unsigned GapPercent     = 20,
  parameter int unsigned FbGapPercent   = 10,
  parameter int unsigned DecisionCycles = 12_000
);
  timeunit 1ns;
  timeprecision 1ps;

  localparam real ClockPeriod = 12.5;
  localparam real DriveDelay  = 1.0;

  // Default build
  localparam int unsigned Latency    = 31;
  localparam logic [31:0] BuildValue = 32'h001F_0003;

  localparam logic [11:0] AddrId          = 12'h000;
  localparam logic [11:0] AddrVersion     = 12'h004;
  localparam logic [11:0] AddrBuild       = 12'h008;
  localparam logic [11:0] AddrUnmapped    = 12'h00C;
  localparam logic [11:0] AddrCtrl        = 12'h010;
  localparam logic [11:0] AddrStatus      = 12'h014;
  localparam logic [11:0] AddrIntEn       = 12'h018;
  localparam logic [11:0] AddrBankStatus  = 12'h01C;
  localparam logic [11:0] AddrDelay       = 12'h020;
  localparam logic [11:0] AddrQmin        = 12'h02C;
  localparam logic [11:0] AddrRefuseCount = 12'h030;
  localparam logic [11:0] AddrUpdateCount = 12'h034;
  localparam logic [11:0] AddrLastQuality = 12'h03C;
  localparam logic [11:0] AddrLastPass    = 12'h040;

  localparam logic [31:0] IdValue      = 32'h4844_4450;
  localparam logic [31:0] VersionValue = 32'h0001_0000;
  localparam logic [31:0] QminReset    = 32'h0000_E666;

  localparam logic [31:0] CtrlEnable = 32'h0000_0001;
  localparam logic [31:0] CtrlAdapt  = 32'h0000_0002;
  localparam logic [31:0] CtrlArm    = 32'h0000_0010;
  localparam logic [31:0] CtrlDisarm = 32'h0000_0020;

  localparam logic [31:0] StatusRefused = 32'h0000_0001;
  localparam logic [31:0] StatusSwapped = 32'h0000_0004;
  localparam logic [31:0] StatusMissed  = 32'h0000_0008;
  localparam logic [31:0] StatusAll     = 32'h0000_000F;

  localparam logic [31:0] BankPtr       = 32'h0000_0001;
  localparam logic [31:0] BankArmed     = 32'h0000_0004;
  localparam logic [31:0] ReasonMask    = 32'h0000_0300;
  localparam logic [31:0] ReasonQuality = 32'h0000_0200;

  // Output registers between slots after reset
  localparam logic [15:0] IdlePhase1 = 16'h4000;
  localparam logic [15:0] IdlePhase2 = 16'hC000;
  localparam logic [13:0] IdleQ1     = 14'd8000;
  localparam logic [13:0] IdleQ2     = 14'(-8000);

  // Longest APB transfer accepted here, in cycles of the access phase
  localparam int unsigned ApbWaitLimit = 16;

  logic        clk = 1'b0;
  logic        rst_n;
  logic        in_valid;
  logic [15:0] in_phase1;
  logic [15:0] in_phase2;
  logic        out_valid;
  logic [15:0] out_phase1;
  logic [15:0] out_phase2;
  logic [13:0] out_i1;
  logic [13:0] out_q1;
  logic [13:0] out_i2;
  logic [13:0] out_q2;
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
  logic        irq;

  // --------------------------------------------------------------------------
  // Netlist
  // --------------------------------------------------------------------------
  hds_dpd_top u_dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (in_valid),
    .in_phase1     (in_phase1),
    .in_phase2     (in_phase2),
    .out_valid     (out_valid),
    .out_phase1    (out_phase1),
    .out_phase2    (out_phase2),
    .out_i1        (out_i1),
    .out_q1        (out_q1),
    .out_i2        (out_i2),
    .out_q2        (out_q2),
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
    .irq           (irq)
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

  task automatic wait_cycles(int unsigned count);
    repeat (count) next_drive_point();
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

  function automatic void expect_bits(string name, logic [31:0] actual, logic [31:0] expected);
    checks++;
    if (actual !== expected) fail($sformatf("%s is 0x%0h, expected 0x%0h", name, actual, expected));
  endfunction

  function automatic void expect_true(bit condition, string text);
    checks++;
    if (!condition) fail(text);
  endfunction

  // Every output is a register with an asynchronous reset
  function automatic void expect_reset_outputs(string when);
    expect_value({"fb_axis_tready ", when}, fb_axis_tready, 1'b0);
    expect_value({"pready ", when}, pready, 1'b0);
    expect_value({"pslverr ", when}, pslverr, 1'b0);
    expect_value({"out_valid ", when}, out_valid, 1'b0);
    expect_value({"irq ", when}, irq, 1'b0);
  endfunction

  // --------------------------------------------------------------------------
  // Monitor and scoreboard
  // --------------------------------------------------------------------------
  // The falling edge sees the values held just before the next edge. Every
  // cycle after reset one slot enters, and it leaves Latency edges later. The
  // tables stay zero throughout, so each slot leaves with its own phase words,
  // and the output registers hold the idle pair until the first slot after
  // reset is presented.
  typedef struct {
    longint unsigned entry_edge;
    logic            valid;
    logic [15:0]     phase1;
    logic [15:0]     phase2;
  } slot_t;

  slot_t           slots[$];
  longint unsigned release_edge;
  longint unsigned first_beat_edge;
  bit              beat_pending;
  int unsigned     beats_accepted;
  int unsigned     slots_out;
  int unsigned     valid_out;
  int unsigned     cycles_after_release;
  int unsigned     reset_cycles_seen;

  always @(negedge clk) begin : monitor
    automatic longint unsigned end_edge = edge_count + 1;

    beat_pending = 1'b0;
    if (rst_n !== 1'b1) begin
      reset_cycles_seen++;
      expect_reset_outputs("in reset");
      slots.delete();
    end else begin
      cycles_after_release++;
      expect_known("fb_axis_tready", fb_axis_tready);
      expect_known("pready", pready);
      expect_known("pslverr", pslverr);
      expect_known("out_valid", out_valid);
      expect_known("irq", irq);

      // Feedback ready from the first edge after reset on
      expect_value("fb_axis_tready", fb_axis_tready, end_edge > release_edge + 1);
      if (fb_axis_tvalid === 1'b1 && fb_axis_tready === 1'b1) begin
        beat_pending = 1'b1;
        beats_accepted++;
        if (first_beat_edge == 0) first_beat_edge = end_edge;
      end

      // pslverr only in the last cycle of a transfer
      if (!(psel === 1'b1 && penable === 1'b1 && pready === 1'b1)) begin
        expect_value("pslverr outside a transfer's last cycle", pslverr, 1'b0);
      end

      // Output slot
      if (slots.size() > 0 && slots[0].entry_edge + Latency + 1 == end_edge) begin
        expect_value($sformatf("out_valid of the slot of edge %0d", slots[0].entry_edge),
                     out_valid, slots[0].valid);
        expect_bits($sformatf("out_phase1 of the slot of edge %0d", slots[0].entry_edge),
                    out_phase1, slots[0].phase1);
        expect_bits($sformatf("out_phase2 of the slot of edge %0d", slots[0].entry_edge),
                    out_phase2, slots[0].phase2);
        checks++;
        if ($isunknown({out_i1, out_q1, out_i2, out_q2})) begin
          fail($sformatf("I/Q of the slot of edge %0d are %h %h %h %h", slots[0].entry_edge,
                         out_i1, out_q1, out_i2, out_q2));
        end
        void'(slots.pop_front());
        slots_out++;
        if (out_valid === 1'b1) valid_out++;
      end else begin
        expect_value("out_valid with no slot due", out_valid, 1'b0);
        expect_bits("out_phase1 with no slot due", out_phase1, IdlePhase1);
        expect_bits("out_phase2 with no slot due", out_phase2, IdlePhase2);
        expect_bits("out_i1 with no slot due", 32'(out_i1), 32'(14'd0));
        expect_bits("out_q1 with no slot due", 32'(out_q1), 32'(IdleQ1));
        expect_bits("out_i2 with no slot due", 32'(out_i2), 32'(14'd0));
        expect_bits("out_q2 with no slot due", 32'(out_q2), 32'(IdleQ2));
      end

      // Input slot of this edge
      slots.push_back('{entry_edge: end_edge, valid: in_valid, phase1: in_phase1,
                        phase2: in_phase2});
    end
  end

  // --------------------------------------------------------------------------
  // Sample and feedback sources
  // --------------------------------------------------------------------------
  // Samples and beats are offered from the drive point of the release edge
  // on, a valid sample always at that point. A beat is held until accepted.
  bit              stream_on;
  longint unsigned stream_from;

  initial begin : sample_source
    in_valid  = 1'b0;
    in_phase1 = IdlePhase1;
    in_phase2 = IdlePhase2;
    forever begin
      next_drive_point();
      if (edge_count < stream_from || !stream_on) begin
        in_valid  = 1'b0;
        in_phase1 = IdlePhase1;
        in_phase2 = IdlePhase2;
      end else begin
        in_valid  = edge_count == stream_from || $urandom_range(99) >= GapPercent;
        in_phase1 = 16'($urandom);
        in_phase2 = 16'($urandom);
      end
    end
  end

  initial begin : feedback_source
    fb_axis_tvalid = 1'b0;
    fb_axis_tdata  = '0;
    forever begin
      next_drive_point();
      if (edge_count < stream_from || !stream_on) begin
        fb_axis_tvalid = 1'b0;
        fb_axis_tdata  = '0;
        continue;
      end
      if (fb_axis_tvalid === 1'b1 && !beat_pending) continue;
      fb_axis_tvalid = edge_count == stream_from || $urandom_range(99) >= FbGapPercent;
      fb_axis_tdata  = $urandom;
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
    checks++;
    if (waits != 0) fail($sformatf("transfer to 0x%03h took %0d wait states", address, waits));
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

  task automatic apb_read(input logic [11:0] address, output logic [31:0] read_data,
                          input logic expected_error = 1'b0);
    logic error;
    apb_transfer(1'b0, address, '0, read_data, error);
    expect_value($sformatf("pslverr of the read of 0x%03h", address), error, expected_error);
    checks++;
    if ($isunknown(read_data)) fail($sformatf("read of 0x%03h gave 0x%08h", address, read_data));
  endtask

  task automatic apb_read_expect(input logic [11:0] address, input string name,
                                 input logic [31:0] expected);
    logic [31:0] value;
    apb_read(address, value);
    expect_bits(name, value, expected);
  endtask

  // --------------------------------------------------------------------------
  // Release with an APB read, a sample and a beat in the first cycle
  // --------------------------------------------------------------------------
  // rst_n rises at the drive point of edge release_edge, so the cycle that
  // ends at edge release_edge + 1 is the first after reset. The read of ID
  // completes at the next edge, and the beat offered since the first cycle
  // is accepted there, once fb_axis_tready has risen.
  task automatic release_with_read(input longint unsigned at_edge);
    logic [31:0] value;
    longint unsigned first;
    stream_from = at_edge;
    while (edge_count < at_edge) next_drive_point();
    release_edge = at_edge;
    rst_n        = 1'b1;
    first        = edge_count + 1;
    apb_read(AddrId, value);
    expect_bits("ID read in the first cycle after reset", value, IdValue);
    checks++;
    if (apb_done_edge != first + 1) begin
      fail($sformatf("read set up in the first cycle completed at edge %0d, expected %0d",
                     apb_done_edge, first + 1));
    end
    checks++;
    if (first_beat_edge != first + 1) begin
      fail($sformatf("first beat accepted at edge %0d, expected %0d", first_beat_edge,
                     first + 1));
    end
  endtask

  // --------------------------------------------------------------------------
  // Frame strobe sampled at the edge after the next drive point. Returns at
  // the drive point of the edge after that, when a swap has taken place.
  // --------------------------------------------------------------------------
  task automatic strobe_and_check(input logic irq_at_strobe, input logic irq_after);
    frame_strobe = 1'b1;
    next_drive_point();
    frame_strobe = 1'b0;
    expect_value("irq at the strobe's edge", irq, irq_at_strobe);
    next_drive_point();
    expect_value("irq at the edge after the strobe", irq, irq_after);
  endtask

  task automatic wait_irq(input int unsigned limit, input string what);
    int unsigned waited = 0;
    while (irq !== 1'b1 && waited < limit) begin
      waited++;
      next_drive_point();
    end
    expect_value({"irq after ", what}, irq, 1'b1);
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin : sequence_flow
    logic [31:0] value;

    rst_n        = 1'b0;
    frame_strobe = 1'b0;
    psel         = 1'b0;
    penable      = 1'b0;
    pwrite       = 1'b0;
    paddr        = '0;
    pwdata       = '0;
    pstrb        = '0;
    pprot        = '0;
    stream_on    = 1'b1;
    stream_from  = ~64'd0;
    release_edge = ~64'd0;

    // Power-up reset from X
    #(ClockPeriod / 4.0);
    expect_reset_outputs("before the first edge");
    release_with_read(ResetCycles);

    // Identification and refused transfers
    apb_read_expect(AddrVersion, "VERSION", VersionValue);
    apb_read_expect(AddrBuild, "BUILD", BuildValue);
    apb_write(AddrId, 32'hFFFF_FFFF, 1'b1);
    apb_read(AddrUnmapped, value, 1'b1);

    // Enabled with zero tables, under traffic and beats
    apb_write(AddrCtrl, CtrlEnable);
    wait_cycles(StreamCycles);
    expect_value("irq with INT_EN clear", irq, 1'b0);

    // Strobe swap, which sets SWAPPED at the edge after the strobe
    apb_write(AddrIntEn, StatusSwapped);
    apb_write(AddrCtrl, CtrlEnable | CtrlArm);
    strobe_and_check(1'b0, 1'b1);
    apb_read(AddrBankStatus, value);
    expect_bits("BANK_STATUS.PTR after the swap", value & BankPtr, BankPtr);
    apb_write(AddrStatus, StatusAll);
    expect_value("irq after SWAPPED cleared", irq, 1'b0);
    wait_cycles(8);

    // A second swap, then a strobe while the shadow is closed, which sets
    // MISSED and leaves the swap armed
    apb_write(AddrIntEn, StatusMissed);
    apb_write(AddrCtrl, CtrlEnable | CtrlArm);
    strobe_and_check(1'b0, 1'b0);
    apb_write(AddrCtrl, CtrlEnable | CtrlArm);
    frame_strobe = 1'b1;
    next_drive_point();
    frame_strobe = 1'b0;
    wait_irq(2, "a strobe in the closure");
    apb_read(AddrBankStatus, value);
    expect_bits("BANK_STATUS.PTR and ARMED after the missed strobe", value & (BankPtr | BankArmed),
                BankArmed);
    apb_write(AddrCtrl, CtrlEnable | CtrlDisarm);
    apb_write(AddrStatus, StatusAll);
    expect_value("irq after MISSED cleared", irq, 1'b0);

    // Adaptation on beats that do not follow the output, whose first
    // measuring block is refused for quality at its decision edge
    apb_write(AddrIntEn, StatusRefused);
    apb_write(AddrDelay, 32'd1);
    apb_write(AddrCtrl, CtrlEnable | CtrlAdapt);
    wait_irq(DecisionCycles, "a refused block");
    apb_read_expect(AddrRefuseCount, "REFUSE_COUNT", 32'd1);
    apb_read_expect(AddrUpdateCount, "UPDATE_COUNT", 32'd0);
    apb_read(AddrLastPass, value);
    expect_bits("LAST_PASS.REASON", value & ReasonMask, ReasonQuality);
    apb_read(AddrLastQuality, value);
    expect_true(value < QminReset, $sformatf("LAST_QUALITY 0x%0h is not below QMIN", value));
    apb_write(AddrStatus, StatusRefused);
    expect_value("irq after REFUSED cleared", irq, 1'b0);

    // Reset in mid-block, asserted between drive points
    wait_cycles(StreamCycles);
    #(ClockPeriod / 4.0);
    rst_n = 1'b0;
    #(DriveDelay);
    expect_reset_outputs("after reset falls, before the next edge");
    first_beat_edge = 0;
    wait_cycles(ResetCycles - 1);
    release_with_read(edge_count + 1);
    apb_read_expect(AddrRefuseCount, "REFUSE_COUNT after the second reset", 32'd0);
    apb_read_expect(AddrQmin, "QMIN after the second reset", QminReset);
    apb_write(AddrCtrl, CtrlEnable);
    wait_cycles(RunCycles);

    // Drain
    stream_on = 1'b0;
    wait_cycles(Latency + 4);
    expect_value("irq at the end", irq, 1'b0);
    checks++;
    if (valid_out == 0) fail("no valid sample left the netlist");
    checks++;
    if (beats_accepted < StreamCycles) fail($sformatf("only %0d beats accepted", beats_accepted));

    $display("%0d edges, %0d in reset, %0d after release, %0d slots out, %0d valid, %0d beats, %0d checks, %0d errors",
             edge_count, reset_cycles_seen, cycles_after_release, slots_out, valid_out,
             beats_accepted, checks, errors);
    if (errors == 0) begin
      $display("HDS_RESULT PASS");
      $finish;
    end else begin
      $display("HDS_RESULT FAIL");
      $fatal(1, "the predistorter's netlist failed its start from X");
    end
  end

endmodule
