// ============================================================================
// hds_regs_bank.sv : gain and branch banks, swaps and calibration updates
// ============================================================================

module hds_regs_bank
  import hds_pkg::*;
  import hds_regs_pkg::*;
#(
    parameter bit          CAL     = 1'b1,
    parameter int unsigned LATENCY = 119
) (
    input logic clk,
    input logic rst_n,

    input logic frame_strobe,

    // APB side, each landing at this edge
    input hds_regs_bank_write_t apb_bank_write,
    input logic                 apb_bank_arm,
    input logic                 apb_bank_disarm,
    input logic                 apb_bank_cal_enable,
    input logic                 apb_bank_cal_enable_next,

    // Calibration update
    input  hds_cal_update_t cal_regs_update,
    input  logic            cal_regs_update_valid,
    output logic            regs_cal_update_ready,

    // Banks to the sample path
    output logic                   regs_in_gain_ptr,
    output logic                   regs_in_branch_ptr,
    output hds_gain_bank_t   [1:0] regs_path_gain_bank,
    output hds_branch_bank_t [1:0] regs_path_branch_bank,

    // State for the APB side
    output hds_regs_bank_status_t                bank_apb_status,
    output logic                                 bank_apb_gain_closed_next,
    output logic                                 bank_apb_branch_closed_next,
    output logic                  [AmpWidth-1:0] bank_apb_a1_next,
    output logic                  [AmpWidth-1:0] bank_apb_a2_next,
    output logic                                 bank_apb_swap_done,
    output logic                                 bank_apb_missed
);

  // ==========================================================================
  // Copies and pointers
  // ==========================================================================
  hds_gain_bank_t   [         1:0] gain_q;
  hds_branch_bank_t [         1:0] branch_q;
  logic                            gain_ptr_q;
  logic                            branch_ptr_q;
  hds_gain_bank_t                  gain_active;
  hds_branch_bank_t                branch_active;
  logic             [AmpWidth-1:0] shadow_a1;
  logic             [AmpWidth-1:0] shadow_a2;

  assign gain_active   = gain_q[gain_ptr_q];
  assign branch_active = branch_q[branch_ptr_q];
  assign shadow_a1     = branch_q[!branch_ptr_q].a1;
  assign shadow_a2     = branch_q[!branch_ptr_q].a2;

  // ==========================================================================
  // Closure of each bank
  // ==========================================================================
  logic gain_swap;
  logic gain_flip;
  logic gain_reload;
  logic gain_closed;
  logic gain_closed_next;
  logic branch_swap;
  logic branch_flip;
  logic branch_reload;
  logic branch_closed;
  logic branch_closed_next;

  hds_regs_closure #(
      .LATENCY(LATENCY)
  ) u_gain_closure (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .bank_closure_swap       (gain_swap),
      .closure_bank_flip       (gain_flip),
      .closure_bank_reload     (gain_reload),
      .closure_bank_closed     (gain_closed),
      .closure_bank_closed_next(gain_closed_next)
  );

  hds_regs_closure #(
      .LATENCY(LATENCY)
  ) u_branch_closure (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .bank_closure_swap       (branch_swap),
      .closure_bank_flip       (branch_flip),
      .closure_bank_reload     (branch_reload),
      .closure_bank_closed     (branch_closed),
      .closure_bank_closed_next(branch_closed_next)
  );

  // ==========================================================================
  // Preparation sequencer
  // ==========================================================================
  logic              apb_amplitude_write;
  logic              cal_enable_change;
  logic              update_ready_q;
  logic              update_taken;
  logic              update_accepted;
  logic              prep_start;
  logic              prep_busy;
  logic              prep_done;
  logic              prep_store;
  hds_regs_derived_t prep_derived;

  assign apb_amplitude_write = (apb_bank_write.field == FieldA1) ||
                               (apb_bank_write.field == FieldA2);
  assign cal_enable_change = (apb_bank_cal_enable_next != apb_bank_cal_enable);

  // An update taken in the cycle that changes the enable is discarded
  assign update_taken = CAL && cal_regs_update_valid && update_ready_q;
  assign update_accepted = update_taken && !cal_enable_change;

  assign prep_start = apb_amplitude_write || update_accepted;
  assign prep_store = prep_done && !prep_start && !cal_enable_change;

  hds_regs_prep u_prep (
      .clk              (clk),
      .rst_n            (rst_n),
      .bank_prep_start  (prep_start),
      .bank_prep_abort  (cal_enable_change),
      .bank_prep_a1     (shadow_a1),
      .bank_prep_a2     (shadow_a2),
      .prep_bank_busy   (prep_busy),
      .prep_bank_done   (prep_done),
      .prep_bank_derived(prep_derived)
  );

  // ==========================================================================
  // Swap decisions
  // ==========================================================================
  logic armed_q;
  logic armed_d;
  logic armed_effective;
  logic pending_q;
  logic pending_d;
  logic gain_ready;
  logic branch_ready;
  logic branch_ready_now;
  logic calibrating;
  logic strobe_armed;
  logic strobe_gain;
  logic strobe_branch;
  logic commit;

  // Writes landing at the strobe edge are seen by the strobe
  always_comb begin
    armed_effective = armed_q;
    if (apb_bank_disarm) begin
      armed_effective = 1'b0;
    end
    if (apb_bank_arm) begin
      armed_effective = 1'b1;
    end
  end

  assign gain_ready = !gain_closed;
  assign branch_ready = !branch_closed && !prep_busy;
  assign branch_ready_now = branch_ready && !apb_amplitude_write && !cal_enable_change;

  assign calibrating = apb_bank_cal_enable_next;
  assign strobe_armed = frame_strobe && armed_effective;
  assign strobe_gain = strobe_armed && gain_ready && (calibrating || branch_ready_now);
  assign strobe_branch = strobe_armed && gain_ready && !calibrating && branch_ready_now;
  assign commit = prep_store && pending_q;

  assign gain_swap = strobe_gain;
  assign branch_swap = strobe_branch || commit;

  assign armed_d = armed_effective && !strobe_gain;

  always_comb begin
    pending_d = pending_q;
    if (update_accepted) begin
      pending_d = 1'b1;
    end
    if (commit || cal_enable_change) begin
      pending_d = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q   <= 1'b0;
      pending_q <= 1'b0;
    end else begin
      armed_q   <= armed_d;
      pending_q <= pending_d;
    end
  end

  // ==========================================================================
  // Pointers
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_ptr_q <= 1'b0;
    end else if (gain_flip) begin
      gain_ptr_q <= !gain_ptr_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      branch_ptr_q <= 1'b0;
    end else if (branch_flip) begin
      branch_ptr_q <= !branch_ptr_q;
    end
  end

  // ==========================================================================
  // Gain copies
  // ==========================================================================
  hds_gain_bank_t [1:0] gain_d;
  logic           [1:0] gain_load;

  always_comb begin
    for (int copy = 0; copy < 2; copy++) begin
      gain_d[copy]    = gain_q[copy];
      gain_load[copy] = 1'b0;
      if (copy != int'(gain_ptr_q)) begin
        if (gain_reload) begin
          gain_d[copy]    = gain_active;
          gain_load[copy] = 1'b1;
        end else if (apb_bank_write.field == FieldGain) begin
          gain_d[copy].gain = apb_bank_write.value;
          gain_load[copy]   = 1'b1;
        end
      end
    end
  end

  for (genvar copy = 0; copy < 2; copy++) begin : g_gain_copy
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        gain_q[copy] <= ResetGainBank;
      end else if (gain_load[copy]) begin
        gain_q[copy] <= gain_d[copy];
      end
    end
  end

  // ==========================================================================
  // Branch copies
  // ==========================================================================
  hds_branch_bank_t [1:0] branch_d;
  logic             [1:0] branch_load;
  logic                   enable_reload;

  // An enable change while the bank is closed leaves the copy to the closure
  assign enable_reload = cal_enable_change && !branch_closed;

  always_comb begin
    for (int copy = 0; copy < 2; copy++) begin
      branch_d[copy]    = branch_q[copy];
      branch_load[copy] = 1'b0;
      if (copy != int'(branch_ptr_q)) begin
        if (branch_reload || enable_reload) begin
          branch_d[copy]    = branch_active;
          branch_load[copy] = 1'b1;
        end else begin
          if (update_accepted) begin
            branch_d[copy].a1      = cal_regs_update.a1;
            branch_d[copy].a2      = cal_regs_update.a2;
            branch_d[copy].offset1 = cal_regs_update.offset1;
            branch_d[copy].offset2 = cal_regs_update.offset2;
            branch_load[copy]      = 1'b1;
          end
          case (apb_bank_write.field)
            FieldA1: begin
              branch_d[copy].a1 = apb_bank_write.value;
              branch_load[copy] = 1'b1;
            end
            FieldA2: begin
              branch_d[copy].a2 = apb_bank_write.value;
              branch_load[copy] = 1'b1;
            end
            FieldOffset1: begin
              branch_d[copy].offset1 = apb_bank_write.value;
              branch_load[copy]      = 1'b1;
            end
            FieldOffset2: begin
              branch_d[copy].offset2 = apb_bank_write.value;
              branch_load[copy]      = 1'b1;
            end
            FieldNone, FieldGain: begin
            end
            default: begin
            end
          endcase
          if (prep_store) begin
            branch_d[copy].upper        = prep_derived.upper;
            branch_d[copy].lower        = prep_derived.lower;
            branch_d[copy].diff         = prep_derived.diff;
            branch_d[copy].recip1       = prep_derived.recip1;
            branch_d[copy].recip1_shift = prep_derived.recip1_shift;
            branch_d[copy].recip2       = prep_derived.recip2;
            branch_d[copy].recip2_shift = prep_derived.recip2_shift;
            branch_load[copy]           = 1'b1;
          end
        end
      end
    end
  end

  for (genvar copy = 0; copy < 2; copy++) begin : g_branch_copy
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        branch_q[copy] <= ResetBranchBank;
      end else if (branch_load[copy]) begin
        branch_q[copy] <= branch_d[copy];
      end
    end
  end

  // ==========================================================================
  // Calibration update handshake
  // ==========================================================================
  logic update_ready_d;

  assign update_ready_d = CAL && apb_bank_cal_enable_next && !branch_closed_next && !pending_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_ready_q <= 1'b0;
    end else begin
      update_ready_q <= update_ready_d;
    end
  end

  assign regs_cal_update_ready = update_ready_q;

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign regs_in_gain_ptr = gain_ptr_q;
  assign regs_in_branch_ptr = branch_ptr_q;
  assign regs_path_gain_bank = gain_q;
  assign regs_path_branch_bank = branch_q;

  assign bank_apb_status = '{
          cal_pending: pending_q,
          armed: armed_q,
          branch_ready: branch_ready,
          preparing: prep_busy,
          branch_closed: branch_closed,
          gain_closed: gain_closed,
          branch_ptr: branch_ptr_q,
          gain_ptr: gain_ptr_q
      };

  assign bank_apb_gain_closed_next = gain_closed_next;
  assign bank_apb_branch_closed_next = branch_closed_next;

  // Only the closure reload can change the shadow under a waiting APB write
  assign bank_apb_a1_next = branch_reload ? branch_active.a1 : shadow_a1;
  assign bank_apb_a2_next = branch_reload ? branch_active.a2 : shadow_a2;

  assign bank_apb_swap_done = gain_flip;
  assign bank_apb_missed = strobe_armed && !strobe_gain;

endmodule
