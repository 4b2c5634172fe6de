// ============================================================================
// hds_dpd_capture_line.sv : alignment line of presented records and fill
// ============================================================================

module hds_dpd_capture_line
  import hds_dpd_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  hds_dpd_record_t                  top_capture_record,
    input  logic                             capture_line_restart,   // restart pulse
    input  logic            [DelayWidth-1:0] capture_line_delay,     // d at this edge
    input  logic                             capture_line_read_s0,
    input  logic            [DelayWidth-1:0] capture_line_delay_s0,
    output logic                             line_capture_filled,
    output hds_dpd_record_t                  line_capture_record_s1
);

  localparam int unsigned LineDepth = 1 << DelayWidth;
  localparam int unsigned RecordWidth = $bits(hds_dpd_record_t);
  localparam int unsigned FillWidth = DelayWidth + 1;
  localparam logic [FillWidth-1:0] FillFull = FillWidth'(LineDepth);

  typedef logic [DelayWidth-1:0] address_t;

  // --------------------------------------------------------------------------
  // Line
  // --------------------------------------------------------------------------
  // The record presented at edge m is written at edge m + 1, and a read
  // issued in the cycle after the beat edge n returns the word written at
  // edge n + 1 - d, which is the record of edge n - d. For d = 0 that word is
  // the one being written, so the bypass register takes it instead.
  address_t                          write_address_q;
  address_t                          read_address;
  logic                              read_enable;
  logic            [RecordWidth-1:0] line_read_data;
  hds_dpd_record_t                   bypass_s1;
  logic                              bypass_select_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_address_q <= '0;
    end else begin
      write_address_q <= write_address_q + 1'b1;
    end
  end

  assign read_address = write_address_q - capture_line_delay_s0;
  assign read_enable  = capture_line_read_s0 && (capture_line_delay_s0 != '0);

  hds_ram_2p #(
      .Depth(LineDepth),
      .Width(RecordWidth)
  ) u_line (
      .clk          (clk),
      .write_enable (1'b1),
      .write_address(write_address_q),
      .write_data   (top_capture_record),
      .read_enable  (read_enable),
      .read_address (read_address),
      .read_data    (line_read_data)
  );

  always_ff @(posedge clk) begin
    bypass_s1 <= top_capture_record;
  end

  always_ff @(posedge clk) begin
    if (capture_line_read_s0) begin
      bypass_select_s1 <= (capture_line_delay_s0 == '0);
    end
  end

  assign line_capture_record_s1 = bypass_select_s1 ? bypass_s1 : hds_dpd_record_t'(line_read_data);

  // --------------------------------------------------------------------------
  // Fill count
  // --------------------------------------------------------------------------
  // The count holds the edges since the last restart, and zero until the
  // first restart after reset. The line is not reset, so a pair formed at
  // edge n may read it only when n - d lies after the restart edge r, that
  // is when n - 1 - r >= d. The count seen at edge n is n - 1 - r, or zero
  // in the cycle of the restart pulse.
  logic [FillWidth-1:0] fill_q;
  logic [FillWidth-1:0] fill;
  logic                 primed;

  assign primed = capture_line_restart || (fill_q != '0);
  assign fill   = capture_line_restart ? '0 : fill_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (capture_line_restart) begin
      fill_q <= FillWidth'(1);
    end else if (fill_q != '0 && fill_q != FillFull) begin
      fill_q <= fill_q + 1'b1;
    end
  end

  assign line_capture_filled = primed && (fill >= FillWidth'(capture_line_delay));

endmodule
