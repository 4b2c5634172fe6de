// ============================================================================
// hds_in_formal.sv : formal harness of the sample input unit
// ============================================================================

module hds_in_formal
  import hds_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic           [31:0] s_axis_tdata,
    input logic                  s_axis_tvalid,
    input logic                  regs_in_enable,
    input logic                  regs_in_gain_ptr,
    input logic                  regs_in_branch_ptr,
    input hds_gain_bank_t [ 1:0] regs_in_gain_bank
);

  localparam int unsigned CountWidth = 8;
  localparam logic signed [SampleWidth-1:0] SampleLimit = 16'sh8000;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  logic          s_axis_tready;
  logic          in_regs_underflow;
  logic          in_regs_saturated;
  hds_in_polar_t in_polar_slot;

  hds_in u_in (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_tdata      (s_axis_tdata),
      .s_axis_tvalid     (s_axis_tvalid),
      .s_axis_tready     (s_axis_tready),
      .regs_in_enable    (regs_in_enable),
      .regs_in_gain_ptr  (regs_in_gain_ptr),
      .regs_in_branch_ptr(regs_in_branch_ptr),
      .regs_in_gain_bank (regs_in_gain_bank),
      .in_regs_underflow (in_regs_underflow),
      .in_regs_saturated (in_regs_saturated),
      .in_polar_slot     (in_polar_slot)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The proof starts in reset, which the initial value of this flag forces
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  // The enable register of the register unit is cleared by the same reset
  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
    if (!rst_n) begin
      assume (!regs_in_enable);
    end
  end

  // ==========================================================================
  // Reference: beats accepted and slots handed on
  // ==========================================================================
  logic                  accept;
  logic [ InLatency-1:0] accept_line_q;
  logic [ InLatency-1:0] gain_tag_line_q;
  logic [ InLatency-1:0] branch_tag_line_q;
  logic [CountWidth-1:0] settled_q;
  logic                  settled;
  logic                  started_q;
  logic                  underflow_q;
  logic [CountWidth-1:0] in_flight;
  logic [CountWidth-1:0] line_count;

  assign accept  = s_axis_tvalid && s_axis_tready;
  assign settled = (settled_q == CountWidth'(InLatency));

  hds_in_reference u_reference (
      .clk          (clk),
      .rst_n        (rst_n),
      .accept       (accept),
      .slot_valid   (in_polar_slot.side.valid),
      .accept_line_q(accept_line_q),
      .settled_q    (settled_q),
      .in_flight    (in_flight),
      .line_count   (line_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_tag_line_q   <= '0;
      branch_tag_line_q <= '0;
      started_q         <= 1'b0;
      underflow_q       <= 1'b0;
    end else begin
      gain_tag_line_q   <= {gain_tag_line_q[InLatency-2:0], regs_in_gain_ptr};
      branch_tag_line_q <= {branch_tag_line_q[InLatency-2:0], regs_in_branch_ptr};
      started_q         <= regs_in_enable && (started_q || accept);
      underflow_q       <= regs_in_enable && started_q && !s_axis_tvalid;
    end
  end

  // ==========================================================================
  // Flow control
  // ==========================================================================
  always_comb begin
    assert (s_axis_tready == regs_in_enable);
    if (!rst_n) begin
      assert (!s_axis_tready);
    end
  end

  // ==========================================================================
  // Beats are neither dropped nor duplicated
  // ==========================================================================
  // Slots handed on trail beats accepted by the pipeline depth, so every beat
  // leaves once, in order, InLatency edges after it was accepted
  always_comb begin
    if (rst_n) begin
      assert (in_flight == line_count);
      assert (in_flight <= CountWidth'(InLatency));
      if (in_polar_slot.side.valid) begin
        assert (in_flight != '0);
      end

      // Both the pipeline and the reference lines are cleared by reset
      assert (in_polar_slot.side.valid == accept_line_q[InLatency-1]);
      assert (in_polar_slot.side.gain_tag == gain_tag_line_q[InLatency-1]);
      assert (in_polar_slot.side.branch_tag == branch_tag_line_q[InLatency-1]);
      assert (in_polar_slot.side.live == settled);
      assert (settled_q <= CountWidth'(InLatency));
    end
  end

  // ==========================================================================
  // Sideband of the slot handed on
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      if (in_polar_slot.side.valid) begin
        assert (in_polar_slot.side.live);
      end
      if (in_polar_slot.side.live) begin
        assert (in_polar_slot.side.idle == !in_polar_slot.side.valid);
      end else begin
        assert (in_polar_slot.side == '0);
      end
      if (in_polar_slot.side.live && in_polar_slot.side.idle) begin
        assert (in_polar_slot.i == '0 && in_polar_slot.q == '0);
      end
      if (in_polar_slot.side.live) begin
        assert (in_polar_slot.i != SampleLimit && in_polar_slot.q != SampleLimit);
      end
      if (in_polar_slot.side.saturated) begin
        assert (in_polar_slot.side.valid);
      end
      assert (in_regs_saturated == in_polar_slot.side.saturated);
      assert (!in_polar_slot.side.upper && !in_polar_slot.side.lower && !in_polar_slot.side.zero);
    end
  end

  // ==========================================================================
  // Underflow
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      assert (in_regs_underflow == underflow_q);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always_comb begin
    cover (rst_n && in_polar_slot.side.valid && in_polar_slot.side.saturated);
    cover (rst_n && in_polar_slot.side.valid && (in_flight == CountWidth'(InLatency)));
    cover (rst_n && in_polar_slot.side.live && in_polar_slot.side.idle && in_regs_underflow);
  end

endmodule
