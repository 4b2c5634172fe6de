// ============================================================================
// hds_top.sv : Honeydew-SCS signal component separator
// ============================================================================

module hds_top
  import hds_pkg::*;
#(
    parameter bit CARTESIAN = 1'b1,
    parameter bit CAL       = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Sample input
    input  logic [31:0] s_axis_tdata,
    input  logic        s_axis_tvalid,
    output logic        s_axis_tready,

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

    // Branch outputs
    output logic                         out_valid,
    output logic        [PhaseWidth-1:0] out_phase1,
    output logic        [PhaseWidth-1:0] out_phase2,
    output logic signed [ CartWidth-1:0] out_i1,
    output logic signed [ CartWidth-1:0] out_q1,
    output logic signed [ CartWidth-1:0] out_i2,
    output logic signed [ CartWidth-1:0] out_q2,

    output logic irq
);

  localparam int unsigned Latency = path_latency(CARTESIAN);

  // --------------------------------------------------------------------------
  // Build checks
  // --------------------------------------------------------------------------
  if (CAL && !CARTESIAN) begin : g_bad_build
    $fatal(1, "hds_top: CAL = 1 needs CARTESIAN = 1, calibration observes the Cartesian outputs");
  end

  if (Latency > MaxLatency) begin : g_bad_latency
    $fatal(1, "hds_top: latency %0d exceeds %0d cycles", Latency, MaxLatency);
  end

  // --------------------------------------------------------------------------
  // Interconnect
  // --------------------------------------------------------------------------
  logic                    regs_in_enable;
  logic                    regs_in_gain_ptr;
  logic                    regs_in_branch_ptr;
  hds_gain_bank_t    [1:0] regs_path_gain_bank;
  hds_branch_bank_t  [1:0] regs_path_branch_bank;

  logic                    in_regs_underflow;
  logic                    in_regs_saturated;
  logic                    polar_regs_upper;
  logic                    polar_regs_lower;

  hds_in_polar_t           in_polar_slot;
  hds_polar_arg_t          polar_arg_slot;
  hds_arg_asin_t           arg_asin_slot;
  hds_asin_combine_t       asin_combine_slot;
  hds_branch_out_t         combine_out_branch;

  hds_cal_config_t         regs_cal_config;
  hds_cal_update_t         cal_regs_update;
  logic                    cal_regs_update_valid;
  logic                    regs_cal_update_ready;
  hds_cal_result_t         cal_regs_result;
  hds_cal_event_t          cal_regs_event;
  hds_cal_sums_t           cal_regs_sums;

  // --------------------------------------------------------------------------
  // Sample path
  // --------------------------------------------------------------------------
  hds_in u_in (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_tdata      (s_axis_tdata),
      .s_axis_tvalid     (s_axis_tvalid),
      .s_axis_tready     (s_axis_tready),
      .regs_in_enable    (regs_in_enable),
      .regs_in_gain_ptr  (regs_in_gain_ptr),
      .regs_in_branch_ptr(regs_in_branch_ptr),
      .regs_in_gain_bank (regs_path_gain_bank),
      .in_regs_underflow (in_regs_underflow),
      .in_regs_saturated (in_regs_saturated),
      .in_polar_slot     (in_polar_slot)
  );

  hds_polar u_polar (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .in_polar_slot         (in_polar_slot),
      .regs_polar_branch_bank(regs_path_branch_bank),
      .polar_regs_upper      (polar_regs_upper),
      .polar_regs_lower      (polar_regs_lower),
      .polar_arg_slot        (polar_arg_slot)
  );

  hds_arg u_arg (
      .clk                 (clk),
      .rst_n               (rst_n),
      .polar_arg_slot      (polar_arg_slot),
      .regs_arg_branch_bank(regs_path_branch_bank),
      .arg_asin_slot       (arg_asin_slot)
  );

  hds_asin u_asin (
      .clk                  (clk),
      .rst_n                (rst_n),
      .arg_asin_slot        (arg_asin_slot),
      .regs_asin_branch_bank(regs_path_branch_bank),
      .asin_combine_slot    (asin_combine_slot)
  );

  hds_combine #(
      .CARTESIAN(CARTESIAN)
  ) u_combine (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .asin_combine_slot       (asin_combine_slot),
      .regs_combine_branch_bank(regs_path_branch_bank),
      .combine_out_branch      (combine_out_branch)
  );

  assign out_valid  = combine_out_branch.valid;
  assign out_phase1 = combine_out_branch.phase1;
  assign out_phase2 = combine_out_branch.phase2;
  assign out_i1     = combine_out_branch.i1;
  assign out_q1     = combine_out_branch.q1;
  assign out_i2     = combine_out_branch.i2;
  assign out_q2     = combine_out_branch.q2;

  // --------------------------------------------------------------------------
  // Calibration
  // --------------------------------------------------------------------------
  if (CAL) begin : g_cal
    hds_cal u_cal (
        .clk                  (clk),
        .rst_n                (rst_n),
        .fb_axis_tdata        (fb_axis_tdata),
        .fb_axis_tvalid       (fb_axis_tvalid),
        .fb_axis_tready       (fb_axis_tready),
        .combine_cal_branch   (combine_out_branch),
        .regs_cal_config      (regs_cal_config),
        .regs_cal_branch_ptr  (regs_in_branch_ptr),
        .regs_cal_branch_bank (regs_path_branch_bank),
        .cal_regs_update      (cal_regs_update),
        .cal_regs_update_valid(cal_regs_update_valid),
        .regs_cal_update_ready(regs_cal_update_ready),
        .cal_regs_result      (cal_regs_result),
        .cal_regs_event       (cal_regs_event),
        .cal_regs_sums        (cal_regs_sums)
    );
  end else begin : g_no_cal
    assign fb_axis_tready        = 1'b0;
    assign cal_regs_update       = '0;
    assign cal_regs_update_valid = 1'b0;
    assign cal_regs_result       = '0;
    assign cal_regs_event        = '0;
    assign cal_regs_sums         = '0;
  end

  // --------------------------------------------------------------------------
  // Registers and banks
  // --------------------------------------------------------------------------
  hds_regs #(
      .CARTESIAN(CARTESIAN),
      .CAL      (CAL),
      .LATENCY  (Latency)
  ) u_regs (
      .clk                  (clk),
      .rst_n                (rst_n),
      .psel                 (psel),
      .penable              (penable),
      .pwrite               (pwrite),
      .paddr                (paddr),
      .pwdata               (pwdata),
      .pstrb                (pstrb),
      .pprot                (pprot),
      .pready               (pready),
      .prdata               (prdata),
      .pslverr              (pslverr),
      .frame_strobe         (frame_strobe),
      .regs_in_enable       (regs_in_enable),
      .regs_in_gain_ptr     (regs_in_gain_ptr),
      .regs_in_branch_ptr   (regs_in_branch_ptr),
      .regs_path_gain_bank  (regs_path_gain_bank),
      .regs_path_branch_bank(regs_path_branch_bank),
      .in_regs_underflow    (in_regs_underflow),
      .in_regs_saturated    (in_regs_saturated),
      .polar_regs_upper     (polar_regs_upper),
      .polar_regs_lower     (polar_regs_lower),
      .regs_cal_config      (regs_cal_config),
      .cal_regs_update      (cal_regs_update),
      .cal_regs_update_valid(cal_regs_update_valid),
      .regs_cal_update_ready(regs_cal_update_ready),
      .cal_regs_result      (cal_regs_result),
      .cal_regs_event       (cal_regs_event),
      .cal_regs_sums        (cal_regs_sums),
      .irq                  (irq)
  );

endmodule
