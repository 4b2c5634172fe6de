// ============================================================================
// hds_cfr_top.sv : Honeydew-SCS crest-factor reduction engine
// ============================================================================

module hds_cfr_top
  import hds_cfr_pkg::*;
#(
    parameter int unsigned STAGES      = 2,
    parameter int unsigned CPGS        = 8,
    parameter int unsigned HALF_LENGTH = 32
) (
    input logic clk,
    input logic rst_n,

    // Sample input
    input  logic [31:0] s_axis_tdata,
    input  logic        s_axis_tvalid,
    output logic        s_axis_tready,

    // Sample output
    output logic [31:0] m_axis_tdata,
    output logic        m_axis_tvalid,
    input  logic        m_axis_tready,

    input logic frame_strobe,

    // APB4 slave
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [ApbAddrWidth-1:0] paddr,
    input  logic [ApbDataWidth-1:0] pwdata,
    input  logic [             3:0] pstrb,
    input  logic [             2:0] pprot,
    output logic                    pready,
    output logic [ApbDataWidth-1:0] prdata,
    output logic                    pslverr,

    output logic irq
);

  localparam int unsigned StageLatency = stage_latency(HALF_LENGTH);
  localparam int unsigned Latency = engine_latency(STAGES, HALF_LENGTH);

  // --------------------------------------------------------------------------
  // Build checks
  // --------------------------------------------------------------------------
  if (STAGES < 1 || STAGES > MaxStages) begin : g_bad_stages
    $fatal(1, "hds_cfr_top: STAGES = %0d is outside 1 to %0d", STAGES, MaxStages);
  end

  if (CPGS < 1 || CPGS > MaxCpgs) begin : g_bad_cpgs
    $fatal(1, "hds_cfr_top: CPGS = %0d is outside 1 to %0d", CPGS, MaxCpgs);
  end

  if (HALF_LENGTH < 2 || HALF_LENGTH > MaxHalfLength) begin : g_bad_half_length
    $fatal(1, "hds_cfr_top: HALF_LENGTH = %0d is outside 2 to %0d", HALF_LENGTH, MaxHalfLength);
  end

  if (StageLatency > MaxStageLatency) begin : g_bad_latency
    $fatal(1, "hds_cfr_top: stage latency %0d exceeds %0d cycles", StageLatency, MaxStageLatency);
  end

  // --------------------------------------------------------------------------
  // Interconnect
  // --------------------------------------------------------------------------
  logic                                                           regs_top_enable;
  logic                                                           regs_top_ptr;
  hds_cfr_stage_cfg_t   [STAGES-1:0][          1:0]               regs_stage_cfg;
  logic                 [       1:0][HALF_LENGTH:0][TapWidth-1:0] regs_stage_pulse;
  logic                                                           top_regs_underflow;
  logic                                                           top_regs_overflow;
  hds_cfr_stage_event_t [STAGES-1:0]                              stage_regs_event;

  // cascade_slot[0] is the input register and cascade_slot[k] the output of stage k
  hds_cfr_slot_t                                                  cascade_slot       [STAGES+1];

  // --------------------------------------------------------------------------
  // Flow control and underflow
  // --------------------------------------------------------------------------
  logic                                                           accept;
  logic                                                           started_q;

  assign s_axis_tready      = regs_top_enable;
  assign accept             = s_axis_tvalid && regs_top_enable;
  assign top_regs_underflow = regs_top_enable && started_q && !s_axis_tvalid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else begin
      started_q <= regs_top_enable && (started_q || accept);
    end
  end

  // --------------------------------------------------------------------------
  // Epochs
  // --------------------------------------------------------------------------
  // A rise of the enable is seen in the cycle after the write, which is the
  // first cycle that can accept a beat, so that slot already takes the new
  // number.
  logic                  enable_q;
  logic                  enable_rise;
  logic [EpochWidth-1:0] epoch_q;
  logic [EpochWidth-1:0] epoch_next;
  logic [EpochWidth-1:0] slot_epoch;

  assign enable_rise = regs_top_enable && !enable_q;
  assign epoch_next  = epoch_q + 1'b1;
  assign slot_epoch  = enable_rise ? epoch_next : epoch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= regs_top_enable;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= '0;
    end else if (enable_rise) begin
      epoch_q <= epoch_next;
    end
  end

  // --------------------------------------------------------------------------
  // Input register
  // --------------------------------------------------------------------------
  hds_cfr_side_t                   input_side_q;
  logic signed   [SampleWidth-1:0] input_i_q;
  logic signed   [SampleWidth-1:0] input_q_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_side_q <= '0;
    end else begin
      input_side_q <= '{valid: accept, tag: regs_top_ptr, epoch: slot_epoch};
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      input_i_q <= $signed(s_axis_tdata[SampleWidth-1:0]);
      input_q_q <= $signed(s_axis_tdata[2*SampleWidth-1:SampleWidth]);
    end else begin
      input_i_q <= '0;
      input_q_q <= '0;
    end
  end

  assign cascade_slot[0] = '{side: input_side_q, i: input_i_q, q: input_q_q};

  // --------------------------------------------------------------------------
  // Stages
  // --------------------------------------------------------------------------
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    hds_cfr_stage #(
        .Cpgs      (CPGS),
        .HalfLength(HALF_LENGTH)
    ) u_stage (
        .clk             (clk),
        .rst_n           (rst_n),
        .prev_stage_slot (cascade_slot[stage]),
        .regs_stage_cfg  (regs_stage_cfg[stage]),
        .regs_stage_pulse(regs_stage_pulse),
        .stage_next_slot (cascade_slot[stage+1]),
        .stage_regs_event(stage_regs_event[stage])
    );
  end

  // --------------------------------------------------------------------------
  // Output hold register
  // --------------------------------------------------------------------------
  // A gap slot loads as an empty register. While a beat waits for
  // m_axis_tready the arriving slots are lost, and each valid one overflows.
  hds_cfr_slot_t        arrive_slot;
  logic                 hold_load;
  logic                 hold_valid_q;
  logic          [31:0] hold_data_q;

  assign arrive_slot       = cascade_slot[STAGES];
  assign hold_load         = !hold_valid_q || m_axis_tready;
  assign top_regs_overflow = !hold_load && arrive_slot.side.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
    end else if (hold_load) begin
      hold_valid_q <= arrive_slot.side.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_load && arrive_slot.side.valid) begin
      hold_data_q <= {arrive_slot.q, arrive_slot.i};
    end
  end

  assign m_axis_tvalid = hold_valid_q;
  assign m_axis_tdata  = hold_data_q;

  // --------------------------------------------------------------------------
  // Registers and bank
  // --------------------------------------------------------------------------
  hds_cfr_regs #(
      .Stages    (STAGES),
      .Cpgs      (CPGS),
      .HalfLength(HALF_LENGTH),
      .Latency   (Latency)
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

endmodule
