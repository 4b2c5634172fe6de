// ============================================================================
// hds_regs_closure.sv : swap, closure and reload timing of one bank
// ============================================================================

module hds_regs_closure #(
    parameter int unsigned LATENCY = 119
) (
    input logic clk,
    input logic rst_n,

    input logic bank_closure_swap,

    output logic closure_bank_flip,
    output logic closure_bank_reload,
    output logic closure_bank_closed,
    output logic closure_bank_closed_next
);

  localparam int unsigned CountWidth = $clog2(LATENCY + 1);

  typedef enum logic [1:0] {
    BankOpen,
    BankSwap,
    BankClosed
  } bank_state_e;

  bank_state_e                  state_q;
  bank_state_e                  state_d;
  logic        [CountWidth-1:0] count_q;
  logic        [CountWidth-1:0] count_d;
  logic                         count_done;

  assign count_done = (count_q == '0);

  // The swap is decided at edge s and the pointer changes at s + 1. The last
  // slot that names the old copy leaves at s + 1 + LATENCY, so the reload
  // waits one edge more.
  always_comb begin
    state_d = state_q;
    count_d = count_q;
    case (state_q)
      BankOpen: begin
        if (bank_closure_swap) begin
          state_d = BankSwap;
        end
      end
      BankSwap: begin
        state_d = BankClosed;
        count_d = CountWidth'(LATENCY);
      end
      BankClosed: begin
        if (count_done) begin
          state_d = BankOpen;
        end else begin
          count_d = count_q - 1'b1;
        end
      end
      default: begin
        state_d = BankOpen;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= BankOpen;
      count_q <= '0;
    end else begin
      state_q <= state_d;
      count_q <= count_d;
    end
  end

  assign closure_bank_flip        = (state_q == BankSwap);
  assign closure_bank_reload      = (state_q == BankClosed) && count_done;
  assign closure_bank_closed      = (state_q != BankOpen);
  assign closure_bank_closed_next = (state_d != BankOpen);

endmodule
