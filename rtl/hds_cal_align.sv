// ============================================================================
// hds_cal_align.sv : feedback alignment through the reference delay line
// ============================================================================

module hds_cal_align
  import hds_pkg::*;
  import hds_cal_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  hds_cal_reference_t                  cal_align_reference,
    input  logic               [          31:0] fb_axis_tdata,
    input  logic                                fb_axis_tvalid,
    input  logic                                fb_axis_tready,
    input  logic                                cal_align_enable,       // setting seen at this edge
    input  logic               [DelayWidth-1:0] cal_align_delay_now,    // setting seen at this edge
    input  logic               [DelayWidth-1:0] cal_align_delay,        // setting in use
    input  logic                                cal_align_clear,
    output logic                                align_cal_fill_done,
    output logic                                align_corr_accumulate,
    output hds_cal_pair_t                       align_corr_pair
);

  // --------------------------------------------------------------------------
  // Input registers
  // --------------------------------------------------------------------------
  logic               reference_valid_s1;
  hds_cal_branches_t  reference_branches_s1;
  hds_cal_reference_t reference_s1;
  logic               feedback_valid_s      [FeedbackStages+1];
  hds_cal_feedback_t  feedback_s            [FeedbackStages+1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reference_valid_s1 <= 1'b0;
    end else begin
      reference_valid_s1 <= cal_align_reference.valid;
    end
  end

  always_ff @(posedge clk) begin
    reference_branches_s1 <= cal_align_reference.branches;
  end

  assign reference_s1 = '{valid: reference_valid_s1, branches: reference_branches_s1};

  // Accepted beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feedback_valid_s[0] <= 1'b0;
    end else begin
      feedback_valid_s[0] <= fb_axis_tvalid && fb_axis_tready;
    end
  end

  always_ff @(posedge clk) begin
    feedback_s[0] <= '{
        i: $signed(fb_axis_tdata[FeedbackWidth-1:0]),
        q: $signed(fb_axis_tdata[2*FeedbackWidth-1:FeedbackWidth])
    };
  end

  for (genvar stage = 1; stage <= FeedbackStages; stage++) begin : g_feedback_delay
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        feedback_valid_s[stage] <= 1'b0;
      end else begin
        feedback_valid_s[stage] <= feedback_valid_s[stage-1];
      end
    end

    always_ff @(posedge clk) begin
      feedback_s[stage] <= feedback_s[stage-1];
    end
  end

  // --------------------------------------------------------------------------
  // Delay line
  // --------------------------------------------------------------------------
  // The word written at edge t is read back at edge t + d, so the line
  // delays the input register by d + 1. d = 0 takes the bypass register
  // instead, because the read would meet the write at one address. Both
  // ports idle while calibration is disabled. The fill count restarts on
  // enabling, so no pair reads a word from before.
  logic               [ LineAddrWidth-1:0] write_address_q;
  logic               [ LineAddrWidth-1:0] read_address;
  logic                                    read_enable;
  logic               [ReferenceWidth-1:0] line_read_data;
  hds_cal_reference_t                      bypass_q;
  hds_cal_reference_t                      line_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_address_q <= '0;
    end else begin
      write_address_q <= write_address_q + 1'b1;
    end
  end

  assign read_address = write_address_q - cal_align_delay;
  assign read_enable  = cal_align_enable && (cal_align_delay != '0);

  hds_ram_2p #(
      .Depth(LineDepth),
      .Width(ReferenceWidth)
  ) u_line (
      .clk          (clk),
      .write_enable (cal_align_enable),
      .write_address(write_address_q),
      .write_data   (reference_s1),
      .read_enable  (read_enable),
      .read_address (read_address),
      .read_data    (line_read_data)
  );

  always_ff @(posedge clk) begin
    bypass_q <= reference_s1;
  end

  assign line_out = (cal_align_delay == '0) ? bypass_q : hds_cal_reference_t'(line_read_data);

  // --------------------------------------------------------------------------
  // Fill count
  // --------------------------------------------------------------------------
  // The count restarts with the block. A pair is taken only once the count
  // reaches d + 2, when its reference word was written after the restart.
  logic [FillWidth-1:0] fill_count_q;
  logic [FillWidth-1:0] fill_target_q;
  logic                 fill_full;

  assign fill_full = &fill_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_count_q  <= '0;
      fill_target_q <= FillWidth'(FeedbackStages);
    end else if (cal_align_clear) begin
      fill_count_q  <= '0;
      fill_target_q <= FillWidth'(cal_align_delay_now) + FillWidth'(FeedbackStages);
    end else if (!fill_full) begin
      fill_count_q <= fill_count_q + 1'b1;
    end
  end

  assign align_cal_fill_done = (fill_count_q >= fill_target_q);

  // --------------------------------------------------------------------------
  // Pair register
  // --------------------------------------------------------------------------
  logic accumulate;

  assign accumulate = !cal_align_clear && align_cal_fill_done && line_out.valid &&
      feedback_valid_s[FeedbackStages];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_corr_accumulate <= 1'b0;
    end else begin
      align_corr_accumulate <= accumulate;
    end
  end

  // Held between pairs, so the correlator's multipliers stay still
  always_ff @(posedge clk) begin
    if (accumulate) begin
      align_corr_pair <= '{branches: line_out.branches, feedback: feedback_s[FeedbackStages]};
    end
  end

endmodule
