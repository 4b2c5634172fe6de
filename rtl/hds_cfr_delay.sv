// ============================================================================
// hds_cfr_delay.sv : main-path delay line of a stage
// ============================================================================

module hds_cfr_delay
  import hds_cfr_pkg::*;
#(
    parameter int unsigned HalfLength = 32
) (
    input  logic          clk,
    input  logic          rst_n,
    input  hds_cfr_slot_t stage_delay_slot,   // cycle 0
    output hds_cfr_side_t delay_cancel_side,  // cycle land_cycle(HalfLength)
    output hds_cfr_slot_t delay_stage_slot    // cycle land_cycle(HalfLength) + SumLatency
);

  // --------------------------------------------------------------------------
  // Geometry
  // --------------------------------------------------------------------------
  localparam int unsigned LandCycle = land_cycle(HalfLength);
  localparam int unsigned SubtractCycle = LandCycle + SumLatency;
  localparam int unsigned ReadOffset = SubtractCycle - 1;
  localparam int unsigned Depth = 1 << $clog2(ReadOffset + 1);
  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned DataWidth = 2 * SampleWidth;
  localparam int unsigned RegisterBits = 4096;

  if (Depth * DataWidth > RegisterBits) begin : g_bad_depth
    $fatal(1, "hds_cfr_delay: %0d words of %0d bits exceed the register array", Depth, DataWidth);
  end

  // --------------------------------------------------------------------------
  // Side shift register
  // --------------------------------------------------------------------------
  // side_s[c] holds the side of the slot in its cycle c
  hds_cfr_side_t side_s[1:SubtractCycle];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_s[1] <= '0;
    end else begin
      side_s[1] <= stage_delay_slot.side;
    end
  end

  for (genvar stage = 2; stage <= SubtractCycle; stage++) begin : g_side
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        side_s[stage] <= '0;
      end else begin
        side_s[stage] <= side_s[stage-1];
      end
    end
  end

  assign delay_cancel_side = side_s[LandCycle];

  // --------------------------------------------------------------------------
  // Data line
  // --------------------------------------------------------------------------
  // The word written at the end of cycle 0 is read at the end of cycle
  // ReadOffset, ReadOffset words behind the write pointer, so the two ports
  // never meet at one address. Only valid slots are written and read, because
  // the data of every other slot leaves as zero.
  logic [AddrWidth-1:0] write_address_q;
  logic [AddrWidth-1:0] read_address;
  logic [DataWidth-1:0] line_write_data;
  logic [DataWidth-1:0] line_read_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_address_q <= '0;
    end else begin
      write_address_q <= write_address_q + 1'b1;
    end
  end

  assign read_address    = write_address_q - AddrWidth'(ReadOffset);
  assign line_write_data = {stage_delay_slot.q, stage_delay_slot.i};

  hds_ram_2p #(
      .Depth(Depth),
      .Width(DataWidth)
  ) u_line (
      .clk          (clk),
      .write_enable (stage_delay_slot.side.valid),
      .write_address(write_address_q),
      .write_data   (line_write_data),
      .read_enable  (side_s[ReadOffset].valid),
      .read_address (read_address),
      .read_data    (line_read_data)
  );

  // The array and its read register are not reset, so a slot that is not
  // valid takes zero here rather than whatever the line holds.
  assign delay_stage_slot.side = side_s[SubtractCycle];
  assign delay_stage_slot.i = $signed(
      side_s[SubtractCycle].valid ? line_read_data[SampleWidth-1:0] : '0
  );
  assign delay_stage_slot.q = $signed(
      side_s[SubtractCycle].valid ? line_read_data[DataWidth-1:SampleWidth] : '0
  );

endmodule
