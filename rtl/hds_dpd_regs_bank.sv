// ============================================================================
// hds_dpd_regs_bank.sv : predistorter bank copies, swaps, closure and restarts
// ============================================================================

module hds_dpd_regs_bank
  import hds_dpd_pkg::*;
#(
    parameter int unsigned TableEntries = Entries
) (
    input logic clk,
    input logic rst_n,

    input logic frame_strobe,

    // APB side, each landing at this edge
    input logic                  apb_bank_scalar_write,
    input logic                  apb_bank_table1_write,
    input logic                  apb_bank_table2_write,
    input logic [IndexWidth-1:0] apb_bank_index,
    input logic [           2:0] apb_bank_strobe,
    input logic [EntryWidth-1:0] apb_bank_data,
    input logic                  apb_bank_arm,
    input logic                  apb_bank_disarm,
    input logic                  apb_bank_delay_change,
    input logic                  apb_bank_active,
    input logic                  apb_bank_active_next,

    // Pass requests, already zero without the estimator. The events and the
    // state go to the APB side.
    /* verilator lint_off UNUSEDSIGNAL */
    input hds_dpd_update_regs_t update_regs_req,
    /* verilator lint_on UNUSEDSIGNAL */

    // Copies
    output hds_dpd_table_t   [1:0] regs_apply_table1,
    output hds_dpd_table_t   [1:0] regs_apply_table2,
    output hds_dpd_scalars_t [1:0] bank_apb_scalars,

    // Adaptation control pulses
    output logic bank_apb_restart,
    output logic bank_apb_published,
    output logic bank_apb_discarded,

    // State and events for the APB side
    output logic bank_apb_ptr,
    output logic bank_apb_closed,
    output logic bank_apb_closed_next,
    output logic bank_apb_close,
    output logic bank_apb_reload,
    output logic bank_apb_armed,
    output logic bank_apb_swapped,
    output logic bank_apb_missed,
    output logic bank_apb_update
);

  // ==========================================================================
  // Build checks
  // ==========================================================================
  if (TableEntries < 1 || TableEntries > Entries) begin : g_build_check
    $fatal(1, "hds_dpd_regs_bank: table size out of range");
  end

  localparam int unsigned ClosureWidth = $clog2(ClosureEdges);
  localparam logic [ClosureWidth-1:0] ClosureLast = ClosureWidth'(ClosureEdges - 1);

  // ==========================================================================
  // Copies
  // ==========================================================================
  hds_dpd_table_t   [1:0] table1_q;
  hds_dpd_table_t   [1:0] table2_q;
  hds_dpd_scalars_t [1:0] scalars_q;
  logic                   ptr_q;
  hds_dpd_scalars_t       scalars_active;
  hds_dpd_scalars_t       scalars_shadow;
  hds_dpd_table_t         table1_shadow;
  hds_dpd_table_t         table2_shadow;

  assign scalars_active = scalars_q[ptr_q];
  assign scalars_shadow = scalars_q[!ptr_q];
  assign table1_shadow  = table1_q[!ptr_q];
  assign table2_shadow  = table2_q[!ptr_q];

  // ==========================================================================
  // Restarts, stops and discards
  // ==========================================================================
  logic flip_q;
  logic publish_q;
  logic software_armed_q;
  logic pending_q;
  logic closed_q;
  logic scalars_changed;
  logic flip_restart;
  logic restart;
  logic stop;
  logic discard;
  logic halt;

  // Compared in the cycle before the pointer edge, both copies still
  assign scalars_changed = (scalars_active != scalars_shadow);
  assign flip_restart = flip_q && (!publish_q || scalars_changed);

  assign restart = apb_bank_active_next &&
      (!apb_bank_active || apb_bank_delay_change || flip_restart);
  assign stop = apb_bank_active && !apb_bank_active_next;
  assign discard = apb_bank_disarm && !apb_bank_arm && pending_q && apb_bank_active_next;
  assign halt = restart || stop || discard;

  // ==========================================================================
  // Swap decision
  // ==========================================================================
  logic armed_seen;
  logic open;
  logic pass_write;
  logic pass_swap;
  logic pass_arm;
  logic strobe_swap;
  logic missed;
  logic swap;
  logic publish;

  // A command landing at the strobe's edge counts, and ARM wins over DISARM
  always_comb begin
    armed_seen = software_armed_q || pending_q;
    if (apb_bank_disarm) begin
      armed_seen = 1'b0;
    end
    if (apb_bank_arm) begin
      armed_seen = 1'b1;
    end
  end

  // The pass writes and swaps only an open shadow while adaptation is active.
  // A request that meets a restart, stop or discard is dropped with the pass
  // it belongs to.
  assign pass_write = update_regs_req.write && apb_bank_active && !closed_q;
  assign pass_swap = update_regs_req.swap && apb_bank_active && !closed_q && !halt;
  assign pass_arm = update_regs_req.arm && apb_bank_active && !closed_q && !halt;

  // An end-of-pass swap takes the strobe of its edge with it
  assign open = !closed_q && !update_regs_req.busy;
  assign strobe_swap = frame_strobe && armed_seen && open && !pass_swap;
  assign missed = frame_strobe && armed_seen && !open && !pass_swap;
  assign swap = pass_swap || strobe_swap;
  assign publish = pass_swap || (strobe_swap && pending_q);

  // Software's arm is kept apart from the pass's because a restart, stop or
  // discard drops only the update of the pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      software_armed_q <= 1'b0;
      pending_q        <= 1'b0;
      flip_q           <= 1'b0;
      publish_q        <= 1'b0;
    end else begin
      software_armed_q <= (apb_bank_arm || (software_armed_q && !apb_bank_disarm)) && !swap;
      pending_q        <= (pending_q || pass_arm) && !swap && !halt;
      flip_q           <= swap;
      publish_q        <= publish;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptr_q <= 1'b0;
    end else if (flip_q) begin
      ptr_q <= !ptr_q;
    end
  end

  // ==========================================================================
  // Closure
  // ==========================================================================
  // A swap at s closes the shadow from s and reloads it at s + ClosureEdges.
  // A restart, stop or discard at r closes it the same way, and one that
  // arrives while closed starts the count again.
  logic                    close;
  logic                    reload;
  logic                    closed_next;
  logic [ClosureWidth-1:0] closure_count_q;

  assign close       = swap || halt;
  assign reload      = closed_q && (closure_count_q == '0);
  assign closed_next = close || (closed_q && !reload);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_q <= 1'b0;
    end else begin
      closed_q <= closed_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closure_count_q <= '0;
    end else if (close) begin
      closure_count_q <= ClosureLast;
    end else if (closed_q && !reload) begin
      closure_count_q <= closure_count_q - 1'b1;
    end
  end

  // ==========================================================================
  // Control pulses
  // ==========================================================================
  logic restart_q;
  logic published_q;
  logic discarded_q;

  // A publishing swap that also restarts reports only the restart
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_q   <= 1'b0;
      published_q <= 1'b0;
      discarded_q <= 1'b0;
    end else begin
      restart_q   <= restart;
      published_q <= flip_q && publish_q && apb_bank_active_next && !restart;
      discarded_q <= discard;
    end
  end

  // ==========================================================================
  // Shadow writes
  // ==========================================================================
  logic             [EntryWidth-1:0] lane_mask;
  logic             [EntryWidth-1:0] table1_old;
  logic             [EntryWidth-1:0] table2_old;
  hds_dpd_entry_t                    table1_value;
  hds_dpd_entry_t                    table2_value;
  logic             [  AmpWidth-1:0] scalar_old;
  logic             [  AmpWidth-1:0] scalar_value;
  hds_dpd_scalars_t                  scalars_value;
  logic             [           3:0] scalar_hit;

  assign lane_mask = {{8{apb_bank_strobe[2]}}, {8{apb_bank_strobe[1]}}, {8{apb_bank_strobe[0]}}};
  assign table1_old = unsigned'(table1_shadow[apb_bank_index]);
  assign table2_old = unsigned'(table2_shadow[apb_bank_index]);

  assign table1_value = hds_dpd_entry_t'((table1_old & ~lane_mask) | (apb_bank_data & lane_mask));
  assign table2_value = hds_dpd_entry_t'((table2_old & ~lane_mask) | (apb_bank_data & lane_mask));

  // Scalars in the order a1, a2, o1, o2 of the map
  always_comb begin
    case (apb_bank_index[1:0])
      2'd0:    scalar_old = scalars_shadow.a1;
      2'd1:    scalar_old = scalars_shadow.a2;
      2'd2:    scalar_old = scalars_shadow.o1;
      default: scalar_old = scalars_shadow.o2;
    endcase
    scalar_value = (scalar_old & ~lane_mask[AmpWidth-1:0]) |
                   (apb_bank_data[AmpWidth-1:0] & lane_mask[AmpWidth-1:0]);
    scalar_hit = '0;
    if (apb_bank_scalar_write) begin
      scalar_hit[apb_bank_index[1:0]] = 1'b1;
    end
    scalars_value = scalars_shadow;
    if (scalar_hit[0]) begin
      scalars_value.a1 = scalar_value;
    end
    if (scalar_hit[1]) begin
      scalars_value.a2 = scalar_value;
    end
    if (scalar_hit[2]) begin
      scalars_value.o1 = scalar_value;
    end
    if (scalar_hit[3]) begin
      scalars_value.o2 = scalar_value;
    end
  end

  // Only the shadow is loaded: by the reload, which copies every field of the
  // other copy, the active one, by a pass write or by an APB write
  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    logic shadow;

    assign shadow = (int'(ptr_q) != copy);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        scalars_q[copy] <= ResetScalars;
      end else if (shadow && (reload || apb_bank_scalar_write)) begin
        scalars_q[copy] <= reload ? scalars_active : scalars_value;
      end
    end

    for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
      if (entry < TableEntries) begin : g_kept
        logic pass_hit;
        logic apb1_hit;
        logic apb2_hit;

        assign pass_hit = pass_write && (int'(update_regs_req.bin) == entry);
        assign apb1_hit = apb_bank_table1_write && (int'(apb_bank_index) == entry);
        assign apb2_hit = apb_bank_table2_write && (int'(apb_bank_index) == entry);

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            table1_q[copy][entry] <= '0;
          end else if (shadow && (reload || pass_hit || apb1_hit)) begin
            if (reload) begin
              table1_q[copy][entry] <= table1_q[1-copy][entry];
            end else if (pass_hit) begin
              table1_q[copy][entry] <= update_regs_req.table1;
            end else begin
              table1_q[copy][entry] <= table1_value;
            end
          end
        end

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            table2_q[copy][entry] <= '0;
          end else if (shadow && (reload || pass_hit || apb2_hit)) begin
            if (reload) begin
              table2_q[copy][entry] <= table2_q[1-copy][entry];
            end else if (pass_hit) begin
              table2_q[copy][entry] <= update_regs_req.table2;
            end else begin
              table2_q[copy][entry] <= table2_value;
            end
          end
        end
      end else begin : g_absent
        // Entries left out of a reduced build read as zero
        assign table1_q[copy][entry] = '0;
        assign table2_q[copy][entry] = '0;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign regs_apply_table1    = table1_q;
  assign regs_apply_table2    = table2_q;
  assign bank_apb_scalars     = scalars_q;
  assign bank_apb_restart     = restart_q;
  assign bank_apb_published   = published_q;
  assign bank_apb_discarded   = discarded_q;
  assign bank_apb_ptr         = ptr_q;
  assign bank_apb_closed      = closed_q;
  assign bank_apb_closed_next = closed_next;
  assign bank_apb_close       = close;
  assign bank_apb_reload      = reload;
  assign bank_apb_armed       = software_armed_q || pending_q;
  assign bank_apb_swapped     = flip_q;
  assign bank_apb_missed      = missed;
  assign bank_apb_update      = flip_q && publish_q;

endmodule
