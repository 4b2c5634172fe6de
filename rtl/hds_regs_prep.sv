// ============================================================================
// hds_regs_prep.sv : derived branch constants from a1 and a2
// ============================================================================

module hds_regs_prep
  import hds_pkg::*;
  import hds_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                bank_prep_start,
    input logic                bank_prep_abort,
    input logic [AmpWidth-1:0] bank_prep_a1,
    input logic [AmpWidth-1:0] bank_prep_a2,

    output logic              prep_bank_busy,
    output logic              prep_bank_done,
    output hds_regs_derived_t prep_bank_derived
);

  localparam int unsigned CountWidth = $clog2(PrepDivideSteps);
  localparam int unsigned OperandWidth = AmpWidth + 2;  // signed, holds a1 + a2 and a1 - a2
  localparam int unsigned LowWidth = 9;
  localparam int unsigned ProductWidth = LimitWidth;  // S, T and D are taken modulo 2^34
  localparam int unsigned TrialWidth = DivisorWidth + 1;
  localparam int unsigned PartialWidth = OperandWidth + LowWidth + 1;

  localparam logic [CountWidth-1:0] StepUpper = CountWidth'(0);
  localparam logic [CountWidth-1:0] StepLower = CountWidth'(1);
  localparam logic [CountWidth-1:0] StepDiff = CountWidth'(2);

  // Remainder after the leading 16 ones of 2^40 - 1, all below the divisor
  localparam logic [DivisorWidth-1:0] RemainderStart = {1'b0, {AmpWidth{1'b1}}};

  typedef enum logic [1:0] {
    PrepIdle,
    PrepLoad,
    PrepRun,
    PrepStore
  } prep_state_e;

  typedef enum logic [1:0] {
    ProductNone,
    ProductUpper,
    ProductLower,
    ProductDiff
  } product_e;

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  prep_state_e                  state_q;
  prep_state_e                  state_d;
  logic        [CountWidth-1:0] step_q;
  logic        [CountWidth-1:0] step_d;
  logic                         last_step;
  logic                         first_quotient_done;

  assign last_step           = (step_q == CountWidth'(PrepDivideSteps - 1));
  assign first_quotient_done = (step_q == CountWidth'(QuotientWidth - 1));

  always_comb begin
    state_d = state_q;
    step_d  = step_q;
    case (state_q)
      PrepIdle: begin
        state_d = PrepIdle;
      end
      PrepLoad: begin
        state_d = PrepRun;
        step_d  = '0;
      end
      PrepRun: begin
        step_d = step_q + 1'b1;
        if (last_step) begin
          state_d = PrepStore;
        end
      end
      PrepStore: begin
        state_d = PrepIdle;
      end
      default: begin
        state_d = PrepIdle;
      end
    endcase

    // A new amplitude restarts from the load, and a reload abandons the run
    if (bank_prep_start) begin
      state_d = PrepLoad;
    end
    if (bank_prep_abort) begin
      state_d = PrepIdle;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= PrepIdle;
      step_q  <= '0;
    end else begin
      state_q <= state_d;
      step_q  <= step_d;
    end
  end

  assign prep_bank_busy = (state_q != PrepIdle);
  assign prep_bank_done = (state_q == PrepStore);

  // ==========================================================================
  // Operands
  // ==========================================================================
  logic                           load;
  logic        [      AmpWidth:0] sum_d;
  logic signed [OperandWidth-1:0] difference_d;
  logic        [      AmpWidth:0] sum_q;
  logic signed [OperandWidth-1:0] difference_q;
  logic        [  ShiftWidth-1:0] shift1_d;
  logic        [  ShiftWidth-1:0] shift2_d;
  logic        [  ShiftWidth-1:0] shift1_q;
  logic        [  ShiftWidth-1:0] shift2_q;
  logic        [DivisorWidth-1:0] divisor2_q;
  logic        [    AmpWidth-1:0] normalized1;
  logic        [    AmpWidth-1:0] normalized2;

  assign load         = (state_q == PrepLoad);

  assign sum_d        = {1'b0, bank_prep_a1} + {1'b0, bank_prep_a2};
  assign difference_d = $signed({2'b00, bank_prep_a1}) - $signed({2'b00, bank_prep_a2});

  // Leading zeros: 2A << n lies in [2^16, 2^17)
  always_comb begin
    shift1_d = '0;
    for (int unsigned bit_index = 0; bit_index < AmpWidth; bit_index++) begin
      if (bank_prep_a1[bit_index]) begin
        shift1_d = ShiftWidth'(AmpWidth - 1 - bit_index);
      end
    end
  end

  always_comb begin
    shift2_d = '0;
    for (int unsigned bit_index = 0; bit_index < AmpWidth; bit_index++) begin
      if (bank_prep_a2[bit_index]) begin
        shift2_d = ShiftWidth'(AmpWidth - 1 - bit_index);
      end
    end
  end

  assign normalized1 = bank_prep_a1 << shift1_d;
  assign normalized2 = bank_prep_a2 << shift2_d;

  always_ff @(posedge clk) begin
    if (load) begin
      sum_q        <= sum_d;
      difference_q <= difference_d;
      shift1_q     <= shift1_d;
      shift2_q     <= shift2_d;
      divisor2_q   <= {normalized2, 1'b0};
    end
  end

  // ==========================================================================
  // Operand select, one cycle ahead of the multiplier
  // ==========================================================================
  logic                           running;
  logic                           running_next;
  product_e                       issue_d;
  product_e                       issue_q;
  logic signed [OperandWidth-1:0] sum_operand;
  logic signed [OperandWidth-1:0] multiplicand_d;
  logic signed [OperandWidth-1:0] multiplier_d;
  logic signed [OperandWidth-1:0] multiplicand_q;
  logic signed [OperandWidth-1:0] multiplier_q;

  assign running      = (state_q == PrepRun);
  assign running_next = (state_d == PrepRun);
  assign sum_operand  = $signed({1'b0, sum_q});

  // S = (a1 + a2)^2, T = (a1 - a2)^2, D = (a1 + a2)(a1 - a2)
  always_comb begin
    issue_d        = ProductNone;
    multiplicand_d = sum_operand;
    multiplier_d   = difference_q;
    if (running_next) begin
      case (step_d)
        StepUpper: begin
          // Only the load leads to step 0, so the sum bypasses its register
          issue_d        = ProductUpper;
          multiplicand_d = $signed({1'b0, sum_d});
          multiplier_d   = $signed({1'b0, sum_d});
        end
        StepLower: begin
          issue_d        = ProductLower;
          multiplicand_d = difference_q;
          multiplier_d   = difference_q;
        end
        StepDiff: begin
          issue_d        = ProductDiff;
          multiplicand_d = sum_operand;
          multiplier_d   = difference_q;
        end
        default: begin
          issue_d = ProductNone;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= ProductNone;
    end else begin
      issue_q <= issue_d;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_d != ProductNone) begin
      multiplicand_q <= multiplicand_d;
      multiplier_q   <= multiplier_d;
    end
  end

  // ==========================================================================
  // Multiplier, partial products then the final add
  // ==========================================================================
  logic signed [PartialWidth-1:0] partial_low_d;
  logic signed [PartialWidth-1:0] partial_high_d;
  logic signed [PartialWidth-1:0] partial_low_q;
  logic signed [PartialWidth-1:0] partial_high_q;
  product_e                       partial_kind_q;
  logic signed [ProductWidth-1:0] product;
  logic        [  LimitWidth-1:0] upper_q;
  logic        [  LimitWidth-1:0] lower_q;
  logic signed [   DiffWidth-1:0] diff_q;

  // Each half multiplies by nine bits of the multiplier
  assign partial_low_d = PartialWidth'(multiplicand_q) * PartialWidth'($signed(
      {1'b0, multiplier_q[LowWidth-1:0]}
  ));
  assign partial_high_d = PartialWidth'(multiplicand_q) * PartialWidth'($signed(
      multiplier_q[OperandWidth-1:LowWidth]
  ));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partial_kind_q <= ProductNone;
    end else begin
      partial_kind_q <= issue_q;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_q != ProductNone) begin
      partial_low_q  <= partial_low_d;
      partial_high_q <= partial_high_d;
    end
  end

  assign product = ProductWidth'(partial_low_q) + (ProductWidth'(partial_high_q) <<< LowWidth);

  always_ff @(posedge clk) begin
    if (partial_kind_q == ProductUpper) begin
      upper_q <= $unsigned(product);
    end
  end

  always_ff @(posedge clk) begin
    if (partial_kind_q == ProductLower) begin
      lower_q <= $unsigned(product);
    end
  end

  always_ff @(posedge clk) begin
    if (partial_kind_q == ProductDiff) begin
      diff_q <= product;
    end
  end

  // ==========================================================================
  // Restoring divider, one quotient bit a cycle
  // ==========================================================================
  logic [ DivisorWidth-1:0] divisor_q;
  logic [ DivisorWidth-1:0] remainder_q;
  logic [ DivisorWidth-1:0] remainder_d;
  logic [   TrialWidth-1:0] shifted;
  logic [   TrialWidth-1:0] trial;
  logic                     quotient_bit;
  logic [QuotientWidth-1:0] quotient_q;
  logic [QuotientWidth-1:0] quotient_d;
  logic [QuotientWidth-1:0] recip1_q;

  // Divisor of the quotient in progress, the second taken as the first ends
  always_ff @(posedge clk) begin
    if (load) begin
      divisor_q <= {normalized1, 1'b0};
    end else if (running && first_quotient_done) begin
      divisor_q <= divisor2_q;
    end
  end

  // Every dividend bit below the first 16 is one
  assign shifted      = {remainder_q, 1'b1};
  assign trial        = shifted - {1'b0, divisor_q};
  assign quotient_bit = !trial[TrialWidth-1];
  assign quotient_d   = {quotient_q[QuotientWidth-2:0], quotient_bit};

  always_comb begin
    if (quotient_bit) begin
      remainder_d = trial[DivisorWidth-1:0];
    end else begin
      remainder_d = shifted[DivisorWidth-1:0];
    end
    if (first_quotient_done) begin
      remainder_d = RemainderStart;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      remainder_q <= RemainderStart;
    end else if (running) begin
      remainder_q <= remainder_d;
    end
  end

  always_ff @(posedge clk) begin
    if (running) begin
      quotient_q <= quotient_d;
    end
  end

  always_ff @(posedge clk) begin
    if (running && first_quotient_done) begin
      recip1_q <= quotient_d;
    end
  end

  // ==========================================================================
  // Result
  // ==========================================================================
  assign prep_bank_derived = '{
          upper: upper_q,
          lower: lower_q,
          diff: diff_q,
          recip1: recip1_q,
          recip1_shift: shift1_q,
          recip2: quotient_q,
          recip2_shift: shift2_q
      };

endmodule
