// ============================================================================
// hds_cfr_reg_model.svh : cycle model of the control registers and the bank
// ============================================================================

// What the register model decided at one edge, for the status model that
// follows the edges later, once the bit-exact model has returned their slots
class hds_cfr_note;
  hds_cfr_cycle cycle;
  int unsigned  generation;
  bit [5:0]     set_mask;        // UNDERFLOW, SWAP_DONE and MISSED events at the edge
  bit [5:0]     clear_mask;      // W1C of STATUS landing at the edge
  bit [5:0]     int_en;          // after the edge
  bit           back_read_done;  // a read of STATUS or a counter completed
endclass

// Everything that depends on the ports alone: control, bank copies, pointer,
// armed state, closure, held writes, epoch and the read data of every
// register except STATUS and the counters
class hds_cfr_reg_model;
  hds_cfr_config   cfg;

  // Control
  bit              enable;
  bit              armed;
  bit [3:0]        epoch;
  bit              started;
  bit [5:0]        int_en;

  // Bank
  bit              ptr;
  bit              closed;
  bit              flip_next;
  longint unsigned reload_edge;
  bit [16:0]       stage_cfg[2][MaxStages];   // {ENABLE, THRESHOLD}
  bit [15:0]       taps[2][MaxHalfLength + 1];

  // Read data captured in the setup phase
  bit              stash_valid;
  bit [11:0]       stash_addr;
  bit [31:0]       stash_value;
  bit              stash_back;
  bit              transfer_held;

  // Statistics for the tests
  int unsigned     swaps;
  int unsigned     missed;
  int unsigned     reloads;
  int unsigned     rises;
  int unsigned     held_cycles;
  int unsigned     held_writes;
  int unsigned     apb_errors;
  int unsigned     apb_reads;
  int unsigned     apb_writes;
  int unsigned     underflows;
  int unsigned     swap_underflows;   // swap decided, or pointer changed, at an underflow edge
  int unsigned     strobe_arm_meets;  // ARM written at a strobe edge
  int unsigned     strobe_disarm_meets;
  int unsigned     strobe_write_meets;
  longint unsigned last_swap_edge;
  longint unsigned last_missed_edge;
  longint unsigned last_reload_edge;
  longint unsigned last_rise_edge;
  longint unsigned last_underflow_edge;

  function new(hds_cfr_config cfg);
    this.cfg = cfg;
    reset();
  endfunction

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  function void reset();
    enable      = 1'b0;
    armed       = 1'b0;
    epoch       = '0;
    started     = 1'b0;
    int_en      = '0;
    ptr         = 1'b0;
    closed      = 1'b0;
    flip_next   = 1'b0;
    reload_edge = 0;
    stash_valid   = 1'b0;
    transfer_held = 1'b0;
    for (int copy = 0; copy < 2; copy++) begin
      for (int stage = 0; stage < int'(MaxStages); stage++) begin
        stage_cfg[copy][stage] = {1'b0, ResetThreshold};
      end
      for (int k = 0; k <= int'(MaxHalfLength); k++) taps[copy][k] = k == 0 ? UnitTap : 16'h0;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Address decode
  // --------------------------------------------------------------------------
  function int kind(bit [11:0] addr, output int index);
    index = 0;
    if (addr[1:0] != 2'b00) return KindUnmapped;
    case (addr)
      RegId:            return KindId;
      RegVersion:       return KindVersion;
      RegBuild:         return KindBuild;
      RegCtrl:          return KindCtrl;
      RegStatus:        return KindStatus;
      RegIntEn:         return KindIntEn;
      RegBankStatus:    return KindBankStatus;
      RegOverflowCount: return KindOverflow;
      default: ;
    endcase
    if (addr >= RegStageCount && addr < RegStageCount + 12'(4 * cfg.stages)) begin
      index = int'(addr - RegStageCount) / 4;
      return KindStageCount;
    end
    if (addr >= RegStageShadow && addr < RegStageShadow + 12'(4 * cfg.stages)) begin
      index = int'(addr - RegStageShadow) / 4;
      return KindStageShadow;
    end
    if (addr >= RegStageActive && addr < RegStageActive + 12'(4 * cfg.stages)) begin
      index = int'(addr - RegStageActive) / 4;
      return KindStageActive;
    end
    if (addr >= RegPulseShadow && addr <= RegPulseShadow + 12'(4 * cfg.half_length)) begin
      index = int'(addr - RegPulseShadow) / 4;
      return KindPulseShadow;
    end
    if (addr >= RegPulseActive && addr <= RegPulseActive + 12'(4 * cfg.half_length)) begin
      index = int'(addr - RegPulseActive) / 4;
      return KindPulseActive;
    end
    return KindUnmapped;
  endfunction

  function string reg_name(bit [11:0] addr);
    int index;
    case (kind(addr, index))
      KindId:          return "ID";
      KindVersion:     return "VERSION";
      KindBuild:       return "BUILD";
      KindCtrl:        return "CTRL";
      KindStatus:      return "STATUS";
      KindIntEn:       return "INT_EN";
      KindBankStatus:  return "BANK_STATUS";
      KindOverflow:    return "OVERFLOW_COUNT";
      KindStageCount:  return $sformatf("STAGE%0d_COUNT", index + 1);
      KindStageShadow: return $sformatf("STAGE%0d_SHADOW", index + 1);
      KindStageActive: return $sformatf("STAGE%0d_ACTIVE", index + 1);
      KindPulseShadow: return $sformatf("PULSE%0d_SHADOW", index);
      KindPulseActive: return $sformatf("PULSE%0d_ACTIVE", index);
      default:         return $sformatf("0x%03h", addr);
    endcase
  endfunction

  function bit is_mapped(bit [11:0] addr);
    int index;
    return kind(addr, index) != KindUnmapped;
  endfunction

  function bit is_shadow(bit [11:0] addr);
    int index;
    int register_kind = kind(addr, index);
    return register_kind == KindStageShadow || register_kind == KindPulseShadow;
  endfunction

  function bit is_writable(bit [11:0] addr);
    int index;
    int register_kind = kind(addr, index);
    return register_kind inside {KindCtrl, KindStatus, KindIntEn, KindStageShadow,
                                 KindPulseShadow};
  endfunction

  // STATUS and the counters come from the status model
  function bit is_back(bit [11:0] addr);
    int index;
    int register_kind = kind(addr, index);
    return register_kind inside {KindStatus, KindOverflow, KindStageCount};
  endfunction

  // --------------------------------------------------------------------------
  // Views after the last processed edge
  // --------------------------------------------------------------------------
  function bit [31:0] bank_status();
    bit [31:0] value = '0;
    value[BankPtr]    = ptr;
    value[BankClosed] = closed;
    value[BankArmed]  = armed;
    return value;
  endfunction

  function bit [31:0] read_value(bit [11:0] addr);
    int index;
    case (kind(addr, index))
      KindId:          return IdValue;
      KindVersion:     return VersionValue;
      KindBuild:       return cfg.build_value();
      KindCtrl:        return {31'h0, enable};
      KindIntEn:       return {26'h0, int_en};
      KindBankStatus:  return bank_status();
      KindStageShadow: return {15'h0, stage_cfg[!ptr][index]};
      KindStageActive: return {15'h0, stage_cfg[ptr][index]};
      KindPulseShadow: return {16'h0, taps[!ptr][index]};
      KindPulseActive: return {16'h0, taps[ptr][index]};
      default:         return '0;
    endcase
  endfunction

  function int classify(bit write, bit [11:0] addr);
    if (!is_mapped(addr)) return ApbUnmapped;
    if (!write) return ApbOk;
    if (!is_writable(addr)) return ApbReadOnly;
    if (is_shadow(addr) && closed) return ApbHeld;
    return ApbOk;
  endfunction

  // --------------------------------------------------------------------------
  // Bank copies as the bit-exact model sees them
  // --------------------------------------------------------------------------
  function void publish_stage(int copy, int stage);
    hds_cfr_model_set_stage(copy, stage, int'(stage_cfg[copy][stage][StageEnableBit]),
                            int'(stage_cfg[copy][stage][15:0]));
  endfunction

  function void publish_tap(int copy, int k);
    hds_cfr_model_set_tap(copy, k, int'($signed(taps[copy][k])));
  endfunction

  // Shadow reloaded from the active copy, every field
  function void reload();
    for (int stage = 0; stage < int'(cfg.stages); stage++) begin
      if (stage_cfg[!ptr][stage] != stage_cfg[ptr][stage]) begin
        stage_cfg[!ptr][stage] = stage_cfg[ptr][stage];
        publish_stage(!ptr, stage);
      end
    end
    for (int k = 0; k <= int'(cfg.half_length); k++) begin
      if (taps[!ptr][k] != taps[ptr][k]) begin
        taps[!ptr][k] = taps[ptr][k];
        publish_tap(!ptr, k);
      end
    end
  endfunction

  function bit [15:0] merge16(bit [15:0] old_value, bit [31:0] data, bit [3:0] strb);
    bit [15:0] mask = lane_mask(strb)[15:0];
    return (old_value & ~mask) | (data[15:0] & mask);
  endfunction

  // A write that completes without error lands at edge x
  function void land(longint unsigned x, bit [11:0] addr, bit [31:0] data, bit [3:0] strb,
                     hds_cfr_note note);
    int        index;
    bit [16:0] value;
    case (kind(addr, index))
      KindCtrl: begin
        if (strb[0]) begin
          if (!enable && data[0]) begin
            epoch          = epoch + 4'd1;
            started        = 1'b0;
            rises++;
            last_rise_edge = x;
          end
          enable = data[0];
          if (data[2]) armed = 1'b1;
          else if (data[3]) armed = 1'b0;
        end
      end
      KindStatus: if (strb[0]) note.clear_mask = data[5:0];
      KindIntEn:  if (strb[0]) int_en = data[5:0];
      KindStageShadow: begin
        value = stage_cfg[!ptr][index];
        value[15:0] = merge16(value[15:0], data, strb);
        if (strb[2]) value[StageEnableBit] = data[StageEnableBit];
        if (value != stage_cfg[!ptr][index]) begin
          stage_cfg[!ptr][index] = value;
          publish_stage(!ptr, index);
        end
      end
      KindPulseShadow: begin
        value[15:0] = merge16(taps[!ptr][index], data, strb);
        if (value[15:0] != taps[!ptr][index]) begin
          taps[!ptr][index] = value[15:0];
          publish_tap(!ptr, index);
        end
      end
      default: ;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // One rising edge out of reset. Returns the slot that enters at it.
  // --------------------------------------------------------------------------
  function void step(hds_cfr_cycle cycle, hds_cfr_note note, output bit slot_valid,
                     output bit slot_tag, output bit [3:0] slot_epoch);
    longint unsigned x = cycle.edge_index;
    bit  closed_before = closed;
    bit  completes;
    bit  expected_error;
    bit  wrote_ctrl = 1'b0;
    bit  wrote_shadow = 1'b0;
    bit  [31:0] ctrl_data = '0;
    int  outcome;

    note.set_mask   = '0;
    note.clear_mask = '0;

    // Input port and the slot that enters now
    hds_log::check(cycle.s_tready == enable,
                   $sformatf("s_axis_tready %0d, ENABLE %0d", cycle.s_tready, enable));
    slot_valid = cycle.accepted();
    slot_tag   = ptr;
    slot_epoch = epoch;
    if (enable && started && !cycle.s_tvalid) begin
      note.set_mask[StUnderflow] = 1'b1;
      underflows++;
      last_underflow_edge = x;
    end
    if (cycle.accepted()) started = 1'b1;

    // Read data is taken in the setup phase
    if (cycle.setup_phase()) begin
      stash_valid = 1'b1;
      stash_addr  = cycle.paddr;
      stash_value = read_value(cycle.paddr);
      stash_back  = is_back(cycle.paddr);
    end

    // Access phase
    completes      = 1'b0;
    expected_error = 1'b0;
    if (cycle.access_phase()) begin
      outcome = classify(cycle.pwrite, cycle.paddr);
      hds_log::check(cycle.pready == (outcome != ApbHeld),
                     $sformatf("APB %s %s (bank %s): pready %0d, expected %0d",
                               cycle.pwrite ? "write" : "read", reg_name(cycle.paddr),
                               closed ? "closed" : "open", cycle.pready, outcome != ApbHeld));
      if (!cycle.pready) begin
        held_cycles++;
        transfer_held = 1'b1;
      end
      completes      = cycle.pready;
      expected_error = outcome == ApbUnmapped || outcome == ApbReadOnly;
    end
    hds_log::check(cycle.pslverr == (completes && expected_error),
                   $sformatf("pslverr %0d, expected %0d (%s %s)", cycle.pslverr,
                             completes && expected_error,
                             !cycle.access_phase() ? "no access phase" :
                             cycle.pwrite ? "write" : "read", reg_name(cycle.paddr)));
    if (completes) begin
      if (expected_error) apb_errors++;
      if (!cycle.pwrite) begin
        apb_reads++;
        if (!stash_valid || stash_addr != cycle.paddr) begin
          hds_log::error($sformatf("APB read of %s without its setup phase",
                                   reg_name(cycle.paddr)));
        end else if (!expected_error) begin
          hds_log::check(!cycle.prdata_unknown,
                         $sformatf("unknown prdata from %s", reg_name(cycle.paddr)));
          if (stash_back) begin
            note.back_read_done = 1'b1;
          end else begin
            hds_log::check(cycle.prdata == stash_value,
                           $sformatf("APB read %s: 0x%08h, expected 0x%08h",
                                     reg_name(cycle.paddr), cycle.prdata, stash_value));
          end
        end
      end else begin
        apb_writes++;
        if (transfer_held) held_writes++;
        if (!expected_error) begin
          land(x, cycle.paddr, cycle.pwdata, cycle.pstrb, note);
          if (cycle.paddr == RegCtrl && cycle.pstrb[0]) begin
            wrote_ctrl = 1'b1;
            ctrl_data  = cycle.pwdata;
          end
          wrote_shadow = is_shadow(cycle.paddr);
        end
      end
      stash_valid   = 1'b0;
      transfer_held = 1'b0;
    end

    // Pointer change of the swap decided at the edge before
    if (flip_next) begin
      ptr                       = !ptr;
      flip_next                 = 1'b0;
      note.set_mask[StSwapDone] = 1'b1;
      if (note.set_mask[StUnderflow]) swap_underflows++;
    end

    // Reload at the end of the closure
    if (closed && x == reload_edge) begin
      reload();
      closed           = 1'b0;
      reloads++;
      last_reload_edge = x;
    end

    // Frame strobe, after a write that completes at the same edge
    if (cycle.frame_strobe) begin
      if (wrote_ctrl && ctrl_data[2]) strobe_arm_meets++;
      if (wrote_ctrl && ctrl_data[3] && !ctrl_data[2]) strobe_disarm_meets++;
      if (wrote_shadow) strobe_write_meets++;
      if (armed && !closed_before) begin
        armed          = 1'b0;
        flip_next      = 1'b1;
        closed         = 1'b1;
        reload_edge    = x + cfg.closure;
        swaps++;
        last_swap_edge = x;
        if (note.set_mask[StUnderflow]) swap_underflows++;
      end else if (armed) begin
        note.set_mask[StMissed] = 1'b1;
        missed++;
        last_missed_edge = x;
      end
    end

    note.int_en = int_en;
  endfunction
endclass
