// ============================================================================
// hds_reg_model.svh : cycle model of the registers and coefficient banks
// ============================================================================

// One branch bank copy as software sees it. A copy is never changed once a
// slot may use it: every write makes a new set. A set written by calibration
// is unknown until its values are read back.
class hds_branch_set;
  bit [15:0] a1;
  bit [15:0] a2;
  bit [15:0] offset1;
  bit [15:0] offset2;
  bit        known;

  function new(bit [15:0] a1 = ResetAmplitude, bit [15:0] a2 = ResetAmplitude,
               bit [15:0] offset1 = '0, bit [15:0] offset2 = '0, bit known = 1'b1);
    this.a1      = a1;
    this.a2      = a2;
    this.offset1 = offset1;
    this.offset2 = offset2;
    this.known   = known;
  endfunction

  function hds_branch_set clone();
    hds_branch_set copy = new(a1, a2, offset1, offset2, known);
    return copy;
  endfunction

  function string image();
    if (!known) return "a1 ? a2 ? offset1 ? offset2 ?";
    return $sformatf("a1 0x%04h a2 0x%04h offset1 0x%04h offset2 0x%04h", a1, a2, offset1, offset2);
  endfunction
endclass

// Block sums that the calibration unit shows after the last processed edge,
// supplied by a calibration reference when a test runs one
class hds_sum_view;
  virtual function bit ready();
    return 1'b0;
  endfunction

  virtual function bit [47:0] value(int index);
    return '0;
  endfunction
endclass

// What happened at the edge just processed
class hds_reg_events;
  bit gain_swap;        // a swap of the gain bank was decided
  bit branch_swap;      // a swap of the branch bank was decided
  bit strobe_swap;      // by a frame strobe
  bit commit;           // by a calibration commit
  bit missed;
  bit underflow_cycle;
  bit apb_done;
  bit apb_error;
  bit apb_held;
  bit apb_write;
  bit [11:0] apb_addr;
  bit [3:0]  apb_strb;
  int        error_kind;  // ApbError* below
  bit strobe_while_preparing;

  function void clear();
    gain_swap = 0; branch_swap = 0; strobe_swap = 0; commit = 0; missed = 0;
    underflow_cycle = 0; apb_done = 0; apb_error = 0; apb_held = 0; apb_write = 0;
    apb_addr = '0; apb_strb = '0; error_kind = ApbErrorNone;
    strobe_while_preparing = 0;
  endfunction
endclass

class hds_reg_model;
  hds_config       cfg;

  // Control, status and settings
  bit              enable;
  bit              cal_en;
  bit              armed;
  bit [8:0]        status;
  bit [8:0]        status_known;
  bit [8:0]        int_en;
  bit [7:0]        cal_delay;
  bit [2:0]        cal_step;
  bit [15:0]       cal_qmin;
  bit [15:0]       cal_nom;

  // Banks
  bit              gain_ptr;
  bit              branch_ptr;
  bit [15:0]       gain_copy[2];
  hds_branch_set   branch_copy[2];
  bit              gain_closed;
  bit              branch_closed;
  longint unsigned gain_reload_edge;
  longint unsigned branch_reload_edge;
  bit              gain_flip_next;
  bit              branch_flip_next;
  bit              swap_done_next;
  bit              preparing;
  longint unsigned prepare_store_edge;
  bit              cal_pending;

  // Input port
  bit              started;

  // Calibration activity, results and tracking of accepted updates
  bit              cal_used;
  longint unsigned cal_quiet_edge;
  bit              tracking;
  bit              update_offered;
  bit              take_ready_before;
  bit              cal_en_toggled;  // CAL_EN changed at the edge before
  bit              irq_before;
  hds_branch_set   commits[$];   // sets committed by calibration, to be read back
  int unsigned     accepts_seen;

  // Status events scheduled for later edges: certain and possible
  bit [8:0]        events_set[longint unsigned];
  bit [8:0]        events_maybe[longint unsigned];

  // Read data, captured in the setup phase, with bits 47:32 of a sum whose
  // LO word is read
  bit              stash_valid;
  bit [11:0]       stash_addr;
  bit [31:0]       stash_value;
  bit [31:0]       stash_known;
  bit [15:0]       stash_high;
  bit              stash_high_known;

  // Block sums and their holding register: the sum of the last LO read since
  // reset (-1 for none) and its bits 47:32
  hds_sum_view     sum_view;
  int              held_sum;
  bit [15:0]       held_high;
  bit              held_known;

  // Interrupt predicted for the edge just processed
  bit              irq_expected;
  bit              irq_certain;

  // Counters
  int unsigned     gain_swaps;
  int unsigned     branch_swaps;
  int unsigned     strobe_swaps;
  int unsigned     commit_count;
  int unsigned     missed_count;
  int unsigned     held_cycles;
  int unsigned     apb_errors;
  longint unsigned last_strobe_swap_edge;
  longint unsigned last_commit_edge;
  longint unsigned last_missed_edge;
  longint unsigned last_write_edge;
  hds_reg_events   events;

  function new(hds_config cfg);
    this.cfg    = cfg;
    this.events = new();
    reset();
  endfunction

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  function void reset();
    hds_branch_set reset_set = new();
    enable       = 1'b0;
    cal_en       = 1'b0;
    armed        = 1'b0;
    status       = '0;
    status_known = '1;
    int_en       = '0;
    cal_delay    = '0;
    cal_step     = 3'd1;
    cal_qmin     = ResetCalQmin;
    cal_nom      = ResetCalNom;

    gain_ptr           = 1'b0;
    branch_ptr         = 1'b0;
    gain_copy[0]       = ResetGain;
    gain_copy[1]       = ResetGain;
    branch_copy[0]     = reset_set;
    branch_copy[1]     = reset_set;
    gain_closed        = 1'b0;
    branch_closed      = 1'b0;
    gain_reload_edge   = 0;
    branch_reload_edge = 0;
    gain_flip_next     = 1'b0;
    branch_flip_next   = 1'b0;
    swap_done_next     = 1'b0;
    preparing          = 1'b0;
    prepare_store_edge = 0;
    cal_pending        = 1'b0;
    started            = 1'b0;
    cal_used           = 1'b0;
    cal_quiet_edge     = 0;
    update_offered     = 1'b0;
    take_ready_before  = 1'b0;
    cal_en_toggled     = 1'b0;
    irq_before         = 1'b0;
    events_set.delete();
    events_maybe.delete();
    stash_valid        = 1'b0;
    held_sum           = -1;
    held_high          = '0;
    held_known         = 1'b1;
    irq_expected       = 1'b0;
    irq_certain        = 1'b1;
    events.clear();
  endfunction

  // --------------------------------------------------------------------------
  // Views
  // --------------------------------------------------------------------------
  function bit [15:0] active_gain();
    return gain_copy[gain_ptr];
  endfunction

  function hds_branch_set active_branch();
    return branch_copy[branch_ptr];
  endfunction

  function hds_branch_set shadow_branch();
    return branch_copy[!branch_ptr];
  endfunction

  function bit branch_ready();
    return !branch_closed && !preparing;
  endfunction

  function bit [31:0] bank_status();
    bit [31:0] value = '0;
    value[BankGainPtr]      = gain_ptr;
    value[BankBranchPtr]    = branch_ptr;
    value[BankGainClosed]   = gain_closed;
    value[BankBranchClosed] = branch_closed;
    value[BankPreparing]    = preparing;
    value[BankBranchReady]  = branch_ready();
    value[BankArmed]        = armed;
    value[BankCalPending]   = cal_pending;
    return value;
  endfunction

  function bit cal_active(longint unsigned edge_index);
    return cal_en || edge_index <= cal_quiet_edge;
  endfunction

  // --------------------------------------------------------------------------
  // Block sums
  // --------------------------------------------------------------------------
  static function bit is_sum(bit [11:0] addr);
    return addr >= RegSumFirst && addr <= RegSumLast && addr[1:0] == 2'b00;
  endfunction

  static function int sum_index(bit [11:0] addr);
    return int'((addr - RegSumFirst) >> 3);
  endfunction

  // Sum after the last processed edge. Without a reference it is known only
  // while calibration has not run since reset, when it is zero.
  function bit [47:0] live_sum(int index, output bit known);
    known = 1'b1;
    if (!cfg.cal) return '0;
    if (sum_view != null && sum_view.ready()) return sum_view.value(index);
    known = !cal_used;
    return '0;
  endfunction

  // Register contents after the last processed edge; known marks the bits
  // that the testbench can predict
  function bit [31:0] read_value(bit [11:0] addr, output bit [31:0] known, output bit error);
    hds_branch_set set;
    bit [47:0]     sum;
    bit            sum_known;
    known = '1;
    error = 1'b0;
    case (addr)
      RegId:            return IdValue;
      RegVersion:       return VersionValue;
      RegBuild:         return {16'h0, 8'(cfg.latency), 6'h0, cfg.cal, cfg.cartesian};
      RegCtrl:          return {30'h0, cal_en, enable};
      RegStatus: begin
        known = {23'h7FFFFF, status_known};
        return {23'h0, status};
      end
      RegIntEn:         return {23'h0, int_en};
      RegBankStatus:    return bank_status();
      RegGainShadow:    return {16'h0, gain_copy[!gain_ptr]};
      RegGainActive:    return {16'h0, gain_copy[gain_ptr]};
      RegA1Shadow, RegA2Shadow, RegOffset1Shadow, RegOffset2Shadow,
      RegA1Active, RegA2Active, RegOffset1Active, RegOffset2Active: begin
        set = addr >= RegA1Active ? branch_copy[branch_ptr] : branch_copy[!branch_ptr];
        if (!set.known) known = 32'hFFFF_0000;
        case (addr)
          RegA1Shadow, RegA1Active:           return {16'h0, set.a1};
          RegA2Shadow, RegA2Active:           return {16'h0, set.a2};
          RegOffset1Shadow, RegOffset1Active: return {16'h0, set.offset1};
          default:                            return {16'h0, set.offset2};
        endcase
      end
      RegCalCfg:        return cfg.cal ? {21'h0, cal_step, cal_delay} : '0;
      RegCalQmin:       return cfg.cal ? {16'h0, cal_qmin} : '0;
      RegCalNom:        return cfg.cal ? {16'h0, cal_nom} : '0;
      RegCalQuality, RegCalGain1, RegCalGain2, RegCalCount: begin
        if (cfg.cal && cal_used) begin
          known = addr == RegCalQuality ? 32'hFFFC_0000 : '0;
        end
        return '0;
      end
      default: begin
        // A HI word returns the holding register after a LO read of the same sum
        if (is_sum(addr)) begin
          sum = live_sum(sum_index(addr), sum_known);
          if (!addr[2]) begin
            if (!sum_known) known = '0;
            return sum[31:0];
          end
          if (held_sum == sum_index(addr)) begin
            if (!held_known) known = 32'hFFFF_0000;
            return {16'h0, held_high};
          end
          if (!sum_known) known = 32'hFFFF_0000;
          return {16'h0, sum[47:32]};
        end
        error = 1'b1;
        known = '1;
        return '0;
      end
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Classification of a write in its access phase. Data in a lane whose strobe
  // is low takes no part in the checks: CAL_EN counts only with lane 0, and
  // the zero check of a1 and a2 uses the merged value.
  // --------------------------------------------------------------------------
  function int classify_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
    bit [31:0] known;
    bit        unmapped;
    bit [15:0] merged;
    void'(read_value(addr, known, unmapped));
    if (unmapped) return ApbErrorUnmapped;
    case (addr)
      RegCtrl: begin
        if (!cfg.cal && strb[0] && data[1]) return ApbErrorNoCal;
        return ApbErrorNone;
      end
      RegStatus, RegIntEn:  return ApbErrorNone;
      RegGainShadow:        return gain_closed ? ApbHeld : ApbErrorNone;
      RegA1Shadow, RegA2Shadow, RegOffset1Shadow, RegOffset2Shadow: begin
        if (cal_en) return ApbErrorCalOwned;
        if (branch_closed) return ApbHeld;
        if (addr == RegA1Shadow || addr == RegA2Shadow) begin
          merged = addr == RegA1Shadow ? branch_copy[!branch_ptr].a1 : branch_copy[!branch_ptr].a2;
          merged = (merged & ~lane_mask(strb)[15:0]) | (data[15:0] & lane_mask(strb)[15:0]);
          if (merged == 16'h0) return ApbErrorZero;
        end
        return ApbErrorNone;
      end
      RegCalCfg, RegCalQmin, RegCalNom: return cfg.cal ? ApbErrorNone : ApbErrorNoCal;
      default:              return ApbErrorReadOnly;
    endcase
  endfunction

  static function bit [15:0] merge16(bit [15:0] old_value, bit [31:0] data, bit [3:0] strb);
    bit [15:0] mask = lane_mask(strb)[15:0];
    return (old_value & ~mask) | (data[15:0] & mask);
  endfunction

  // Lands a write at the current edge; returns 1 for a write to a1 or a2
  // that starts preparation, 2 for a change of CAL_EN
  function int land_write(longint unsigned edge_index, bit [11:0] addr, bit [31:0] data,
                          bit [3:0] strb, ref bit [8:0] clear_mask);
    bit [31:0]     mask = lane_mask(strb);
    hds_branch_set set;
    int            result = 0;
    bit            new_cal_en;
    last_write_edge = edge_index;
    case (addr)
      RegCtrl: begin
        if (strb[0]) begin
          enable     = data[0];
          new_cal_en = cfg.cal && data[1];
          if (data[2]) armed = 1'b1;
          else if (data[3]) armed = 1'b0;
          if (new_cal_en != cal_en) result = 2;
          cal_en = new_cal_en;
        end
      end
      RegStatus:     clear_mask = data[8:0] & mask[8:0];
      RegIntEn:      int_en = (int_en & ~mask[8:0]) | (data[8:0] & mask[8:0]);
      RegGainShadow: gain_copy[!gain_ptr] = merge16(gain_copy[!gain_ptr], data, strb);
      RegA1Shadow, RegA2Shadow, RegOffset1Shadow, RegOffset2Shadow: begin
        // Without lane 0 or 1 nothing lands and no preparation starts
        if (strb[1:0] != 2'b00) begin
          set = branch_copy[!branch_ptr].clone();
          case (addr)
            RegA1Shadow:      set.a1      = merge16(set.a1, data, strb);
            RegA2Shadow:      set.a2      = merge16(set.a2, data, strb);
            RegOffset1Shadow: set.offset1 = merge16(set.offset1, data, strb);
            default:          set.offset2 = merge16(set.offset2, data, strb);
          endcase
          branch_copy[!branch_ptr] = set;
          if (addr == RegA1Shadow || addr == RegA2Shadow) result = 1;
        end
      end
      RegCalCfg: begin
        if (strb[0]) cal_delay = data[7:0];
        if (strb[1]) cal_step  = data[10:8];
      end
      RegCalQmin:    cal_qmin = merge16(cal_qmin, data, strb);
      RegCalNom:     cal_nom  = merge16(cal_nom, data, strb);
      default: ;
    endcase
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Status events
  // --------------------------------------------------------------------------
  function void schedule(longint unsigned edge_index, int unsigned bit_index, bit certain);
    bit [8:0] mask = 9'(1) << bit_index;
    if (certain) begin
      if (events_set.exists(edge_index)) events_set[edge_index] |= mask;
      else events_set[edge_index] = mask;
    end else begin
      if (events_maybe.exists(edge_index)) events_maybe[edge_index] |= mask;
      else events_maybe[edge_index] = mask;
    end
  endfunction

  // Called by the calibration tracker's observation of the interrupt
  function void begin_tracking();
    tracking = 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // One rising edge. The slot that enters at this edge gives its flags.
  // --------------------------------------------------------------------------
  function void step(hds_cycle cycle, bit slot_valid, bit [2:0] slot_flags,
                     bit [2:0] slot_flags_known);
    longint unsigned x = cycle.edge_index;
    bit       enable_before;
    bit       gain_ready_before;
    bit       branch_ready_before;
    bit       preparing_before;
    bit       take_ready_now;
    bit       store_now;
    bit       strobe_branch_ready;
    bit       swap_gain;
    bit       swap_branch;
    bit [8:0] clear_mask = '0;
    bit [8:0] set_mask = '0;
    bit [8:0] maybe_mask = '0;
    bit       write_prepares = 1'b0;
    bit       cal_en_changed = 1'b0;
    bit       expected_ready;
    bit       expected_error;
    int       outcome;
    int       landed;
    bit [31:0] known;
    bit        unmapped;
    bit [47:0] sum;

    events.clear();

    // Accepted calibration update seen on the interrupt one edge late
    if (tracking && cycle.irq && !irq_before) begin
      accepts_seen++;
      status[StCalAccept]       = 1'b1;
      status_known[StCalAccept] = 1'b1;
      // A change of CAL_EN at the outcome edge withdraws the update, and one
      // at the edge that takes it discards it
      if (cal_en && !cal_en_toggled) begin
        update_offered = 1'b1;
        if (take_ready_before) take_update(x - 1);
      end
    end
    irq_before = cycle.irq;

    // Interrupt registered at the previous edge
    if (!tracking && irq_certain) begin
      hds_log::check(cycle.irq == irq_expected,
                     $sformatf("irq %0d, expected %0d (STATUS 0x%03h, INT_EN 0x%03h)",
                               cycle.irq, irq_expected, status, int_en));
    end

    // State after the previous edge
    enable_before       = enable;
    gain_ready_before   = !gain_closed;
    branch_ready_before = branch_ready();
    preparing_before    = preparing;
    take_ready_now      = cal_en && !branch_closed && !cal_pending;

    // Read data is taken in the setup phase
    if (cycle.psel && !cycle.penable) begin
      stash_valid = 1'b1;
      stash_addr  = cycle.paddr;
      stash_value = read_value(cycle.paddr, stash_known, unmapped);
      if (is_sum(cycle.paddr) && !cycle.paddr[2]) begin
        sum        = live_sum(sum_index(cycle.paddr), stash_high_known);
        stash_high = sum[47:32];
      end
    end

    // A preparation that stores at this edge
    store_now = preparing && x == prepare_store_edge;
    if (store_now) preparing = 1'b0;

    // APB access phase, with the bank state after the previous edge
    if (cycle.psel && cycle.penable) begin
      if (cycle.pwrite) begin
        outcome = classify_write(cycle.paddr, cycle.pwdata, cycle.pstrb);
      end else begin
        void'(read_value(cycle.paddr, known, unmapped));
        outcome = unmapped ? ApbErrorUnmapped : ApbErrorNone;
      end
      expected_ready = outcome != ApbHeld;
      expected_error = outcome != ApbHeld && outcome != ApbErrorNone;
      hds_log::check(cycle.pready == expected_ready,
                     $sformatf("APB %s %s: pready %0d, expected %0d",
                               cycle.pwrite ? "write" : "read", reg_name(cycle.paddr),
                               cycle.pready, expected_ready));
      events.apb_write = cycle.pwrite;
      events.apb_addr  = cycle.paddr;
      events.apb_strb  = cycle.pstrb;
      if (!cycle.pready) begin
        held_cycles++;
        events.apb_held = 1'b1;
      end else begin
        events.apb_done   = 1'b1;
        events.error_kind = outcome == ApbHeld ? ApbErrorNone : outcome;
        hds_log::check(cycle.pslverr == expected_error,
                       $sformatf("APB %s %s data 0x%08h strobes %4b: pslverr %0d, expected %0d",
                                 cycle.pwrite ? "write" : "read", reg_name(cycle.paddr),
                                 cycle.pwdata, cycle.pstrb, cycle.pslverr, expected_error));
        if (expected_error) begin
          apb_errors++;
          events.apb_error = 1'b1;
        end
        hds_log::check(!cycle.prdata_unknown, "unknown prdata or pslverr at the end of a transfer");
        if (!cycle.pwrite) begin
          if (!stash_valid || stash_addr != cycle.paddr) begin
            hds_log::error($sformatf("APB read of %s without its setup phase", reg_name(cycle.paddr)));
          end else if (!expected_error) begin
            hds_log::check((cycle.prdata & stash_known) == (stash_value & stash_known),
                           $sformatf("APB read %s: 0x%08h, expected 0x%08h (known bits 0x%08h)",
                                     reg_name(cycle.paddr), cycle.prdata, stash_value,
                                     stash_known));
            if (is_sum(cycle.paddr) && !cycle.paddr[2]) begin
              held_sum   = sum_index(cycle.paddr);
              held_high  = stash_high;
              held_known = stash_high_known;
            end
          end
        end else if (!cycle.pslverr && !expected_error) begin
          landed = land_write(x, cycle.paddr, cycle.pwdata, cycle.pstrb, clear_mask);
          write_prepares = landed == 1;
          cal_en_changed = landed == 2;
        end
        stash_valid = 1'b0;
      end
    end else if (cycle.psel || cycle.penable) begin
      hds_log::check(!cycle.pready || !cycle.penable, "pready high outside an access phase");
    end

    // Decisions of earlier edges that take effect now
    if (gain_flip_next) begin
      gain_ptr       = !gain_ptr;
      gain_flip_next = 1'b0;
    end
    if (branch_flip_next) begin
      branch_ptr       = !branch_ptr;
      branch_flip_next = 1'b0;
    end
    if (swap_done_next) begin
      set_mask[StSwapDone] = 1'b1;
      swap_done_next       = 1'b0;
    end
    if (gain_closed && x == gain_reload_edge) begin
      gain_copy[!gain_ptr] = gain_copy[gain_ptr];
      gain_closed          = 1'b0;
    end
    if (branch_closed && x == branch_reload_edge) begin
      branch_copy[!branch_ptr] = branch_copy[branch_ptr];
      branch_closed            = 1'b0;
    end
    if (events_set.exists(x)) begin
      set_mask |= events_set[x];
      events_set.delete(x);
    end
    if (events_maybe.exists(x)) begin
      maybe_mask |= events_maybe[x];
      events_maybe.delete(x);
    end

    // Preparation started by a write to a1 or a2
    if (write_prepares) begin
      preparing          = 1'b1;
      prepare_store_edge = x + PrepareEdges;
    end

    // A change of CAL_EN reloads the branch shadow and drops any update
    if (cal_en_changed) begin
      if (!branch_closed) branch_copy[!branch_ptr] = branch_copy[branch_ptr];
      preparing      = 1'b0;
      cal_pending    = 1'b0;
      update_offered = 1'b0;
      store_now      = 1'b0;
      if (cal_en) cal_used = 1'b1;
      else cal_quiet_edge = x + CalSettleEdges;
    end

    // Frame strobe
    swap_gain   = 1'b0;
    swap_branch = 1'b0;
    if (cycle.frame_strobe && armed) begin
      strobe_branch_ready = branch_ready_before && !write_prepares && !cal_en_changed;
      events.strobe_while_preparing = preparing_before || write_prepares;
      if (cal_en ? gain_ready_before : gain_ready_before && strobe_branch_ready) begin
        swap_gain      = 1'b1;
        swap_branch    = !cal_en;
        armed          = 1'b0;
        swap_done_next = 1'b1;
        strobe_swaps++;
        last_strobe_swap_edge = x;
        events.strobe_swap = 1'b1;
      end else begin
        set_mask[StMissed] = 1'b1;
        missed_count++;
        last_missed_edge = x;
        events.missed = 1'b1;
      end
    end

    // Calibration commit when the update's preparation stores
    if (store_now && cal_pending) begin
      swap_branch = 1'b1;
      cal_pending = 1'b0;
      commit_count++;
      last_commit_edge = x;
      events.commit = 1'b1;
      commits.push_back(branch_copy[!branch_ptr]);
    end

    if (swap_gain) begin
      gain_flip_next   = 1'b1;
      gain_closed      = 1'b1;
      gain_reload_edge = x + cfg.latency + 2;
      gain_swaps++;
      events.gain_swap = 1'b1;
    end
    if (swap_branch) begin
      branch_flip_next   = 1'b1;
      branch_closed      = 1'b1;
      branch_reload_edge = x + cfg.latency + 2;
      branch_swaps++;
      events.branch_swap = 1'b1;
    end

    // Accepted calibration update waiting for the branch shadow
    // (ready in the cycle that ends at this edge, kept for a take seen late)
    if (tracking && update_offered && take_ready_now && !cal_en_changed) take_update(x);
    take_ready_before = take_ready_now && !cal_en_changed;
    cal_en_toggled    = cal_en_changed;

    // Input underflow: the flag is registered before the status sees it
    if (enable_before && started && !cycle.s_tvalid) begin
      schedule(x + UnderflowEventEdges, StUnderflow, 1'b1);
      events.underflow_cycle = 1'b1;
    end
    if (!enable_before) started = 1'b0;
    else if (cycle.accepted()) started = 1'b1;

    // Flags of the valid slot that enters now
    if (slot_valid) begin
      if (slot_flags[0] || !slot_flags_known[0]) begin
        schedule(x + SaturatedEventEdges, StSaturated, slot_flags_known[0]);
      end
      if (slot_flags[1] || !slot_flags_known[1]) schedule(x + LimitEventEdges, StUpper, slot_flags_known[1]);
      if (slot_flags[2] || !slot_flags_known[2]) schedule(x + LimitEventEdges, StLower, slot_flags_known[2]);
    end

    // Sticky status: an event wins over a clear at the same edge
    status       &= ~clear_mask;
    status_known |= clear_mask;
    status       |= set_mask;
    status_known |= set_mask;
    status_known &= ~(maybe_mask & ~status);
    if (cfg.cal && cal_active(x)) begin
      if (tracking) status_known &= ~(StatusCalMask & ~(9'(1) << StCalAccept));
      else status_known &= ~StatusCalMask;
    end

    if (cfg.verbose) trace(cycle);

    // Interrupt after this edge
    irq_certain  = ((status & status_known & int_en) != 0) || ((int_en & ~status_known) == 0);
    irq_expected = (status & int_en) != 0;
  endfunction

  function void trace(hds_cycle cycle);
    string text = "";
    if (events.apb_done) begin
      text = $sformatf("%s APB %s %s 0x%08h strobes %4b%s;", text, cycle.pwrite ? "write" : "read",
                       reg_name(cycle.paddr), cycle.pwrite ? cycle.pwdata : cycle.prdata,
                       cycle.pstrb, cycle.pslverr ? " PSLVERR" : "");
    end
    if (events.apb_held) text = {text, " held;"};
    if (cycle.frame_strobe) text = {text, " strobe;"};
    if (events.strobe_swap) text = {text, events.branch_swap ? " swap of both banks;" : " gain swap;"};
    if (events.commit) text = {text, " commit;"};
    if (events.missed) text = {text, " missed;"};
    if (text != "") begin
      $display("[edge %0d] regs:%s bank status 0x%02h status 0x%03h", cycle.edge_index, text,
               bank_status(), status);
    end
  endfunction

  // The branch shadow takes an accepted update at edge h; its values are
  // read back after the commit
  function void take_update(longint unsigned edge_index);
    hds_branch_set set = new('0, '0, '0, '0, 1'b0);
    branch_copy[!branch_ptr] = set;
    preparing          = 1'b1;
    prepare_store_edge = edge_index + PrepareEdges;
    cal_pending        = 1'b1;
    update_offered     = 1'b0;
  endfunction
endclass
