// ============================================================================
// hds_cal_divider.sv : sequential restoring divider, one quotient bit a cycle
// ============================================================================

module hds_cal_divider
  import hds_cal_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        solver_divider_start,
    input  logic [       WordWidth-1:0] solver_divider_dividend,
    input  logic [DenominatorWidth-1:0] solver_divider_divisor,
    input  logic [                 4:0] solver_divider_bits,      // quotient bits Q
    input  logic [                 4:0] solver_divider_fraction,  // dividend shift F
    output logic                        divider_solver_done,
    output logic [       WordWidth-1:0] divider_solver_quotient
);

  // The quotient is floor(|dividend| * 2^F / divisor) with the dividend's
  // sign. The caller keeps |dividend| * 2^F below divisor * 2^Q, and a
  // negative dividend at or above -2^19, so the sign handling stays 20 bits
  // wide.
  localparam int unsigned NegateWidth = RemainderWidth;
  localparam int unsigned CountWidth = 5;

  typedef enum logic [1:0] {
    DivideIdle,
    DivideRun,
    DivideDone
  } divide_state_e;

  divide_state_e                        state_q;
  logic          [      CountWidth-1:0] count_q;
  logic                                 negative_q;
  logic          [DenominatorWidth-1:0] remainder_q;
  logic          [       WordWidth-1:0] bits_q;
  logic          [   QuotientWidth-1:0] quotient_q;

  // --------------------------------------------------------------------------
  // Operand set-up
  // --------------------------------------------------------------------------
  logic                                 negative;
  logic          [     NegateWidth-1:0] negated;
  logic          [       WordWidth-1:0] magnitude;
  logic          [       WordWidth-1:0] scaled;
  logic          [DenominatorWidth-1:0] leading;
  logic          [       WordWidth-1:0] trailing;

  assign negative  = solver_divider_dividend[WordWidth-1];
  assign negated   = -solver_divider_dividend[NegateWidth-1:0];
  assign magnitude = negative ? WordWidth'(negated) : solver_divider_dividend;
  assign scaled    = magnitude << solver_divider_fraction;
  assign leading   = DenominatorWidth'(scaled >> solver_divider_bits);
  assign trailing  = scaled << (WordWidth - 32'(solver_divider_bits));

  // --------------------------------------------------------------------------
  // Iteration
  // --------------------------------------------------------------------------
  logic [RemainderWidth-1:0] trial;
  logic [  RemainderWidth:0] difference;
  logic                      quotient_bit;

  assign trial        = {remainder_q, bits_q[WordWidth-1]};
  assign difference   = {1'b0, trial} - {2'b00, solver_divider_divisor};
  assign quotient_bit = !difference[RemainderWidth];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= DivideIdle;
      count_q <= '0;
    end else begin
      case (state_q)
        DivideIdle: begin
          if (solver_divider_start) begin
            state_q <= DivideRun;
            count_q <= solver_divider_bits;
          end
        end
        DivideRun: begin
          count_q <= count_q - 1'b1;
          if (count_q == CountWidth'(1'b1)) begin
            state_q <= DivideDone;
          end
        end
        DivideDone: begin
          state_q <= DivideIdle;
        end
        default: begin
          state_q <= DivideIdle;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == DivideIdle && solver_divider_start) begin
      negative_q  <= negative;
      remainder_q <= leading;
      bits_q      <= trailing;
      quotient_q  <= '0;
    end else if (state_q == DivideRun) begin
      remainder_q <= quotient_bit ? difference[DenominatorWidth-1:0] : trial[DenominatorWidth-1:0];
      bits_q      <= bits_q << 1;
      quotient_q  <= {quotient_q[QuotientWidth-2:0], quotient_bit};
    end
  end

  // --------------------------------------------------------------------------
  // Result
  // --------------------------------------------------------------------------
  logic [NegateWidth-1:0] quotient_negated;

  assign quotient_negated = -quotient_q[NegateWidth-1:0];
  assign divider_solver_done = (state_q == DivideDone);
  assign divider_solver_quotient = negative_q ?
      {{(WordWidth - NegateWidth) {quotient_negated[NegateWidth-1]}}, quotient_negated} :
      WordWidth'(quotient_q);

endmodule
