// ============================================================================
// hds_dpd_regs_formal.sv : formal harness of the predistorter bank
// ============================================================================

module hds_dpd_regs_formal
  import hds_dpd_pkg::*;
#(
    parameter bit          Adapt        = 1'b1,
    parameter int unsigned TableEntries = 2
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
    input hds_dpd_update_regs_t                    update_regs_req
);

  localparam int unsigned AgeWidth = $clog2(ClosureEdges + 3);
  localparam logic [AgeWidth-1:0] AgeLimit = AgeWidth'(ClosureEdges + 2);
  localparam logic [ApbAddrWidth-1:0] CtrlAddr = 12'h010;
  localparam logic [ApbAddrWidth-1:0] StatusAddr = 12'h014;
  localparam int unsigned ArmBit = 4;
  localparam int unsigned DisarmBit = 5;
  localparam int unsigned SwappedFlag = 2;
  localparam int unsigned MissedFlag = 3;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  logic                                  pready;
  logic               [ApbDataWidth-1:0] prdata;
  logic                                  pslverr;
  logic                                  irq;
  hds_dpd_table_t     [             1:0] regs_apply_table1;
  hds_dpd_table_t     [             1:0] regs_apply_table2;
  logic                                  regs_top_enable;
  hds_dpd_regs_ctrl_t                    regs_adapt_ctrl;
  hds_dpd_settings_t                     regs_adapt_settings;
  hds_dpd_scalars_t                      regs_adapt_scalars;

  hds_dpd_regs #(
      .Cartesian   (1'b1),
      .Adapt       (Adapt),
      .TableEntries(TableEntries)
  ) u_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .psel               (psel),
      .penable            (penable),
      .pwrite             (pwrite),
      .paddr              (paddr),
      .pwdata             (pwdata),
      .pstrb              (pstrb),
      .pprot              (pprot),
      .pready             (pready),
      .prdata             (prdata),
      .pslverr            (pslverr),
      .frame_strobe       (frame_strobe),
      .irq                (irq),
      .regs_apply_table1  (regs_apply_table1),
      .regs_apply_table2  (regs_apply_table2),
      .regs_top_enable    (regs_top_enable),
      .regs_adapt_ctrl    (regs_adapt_ctrl),
      .regs_adapt_settings(regs_adapt_settings),
      .regs_adapt_scalars (regs_adapt_scalars),
      .update_regs_req    (update_regs_req)
  );

  // ==========================================================================
  // Reference
  // ==========================================================================
  logic                                live;
  logic                                ptr_q;
  logic                                swap_q;
  logic                                closed_q;
  logic                                armed_q;
  logic                                active;
  logic                                enable_q;
  logic                                shadow_target;
  logic                                table_target;
  logic                                expected_ready;
  logic                                expected_error;
  logic                                shadow_land;
  logic                                table_land;
  logic                                pass_land;
  logic                                decide;
  logic                                missed_set;
  logic                                reload_q;
  logic                                restart_q;
  logic                                published_q;
  logic                                discarded_q;
  logic                                read_check;
  logic             [ApbDataWidth-1:0] expected_rdata;
  logic                                expected_irq;
  hds_dpd_scalars_t [             1:0] expected_scalars;
  hds_dpd_table_t   [             1:0] table1_q;
  hds_dpd_table_t   [             1:0] table2_q;
  hds_dpd_table_t   [             1:0] expected_table1;
  hds_dpd_table_t   [             1:0] expected_table2;

  hds_dpd_regs_reference #(
      .Adapt       (Adapt),
      .TableEntries(TableEntries)
  ) u_reference (
      .clk              (clk),
      .rst_n            (rst_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pready           (pready),
      .frame_strobe     (frame_strobe),
      .update_regs_req  (update_regs_req),
      .regs_apply_table1(regs_apply_table1),
      .regs_apply_table2(regs_apply_table2),
      .regs_scalars     (u_regs.scalars),
      .live             (live),
      .ptr_q            (ptr_q),
      .swap_q           (swap_q),
      .closed_q         (closed_q),
      .armed_q          (armed_q),
      .active           (active),
      .enable_q         (enable_q),
      .shadow_target    (shadow_target),
      .table_target     (table_target),
      .expected_ready   (expected_ready),
      .expected_error   (expected_error),
      .shadow_land      (shadow_land),
      .table_land       (table_land),
      .pass_land        (pass_land),
      .decide           (decide),
      .missed_set       (missed_set),
      .reload_q         (reload_q),
      .restart_q        (restart_q),
      .published_q      (published_q),
      .discarded_q      (discarded_q),
      .read_check       (read_check),
      .expected_rdata   (expected_rdata),
      .expected_irq     (expected_irq),
      .expected_scalars (expected_scalars),
      .table1_q         (table1_q),
      .table2_q         (table2_q),
      .expected_table1  (expected_table1),
      .expected_table2  (expected_table2)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The proof starts in reset, which the initial value of this flag forces.
  // The pass is left free: every request may come at any edge.
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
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
  logic                              ptr_prev_q;
  logic                              active_prev_q;
  logic                              swap_qq;
  logic                              missed_q;
  logic                              missed_qq;
  logic                              wait_q;
  logic                              flip;
  logic             [  AgeWidth-1:0] flip_age_q;
  logic             [  AgeWidth-1:0] flip_age;
  hds_dpd_scalars_t                  scalars_prev_q;
  logic                              pass_q;
  logic             [IndexWidth-1:0] pass_bin_q;
  logic                              disarm_land;
  logic                              disarm_q;
  logic                              software_armed_prev_q;
  logic                              pending_prev_q;
  logic                              stopped;

  assign flip     = live && (regs_adapt_ctrl.ptr != ptr_prev_q);
  assign flip_age = flip ? '0 : (flip_age_q == AgeLimit) ? AgeLimit : flip_age_q + 1'b1;

  always_ff @(posedge clk) begin
    ptr_prev_q     <= regs_adapt_ctrl.ptr;
    active_prev_q  <= regs_adapt_ctrl.active;
    scalars_prev_q <= regs_adapt_scalars;
    pass_bin_q     <= update_regs_req.bin;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_qq               <= 1'b0;
      missed_q              <= 1'b0;
      missed_qq             <= 1'b0;
      wait_q                <= 1'b0;
      flip_age_q            <= AgeLimit;
      pass_q                <= 1'b0;
      disarm_q              <= 1'b0;
      software_armed_prev_q <= 1'b0;
      pending_prev_q        <= 1'b0;
    end else begin
      swap_qq               <= swap_q;
      missed_q              <= missed_set;
      missed_qq             <= missed_q;
      wait_q                <= access && !pready;
      flip_age_q            <= flip_age;
      pass_q                <= pass_land;
      disarm_q              <= disarm_land;
      software_armed_prev_q <= u_regs.u_bank.software_armed_q;
      pending_prev_q        <= u_regs.u_bank.pending_q;
    end
  end

  // A CTRL write that disarms, seen on the bus
  assign disarm_land = access && pready && pwrite && !pslverr && (paddr == CtrlAddr) &&
      pstrb[0] && pwdata[DisarmBit] && !pwdata[ArmBit];

  assign stopped = live && active_prev_q && !regs_adapt_ctrl.active;

  // ==========================================================================
  // Outputs against the reference
  // ==========================================================================
  always_comb begin
    if (!rst_n) begin
      assert (!pready && !pslverr && !irq);
    end else begin
      assert (regs_adapt_ctrl.ptr == ptr_q);
      assert (regs_adapt_ctrl.active == active);
      assert (regs_adapt_ctrl.restart == restart_q);
      assert (regs_adapt_ctrl.published == published_q);
      assert (regs_adapt_ctrl.discarded == discarded_q);
      assert (u_regs.scalars == expected_scalars);
      assert (regs_adapt_scalars == u_regs.scalars[ptr_q]);
      assert (regs_top_enable == enable_q);
      assert (regs_apply_table1 == expected_table1);
      assert (regs_apply_table2 == expected_table2);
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
  // The checks above hold the unit to the reference at every edge. The
  // properties below state the bank rules on the ports.
  always_comb begin
    // The active copy is never written. It changes roles at a swap.
    for (int unsigned copy = 0; copy < 2; copy++) begin
      if (live && ((regs_adapt_ctrl.ptr == copy[0]) || (ptr_prev_q == copy[0]))) begin
        assert (regs_apply_table1[copy] == table1_q[copy]);
        assert (regs_apply_table2[copy] == table2_q[copy]);
      end
    end
    if (live && !flip) begin
      assert (regs_adapt_scalars == scalars_prev_q);
    end

    // The pointer changes at s + 1 exactly for a swap decided at s
    if (live) begin
      assert (flip == swap_qq);
    end

    // No swap while closed: pointer changes are more than C edges apart
    if (flip) begin
      assert (flip_age_q >= AgeWidth'(ClosureEdges));
    end

    // A missed strobe swaps nothing
    if (live && missed_qq) begin
      assert (!flip);
    end

    // At the reload edge the shadow takes the active copy, every field
    if (rst_n && reload_q) begin
      assert (regs_apply_table1[!regs_adapt_ctrl.ptr] == regs_apply_table1[regs_adapt_ctrl.ptr]);
      assert (regs_apply_table2[!regs_adapt_ctrl.ptr] == regs_apply_table2[regs_adapt_ctrl.ptr]);
      assert (u_regs.scalars[0] == u_regs.scalars[1]);
    end

    // A software arm is cleared only by a swap decision or by a DISARM that
    // lands. A restart, a stop or a discard drops the pass's arm and leaves it.
    if (live && software_armed_prev_q && !u_regs.u_bank.software_armed_q) begin
      assert (swap_q || disarm_q);
    end

    // A discard is a DISARM, so nothing is armed after it
    if (live && regs_adapt_ctrl.discarded) begin
      assert (!u_regs.u_bank.software_armed_q && !u_regs.u_bank.pending_q);
    end

    // A shadow write is held while the shadow is closed, and reads never wait
    if (rst_n && access && pwrite && shadow_target && closed_q) begin
      assert (!pready);
    end
    if (rst_n && access && !pwrite) begin
      assert (pready);
    end

    // The pass owns the shadow tables while adaptation is active: an APB
    // table write ends in an error, and outside a reload an entry changes
    // only by a pass write to its bin
    if (rst_n && access && pready && pwrite && table_target && regs_adapt_ctrl.active) begin
      assert (pslverr);
    end
    if (live && active_prev_q && !reload_q) begin
      for (int unsigned entry = 0; entry < TableEntries; entry++) begin
        if (!(pass_q && (32'(pass_bin_q) == entry))) begin
          assert (regs_apply_table1[!ptr_prev_q][entry] == table1_q[!ptr_prev_q][entry]);
          assert (regs_apply_table2[!ptr_prev_q][entry] == table2_q[!ptr_prev_q][entry]);
        end
      end
    end
  end

  // ==========================================================================
  // State of the unit against the reference
  // ==========================================================================
  // The unit's state is named and tied to the reference, so that every step
  // of the induction starts from a consistent pair
  always_comb begin
    if (rst_n) begin
      assert (u_regs.u_bank.flip_q == swap_q);
      assert (u_regs.u_bank.publish_q == u_reference.publish_q);
      assert (u_regs.u_bank.software_armed_q == u_reference.software_armed_q);
      assert (u_regs.u_bank.pending_q == u_reference.pending_q);
      assert (u_regs.u_bank.closed_q == closed_q);
      if (closed_q) begin
        assert (32'(u_regs.u_bank.closure_count_q) == 32'(u_reference.left_q));
      end
      assert (u_regs.enable_q == enable_q);
      assert (u_regs.adapt_q == u_reference.adapt_q);
      assert (u_regs.active_q == active);
      assert (u_regs.swap_mode_q == u_reference.swap_mode_q);
      assert (u_regs.delay_q == u_reference.delay_q);
      assert (4'(u_regs.status_q) == u_reference.status_q);
      assert (4'(u_regs.int_enable_q) == u_reference.int_enable_q);
      if (!access) begin
        assert (!u_regs.pready_q && !u_regs.pslverr_q);
      end else begin
        assert (u_regs.access_q.write == pwrite);
        assert (u_regs.access_q.target == u_regs.addr_target);
        assert (u_regs.access_q.index == paddr[7:2]);
        assert (u_regs.access_q.strobe == pstrb);
        assert (u_regs.access_q.data == pwdata[27:0]);
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always_comb begin
    cover (live && flip);
    cover (live && flip && (flip_age_q == AgeWidth'(ClosureEdges)));
    cover (live && missed_set);
    cover (read_check && (paddr == StatusAddr) && prdata[MissedFlag] && prdata[SwappedFlag]);
    cover (rst_n && access && pwrite && shadow_target && !pready);
    cover (shadow_land && wait_q);
    cover (live && reload_q && (table1_q[!ptr_q] != table1_q[ptr_q]));
    cover (live && pass_q);
    cover (live && regs_adapt_ctrl.restart && flip);
    cover (live && regs_adapt_ctrl.published);
    cover (live && regs_adapt_ctrl.discarded);
    cover (rst_n && access && pready && pslverr && pwrite && table_target);

    // Software arms while the pass's update waits, then a restart, a stop or
    // a discard
    cover (live && software_armed_prev_q && pending_prev_q && regs_adapt_ctrl.restart && armed_q);
    cover (live && software_armed_prev_q && pending_prev_q && stopped && armed_q);
    cover (live && software_armed_prev_q && pending_prev_q && regs_adapt_ctrl.discarded);
    cover (live && software_armed_prev_q && !pending_prev_q && disarm_q && u_reference.pending_q);
  end

endmodule
