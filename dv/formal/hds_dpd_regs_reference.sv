// ============================================================================
// hds_dpd_regs_reference.sv : bank reference of the predistorter registers
// ============================================================================

module hds_dpd_regs_reference
  import hds_dpd_pkg::*;
#(
    parameter  bit          Adapt        = 1'b1,
    parameter  int unsigned TableEntries = Entries,
    localparam int unsigned FlagCount    = 4,
    localparam int unsigned LeftWidth    = $clog2(ClosureEdges + 1)
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    psel,
    input  logic                                    penable,
    input  logic                                    pwrite,
    input  logic                 [ApbAddrWidth-1:0] paddr,
    input  logic                 [ApbDataWidth-1:0] pwdata,
    // Lane 3 holds no bank field
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                 [             3:0] pstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                    pready,
    input  logic                                    frame_strobe,
    input  hds_dpd_update_regs_t                    update_regs_req,
    input  hds_dpd_table_t       [             1:0] regs_apply_table1,
    input  hds_dpd_table_t       [             1:0] regs_apply_table2,
    input  hds_dpd_scalars_t     [             1:0] regs_scalars,
    output logic                                    live,
    output logic                                    ptr_q,
    output logic                                    swap_q,
    output logic                                    closed_q,
    output logic                                    armed_q,
    output logic                                    active,
    output logic                                    enable_q,
    output logic                                    shadow_target,
    output logic                                    table_target,
    output logic                                    expected_ready,
    output logic                                    expected_error,
    output logic                                    shadow_land,
    output logic                                    table_land,
    output logic                                    pass_land,
    output logic                                    decide,
    output logic                                    missed_set,
    output logic                                    reload_q,
    output logic                                    restart_q,
    output logic                                    published_q,
    output logic                                    discarded_q,
    output logic                                    read_check,
    output logic                 [ApbDataWidth-1:0] expected_rdata,
    output logic                                    expected_irq,
    output hds_dpd_scalars_t     [             1:0] expected_scalars,
    output hds_dpd_table_t       [             1:0] table1_q,
    output hds_dpd_table_t       [             1:0] table2_q,
    output hds_dpd_table_t       [             1:0] expected_table1,
    output hds_dpd_table_t       [             1:0] expected_table2
);

  // ==========================================================================
  // Register map
  // ==========================================================================
  localparam logic [ApbAddrWidth-1:0] CtrlAddr = 12'h010;
  localparam logic [ApbAddrWidth-1:0] StatusAddr = 12'h014;
  localparam logic [ApbAddrWidth-1:0] IntEnableAddr = 12'h018;
  localparam logic [ApbAddrWidth-1:0] BankStatusAddr = 12'h01C;
  localparam logic [ApbAddrWidth-1:0] DelayAddr = 12'h020;
  localparam logic [ApbAddrWidth-1:0] BlockAddr = 12'h024;
  localparam logic [ApbAddrWidth-1:0] ScalarShadowBase = 12'h080;
  localparam logic [ApbAddrWidth-1:0] ScalarActiveBase = 12'h0C0;
  localparam logic [ApbAddrWidth-1:0] Table1ShadowBase = 12'h100;
  localparam logic [ApbAddrWidth-1:0] Table2ShadowBase = 12'h200;
  localparam logic [ApbAddrWidth-1:0] Table1ActiveBase = 12'h300;
  localparam logic [ApbAddrWidth-1:0] Table2ActiveBase = 12'h400;

  localparam int unsigned EnableBit = 0;
  localparam int unsigned AdaptBit = 1;
  localparam int unsigned SwapModeBit = 2;
  localparam int unsigned ArmBit = 4;
  localparam int unsigned DisarmBit = 5;

  // STATUS and INT_EN bits
  localparam int unsigned RefusedFlag = 0;
  localparam int unsigned LimitedFlag = 1;
  localparam int unsigned SwappedFlag = 2;
  localparam int unsigned MissedFlag = 3;

  localparam logic [LeftWidth-1:0] LeftStart = LeftWidth'(ClosureEdges - 1);

  // ==========================================================================
  // Address decode
  // ==========================================================================
  // Only the words that the bank rules touch are told apart here. Every other
  // mapped word is a plain register, listed for the error rule alone.
  logic       aligned;
  logic [5:0] word;
  logic       scalar_shadow_hit;
  logic       scalar_active_hit;
  logic       table1_shadow_hit;
  logic       table2_shadow_hit;
  logic       table1_active_hit;
  logic       table2_active_hit;
  logic       fixed_read_only;
  logic       fixed_hit;
  logic       mapped;
  logic       read_only;
  logic       block_bad;

  assign aligned = (paddr[1:0] == 2'b00);
  assign word = paddr[7:2];

  assign scalar_shadow_hit = aligned && (paddr >= ScalarShadowBase) && (paddr < ScalarShadowBase + 12'h010);
  assign scalar_active_hit = aligned && (paddr >= ScalarActiveBase) && (paddr < ScalarActiveBase + 12'h010);
  assign table1_shadow_hit = aligned && (paddr >= Table1ShadowBase) && (paddr < Table2ShadowBase);
  assign table2_shadow_hit = aligned && (paddr >= Table2ShadowBase) && (paddr < Table1ActiveBase);
  assign table1_active_hit = aligned && (paddr >= Table1ActiveBase) && (paddr < Table2ActiveBase);
  assign table2_active_hit = aligned && (paddr >= Table2ActiveBase) && (paddr < 12'h500);

  // ID, VERSION, BUILD, BANK_STATUS and the counters and results
  assign fixed_read_only = aligned && ((paddr <= 12'h008) || (paddr == BankStatusAddr) ||
                                       ((paddr >= 12'h030) && (paddr <= 12'h040)));
  // CTRL, STATUS, INT_EN and the settings
  assign fixed_hit = fixed_read_only ||
      (aligned && (((paddr >= CtrlAddr) && (paddr <= IntEnableAddr)) ||
                   ((paddr >= DelayAddr) && (paddr <= 12'h02C))));
  assign read_only = fixed_read_only || scalar_active_hit || table1_active_hit || table2_active_hit;
  assign table_target = table1_shadow_hit || table2_shadow_hit;
  assign shadow_target = scalar_shadow_hit || table_target;
  assign mapped = fixed_hit || shadow_target || scalar_active_hit || table1_active_hit ||
      table2_active_hit;

  assign block_bad = (paddr == BlockAddr) && pstrb[0] &&
      ((pwdata[4:0] < 5'd12) || (pwdata[4:0] > 5'd16));

  // ==========================================================================
  // Reference state
  // ==========================================================================
  logic                 adapt_q;
  logic                 swap_mode_q;
  logic [          7:0] delay_q;
  logic                 publish_q;
  logic                 software_armed_q;
  logic                 pending_q;
  logic [LeftWidth-1:0] left_q;
  logic [FlagCount-1:0] status_q;
  logic [FlagCount-1:0] int_enable_q;

  assign active = enable_q && adapt_q;
  assign armed_q = software_armed_q || pending_q;

  // ==========================================================================
  // Transfer outcome
  // ==========================================================================
  // A shadow write waits while the shadow is closed, then ends like any other
  assign expected_ready = !(pwrite && shadow_target && closed_q);
  assign expected_error = !mapped || (pwrite && (read_only || block_bad || (table_target && active)));

  logic write_land;
  logic ctrl_land;
  logic status_land;
  logic int_enable_land;
  logic delay_change;
  logic arm_land;
  logic disarm_land;

  assign write_land = rst_n && psel && penable && pready && pwrite && !expected_error;
  assign shadow_land = write_land && shadow_target && (pstrb[2:0] != '0);
  assign table_land = shadow_land && table_target;
  assign ctrl_land = write_land && pstrb[0] && (paddr == CtrlAddr);
  assign status_land = write_land && pstrb[0] && (paddr == StatusAddr);
  assign int_enable_land = write_land && pstrb[0] && (paddr == IntEnableAddr);
  assign delay_change = write_land && pstrb[0] && (paddr == DelayAddr) && (pwdata[7:0] != delay_q);
  assign arm_land = ctrl_land && pwdata[ArmBit];
  assign disarm_land = ctrl_land && pwdata[DisarmBit];

  // ==========================================================================
  // Adaptation control
  // ==========================================================================
  logic enable_new;
  logic adapt_new;
  logic active_new;
  logic restart;
  logic stop;
  logic discard;
  logic halt;

  assign enable_new = ctrl_land ? pwdata[EnableBit] : enable_q;
  assign adapt_new = ctrl_land ? (Adapt && pwdata[AdaptBit]) : adapt_q;
  assign active_new = enable_new && adapt_new;

  // A swap restarts at its pointer edge unless it publishes a pass that
  // keeps a1, a2, o1 and o2
  assign restart = rst_n && active_new &&
      (!active || delay_change || (swap_q && (!publish_q || (regs_scalars[0] != regs_scalars[1]))));
  assign stop = rst_n && active && !active_new;
  assign discard = rst_n && disarm_land && !arm_land && pending_q && active_new;
  assign halt = restart || stop || discard;

  // ==========================================================================
  // Swap decision, closure and reload
  // ==========================================================================
  // The entry data of a pass write is read only where it lands
  /* verilator lint_off UNUSEDSIGNAL */
  hds_dpd_update_regs_t req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 armed_seen;
  logic                 open;
  logic                 pass_swap;
  logic                 pass_arm;
  logic                 strobe_swap;
  logic                 reload;

  assign req         = Adapt ? update_regs_req : '0;

  assign armed_seen  = arm_land || (armed_q && !disarm_land);
  assign open        = !closed_q && !req.busy;
  assign pass_land   = rst_n && req.write && active && !closed_q;
  assign pass_swap   = rst_n && req.swap && active && !closed_q && !halt;
  assign pass_arm    = rst_n && req.arm && active && !closed_q && !halt;
  assign strobe_swap = rst_n && frame_strobe && armed_seen && open && !pass_swap;
  assign missed_set  = rst_n && frame_strobe && armed_seen && !open && !pass_swap;
  assign decide      = pass_swap || strobe_swap;
  assign reload      = rst_n && closed_q && (left_q == '0);

  logic [FlagCount-1:0] flag_set;
  logic [FlagCount-1:0] flag_clear;

  always_comb begin
    flag_set              = '0;
    flag_set[RefusedFlag] = req.decided && req.refused;
    flag_set[LimitedFlag] = req.pass_done && (req.clamped != '0);
    flag_set[SwappedFlag] = swap_q;
    flag_set[MissedFlag]  = missed_set;
    flag_clear            = status_land ? pwdata[FlagCount-1:0] : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptr_q            <= 1'b0;
      swap_q           <= 1'b0;
      publish_q        <= 1'b0;
      closed_q         <= 1'b0;
      left_q           <= '0;
      software_armed_q <= 1'b0;
      pending_q        <= 1'b0;
      status_q         <= '0;
      int_enable_q     <= '0;
      enable_q         <= 1'b0;
      adapt_q          <= 1'b0;
      swap_mode_q      <= 1'b0;
      delay_q          <= '0;
      reload_q         <= 1'b0;
      restart_q        <= 1'b0;
      published_q      <= 1'b0;
      discarded_q      <= 1'b0;
    end else begin
      ptr_q       <= ptr_q ^ swap_q;
      swap_q      <= decide;
      publish_q   <= pass_swap || (strobe_swap && pending_q);
      reload_q    <= reload;
      restart_q   <= restart;
      published_q <= swap_q && publish_q && active_new && !restart;
      discarded_q <= discard;
      // Software's arm is kept apart from the pass's, because a restart or a
      // stop drops only the pass's
      if (decide) begin
        software_armed_q <= 1'b0;
      end else if (arm_land) begin
        software_armed_q <= 1'b1;
      end else if (disarm_land) begin
        software_armed_q <= 1'b0;
      end
      if (decide || halt) begin
        pending_q <= 1'b0;
      end else if (pass_arm) begin
        pending_q <= 1'b1;
      end
      if (decide || halt) begin
        closed_q <= 1'b1;
        left_q   <= LeftStart;
      end else if (reload) begin
        closed_q <= 1'b0;
      end else if (closed_q) begin
        left_q <= left_q - 1'b1;
      end
      status_q <= (status_q & ~flag_clear) | flag_set;
      if (int_enable_land) begin
        int_enable_q <= pwdata[FlagCount-1:0];
      end
      enable_q <= enable_new;
      adapt_q  <= adapt_new;
      if (ctrl_land) begin
        swap_mode_q <= pwdata[SwapModeBit];
      end
      if (write_land && pstrb[0] && (paddr == DelayAddr)) begin
        delay_q <= pwdata[7:0];
      end
    end
  end

  assign expected_irq = |(status_q & int_enable_q);

  // ==========================================================================
  // Scalars and tables
  // ==========================================================================
  // The bank seen in the previous cycle and what changed it at the edge: a
  // reload of the shadow, a pass write, or an APB write on the shadow
  logic [1:0] lane_word;

  assign lane_word = word[1:0];

  hds_dpd_scalars_t [             1:0] scalars_q;
  logic                                scalar_q;
  logic                                live_q;
  logic                                reload_copy_q;
  logic                                land_q;
  logic                                pass_q;
  logic                                land_copy_q;
  logic             [ApbAddrWidth-1:0] land_addr_q;
  logic             [ApbDataWidth-1:0] land_data_q;
  logic             [             2:0] land_strobe_q;
  logic             [  IndexWidth-1:0] pass_bin_q;
  hds_dpd_entry_t                      pass_table1_q;
  hds_dpd_entry_t                      pass_table2_q;

  assign live = rst_n && live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q   <= 1'b0;
      land_q   <= 1'b0;
      scalar_q <= 1'b0;
      pass_q   <= 1'b0;
    end else begin
      live_q   <= 1'b1;
      land_q   <= table_land;
      scalar_q <= shadow_land && scalar_shadow_hit;
      pass_q   <= pass_land;
    end
  end

  always_ff @(posedge clk) begin
    scalars_q     <= regs_scalars;
    table1_q      <= regs_apply_table1;
    table2_q      <= regs_apply_table2;
    reload_copy_q <= !ptr_q;
    land_copy_q   <= !ptr_q;
    land_addr_q   <= paddr;
    land_data_q   <= pwdata;
    land_strobe_q <= pstrb[2:0];
    pass_bin_q    <= req.bin;
    pass_table1_q <= req.table1;
    pass_table2_q <= req.table2;
  end

  always_comb begin
    expected_scalars = {ResetScalars, ResetScalars};
    if (live_q) begin
      expected_scalars = scalars_q;
      if (reload_q) begin
        expected_scalars[reload_copy_q] = scalars_q[!reload_copy_q];
      end
      for (int unsigned lane = 0; lane < 2; lane++) begin
        if (scalar_q && land_strobe_q[lane]) begin
          case (land_addr_q[3:2])
            2'd0: expected_scalars[land_copy_q].a1[8*lane+:8] = land_data_q[8*lane+:8];
            2'd1: expected_scalars[land_copy_q].a2[8*lane+:8] = land_data_q[8*lane+:8];
            2'd2: expected_scalars[land_copy_q].o1[8*lane+:8] = land_data_q[8*lane+:8];
            default: expected_scalars[land_copy_q].o2[8*lane+:8] = land_data_q[8*lane+:8];
          endcase
        end
      end
    end
  end

  always_comb begin
    expected_table1 = '0;
    expected_table2 = '0;
    if (live_q) begin
      expected_table1 = table1_q;
      expected_table2 = table2_q;
      if (reload_q) begin
        expected_table1[reload_copy_q] = table1_q[!reload_copy_q];
        expected_table2[reload_copy_q] = table2_q[!reload_copy_q];
      end
      if (pass_q && (32'(pass_bin_q) < TableEntries)) begin
        expected_table1[land_copy_q][pass_bin_q] = pass_table1_q;
        expected_table2[land_copy_q][pass_bin_q] = pass_table2_q;
      end
      for (int unsigned index = 0; index < TableEntries; index++) begin
        for (int unsigned lane = 0; lane < 3; lane++) begin
          if (land_q && land_strobe_q[lane]) begin
            if (land_addr_q == Table1ShadowBase + ApbAddrWidth'(4 * index)) begin
              expected_table1[land_copy_q][index][8*lane+:8] = signed'(land_data_q[8*lane+:8]);
            end
            if (land_addr_q == Table2ShadowBase + ApbAddrWidth'(4 * index)) begin
              expected_table2[land_copy_q][index][8*lane+:8] = signed'(land_data_q[8*lane+:8]);
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================
  // A read returns the registers as they were in its setup cycle, so the
  // expected word is taken there. Counters, results and identification are
  // not modelled and their reads are not checked.
  logic           [ApbDataWidth-1:0] read_word;
  logic                              read_known;
  logic                              read_known_q;
  logic           [ApbDataWidth-1:0] read_word_q;
  hds_dpd_entry_t                    read_entry;

  always_comb begin
    read_word  = '0;
    read_known = 1'b1;
    read_entry = '0;
    if (paddr == CtrlAddr) begin
      read_word[2:0] = {swap_mode_q, adapt_q, enable_q};
    end else if (paddr == StatusAddr) begin
      read_word[FlagCount-1:0] = status_q;
    end else if (paddr == IntEnableAddr) begin
      read_word[FlagCount-1:0] = int_enable_q;
    end else if (paddr == BankStatusAddr) begin
      read_word[6:0] = {req.state, req.busy, armed_q, closed_q, ptr_q};
    end else if (paddr == DelayAddr) begin
      read_word[7:0] = delay_q;
    end else if (scalar_shadow_hit || scalar_active_hit) begin
      case (lane_word)
        2'd0: read_word[15:0] = regs_scalars[scalar_active_hit?ptr_q : !ptr_q].a1;
        2'd1: read_word[15:0] = regs_scalars[scalar_active_hit?ptr_q : !ptr_q].a2;
        2'd2: read_word[15:0] = regs_scalars[scalar_active_hit?ptr_q : !ptr_q].o1;
        default: read_word[15:0] = regs_scalars[scalar_active_hit?ptr_q : !ptr_q].o2;
      endcase
    end else if (table1_shadow_hit || table2_shadow_hit || table1_active_hit || table2_active_hit)
    begin
      if (table1_shadow_hit) begin
        read_entry = regs_apply_table1[!ptr_q][word];
      end
      if (table2_shadow_hit) begin
        read_entry = regs_apply_table2[!ptr_q][word];
      end
      if (table1_active_hit) begin
        read_entry = regs_apply_table1[ptr_q][word];
      end
      if (table2_active_hit) begin
        read_entry = regs_apply_table2[ptr_q][word];
      end
      read_word = {{8{read_entry[EntryWidth-1]}}, read_entry};
    end else begin
      read_known = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_known_q <= 1'b0;
    end else if (psel && !penable) begin
      read_known_q <= read_known && !pwrite;
    end
  end

  always_ff @(posedge clk) begin
    if (psel && !penable) begin
      read_word_q <= read_word;
    end
  end

  assign read_check     = rst_n && psel && penable && pready && !pwrite && read_known_q;
  assign expected_rdata = read_word_q;

endmodule
