// ============================================================================
// hds_cfr_regs_reference.sv : coefficient bank reference of the engine
// ============================================================================

module hds_cfr_regs_reference
  import hds_cfr_pkg::*;
#(
    parameter  int unsigned Stages       = 2,
    parameter  int unsigned HalfLength   = 32,
    parameter  int unsigned ClosureEdges = closure_edges(Stages, HalfLength),
    localparam int unsigned FlagCount    = 6,
    localparam int unsigned LeftWidth    = $clog2(ClosureEdges + 1)
) (
    input  logic                                                                clk,
    input  logic                                                                rst_n,
    input  logic                                                                psel,
    input  logic                                                                penable,
    input  logic                                                                pwrite,
    input  logic                 [ApbAddrWidth-1:0]                             paddr,
    input  logic                 [ApbDataWidth-1:0]                             pwdata,
    // Lane 3 holds no bank field
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                 [             3:0]                             pstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                                pready,
    input  logic                                                                frame_strobe,
    input  logic                                                                top_regs_underflow,
    input  logic                                                                top_regs_overflow,
    input  hds_cfr_stage_event_t [      Stages-1:0]                             stage_regs_event,
    input  hds_cfr_stage_cfg_t   [      Stages-1:0][         1:0]               regs_stage_cfg,
    input  logic                 [             1:0][HalfLength:0][TapWidth-1:0] regs_stage_pulse,
    output logic                                                                live,
    output logic                                                                ptr_q,
    output logic                                                                swap_q,
    output logic                                                                closed_q,
    output logic                                                                armed_q,
    output logic                                                                enable_q,
    output logic                                                                shadow_target,
    output logic                                                                expected_ready,
    output logic                                                                expected_error,
    output logic                                                                shadow_land,
    output logic                                                                arm_land,
    output logic                                                                disarm_land,
    output logic                                                                decide,
    output logic                                                                missed_set,
    output logic                                                                reload_q,
    output logic                                                                read_check,
    output logic                 [ApbDataWidth-1:0]                             expected_rdata,
    output logic                                                                expected_irq,
    output hds_cfr_stage_cfg_t   [      Stages-1:0][         1:0]               cfg_q,
    output logic                 [             1:0][HalfLength:0][TapWidth-1:0] pulse_q,
    output hds_cfr_stage_cfg_t   [      Stages-1:0][         1:0]               expected_cfg,
    output logic                 [             1:0][HalfLength:0][TapWidth-1:0] expected_pulse
);

  // ==========================================================================
  // Register map
  // ==========================================================================
  localparam logic [ApbAddrWidth-1:0] IdAddr = 12'h000;
  localparam logic [ApbAddrWidth-1:0] VersionAddr = 12'h004;
  localparam logic [ApbAddrWidth-1:0] BuildAddr = 12'h008;
  localparam logic [ApbAddrWidth-1:0] CtrlAddr = 12'h010;
  localparam logic [ApbAddrWidth-1:0] StatusAddr = 12'h014;
  localparam logic [ApbAddrWidth-1:0] IntEnableAddr = 12'h018;
  localparam logic [ApbAddrWidth-1:0] BankStatusAddr = 12'h01C;
  localparam logic [ApbAddrWidth-1:0] OverflowCountAddr = 12'h020;
  localparam logic [ApbAddrWidth-1:0] StageCountBase = 12'h030;
  localparam logic [ApbAddrWidth-1:0] StageShadowBase = 12'h040;
  localparam logic [ApbAddrWidth-1:0] StageActiveBase = 12'h050;
  localparam logic [ApbAddrWidth-1:0] PulseShadowBase = 12'h100;
  localparam logic [ApbAddrWidth-1:0] PulseActiveBase = 12'h200;

  localparam int unsigned EnableBit = 0;
  localparam int unsigned ArmBit = 2;
  localparam int unsigned DisarmBit = 3;
  localparam int unsigned StageEnableBit = 16;

  // STATUS and INT_EN bits
  localparam int unsigned UnderflowFlag = 0;
  localparam int unsigned SaturatedFlag = 1;
  localparam int unsigned SkippedFlag = 2;
  localparam int unsigned OverflowFlag = 3;
  localparam int unsigned SwapDoneFlag = 4;
  localparam int unsigned MissedFlag = 5;

  localparam logic [LeftWidth-1:0] LeftStart = LeftWidth'(ClosureEdges - 1);

  // ==========================================================================
  // Address decode
  // ==========================================================================
  logic [  Stages-1:0] stage_count_hit;
  logic [  Stages-1:0] stage_shadow_hit;
  logic [  Stages-1:0] stage_active_hit;
  logic [HalfLength:0] pulse_shadow_hit;
  logic [HalfLength:0] pulse_active_hit;
  logic                fixed_hit;
  logic                fixed_read_only;
  logic                mapped;
  logic                read_only;

  always_comb begin
    for (int unsigned stage = 0; stage < Stages; stage++) begin
      stage_count_hit[stage]  = (paddr == StageCountBase + ApbAddrWidth'(4 * stage));
      stage_shadow_hit[stage] = (paddr == StageShadowBase + ApbAddrWidth'(4 * stage));
      stage_active_hit[stage] = (paddr == StageActiveBase + ApbAddrWidth'(4 * stage));
    end
    for (int unsigned tap = 0; tap <= HalfLength; tap++) begin
      pulse_shadow_hit[tap] = (paddr == PulseShadowBase + ApbAddrWidth'(4 * tap));
      pulse_active_hit[tap] = (paddr == PulseActiveBase + ApbAddrWidth'(4 * tap));
    end
  end

  assign fixed_read_only = (paddr == IdAddr) || (paddr == VersionAddr) || (paddr == BuildAddr) ||
      (paddr == BankStatusAddr) || (paddr == OverflowCountAddr);
  assign fixed_hit = fixed_read_only || (paddr == CtrlAddr) || (paddr == StatusAddr) ||
      (paddr == IntEnableAddr);
  assign read_only = fixed_read_only || (|stage_count_hit) || (|stage_active_hit) ||
      (|pulse_active_hit);
  assign mapped = fixed_hit || (|stage_count_hit) || (|stage_shadow_hit) || (|stage_active_hit) ||
      (|pulse_shadow_hit) || (|pulse_active_hit);
  assign shadow_target = (|stage_shadow_hit) || (|pulse_shadow_hit);

  // ==========================================================================
  // Reference state
  // ==========================================================================
  logic [LeftWidth-1:0] left_q;
  logic [FlagCount-1:0] status_q;
  logic [FlagCount-1:0] int_enable_q;
  logic                 write_land;
  logic                 armed_seen;
  logic                 reload;

  // ==========================================================================
  // Transfer outcome
  // ==========================================================================
  // Only a shadow write waits, and only while the bank is closed
  assign expected_ready = !(pwrite && shadow_target && closed_q);
  assign expected_error = !mapped || (pwrite && read_only);

  logic ctrl_land;
  logic status_land;
  logic int_enable_land;

  assign write_land      = rst_n && psel && penable && pready && pwrite && !expected_error;
  assign shadow_land     = write_land && shadow_target;
  assign ctrl_land       = write_land && pstrb[0] && (paddr == CtrlAddr);
  assign status_land     = write_land && pstrb[0] && (paddr == StatusAddr);
  assign int_enable_land = write_land && pstrb[0] && (paddr == IntEnableAddr);
  assign arm_land        = ctrl_land && pwdata[ArmBit];
  assign disarm_land     = ctrl_land && pwdata[DisarmBit];

  // ==========================================================================
  // Swap decision, closure and reload
  // ==========================================================================
  // The strobe sees a CTRL write that completes at the same edge, ARM first
  assign armed_seen      = arm_land || (armed_q && !disarm_land);
  assign decide          = rst_n && frame_strobe && armed_seen && !closed_q;
  assign missed_set      = rst_n && frame_strobe && armed_seen && closed_q;
  assign reload          = rst_n && closed_q && (left_q == '0);

  logic [FlagCount-1:0] flag_set;
  logic [FlagCount-1:0] flag_clear;
  logic                 saturated_event;
  logic                 skipped_event;

  always_comb begin
    saturated_event = 1'b0;
    skipped_event   = 1'b0;
    for (int unsigned stage = 0; stage < Stages; stage++) begin
      saturated_event = saturated_event || stage_regs_event[stage].saturated;
      skipped_event   = skipped_event || stage_regs_event[stage].skipped;
    end
    flag_set                = '0;
    flag_set[UnderflowFlag] = top_regs_underflow;
    flag_set[SaturatedFlag] = saturated_event;
    flag_set[SkippedFlag]   = skipped_event;
    flag_set[OverflowFlag]  = top_regs_overflow;
    flag_set[SwapDoneFlag]  = swap_q;
    flag_set[MissedFlag]    = missed_set;
    flag_clear              = status_land ? pwdata[FlagCount-1:0] : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptr_q        <= 1'b0;
      swap_q       <= 1'b0;
      closed_q     <= 1'b0;
      left_q       <= '0;
      armed_q      <= 1'b0;
      status_q     <= '0;
      int_enable_q <= '0;
      enable_q     <= 1'b0;
      reload_q     <= 1'b0;
    end else begin
      ptr_q    <= ptr_q ^ swap_q;
      swap_q   <= decide;
      armed_q  <= armed_seen && !decide;
      reload_q <= reload;
      if (decide) begin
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
      if (ctrl_land) begin
        enable_q <= pwdata[EnableBit];
      end
    end
  end

  assign expected_irq = |(status_q & int_enable_q);

  // ==========================================================================
  // Bank contents
  // ==========================================================================
  // The bank seen in the previous cycle and what changed it at the edge: a
  // reload of the shadow, then a write that landed on the shadow
  logic                    live_q;
  logic                    land_q;
  logic                    land_copy_q;
  logic [ApbAddrWidth-1:0] land_addr_q;
  logic [ApbDataWidth-1:0] land_data_q;
  logic [             2:0] land_strobe_q;

  assign live = rst_n && live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
      land_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
      land_q <= shadow_land;
    end
  end

  always_ff @(posedge clk) begin
    cfg_q         <= regs_stage_cfg;
    pulse_q       <= regs_stage_pulse;
    land_copy_q   <= !ptr_q;
    land_addr_q   <= paddr;
    land_data_q   <= pwdata;
    land_strobe_q <= pstrb[2:0];
  end

  always_comb begin
    for (int unsigned stage = 0; stage < Stages; stage++) begin
      expected_cfg[stage] = {ResetStageCfg, ResetStageCfg};
    end
    expected_pulse = '0;
    expected_pulse[0][0] = UnitTap;
    expected_pulse[1][0] = UnitTap;

    if (live_q) begin
      expected_cfg   = cfg_q;
      expected_pulse = pulse_q;

      // Reload: the shadow takes the active set, every field
      if (reload_q) begin
        for (int unsigned stage = 0; stage < Stages; stage++) begin
          expected_cfg[stage][!ptr_q] = cfg_q[stage][ptr_q];
        end
        expected_pulse[!ptr_q] = pulse_q[ptr_q];
      end

      // Write: the strobed lanes of one shadow field
      if (land_q) begin
        for (int unsigned stage = 0; stage < Stages; stage++) begin
          if (land_addr_q == StageShadowBase + ApbAddrWidth'(4 * stage)) begin
            if (land_strobe_q[0]) begin
              expected_cfg[stage][land_copy_q].threshold[7:0] = land_data_q[7:0];
            end
            if (land_strobe_q[1]) begin
              expected_cfg[stage][land_copy_q].threshold[15:8] = land_data_q[15:8];
            end
            if (land_strobe_q[2]) begin
              expected_cfg[stage][land_copy_q].enable = land_data_q[StageEnableBit];
            end
          end
        end
        for (int unsigned tap = 0; tap <= HalfLength; tap++) begin
          if (land_addr_q == PulseShadowBase + ApbAddrWidth'(4 * tap)) begin
            if (land_strobe_q[0]) begin
              expected_pulse[land_copy_q][tap][7:0] = land_data_q[7:0];
            end
            if (land_strobe_q[1]) begin
              expected_pulse[land_copy_q][tap][15:8] = land_data_q[15:8];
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
  // expected word is taken there. Counters and identification are not
  // modelled and their reads are not checked.
  logic [ApbDataWidth-1:0] read_word;
  logic                    read_known;
  logic                    read_known_q;
  logic [ApbDataWidth-1:0] read_word_q;

  always_comb begin
    read_word  = '0;
    read_known = 1'b1;
    if (paddr == CtrlAddr) begin
      read_word[EnableBit] = enable_q;
    end else if (paddr == StatusAddr) begin
      read_word[FlagCount-1:0] = status_q;
    end else if (paddr == IntEnableAddr) begin
      read_word[FlagCount-1:0] = int_enable_q;
    end else if (paddr == BankStatusAddr) begin
      read_word[2:0] = {armed_q, closed_q, ptr_q};
    end else if ((|stage_shadow_hit) || (|stage_active_hit) || (|pulse_shadow_hit) ||
                 (|pulse_active_hit)) begin
      for (int unsigned stage = 0; stage < Stages; stage++) begin
        if (stage_shadow_hit[stage]) begin
          read_word[StageEnableBit:0] = regs_stage_cfg[stage][!ptr_q];
        end
        if (stage_active_hit[stage]) begin
          read_word[StageEnableBit:0] = regs_stage_cfg[stage][ptr_q];
        end
      end
      for (int unsigned tap = 0; tap <= HalfLength; tap++) begin
        if (pulse_shadow_hit[tap]) begin
          read_word[TapWidth-1:0] = regs_stage_pulse[!ptr_q][tap];
        end
        if (pulse_active_hit[tap]) begin
          read_word[TapWidth-1:0] = regs_stage_pulse[ptr_q][tap];
        end
      end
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
