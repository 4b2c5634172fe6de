// ============================================================================
// hds_cfr_cpg.sv : one cancellation pulse generator
// ============================================================================

module hds_cfr_cpg
  import hds_cfr_pkg::*;
#(
    parameter int unsigned HalfLength = 32
) (
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  logic                                                         cancel_cpg_take,
    input  logic          [             1:0][HalfLength:0][TapWidth-1:0] regs_cpg_pulse,
    // The take stands in for the peak bit, and the slot's tag is not read
    // because the pulse copy is the peak's.
    /* verilator lint_off UNUSEDSIGNAL */
    input  hds_cfr_peak_t                                                detect_cpg_peak,
    input  hds_cfr_side_t                                                stage_cpg_side,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                         cpg_cancel_busy,
    output logic                                                         cpg_cancel_last,
    output logic                                                         cpg_sum_hit_s3,
    output logic          [ProductWidth-1:0]                             cpg_sum_product_i_s3,
    output logic          [ProductWidth-1:0]                             cpg_sum_product_q_s3
);

  localparam int unsigned Taps = 2 * HalfLength + 1;
  localparam int unsigned TapIndexWidth = $clog2(Taps);
  localparam int unsigned DistanceWidth = $clog2(HalfLength + 1);
  localparam int unsigned Digits = TapWidth / 2;
  localparam int unsigned Rows = Digits + 1;
  localparam int unsigned MultipleWidth = CorrWidth + 2;
  localparam int unsigned CsaInputs = 3;
  localparam int unsigned CsaOutputs = 2;

  // Rows left after a number of carry-save levels
  function automatic int unsigned tree_rows(int unsigned rows, int unsigned levels);
    int unsigned count = rows;
    for (int unsigned level = 0; level < levels; level++) begin
      count = count - count / CsaInputs * (CsaInputs - CsaOutputs);
    end
    return count;
  endfunction

  function automatic int unsigned tree_levels(int unsigned rows);
    int unsigned levels = 0;
    for (int unsigned count = rows; count > CsaOutputs; levels++) begin
      count = tree_rows(count, 1);
    end
    return levels;
  endfunction

  // First row of a level in the flat tree
  function automatic int unsigned tree_offset(int unsigned rows, int unsigned level);
    int unsigned offset = 0;
    for (int unsigned previous = 0; previous < level; previous++) begin
      offset += tree_rows(rows, previous);
    end
    return offset;
  endfunction

  // Each row carries its sign bit inverted, which adds 2^(MultipleWidth - 1)
  // at the row's top bit in place of a sign extension. One constant takes the
  // sum of those offsets off again.
  function automatic logic [ProductWidth-1:0] row_bias();
    logic [ProductWidth-1:0] offsets = '0;
    for (int unsigned k = 0; k < Digits; k++) begin
      offsets[MultipleWidth-1+2*k] = 1'b1;
    end
    return ~offsets + 1'b1;
  endfunction

  localparam int unsigned Levels = tree_levels(Rows);
  localparam int unsigned TreeRows = tree_offset(Rows, Levels + 1);
  localparam int unsigned ResultRow = tree_offset(Rows, Levels);
  localparam logic [ProductWidth-1:0] RowBias = row_bias();

  typedef logic [TapIndexWidth-1:0] tap_index_t;
  typedef logic signed [CorrWidth-1:0] corr_t;
  typedef logic [ProductWidth-1:0] row_t;
  typedef logic [MultipleWidth-1:0] multiple_t;

  typedef struct packed {
    logic negative;
    logic twice;
    logic single;
  } booth_digit_t;

  // --------------------------------------------------------------------------
  // Busy state and tap index
  // --------------------------------------------------------------------------
  logic       busy_q;
  tap_index_t tap_q;

  assign cpg_cancel_busy = busy_q;
  assign cpg_cancel_last = busy_q && (tap_q == tap_index_t'(Taps - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      tap_q  <= '0;
    end else if (cancel_cpg_take) begin
      busy_q <= 1'b1;
      tap_q  <= '0;
    end else if (busy_q) begin
      busy_q <= !cpg_cancel_last;
      tap_q  <= cpg_cancel_last ? '0 : tap_q + 1'b1;
    end
  end

  // Peak latch
  logic                   peak_tag_q;
  logic  [EpochWidth-1:0] peak_epoch_q;
  corr_t                  peak_corr_q  [2];

  always_ff @(posedge clk) begin
    if (cancel_cpg_take) begin
      peak_tag_q     <= detect_cpg_peak.tag;
      peak_epoch_q   <= detect_cpg_peak.epoch;
      peak_corr_q[0] <= detect_cpg_peak.c_i;
      peak_corr_q[1] <= detect_cpg_peak.c_q;
    end
  end

  // --------------------------------------------------------------------------
  // Land test and pulse read
  // --------------------------------------------------------------------------
  logic                                               land;
  logic        [     DistanceWidth-1:0]               distance;
  logic signed [          TapWidth-1:0]               tap;
  logic        [(1<<DistanceWidth)-1:0][TapWidth-1:0] pulse;

  assign land = busy_q && stage_cpg_side.valid && (stage_cpg_side.epoch == peak_epoch_q);

  assign distance = (tap_q < tap_index_t'(HalfLength)) ?
      DistanceWidth'(tap_index_t'(HalfLength) - tap_q) :
      DistanceWidth'(tap_q - tap_index_t'(HalfLength));

  // The copy is padded to a power of two so that no read index falls outside
  // it, although the distance never passes M.
  always_comb begin
    pulse = '0;
    pulse[HalfLength:0] = regs_cpg_pulse[peak_tag_q];
  end

  assign tap = $signed(pulse[distance]);

  // Stage 1: a tap that does not land goes on as a zero product
  logic                       land_s1;
  logic signed [TapWidth-1:0] tap_s1;
  corr_t                      corr_s1 [2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_s1 <= 1'b0;
    end else begin
      land_s1 <= land;
    end
  end

  always_ff @(posedge clk) begin
    tap_s1     <= land ? tap : TapWidth'(0);
    corr_s1[0] <= land ? peak_corr_q[0] : corr_t'(0);
    corr_s1[1] <= land ? peak_corr_q[1] : corr_t'(0);
  end

  // --------------------------------------------------------------------------
  // Products
  // --------------------------------------------------------------------------
  // Stage 2 holds each product in carry-save form, and stage 3 is its only
  // carry-propagate add. The rows are radix-4 Booth multiples of c. A negative
  // multiple goes in as its complement, and the ones that complete the two's
  // complement share a last row with the bias of the sign bits. Rows and sums
  // wrap at 36 bits, which the product fits.
  logic                            land_s2;
  booth_digit_t [      Digits-1:0] digit;
  row_t                            correction;
  row_t                            product_sum_s2  [2];
  row_t                            product_carry_s2[2];
  logic signed  [ProductWidth-1:0] product_s3      [2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_s2        <= 1'b0;
      cpg_sum_hit_s3 <= 1'b0;
    end else begin
      land_s2        <= land_s1;
      cpg_sum_hit_s3 <= land_s2;
    end
  end

  // Booth digits of the tap
  for (genvar k = 0; k < Digits; k++) begin : g_digit
    logic [2:0] bits;

    if (k == 0) begin : g_first
      assign bits = {tap_s1[1:0], 1'b0};
    end else begin : g_next
      assign bits = tap_s1[2*k+1:2*k-1];
    end

    assign digit[k].negative = bits[2];
    assign digit[k].twice    = (bits == 3'b100) || (bits == 3'b011);
    assign digit[k].single   = bits[1] ^ bits[0];
  end

  // Negation bits and bias
  always_comb begin
    correction = RowBias;
    for (int unsigned k = 0; k < Digits; k++) begin
      correction[2*k] = digit[k].negative;
    end
  end

  for (genvar rail = 0; rail < 2; rail++) begin : g_rail
    multiple_t multiplicand;
    row_t      tree         [TreeRows];

    assign multiplicand = $unsigned(MultipleWidth'(corr_s1[rail]));

    // Rows of the digits
    for (genvar k = 0; k < Digits; k++) begin : g_row
      multiple_t magnitude;
      multiple_t multiple;
      multiple_t biased;

      assign magnitude = ({MultipleWidth{digit[k].single}} & multiplicand) |
          ({MultipleWidth{digit[k].twice}} & (multiplicand << 1));
      assign multiple = digit[k].negative ? ~magnitude : magnitude;
      assign biased = {~multiple[MultipleWidth-1], multiple[MultipleWidth-2:0]};
      assign tree[k] = ProductWidth'(biased) << (2 * k);
    end

    assign tree[Digits] = correction;

    // Carry-save tree
    for (genvar level = 1; level <= Levels; level++) begin : g_level
      localparam int unsigned Inputs = tree_rows(Rows, level - 1);
      localparam int unsigned Groups = Inputs / CsaInputs;
      localparam int unsigned InputBase = tree_offset(Rows, level - 1);
      localparam int unsigned OutputBase = tree_offset(Rows, level);

      for (genvar group = 0; group < Groups; group++) begin : g_csa
        localparam int unsigned Input = InputBase + CsaInputs * group;
        localparam int unsigned Output = OutputBase + CsaOutputs * group;

        row_t first;
        row_t second;
        row_t third;

        assign first = tree[Input];
        assign second = tree[Input+1];
        assign third = tree[Input+2];
        assign tree[Output] = first ^ second ^ third;
        assign tree[Output+1] = ((first & second) | (first & third) | (second & third)) << 1;
      end

      for (genvar rest = 0; rest < Inputs % CsaInputs; rest++) begin : g_pass
        assign tree[OutputBase+CsaOutputs*Groups+rest] = tree[InputBase+CsaInputs*Groups+rest];
      end
    end

    // Stage 2: sum and carry rows
    always_ff @(posedge clk) begin
      product_sum_s2[rail]   <= tree[ResultRow];
      product_carry_s2[rail] <= tree[ResultRow+1];
    end

    // Stage 3: final add of each product
    always_ff @(posedge clk) begin
      product_s3[rail] <= $signed(product_sum_s2[rail] + product_carry_s2[rail]);
    end
  end

  assign cpg_sum_product_i_s3 = $unsigned(product_s3[0]);
  assign cpg_sum_product_q_s3 = $unsigned(product_s3[1]);

endmodule
