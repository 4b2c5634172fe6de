// ============================================================================
// hds_cfr_chain_regs.svh : control and bank state of the engine
// ============================================================================

// Follows the engine's APB transfers and frame strobes edge by edge. The
// control state and the bank are predicted here at once, because the slots
// that enter need their tag and epoch. The sticky status and the counters
// depend on the slots and are predicted by the scoreboard from the effects
// that this class records in each cycle.
class hds_cfr_chain_regs;
  // Control
  bit              enable;
  bit [3:0]        epoch;
  bit              started;
  bit [5:0]        int_en;

  // Bank
  bit              ptr;
  bit              armed;
  bit              closed;
  bit              flip_next;
  bit              swap_done_next;
  longint unsigned reload_edge;
  bit              stage_enable[2][CfrMaxStages];
  bit [15:0]       stage_threshold[2][CfrMaxStages];
  bit [15:0]       taps[2][CfrHalfLength + 1];

  // Statistics
  int unsigned     swaps;
  int unsigned     missed;
  int unsigned     held_cycles;
  int unsigned     rises;

  function new();
    reset();
  endfunction

  // --------------------------------------------------------------------------
  // Reset set, in the registers and in the model
  // --------------------------------------------------------------------------
  function void reset();
    enable         = 1'b0;
    epoch          = '0;
    started        = 1'b0;
    int_en         = '0;
    ptr            = 1'b0;
    armed          = 1'b0;
    closed         = 1'b0;
    flip_next      = 1'b0;
    swap_done_next = 1'b0;
    reload_edge    = 0;
    for (int copy = 0; copy < 2; copy++) begin
      for (int stage = 0; stage < CfrMaxStages; stage++) begin
        stage_enable[copy][stage]    = 1'b0;
        stage_threshold[copy][stage] = CfrResetThreshold;
      end
      for (int k = 0; k <= CfrHalfLength; k++) taps[copy][k] = k == 0 ? CfrUnitTap : 16'h0;
    end
  endfunction

  function void publish_stage(int copy, int stage);
    hds_cfr_model_set_stage(copy, stage, int'(stage_enable[copy][stage]),
                            int'(stage_threshold[copy][stage]));
  endfunction

  function void publish_tap(int copy, int k);
    hds_cfr_model_set_tap(copy, k, int'($signed(taps[copy][k])));
  endfunction

  function void publish_copy(int copy);
    for (int stage = 0; stage < CfrStages; stage++) publish_stage(copy, stage);
    for (int k = 0; k <= CfrHalfLength; k++) publish_tap(copy, k);
  endfunction

  // --------------------------------------------------------------------------
  // Register decode
  // --------------------------------------------------------------------------
  static function bit is_stage(bit [11:0] addr, bit [11:0] base, output int stage);
    stage = (int'(addr) - int'(base)) / 4;
    return addr[1:0] == 2'b00 && addr >= base && addr < base + 12'(4 * CfrStages);
  endfunction

  static function bit is_pulse(bit [11:0] addr, bit [11:0] base, output int k);
    k = (int'(addr) - int'(base)) / 4;
    return addr[1:0] == 2'b00 && addr >= base && addr <= base + 12'(4 * CfrHalfLength);
  endfunction

  static function bit is_shadow(bit [11:0] addr);
    int index;
    return is_stage(addr, CfrRegStageShadow, index) || is_pulse(addr, CfrRegPulseShadow, index);
  endfunction

  // STATUS and the counters move with the slots
  static function bit is_deferred(bit [11:0] addr);
    int index;
    return addr == CfrRegStatus || addr == CfrRegOverflowCount ||
           is_stage(addr, CfrRegStageCount, index);
  endfunction

  static function bit is_writable(bit [11:0] addr);
    return addr == CfrRegCtrl || addr == CfrRegStatus || addr == CfrRegIntEn || is_shadow(addr);
  endfunction

  static function bit is_mapped(bit [11:0] addr);
    int index;
    return addr == CfrRegId || addr == CfrRegVersion || addr == CfrRegBuild ||
           addr == CfrRegCtrl || addr == CfrRegStatus || addr == CfrRegIntEn ||
           addr == CfrRegBankStatus || addr == CfrRegOverflowCount ||
           is_stage(addr, CfrRegStageCount, index) || is_stage(addr, CfrRegStageShadow, index) ||
           is_stage(addr, CfrRegStageActive, index) || is_pulse(addr, CfrRegPulseShadow, index) ||
           is_pulse(addr, CfrRegPulseActive, index);
  endfunction

  function bit [31:0] stage_word(int copy, int stage);
    return {15'h0, stage_enable[copy][stage], stage_threshold[copy][stage]};
  endfunction

  // Contents after the previous edge, for every register that this class holds
  function bit [31:0] read_value(bit [11:0] addr);
    int index;
    case (addr)
      CfrRegId:         return CfrIdValue;
      CfrRegVersion:    return CfrVersionValue;
      CfrRegBuild:      return CfrBuildValue;
      CfrRegCtrl:       return {31'h0, enable};
      CfrRegIntEn:      return {26'h0, int_en};
      CfrRegBankStatus: return {29'h0, armed, closed, ptr};
      default: ;
    endcase
    if (is_stage(addr, CfrRegStageShadow, index)) return stage_word(!ptr, index);
    if (is_stage(addr, CfrRegStageActive, index)) return stage_word(ptr, index);
    if (is_pulse(addr, CfrRegPulseShadow, index)) return {16'h0, taps[!ptr][index]};
    if (is_pulse(addr, CfrRegPulseActive, index)) return {16'h0, taps[ptr][index]};
    return 32'h0;
  endfunction

  static function bit [15:0] merge16(bit [15:0] old_value, bit [31:0] data, bit [3:0] strb);
    return {strb[1] ? data[15:8] : old_value[15:8], strb[0] ? data[7:0] : old_value[7:0]};
  endfunction

  // --------------------------------------------------------------------------
  // A write that lands at this edge
  // --------------------------------------------------------------------------
  function void land_write(hds_cfr_chain_cycle cycle);
    int        index;
    int        copy = !ptr;
    bit        enable_new;
    bit [31:0] data = cycle.pwdata;
    bit [3:0]  strb = cycle.pstrb;

    if (cycle.paddr == CfrRegCtrl) begin
      if (!strb[0]) return;
      enable_new = data[0];
      if (data[2]) armed = 1'b1;
      else if (data[3]) armed = 1'b0;
      if (enable_new && !enable) begin
        epoch = epoch + 4'd1;
        rises++;
      end
      enable = enable_new;
    end else if (cycle.paddr == CfrRegStatus) begin
      if (strb[0]) cycle.status_clear = data[5:0];
    end else if (cycle.paddr == CfrRegIntEn) begin
      if (strb[0]) int_en = data[5:0];
    end else if (is_stage(cycle.paddr, CfrRegStageShadow, index)) begin
      stage_threshold[copy][index] = merge16(stage_threshold[copy][index], data, strb);
      if (strb[2]) stage_enable[copy][index] = data[16];
      publish_stage(copy, index);
    end else if (is_pulse(cycle.paddr, CfrRegPulseShadow, index)) begin
      taps[copy][index] = merge16(taps[copy][index], data, strb);
      publish_tap(copy, index);
    end
  endfunction

  // --------------------------------------------------------------------------
  // One rising edge out of reset. The slot that enters at this edge has
  // already taken its tag and epoch.
  // --------------------------------------------------------------------------
  function void step(longint unsigned x, hds_cfr_chain_cycle cycle);
    bit closed_before = closed;
    bit enable_before = enable;
    bit expected_ready;
    bit expected_error;

    // Read data is taken in the setup phase, from the state after the previous edge
    if (cycle.psel && !cycle.penable) begin
      cycle.read_setup          = 1'b1;
      cycle.read_setup_deferred = is_deferred(cycle.paddr);
      cycle.read_setup_value    = read_value(cycle.paddr);
    end

    // Input underflow
    if (enable_before && started && !cycle.s_tvalid) cycle.status_set[CfrStUnderflow] = 1'b1;
    if (!enable_before) started = 1'b0;
    else if (cycle.accepted()) started = 1'b1;

    // Effects of earlier edges
    if (flip_next) begin
      ptr       = !ptr;
      flip_next = 1'b0;
    end
    if (swap_done_next) begin
      cycle.status_set[CfrStSwapDone] = 1'b1;
      swap_done_next = 1'b0;
    end

    // Access phase, with the bank state after the previous edge
    if (cycle.psel && cycle.penable) begin
      expected_ready = !(cycle.pwrite && is_shadow(cycle.paddr) && closed_before);
      expected_error = !is_mapped(cycle.paddr) || (cycle.pwrite && !is_writable(cycle.paddr));
      hds_log::check(cycle.pready == expected_ready,
                     $sformatf("engine APB %s 0x%03h: pready %0d, expected %0d",
                               cycle.pwrite ? "write" : "read", cycle.paddr, cycle.pready,
                               expected_ready));
      if (!cycle.pready) begin
        held_cycles++;
      end else begin
        hds_log::check(cycle.pslverr == expected_error,
                       $sformatf("engine APB %s 0x%03h: pslverr %0d, expected %0d",
                                 cycle.pwrite ? "write" : "read", cycle.paddr, cycle.pslverr,
                                 expected_error));
        if (!cycle.pwrite) cycle.read_done = 1'b1;
        else if (!cycle.pslverr && !expected_error) land_write(cycle);
      end
    end

    // Reload of the shadow from the new active set
    if (closed && x == reload_edge) begin
      closed = 1'b0;
      for (int stage = 0; stage < CfrMaxStages; stage++) begin
        stage_enable[!ptr][stage]    = stage_enable[ptr][stage];
        stage_threshold[!ptr][stage] = stage_threshold[ptr][stage];
      end
      for (int k = 0; k <= CfrHalfLength; k++) taps[!ptr][k] = taps[ptr][k];
      publish_copy(!ptr);
    end

    // Frame strobe, after a write of the same edge
    if (cycle.frame_strobe && armed) begin
      if (!closed_before) begin
        armed          = 1'b0;
        flip_next      = 1'b1;
        swap_done_next = 1'b1;
        closed         = 1'b1;
        reload_edge    = x + CfrClosureEdges;
        swaps++;
      end else begin
        cycle.status_set[CfrStMissed] = 1'b1;
        missed++;
      end
    end

    cycle.int_en_after = int_en;
  endfunction
endclass
