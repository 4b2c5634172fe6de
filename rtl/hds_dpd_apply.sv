// ============================================================================
// hds_dpd_apply.sv : table interpolation and branch phase correction
// ============================================================================

module hds_dpd_apply
  import hds_dpd_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  hds_dpd_slot_t            top_apply_slot,
    input  hds_dpd_table_t     [1:0] regs_apply_table1,
    input  hds_dpd_table_t     [1:0] regs_apply_table2,
    output hds_dpd_corrected_t       apply_top_slot
);

  // --------------------------------------------------------------------------
  // Formats and stages
  // --------------------------------------------------------------------------
  localparam int unsigned Branches = 2;

  // An entry is cut into three 8-bit pieces, the top one signed, so that the
  // entry difference needs no carry between pieces and each piece product
  // stays within 19 bits.
  localparam int unsigned Pieces = 3;
  localparam int unsigned PieceWidth = EntryWidth / Pieces;
  localparam int unsigned PieceDiffWidth = PieceWidth + 1;

  // The fraction is cut into two 5-bit pieces for the first multiply stage
  localparam int unsigned FractionPieces = 2;
  localparam int unsigned FractionPieceWidth = FractionWidth / FractionPieces;
  localparam int unsigned PartialWidth = FractionPieceWidth + PieceDiffWidth;
  localparam int unsigned ProductWidth = FractionWidth + PieceDiffWidth;

  // acc has 18 fraction bits, and only its bits 33:18 reach the phase word
  localparam int unsigned RoundShift = FractionWidth + EntryFraction;
  localparam int unsigned AccWidth = RoundShift + PhaseWidth;

  // Stages, counted in edges after the input register
  localparam int unsigned DeltaStage = 1;
  localparam int unsigned ReadStage = 2;
  localparam int unsigned CorrectStage = 9;

  if (ReadStage > TableReadEdge) begin : g_bad_read
    $error("hds_dpd_apply: entries read at edge %0d, later than %0d", ReadStage, TableReadEdge);
  end

  if (Pieces * PieceWidth != EntryWidth ||
      FractionPieces * FractionPieceWidth != FractionWidth) begin : g_bad_pieces
    $error("hds_dpd_apply: entry or fraction pieces do not fill the word");
  end

  typedef logic [PhaseWidth-1:0] phase_t;
  typedef logic [AccWidth-1:0] acc_t;
  typedef logic signed [PieceDiffWidth-1:0] piece_diff_t;
  typedef logic signed [PartialWidth-1:0] partial_t;
  typedef logic signed [ProductWidth-1:0] product_t;

  typedef struct packed {
    logic live;
    logic valid;
  } control_t;

  typedef struct packed {
    logic   ptr;
    phase_t phase1;
    phase_t phase2;
  } pass_t;

  typedef struct packed {
    acc_t sum_bits;
    acc_t carry_bits;
  } carry_save_t;

  // Full adders across the row, the carries moved up one place
  function automatic carry_save_t compress(acc_t first, acc_t second, acc_t third);
    carry_save_t result;
    result.sum_bits   = first ^ second ^ third;
    result.carry_bits = ((first & second) | (first & third) | (second & third)) << 1;
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Control and slot fields beside the arithmetic
  // --------------------------------------------------------------------------
  control_t control_s[1:ApplyLatency];
  pass_t    pass_s   [1:ApplyLatency];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_s[1] <= '0;
    end else begin
      control_s[1] <= '{live: top_apply_slot.live, valid: top_apply_slot.valid};
    end
  end

  always_ff @(posedge clk) begin
    pass_s[1] <= '{
        ptr: top_apply_slot.ptr,
        phase1: top_apply_slot.phase1,
        phase2: top_apply_slot.phase2
    };
  end

  for (genvar stage = 2; stage <= ApplyLatency; stage++) begin : g_delay
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        control_s[stage] <= '0;
      end else begin
        control_s[stage] <= control_s[stage-1];
      end
    end

    always_ff @(posedge clk) begin
      pass_s[stage] <= pass_s[stage-1];
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: outphasing
  // --------------------------------------------------------------------------
  logic   enable_s1;
  phase_t delta_s1;

  always_ff @(posedge clk) begin
    enable_s1 <= top_apply_slot.enable;
    delta_s1  <= top_apply_slot.phase1 - top_apply_slot.phase2;
  end

  // --------------------------------------------------------------------------
  // Stage 2: entries i and i + 1 of the slot's copy
  // --------------------------------------------------------------------------
  // Entry i + 1 comes from the table turned by one place, which keeps the
  // increment and its wrap from 63 to 0 out of the read path.
  logic           [   IndexWidth-1:0] index_s1;
  hds_dpd_table_t                     table_s1     [Branches];
  hds_dpd_table_t                     table_next_s1[Branches];
  hds_dpd_entry_t                     entry_base_s2[Branches];
  hds_dpd_entry_t                     entry_next_s2[Branches];
  logic           [FractionWidth-1:0] fraction_s2;

  assign index_s1    = delta_s1[PhaseWidth-1-:IndexWidth];
  assign table_s1[0] = regs_apply_table1[pass_s[DeltaStage].ptr];
  assign table_s1[1] = regs_apply_table2[pass_s[DeltaStage].ptr];

  for (genvar branch = 0; branch < Branches; branch++) begin : g_read
    always_comb begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        table_next_s1[branch][entry] = table_s1[branch][(entry+1)%Entries];
      end
    end

    // A disabled slot reads zero entries, which make a zero correction
    always_ff @(posedge clk) begin
      if (enable_s1) begin
        entry_base_s2[branch] <= table_s1[branch][index_s1];
        entry_next_s2[branch] <= table_next_s1[branch][index_s1];
      end else begin
        entry_base_s2[branch] <= '0;
        entry_next_s2[branch] <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    fraction_s2 <= delta_s1[FractionWidth-1:0];
  end

  // --------------------------------------------------------------------------
  // Stage 3: entry difference in pieces
  // --------------------------------------------------------------------------
  // T[j] - T[i] = p2 * 2^16 + p1 * 2^8 + p0, each piece difference taken on
  // its own
  hds_dpd_entry_t                     entry_base_s3[Branches];
  piece_diff_t    [       Pieces-1:0] piece_diff_s3[Branches];
  logic           [FractionWidth-1:0] fraction_s3;

  for (genvar branch = 0; branch < Branches; branch++) begin : g_difference
    for (genvar piece = 0; piece < Pieces; piece++) begin : g_piece
      localparam int unsigned Low = piece * PieceWidth;

      piece_diff_t base;
      piece_diff_t next;

      if (piece == Pieces - 1) begin : g_signed
        assign base = PieceDiffWidth'($signed(entry_base_s2[branch][Low+:PieceWidth]));
        assign next = PieceDiffWidth'($signed(entry_next_s2[branch][Low+:PieceWidth]));
      end else begin : g_unsigned
        assign base = $signed({1'b0, entry_base_s2[branch][Low+:PieceWidth]});
        assign next = $signed({1'b0, entry_next_s2[branch][Low+:PieceWidth]});
      end

      always_ff @(posedge clk) begin
        piece_diff_s3[branch][piece] <= next - base;
      end
    end

    always_ff @(posedge clk) begin
      entry_base_s3[branch] <= entry_base_s2[branch];
    end
  end

  always_ff @(posedge clk) begin
    fraction_s3 <= fraction_s2;
  end

  // --------------------------------------------------------------------------
  // Stages 4 and 5: f * piece difference, over two stages
  // --------------------------------------------------------------------------
  hds_dpd_entry_t                                  entry_base_s4[Branches];
  partial_t       [Pieces-1:0][FractionPieces-1:0] partial_s4   [Branches];
  hds_dpd_entry_t                                  entry_base_s5[Branches];
  product_t       [Pieces-1:0]                     product_s5   [Branches];

  for (genvar branch = 0; branch < Branches; branch++) begin : g_multiply
    for (genvar piece = 0; piece < Pieces; piece++) begin : g_piece
      for (genvar part = 0; part < FractionPieces; part++) begin : g_part
        partial_t fraction_part;
        partial_t difference;

        assign fraction_part = $signed(
            PartialWidth'(fraction_s3[part*FractionPieceWidth+:FractionPieceWidth])
        );
        assign difference = PartialWidth'(piece_diff_s3[branch][piece]);

        always_ff @(posedge clk) begin
          partial_s4[branch][piece][part] <= fraction_part * difference;
        end
      end

      always_ff @(posedge clk) begin
        product_s5[branch][piece] <= (ProductWidth'(partial_s4[branch][piece][1]) <<<
            FractionPieceWidth) + ProductWidth'(partial_s4[branch][piece][0]);
      end
    end

    always_ff @(posedge clk) begin
      entry_base_s4[branch] <= entry_base_s3[branch];
      entry_base_s5[branch] <= entry_base_s4[branch];
    end
  end

  // --------------------------------------------------------------------------
  // Stage 6: acc + 2^17 in carry-save form
  // --------------------------------------------------------------------------
  // Rows of T[i] * 2^10, the three piece products and the rounding half,
  // kept modulo 2^34
  localparam acc_t RoundHalf = acc_t'(1) << (RoundShift - 1);

  carry_save_t acc_s6[Branches];

  for (genvar branch = 0; branch < Branches; branch++) begin : g_compress
    acc_t        base_row;
    acc_t        product_row[Pieces];
    carry_save_t level1;
    carry_save_t level2;

    assign base_row = acc_t'(entry_base_s5[branch]) << FractionWidth;

    for (genvar piece = 0; piece < Pieces; piece++) begin : g_row
      assign product_row[piece] = acc_t'(product_s5[branch][piece]) << (piece * PieceWidth);
    end

    assign level1 = compress(base_row, product_row[0], product_row[1]);
    assign level2 = compress(product_row[2], RoundHalf, level1.sum_bits);

    always_ff @(posedge clk) begin
      acc_s6[branch] <= compress(level1.carry_bits, level2.carry_bits, level2.sum_bits);
    end
  end

  // --------------------------------------------------------------------------
  // Stages 7 and 8: rounding add in two segments
  // --------------------------------------------------------------------------
  logic   [RoundShift:0] low_total_s6 [Branches];
  logic                  carry_s7     [Branches];
  phase_t                high_sum_s7  [Branches];
  phase_t                high_carry_s7[Branches];
  phase_t                corr_s8      [Branches];

  for (genvar branch = 0; branch < Branches; branch++) begin : g_round
    assign low_total_s6[branch] = {1'b0, acc_s6[branch].sum_bits[RoundShift-1:0]} +
        {1'b0, acc_s6[branch].carry_bits[RoundShift-1:0]};

    always_ff @(posedge clk) begin
      carry_s7[branch]      <= low_total_s6[branch][RoundShift];
      high_sum_s7[branch]   <= acc_s6[branch].sum_bits[AccWidth-1:RoundShift];
      high_carry_s7[branch] <= acc_s6[branch].carry_bits[AccWidth-1:RoundShift];
    end

    always_ff @(posedge clk) begin
      corr_s8[branch] <= high_sum_s7[branch] + high_carry_s7[branch] + phase_t'(carry_s7[branch]);
    end
  end

  // --------------------------------------------------------------------------
  // Stage 9: corrected phase words
  // --------------------------------------------------------------------------
  phase_t corrected_s[CorrectStage:ApplyLatency][Branches];

  always_ff @(posedge clk) begin
    corrected_s[CorrectStage][0] <= pass_s[CorrectStage-1].phase1 + corr_s8[0];
    corrected_s[CorrectStage][1] <= pass_s[CorrectStage-1].phase2 + corr_s8[1];
  end

  for (genvar stage = CorrectStage + 1; stage <= ApplyLatency; stage++) begin : g_align
    always_ff @(posedge clk) begin
      corrected_s[stage] <= corrected_s[stage-1];
    end
  end

  // --------------------------------------------------------------------------
  // Output register
  // --------------------------------------------------------------------------
  assign apply_top_slot = '{
          live: control_s[ApplyLatency].live,
          valid: control_s[ApplyLatency].valid,
          ptr: pass_s[ApplyLatency].ptr,
          phase1: pass_s[ApplyLatency].phase1,
          phase2: pass_s[ApplyLatency].phase2,
          corrected1: corrected_s[ApplyLatency][0],
          corrected2: corrected_s[ApplyLatency][1]
      };

endmodule
