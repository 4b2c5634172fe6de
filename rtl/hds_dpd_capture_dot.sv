// ============================================================================
// hds_dpd_capture_dot.sv : sum of signed products over three stages
// ============================================================================

module hds_dpd_capture_dot #(
    parameter int unsigned AWidth    = 18,
    parameter int unsigned BWidth    = 16,
    parameter int unsigned Terms     = 2,
    parameter bit          Subtract  = 1'b0,
    parameter int unsigned FullWidth = 35,
    parameter int unsigned Drop      = 0,
    parameter int unsigned OutWidth  = 35
) (
    input  logic                                    clk,
    input  logic        [    Terms-1:0][AWidth-1:0] dot_a,
    input  logic        [    Terms-1:0][BWidth-1:0] dot_b,
    input  logic        [FullWidth-1:0]             dot_bias,
    output logic signed [ OutWidth-1:0]             dot_result
);

  localparam int unsigned Digits = (BWidth + 1) / 2;
  localparam int unsigned Rows = Terms * (Digits + 1) + 1;
  localparam int unsigned SegmentWidth = 20;
  localparam int unsigned HighWidth = FullWidth - SegmentWidth;
  localparam int unsigned CsaInputs = 3;
  localparam int unsigned CsaOutputs = 2;

  if (FullWidth <= SegmentWidth || FullWidth > 2 * SegmentWidth) begin : g_bad_width
    $error(
        "hds_dpd_capture_dot: width %0d, two segments of %0d supported", FullWidth, SegmentWidth
    );
  end

  if (Drop + OutWidth > FullWidth || Terms < 1 || Terms > 2) begin : g_bad_slice
    $error(
        "hds_dpd_capture_dot: bits %0d to %0d of %0d, %0d terms",
        Drop,
        Drop + OutWidth - 1,
        FullWidth,
        Terms
    );
  end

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

  localparam int unsigned Levels = tree_levels(Rows);
  localparam int unsigned TreeRows = tree_offset(Rows, Levels + 1);
  localparam int unsigned ResultRow = tree_offset(Rows, Levels);

  typedef logic [FullWidth-1:0] row_t;

  typedef struct packed {
    logic negative;
    logic twice;
    logic single;
  } booth_digit_t;

  // --------------------------------------------------------------------------
  // Stage 1: radix-4 Booth rows and carry-save tree
  // --------------------------------------------------------------------------
  // Every row is sign-extended to the full width and the tree wraps there,
  // which the result fits. A negative multiple goes in as its complement, and
  // its one sits in the term's correction row.
  row_t tree[TreeRows];

  for (genvar term = 0; term < Terms; term++) begin : g_term
    localparam bit Negate = Subtract && (term == 1);

    logic         [2*Digits:0] multiplier;
    row_t                      multiplicand;
    booth_digit_t [Digits-1:0] digit;
    row_t                      correction;

    // Sign-extended to whole digits, with a zero below bit 0
    always_comb begin
      multiplier[0] = 1'b0;
      for (int unsigned index = 0; index < 2 * Digits; index++) begin
        multiplier[index+1] = dot_b[term][(index<BWidth)?index : BWidth-1];
      end
    end
    assign multiplicand = $unsigned(FullWidth'($signed(dot_a[term])));

    for (genvar k = 0; k < Digits; k++) begin : g_digit
      logic [2:0] bits;
      row_t       magnitude;
      row_t       multiple;

      assign bits = multiplier[2*k+:3];
      assign digit[k].negative = bits[2] ^ Negate;
      assign digit[k].twice = (bits == 3'b100) || (bits == 3'b011);
      assign digit[k].single = bits[1] ^ bits[0];

      assign magnitude = ({FullWidth{digit[k].single}} & multiplicand) |
          ({FullWidth{digit[k].twice}} & (multiplicand << 1));
      assign multiple = digit[k].negative ? ~magnitude : magnitude;
      assign tree[term*(Digits+1)+k] = multiple << (2 * k);
    end

    always_comb begin
      correction = '0;
      for (int unsigned k = 0; k < Digits; k++) begin
        correction[2*k] = digit[k].negative;
      end
    end

    assign tree[term*(Digits+1)+Digits] = correction;
  end

  assign tree[Rows-1] = dot_bias;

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

  row_t sum_s1;
  row_t carry_s1;

  always_ff @(posedge clk) begin
    sum_s1   <= tree[ResultRow];
    carry_s1 <= tree[ResultRow+1];
  end

  // --------------------------------------------------------------------------
  // Stages 2 and 3: final add in two segments
  // --------------------------------------------------------------------------
  logic [  SegmentWidth:0] low_total;
  logic [SegmentWidth-1:0] low_s2;
  logic                    low_carry_s2;
  logic [   HighWidth-1:0] high_sum_s2;
  logic [   HighWidth-1:0] high_carry_s2;
  logic [   HighWidth-1:0] high_total;
  // Bits below the slice only carry into it, and bits above it are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  row_t                    total;
  /* verilator lint_on UNUSEDSIGNAL */

  assign low_total = {1'b0, sum_s1[SegmentWidth-1:0]} + {1'b0, carry_s1[SegmentWidth-1:0]};

  always_ff @(posedge clk) begin
    low_s2        <= low_total[SegmentWidth-1:0];
    low_carry_s2  <= low_total[SegmentWidth];
    high_sum_s2   <= sum_s1[FullWidth-1:SegmentWidth];
    high_carry_s2 <= carry_s1[FullWidth-1:SegmentWidth];
  end

  assign high_total = high_sum_s2 + high_carry_s2 + HighWidth'(low_carry_s2);
  assign total = {high_total, low_s2};

  always_ff @(posedge clk) begin
    dot_result <= $signed(total[Drop+:OutWidth]);
  end

endmodule
