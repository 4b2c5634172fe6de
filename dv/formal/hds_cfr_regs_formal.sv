// ============================================================================
// hds_cfr_regs_formal.sv : formal harness of the engine's coefficient bank
// ============================================================================

module hds_cfr_regs_formal
  import hds_cfr_pkg::*;
#(
    parameter int unsigned Stages       = 2,
    parameter int unsigned Cpgs         = 4,
    parameter int unsigned HalfLength   = 2,
    parameter int unsigned ClosureEdges = 6
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    psel,
    input logic                                    penable,
    input logic                                    pwrite,
    input logic                 [ApbAddrWidth-1:0] paddr,
    input logic                 [ApbDataWidth-1:0] pwdata,
    input logic                 [             3:0] pstrb,
    input logic                 [             2:0] pprot,
    input logic                                    frame_strobe,
    input logic                                    top_regs_underflow,
    input logic                                    top_regs_overflow,
    input hds_cfr_stage_event_t [      Stages-1:0] stage_regs_event
);

  localparam int unsigned AgeWidth = $clog2(ClosureEdges + 3);
  localparam logic [AgeWidth-1:0] AgeLimit = AgeWidth'(ClosureEdges + 2);
  localparam logic [ApbAddrWidth-1:0] StatusAddr = 12'h014;
  localparam int unsigned SwapDoneFlag = 4;
  localparam int unsigned MissedFlag = 5;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  logic                                                              pready;
  logic               [ApbDataWidth-1:0]                             prdata;
  logic                                                              pslverr;
  logic                                                              regs_top_enable;
  logic                                                              regs_top_ptr;
  hds_cfr_stage_cfg_t [      Stages-1:0][         1:0]               regs_stage_cfg;
  logic               [             1:0][HalfLength:0][TapWidth-1:0] regs_stage_pulse;
  logic                                                              irq;

  hds_cfr_regs #(
      .Stages      (Stages),
      .Cpgs        (Cpgs),
      .HalfLength  (HalfLength),
      .ClosureEdges(ClosureEdges)
  ) u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .pready            (pready),
      .prdata            (prdata),
      .pslverr           (pslverr),
      .frame_strobe      (frame_strobe),
      .regs_top_enable   (regs_top_enable),
      .regs_top_ptr      (regs_top_ptr),
      .regs_stage_cfg    (regs_stage_cfg),
      .regs_stage_pulse  (regs_stage_pulse),
      .top_regs_underflow(top_regs_underflow),
      .top_regs_overflow (top_regs_overflow),
      .stage_regs_event  (stage_regs_event),
      .irq               (irq)
  );

  // ==========================================================================
  // Reference
  // ==========================================================================
  logic                                                              live;
  logic                                                              ptr_q;
  logic                                                              swap_q;
  logic                                                              closed_q;
  logic                                                              armed_q;
  logic                                                              enable_q;
  logic                                                              shadow_target;
  logic                                                              expected_ready;
  logic                                                              expected_error;
  logic                                                              shadow_land;
  logic                                                              arm_land;
  logic                                                              disarm_land;
  logic                                                              decide;
  logic                                                              missed_set;
  logic                                                              reload_q;
  logic                                                              read_check;
  logic               [ApbDataWidth-1:0]                             expected_rdata;
  logic                                                              expected_irq;
  hds_cfr_stage_cfg_t [      Stages-1:0][         1:0]               cfg_q;
  logic               [             1:0][HalfLength:0][TapWidth-1:0] pulse_q;
  hds_cfr_stage_cfg_t [      Stages-1:0][         1:0]               expected_cfg;
  logic               [             1:0][HalfLength:0][TapWidth-1:0] expected_pulse;

  hds_cfr_regs_reference #(
      .Stages      (Stages),
      .HalfLength  (HalfLength),
      .ClosureEdges(ClosureEdges)
  ) u_reference (
      .clk               (clk),
      .rst_n             (rst_n),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pready            (pready),
      .frame_strobe      (frame_strobe),
      .top_regs_underflow(top_regs_underflow),
      .top_regs_overflow (top_regs_overflow),
      .stage_regs_event  (stage_regs_event),
      .regs_stage_cfg    (regs_stage_cfg),
      .regs_stage_pulse  (regs_stage_pulse),
      .live              (live),
      .ptr_q             (ptr_q),
      .swap_q            (swap_q),
      .closed_q          (closed_q),
      .armed_q           (armed_q),
      .enable_q          (enable_q),
      .shadow_target     (shadow_target),
      .expected_ready    (expected_ready),
      .expected_error    (expected_error),
      .shadow_land       (shadow_land),
      .arm_land          (arm_land),
      .disarm_land       (disarm_land),
      .decide            (decide),
      .missed_set        (missed_set),
      .reload_q          (reload_q),
      .read_check        (read_check),
      .expected_rdata    (expected_rdata),
      .expected_irq      (expected_irq),
      .cfg_q             (cfg_q),
      .pulse_q           (pulse_q),
      .expected_cfg      (expected_cfg),
      .expected_pulse    (expected_pulse)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The proof starts in reset, which the initial value of this flag forces
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end

    // An underflow needs the enable, and a skip is a peak
    if (top_regs_underflow) begin
      assume (rst_n && regs_top_enable);
    end
    for (int unsigned stage = 0; stage < Stages; stage++) begin
      if (stage_regs_event[stage].skipped) begin
        assume (stage_regs_event[stage].peak);
      end
    end
  end

  // ==========================================================================
  // APB4 master
  // ==========================================================================
  // A setup cycle is followed by an access cycle, which repeats with the same
  // request until pready. The master starts idle after reset, and a read
  // strobes no lane.
  logic                    access;
  logic                    carry_q;
  logic [ApbAddrWidth-1:0] paddr_q;
  logic                    pwrite_q;
  logic [ApbDataWidth-1:0] pwdata_q;
  logic [             3:0] pstrb_q;
  logic [             2:0] pprot_q;

  assign access = psel && penable;

  always_ff @(posedge clk) begin
    carry_q  <= rst_n && psel && !(penable && pready);
    paddr_q  <= paddr;
    pwrite_q <= pwrite;
    pwdata_q <= pwdata;
    pstrb_q  <= pstrb;
    pprot_q  <= pprot;
  end

  always_comb begin
    if (penable) begin
      assume (psel);
    end
    if (psel && !pwrite) begin
      assume (pstrb == '0);
    end
    if (rst_n && !first_q) begin
      if (carry_q) begin
        assume (access && (paddr == paddr_q) && (pwrite == pwrite_q) && (pwdata == pwdata_q) &&
                (pstrb == pstrb_q) && (pprot == pprot_q));
      end else begin
        assume (!penable);
      end
    end
  end

  // ==========================================================================
  // History of the outputs
  // ==========================================================================
  logic                ptr_prev_q;
  logic                swap_qq;
  logic                arm_strobe_q;
  logic                arm_strobe_qq;
  logic                disarm_strobe_q;
  logic                disarm_strobe_qq;
  logic                wait_q;
  logic                flip;
  logic [AgeWidth-1:0] flip_age_q;
  logic [AgeWidth-1:0] flip_age;

  assign flip     = live && (regs_top_ptr != ptr_prev_q);
  assign flip_age = flip ? '0 : (flip_age_q == AgeLimit) ? AgeLimit : flip_age_q + 1'b1;

  always_ff @(posedge clk) begin
    ptr_prev_q <= regs_top_ptr;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_qq          <= 1'b0;
      arm_strobe_q     <= 1'b0;
      arm_strobe_qq    <= 1'b0;
      disarm_strobe_q  <= 1'b0;
      disarm_strobe_qq <= 1'b0;
      wait_q           <= 1'b0;
      flip_age_q       <= AgeLimit;
    end else begin
      swap_qq          <= swap_q;
      arm_strobe_q     <= frame_strobe && arm_land && !closed_q;
      arm_strobe_qq    <= arm_strobe_q;
      disarm_strobe_q  <= frame_strobe && disarm_land && !arm_land;
      disarm_strobe_qq <= disarm_strobe_q;
      wait_q           <= access && !pready;
      flip_age_q       <= flip_age;
    end
  end

  // ==========================================================================
  // Outputs against the reference
  // ==========================================================================
  // The unit's internal state is not named here, so these are proved by IC3,
  // which needs no induction depth, rather than by k-induction
  always_comb begin
    if (!rst_n) begin
      assert (!pready && !pslverr && !irq);
    end else begin
      assert (regs_top_ptr == ptr_q);
      assert (regs_top_enable == enable_q);
      assert (regs_stage_cfg == expected_cfg);
      assert (regs_stage_pulse == expected_pulse);
      assert (irq == expected_irq);
      assert (pslverr == (access && pready && expected_error));
      if (access) begin
        assert (pready == expected_ready);
      end
      if (read_check) begin
        assert (prdata == expected_rdata);
      end
    end
  end

  // ==========================================================================
  // Bank properties
  // ==========================================================================
  // The checks above hold the unit to the reference at every edge: the
  // pointer, the bank, and through reads and irq the armed, closed and
  // status bits. The properties below state the bank rules on the ports.
  always_comb begin
    // The active copy is never written. It changes roles at a swap.
    for (int unsigned copy = 0; copy < 2; copy++) begin
      if (live && ((regs_top_ptr == copy[0]) || (ptr_prev_q == copy[0]))) begin
        for (int unsigned stage = 0; stage < Stages; stage++) begin
          assert (regs_stage_cfg[stage][copy] == cfg_q[stage][copy]);
        end
        assert (regs_stage_pulse[copy] == pulse_q[copy]);
      end
    end

    // The pointer changes at s + 1 exactly for a strobe at s that was armed
    // with the bank open
    if (live) begin
      assert (flip == swap_qq);
    end

    // No swap while closed: pointer changes are more than C edges apart
    if (flip) begin
      assert (flip_age_q >= AgeWidth'(ClosureEdges));
    end

    // At the reload edge the shadow takes the new active copy, every field
    if (rst_n && reload_q) begin
      for (int unsigned stage = 0; stage < Stages; stage++) begin
        assert (regs_stage_cfg[stage][!regs_top_ptr] == regs_stage_cfg[stage][regs_top_ptr]);
      end
      assert (regs_stage_pulse[!regs_top_ptr] == regs_stage_pulse[regs_top_ptr]);
    end

    // A shadow write is held while the bank is closed, and reads never wait
    if (rst_n && access && pwrite && shadow_target && closed_q) begin
      assert (!pready);
    end
    if (rst_n && access && !pwrite) begin
      assert (pready);
    end

    // DISARM at the strobe edge disarms it, ARM at the strobe edge arms it
    if (live && disarm_strobe_qq) begin
      assert (!flip);
    end
    if (live && arm_strobe_qq) begin
      assert (flip);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always_comb begin
    cover (live && flip);
    cover (live && flip && (flip_age_q == AgeWidth'(ClosureEdges)));
    cover (live && missed_set);
    cover (read_check && (paddr == StatusAddr) && prdata[MissedFlag] && prdata[SwapDoneFlag]);
    cover (rst_n && access && pwrite && shadow_target && !pready);
    cover (shadow_land && wait_q);
    cover (live && reload_q && (pulse_q[!ptr_q] != pulse_q[ptr_q]));
    cover (frame_strobe && disarm_land && !arm_land && armed_q);
    cover (decide && arm_land && !armed_q);
  end

endmodule
