// ============================================================================
// hds_dpd_top.sv : Honeydew-SCS adaptive predistorter
// ============================================================================

module hds_dpd_top
  import hds_dpd_pkg::*;
#(
    parameter bit CARTESIAN = 1'b1,
    parameter bit ADAPT     = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Branch phase words from the separator
    input logic                  in_valid,
    input logic [PhaseWidth-1:0] in_phase1,
    input logic [PhaseWidth-1:0] in_phase2,

    // Corrected branches
    output logic                         out_valid,
    output logic        [PhaseWidth-1:0] out_phase1,
    output logic        [PhaseWidth-1:0] out_phase2,
    output logic signed [ CartWidth-1:0] out_i1,
    output logic signed [ CartWidth-1:0] out_q1,
    output logic signed [ CartWidth-1:0] out_i2,
    output logic signed [ CartWidth-1:0] out_q2,

    // Observation receiver feedback
    input  logic [31:0] fb_axis_tdata,
    input  logic        fb_axis_tvalid,
    output logic        fb_axis_tready,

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

  localparam int unsigned Latency = path_latency(CARTESIAN);
  localparam int unsigned AlignStages = CARTESIAN ? RotatorLatency : 0;
  localparam int unsigned Branches = 2;

  typedef logic [PhaseWidth-1:0] phase_t;
  typedef logic signed [CartWidth-1:0] cart_t;

  // --------------------------------------------------------------------------
  // Build checks
  // --------------------------------------------------------------------------
  if (Latency > MaxLatency) begin : g_bad_latency
    $fatal(1, "hds_dpd_top: latency %0d exceeds %0d cycles", Latency, MaxLatency);
  end

  if (Latency != ApplyLatency + AlignStages + 1) begin : g_bad_alignment
    $fatal(1, "hds_dpd_top: output alignment does not give the latency %0d", Latency);
  end

  // --------------------------------------------------------------------------
  // Interconnect
  // --------------------------------------------------------------------------
  hds_dpd_slot_t              top_apply_slot;
  hds_dpd_corrected_t         apply_top_slot;
  hds_dpd_table_t       [1:0] regs_apply_table1;
  hds_dpd_table_t       [1:0] regs_apply_table2;
  logic                       regs_top_enable;
  hds_dpd_regs_ctrl_t         regs_adapt_ctrl;
  hds_dpd_settings_t          regs_adapt_settings;
  hds_dpd_scalars_t           regs_adapt_scalars;
  hds_dpd_update_regs_t       update_regs_req;
  hds_dpd_record_t            top_capture_record;
  logic                       top_capture_fb_valid;

  // --------------------------------------------------------------------------
  // Input register
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic live;
    logic valid;
    logic enable;
    logic ptr;
  } input_control_t;

  input_control_t input_control_q;
  phase_t         input_phase1_q;
  phase_t         input_phase2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_control_q <= '0;
    end else begin
      input_control_q <= '{
          live: 1'b1,
          valid: in_valid,
          enable: regs_top_enable,
          ptr: regs_adapt_ctrl.ptr
      };
    end
  end

  always_ff @(posedge clk) begin
    input_phase1_q <= in_phase1;
    input_phase2_q <= in_phase2;
  end

  assign top_apply_slot = '{
          live: input_control_q.live,
          valid: input_control_q.valid,
          enable: input_control_q.enable,
          ptr: input_control_q.ptr,
          phase1: input_phase1_q,
          phase2: input_phase2_q
      };

  // --------------------------------------------------------------------------
  // Correction
  // --------------------------------------------------------------------------
  hds_dpd_apply u_apply (
      .clk              (clk),
      .rst_n            (rst_n),
      .top_apply_slot   (top_apply_slot),
      .regs_apply_table1(regs_apply_table1),
      .regs_apply_table2(regs_apply_table2),
      .apply_top_slot   (apply_top_slot)
  );

  // --------------------------------------------------------------------------
  // Alignment with the rotators
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic live;
    logic valid;
  } align_control_t;

  typedef struct packed {
    phase_t corrected1;
    phase_t corrected2;
  } align_data_t;

  align_control_t align_control_s[AlignStages+1];
  align_data_t    align_data_s   [AlignStages+1];

  assign align_control_s[0] = '{live: apply_top_slot.live, valid: apply_top_slot.valid};
  assign align_data_s[0] = '{
          corrected1: apply_top_slot.corrected1,
          corrected2: apply_top_slot.corrected2
      };

  for (genvar stage = 1; stage <= AlignStages; stage++) begin : g_align
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        align_control_s[stage] <= '0;
      end else begin
        align_control_s[stage] <= align_control_s[stage-1];
      end
    end

    always_ff @(posedge clk) begin
      align_data_s[stage] <= align_data_s[stage-1];
    end
  end

  // --------------------------------------------------------------------------
  // Rotators
  // --------------------------------------------------------------------------
  cart_t cart_i[Branches];
  cart_t cart_q[Branches];

  if (CARTESIAN) begin : g_rotator
    hds_combine_rotator u_rotator1 (
        .clk                  (clk),
        .combine_rotator_phase(apply_top_slot.corrected1),
        .rotator_combine_i    (cart_i[0]),
        .rotator_combine_q    (cart_q[0])
    );

    hds_combine_rotator u_rotator2 (
        .clk                  (clk),
        .combine_rotator_phase(apply_top_slot.corrected2),
        .rotator_combine_i    (cart_i[1]),
        .rotator_combine_q    (cart_q[1])
    );
  end else begin : g_no_rotator
    for (genvar branch = 0; branch < Branches; branch++) begin : g_zero
      assign cart_i[branch] = '0;
      assign cart_q[branch] = '0;
    end
  end

  // --------------------------------------------------------------------------
  // Output registers
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic   valid;
    phase_t phase1;
    phase_t phase2;
    cart_t  i1;
    cart_t  q1;
    cart_t  i2;
    cart_t  q2;
  } out_t;

  localparam cart_t IdleQ = CARTESIAN ? cart_t'(CartAmp) : '0;

  localparam out_t IdleOut = '{
      valid: 1'b0,
      phase1: IdlePhase1,
      phase2: IdlePhase2,
      i1: '0,
      q1: IdleQ,
      i2: '0,
      q2: -IdleQ
  };

  align_control_t arrive_control;
  align_data_t    arrive_data;
  out_t           out_d;
  out_t           out_q;

  assign arrive_control = align_control_s[AlignStages];
  assign arrive_data    = align_data_s[AlignStages];

  always_comb begin
    out_d = IdleOut;
    if (arrive_control.live) begin
      out_d = '{
          valid: arrive_control.valid,
          phase1: arrive_data.corrected1,
          phase2: arrive_data.corrected2,
          i1: cart_i[0],
          q1: cart_q[0],
          i2: cart_i[1],
          q2: cart_q[1]
      };
    end
  end

  // Reset loads the idle pair, which the outputs then hold until the first
  // slot that entered after reset is presented.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_q <= IdleOut;
    end else begin
      out_q <= out_d;
    end
  end

  assign out_valid  = out_q.valid;
  assign out_phase1 = out_q.phase1;
  assign out_phase2 = out_q.phase2;
  assign out_i1     = out_q.i1;
  assign out_q1     = out_q.q1;
  assign out_i2     = out_q.i2;
  assign out_q2     = out_q.q2;

  // --------------------------------------------------------------------------
  // Estimator
  // --------------------------------------------------------------------------
  if (ADAPT) begin : g_adapt
    logic                    fb_ready_q;
    hds_dpd_capture_ctrl_t   update_capture_ctrl;
    hds_dpd_accum_feed_t     capture_accum_feed;
    hds_dpd_capture_status_t capture_update_status;
    hds_dpd_bin_read_t       update_accum_read;
    hds_dpd_bin_t            accum_update_bin;

    // Feedback ready, high from the first edge after reset
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fb_ready_q <= 1'b0;
      end else begin
        fb_ready_q <= 1'b1;
      end
    end

    assign fb_axis_tready       = fb_ready_q;
    assign top_capture_fb_valid = fb_axis_tvalid && fb_ready_q;

    // Record of the presented sample, loaded with the output registers, whose
    // valid bit and phase words it shares. The uncorrected words and the
    // pointer wait beside the rotators here.
    typedef struct packed {
      logic   ptr;
      phase_t phase1;
      phase_t phase2;
    } origin_t;

    origin_t origin_s[AlignStages+1];
    origin_t record_origin_q;

    assign origin_s[0] = '{
            ptr: apply_top_slot.ptr,
            phase1: apply_top_slot.phase1,
            phase2: apply_top_slot.phase2
        };

    for (genvar stage = 1; stage <= AlignStages; stage++) begin : g_origin
      always_ff @(posedge clk) begin
        origin_s[stage] <= origin_s[stage-1];
      end
    end

    always_ff @(posedge clk) begin
      record_origin_q <= origin_s[AlignStages];
    end

    assign top_capture_record = '{
            valid: out_q.valid,
            ptr: record_origin_q.ptr,
            phase1: record_origin_q.phase1,
            phase2: record_origin_q.phase2,
            corrected1: out_q.phase1,
            corrected2: out_q.phase2
        };

    hds_dpd_capture u_capture (
        .clk                  (clk),
        .rst_n                (rst_n),
        .top_capture_record   (top_capture_record),
        .top_capture_fb_valid (top_capture_fb_valid),
        .top_capture_fb_data  (fb_axis_tdata),
        .regs_adapt_ctrl      (regs_adapt_ctrl),
        .regs_adapt_settings  (regs_adapt_settings),
        .regs_adapt_scalars   (regs_adapt_scalars),
        .update_capture_ctrl  (update_capture_ctrl),
        .capture_accum_feed   (capture_accum_feed),
        .capture_update_status(capture_update_status)
    );

    hds_dpd_accum u_accum (
        .clk               (clk),
        .rst_n             (rst_n),
        .capture_accum_feed(capture_accum_feed),
        .update_accum_read (update_accum_read),
        .accum_update_bin  (accum_update_bin)
    );

    hds_dpd_update u_update (
        .clk                  (clk),
        .rst_n                (rst_n),
        .regs_adapt_ctrl      (regs_adapt_ctrl),
        .regs_adapt_settings  (regs_adapt_settings),
        .regs_adapt_scalars   (regs_adapt_scalars),
        .regs_apply_table1    (regs_apply_table1),
        .regs_apply_table2    (regs_apply_table2),
        .capture_update_status(capture_update_status),
        .accum_update_bin     (accum_update_bin),
        .update_capture_ctrl  (update_capture_ctrl),
        .update_accum_read    (update_accum_read),
        .update_regs_req      (update_regs_req)
    );
  end else begin : g_no_adapt
    // The record and the beat stay defined without a reader, so that the
    // bound checker connects the same names in both builds
    assign fb_axis_tready       = 1'b0;
    assign top_capture_fb_valid = 1'b0;
    assign top_capture_record   = '0;
    assign update_regs_req      = '0;
  end

  // --------------------------------------------------------------------------
  // Registers and bank
  // --------------------------------------------------------------------------
  hds_dpd_regs #(
      .Cartesian(CARTESIAN),
      .Adapt    (ADAPT),
      .Latency  (Latency)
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

endmodule
