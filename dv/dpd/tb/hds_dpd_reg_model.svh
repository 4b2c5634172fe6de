// ============================================================================
// hds_dpd_reg_model.svh : registers, bank and adaptation cycle, per edge
// ============================================================================

// Record of a presented sample for the alignment line
class hds_dpd_record;
  bit        valid;
  bit        ptr;
  bit [15:0] phase1;
  bit [15:0] phase2;
  bit [15:0] corrected1;
  bit [15:0] corrected2;
endclass

// Tests that follow the estimator see each counted pair and each block
// decision here, while the bit-exact model still holds that block's sums
class hds_dpd_model_observer;
  virtual function void paired(chandle model, hds_dpd_record record, int fb_i, int fb_q, int a1,
                               int a2, int o1, int o2);
  endfunction

  virtual function void decided(chandle model, longint unsigned edge_index, bit measuring,
                                int reason, int quality);
  endfunction

  // After the model's pass, with the settings and the active entries it read
  virtual function void passed(chandle model, longint unsigned edge_index, int step_exp,
                               int limit, int table1[Entries], int table2[Entries],
                               int clamped);
  endfunction
endclass

// Cycles the scoreboard holds ahead of the edge that it models
class hds_dpd_window;
  hds_dpd_cycle cycles[longint unsigned];

  // irq as registered at edge e, seen in the cycle of edge e + 1
  function bit irq_after(longint unsigned edge_index, output bit known);
    known = cycles.exists(edge_index + 1);
    return known ? cycles[edge_index+1].irq : 1'b0;
  endfunction
endclass

// Read whose data is compared a few edges after it completes, so that
// fields whose exact edge the specification leaves open can be masked
class hds_dpd_read_check;
  longint unsigned content_edge;  // contents held before this edge
  bit [11:0]       addr;
  bit [31:0]       seen;
  bit [31:0]       expected;
  bit [31:0]       mask;
  bit              has_alternative;
  bit [31:0]       alternative;
endclass

class hds_dpd_reg_model;
  hds_dpd_config   cfg;
  hds_dpd_coverage cov;
  hds_dpd_window   window;
  chandle          model;
  hds_dpd_model_observer observers[$];

  // --------------------------------------------------------------------------
  // Bank: copy[ptr] is active
  // --------------------------------------------------------------------------
  bit              ptr;
  int              t1[2][Entries];
  int              t2[2][Entries];
  bit [15:0]       a1[2];
  bit [15:0]       a2[2];
  bit [15:0]       o1[2];
  bit [15:0]       o2[2];
  bit              closed;
  longint unsigned reload_edge;
  bit              software_armed;  // CTRL.ARM, kept over restarts and stops
  bit              pass_armed;      // a pass in strobe mode, dropped with the pass

  // Swap decided at s: pointer and SWAPPED at s + 1
  bit              swap_pending;
  longint unsigned swap_ptr_edge;
  bit              swap_publish;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  bit              enable;
  bit              adapt;
  bit              swap_mode;
  bit [3:0]        status;
  bit [3:0]        int_en;
  bit [7:0]        delay;
  bit [4:0]        block_log2;
  bit [2:0]        step_exp;
  bit [2:0]        kappa_exp;
  bit [3:0]        eta_exp;
  bit [14:0]       limit;
  bit [15:0]       qmin;
  bit [15:0]       refuse_count;
  bit [15:0]       update_count;
  bit [15:0]       clamp_count;
  bit [15:0]       last_quality;
  bit [6:0]        last_clamped;
  bit [1:0]        last_reason;

  // --------------------------------------------------------------------------
  // Port predictions for the cycle after the last modelled edge
  // --------------------------------------------------------------------------
  bit              tready;
  bit              irq;
  bit              irq_fuzzy;
  bit              apb_open;     // a transfer is in its access phase in that cycle
  bit              resp_ready;
  bit              resp_error;
  bit [31:0]       resp_rdata;
  bit [31:0]       resp_mask;
  bit              resp_has_alternative;
  bit [31:0]       resp_alternative;
  longint unsigned resp_content_edge;
  bit              held;
  hds_dpd_read_check reads[$];

  // --------------------------------------------------------------------------
  // Adaptation
  // --------------------------------------------------------------------------
  int              state;
  bit              measuring;
  longint unsigned open_edge;     // pairs after this edge
  longint unsigned record_edge;   // records after this edge, after a restart
  int unsigned     pair_count;
  int unsigned     block_pairs;
  longint unsigned last_pair_edge;
  longint unsigned decision_edge;
  int              pass_t1[Entries];
  int              pass_t2[Entries];
  int              pass_clamped;
  longint unsigned pass_deadline;
  bit              busy;
  bit              busy_falling;      // a restart or stop dropped the pass
  longint unsigned busy_fall_edge;
  bit              busy_unseen;       // the dropped pass may have armed before
  bit              pass_unseen;       // strobe mode held before this edge's write
  longint unsigned state_changes[$];
  int unsigned     state_late[$];     // edges by which the field may follow
  int unsigned     late_state_reads;
  hds_dpd_read_check bank_reads[$];   // last BANK_STATUS reads compared
  hds_dpd_record   records[longint unsigned];

  // Statistics for the log and the tests
  longint unsigned pairs_total;
  int unsigned     blocks_decided;
  int unsigned     blocks_refused;
  int unsigned     passes;
  int unsigned     swaps;
  int unsigned     published;
  int unsigned     restarts;
  int unsigned     missed;
  int unsigned     held_writes;
  int unsigned     apb_errors;
  int unsigned     apb_reads;
  int unsigned     apb_writes;
  longint unsigned last_swap_edge;   // decision edge s of the last swap
  longint unsigned last_decision;
  longint unsigned longest_period;   // edges between two published swaps
  longint unsigned last_publish_edge;
  int              last_decided_reason;

  function new(hds_dpd_config cfg, hds_dpd_coverage cov, hds_dpd_window window);
    this.cfg    = cfg;
    this.cov    = cov;
    this.window = window;
    this.model  = hds_dpd_model_new();
    reset();
  endfunction

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  function void reset();
    if (state == StPass) cov.event_seen(CovResetMidPass);
    else if (state == StMeasure || state == StCollect) cov.event_seen(CovResetMidBlock);
    ptr = 1'b0;
    for (int copy = 0; copy < 2; copy++) begin
      for (int b = 0; b < Entries; b++) begin
        t1[copy][b] = 0;
        t2[copy][b] = 0;
      end
      a1[copy] = 16'(AmpReset);
      a2[copy] = 16'(AmpReset);
      o1[copy] = '0;
      o2[copy] = '0;
    end
    closed        = 1'b0;
    reload_edge   = 0;
    software_armed = 1'b0;
    pass_armed    = 1'b0;
    swap_pending  = 1'b0;
    enable        = 1'b0;
    adapt         = 1'b0;
    swap_mode     = 1'b0;
    status        = '0;
    int_en        = '0;
    delay         = '0;
    block_log2    = 5'd12;
    step_exp      = 3'd1;
    kappa_exp     = 3'd2;
    eta_exp       = 4'd6;
    limit         = 15'd8192;
    qmin          = 16'hE666;
    refuse_count  = '0;
    update_count  = '0;
    clamp_count   = '0;
    last_quality  = '0;
    last_clamped  = '0;
    last_reason   = '0;
    tready        = 1'b0;
    irq           = 1'b0;
    irq_fuzzy     = 1'b0;
    apb_open      = 1'b0;
    resp_ready    = 1'b0;
    resp_error    = 1'b0;
    held          = 1'b0;
    state         = StOff;
    measuring     = 1'b0;
    busy          = 1'b0;
    busy_falling  = 1'b0;
    busy_unseen   = 1'b0;
    pair_count    = 0;
    reads.delete();
    bank_reads.delete();
    records.delete();
    hds_dpd_model_restart(model);
  endfunction

  function bit active();
    return enable && adapt;
  endfunction

  function bit armed();
    return software_armed || pass_armed;
  endfunction

  function bit [15:0] scalar(int index, bit copy);
    case (index)
      0: return a1[copy];
      1: return a2[copy];
      2: return o1[copy];
      default: return o2[copy];
    endcase
  endfunction

  // The specification does not give the edge at which STATE shows a new
  // state, so a read may see the old one for a short window; the tests
  // pending state may follow the block's last pair by StateLateEdges.
  local function void set_state(int value, longint unsigned edge_index);
    if (value != state) begin
      state_changes.push_back(edge_index);
      state_late.push_back(value == StDecide ? StateLateEdges : 1);
    end
    while (state_changes.size() > 16) begin
      void'(state_changes.pop_front());
      void'(state_late.pop_front());
    end
    state = value;
  endfunction

  // --------------------------------------------------------------------------
  // Address decoding
  // --------------------------------------------------------------------------
  static function bit is_shadow(bit [11:0] addr);
    return (addr >= RegScalarShadow && addr < RegScalarShadow + 16 && addr[1:0] == 0) ||
           (addr >= RegT1Shadow && addr < RegT1Active && addr[1:0] == 0);
  endfunction

  static function bit is_table_shadow(bit [11:0] addr);
    return addr >= RegT1Shadow && addr < RegT1Active && addr[1:0] == 0;
  endfunction

  static function bit is_mapped(bit [11:0] addr);
    if (addr[1:0] != 0) return 1'b0;
    if (addr <= RegBuild) return 1'b1;
    if (addr >= RegCtrl && addr <= RegLastPass) return 1'b1;
    if (addr >= RegScalarShadow && addr < RegScalarShadow + 16) return 1'b1;
    if (addr >= RegScalarActive && addr < RegScalarActive + 16) return 1'b1;
    return addr >= RegT1Shadow && addr < RegT2Active + 12'h100;
  endfunction

  static function bit is_read_only(bit [11:0] addr);
    if (addr <= RegBuild || addr == RegBankStatus) return 1'b1;
    if (addr >= RegRefuseCount && addr <= RegLastPass) return 1'b1;
    if (addr >= RegScalarActive && addr < RegScalarActive + 16) return 1'b1;
    return addr >= RegT1Active;
  endfunction

  function bit [31:0] bank_status();
    return {25'h0, 3'(state), busy, armed(), closed, ptr};
  endfunction

  // Register contents now, with the bits whose edge is left open
  function bit [31:0] read_value(bit [11:0] addr, output bit [31:0] mask,
                                 output bit has_alternative, output bit [31:0] alternative);
    int index = int'(addr[7:2]);
    bit pass_open = state == StPass;
    mask            = '1;
    has_alternative = 1'b0;
    alternative     = '0;
    case (addr)
      RegId:          return IdValue;
      RegVersion:     return VersionValue;
      RegBuild:       return cfg.build_value();
      RegCtrl:        return {29'h0, swap_mode, adapt, enable};
      RegStatus: begin
        if (pass_open) mask[StLimited] = 1'b0;
        return {28'h0, status};
      end
      RegIntEn:       return {28'h0, int_en};
      RegBankStatus: begin
        if (pass_open && swap_mode) begin
          mask[BankArmed] = 1'b0;
          mask[BankBusy]  = 1'b0;
          mask &= ~BankStateMask;
        end
        if (busy_falling && busy_unseen) mask[BankBusy] = 1'b0;
        return bank_status();
      end
      RegDelay:       return {24'h0, delay};
      RegBlock:       return {4'h0, eta_exp, 5'h0, kappa_exp, 5'h0, step_exp, 3'h0, block_log2};
      RegLimit:       return {17'h0, limit};
      RegQmin:        return {16'h0, qmin};
      RegRefuseCount: return {16'h0, refuse_count};
      RegUpdateCount: return {16'h0, update_count};
      RegClampCount: begin
        if (pass_open) mask = '0;
        return {16'h0, clamp_count};
      end
      RegLastQuality: return {16'h0, last_quality};
      RegLastPass: begin
        if (pass_open) mask[6:0] = '0;
        return {22'h0, last_reason, 1'b0, last_clamped};
      end
      default: ;
    endcase
    if (addr >= RegScalarShadow && addr < RegScalarShadow + 16) begin
      return {16'h0, scalar(int'(addr[3:2]), !ptr)};
    end
    if (addr >= RegScalarActive && addr < RegScalarActive + 16) begin
      return {16'h0, scalar(int'(addr[3:2]), ptr)};
    end
    if (addr >= RegT1Shadow && addr < RegT2Active + 12'h100) begin
      bit copy = addr < RegT1Active ? !ptr : ptr;
      bit second = !addr[8];
      int value = second ? t2[copy][index] : t1[copy][index];
      if (pass_open && addr < RegT1Active) begin
        has_alternative = 1'b1;
        alternative = 32'(second ? pass_t2[index] : pass_t1[index]);
      end
      return 32'(value);
    end
    return '0;
  endfunction

  // Outcome of an access phase: pslverr, with the kind for coverage
  function bit access_error(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb);
    bit [31:0] merged;
    bit [31:0] mask;
    bit        has_alternative;
    bit [31:0] alternative;
    bit [31:0] lanes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    if (!is_mapped(addr)) begin
      cov.event_seen(CovErrUnmapped);
      return 1'b1;
    end
    if (!write) return 1'b0;
    if (is_read_only(addr)) begin
      cov.event_seen(CovErrReadOnly);
      return 1'b1;
    end
    if (addr == RegBlock) begin
      merged = (read_value(addr, mask, has_alternative, alternative) & ~lanes) | (wdata & lanes);
      if (merged[4:0] < 12 || merged[4:0] > 16) begin
        cov.event_seen(CovErrRange);
        return 1'b1;
      end
    end
    if (is_table_shadow(addr) && active()) begin
      cov.event_seen(CovErrTableActive);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // A write that completes at edge n, without error
  // --------------------------------------------------------------------------
  function void apply_write(bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
                            longint unsigned edge_index);
    bit [31:0] lanes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    bit [31:0] old;
    bit [31:0] merged;
    bit [31:0] mask;
    bit        has_alternative;
    bit [31:0] alternative;
    bit        was_active = active();
    old    = read_value(addr, mask, has_alternative, alternative);
    merged = (old & ~lanes) | (wdata & lanes);
    case (addr)
      RegCtrl: begin
        if (strb[0]) begin
          enable    = wdata[0];
          adapt     = cfg.adapt ? wdata[1] : 1'b0;
          swap_mode = wdata[2];
          if (wdata[4]) software_armed = 1'b1;
          else if (wdata[5]) begin
            if (state == StWait) begin
              // The waiting update is dropped and the next block starts now
              cov.event_seen(CovDisarmWaiting);
              close(edge_index);
              open_block(edge_index, 1'b0, 1'b0, edge_index);
            end
            software_armed = 1'b0;
            pass_armed     = 1'b0;
          end
        end
        if (!was_active && active()) begin
          cov.event_seen(CovRestartEnable);
          restart(edge_index);
        end else if (was_active && !active()) begin
          cov.event_seen(CovStop);
          stop(edge_index);
        end
      end
      RegStatus: if (strb[0]) status &= ~wdata[3:0];
      RegIntEn:  if (strb[0]) int_en = wdata[3:0];
      RegDelay: begin
        if (strb[0] && wdata[7:0] != delay) begin
          delay = wdata[7:0];
          if (active()) begin
            cov.event_seen(CovRestartDelay);
            restart(edge_index);
          end
        end
      end
      RegBlock: begin
        block_log2 = merged[4:0];
        step_exp   = merged[10:8];
        kappa_exp  = merged[18:16];
        eta_exp    = merged[27:24];
      end
      RegLimit: limit = merged[14:0];
      RegQmin:  qmin = merged[15:0];
      default: begin
        if (addr >= RegScalarShadow && addr < RegScalarShadow + 16) begin
          case (addr[3:2])
            2'd0: a1[!ptr] = merged[15:0];
            2'd1: a2[!ptr] = merged[15:0];
            2'd2: o1[!ptr] = merged[15:0];
            default: o2[!ptr] = merged[15:0];
          endcase
        end else if (is_table_shadow(addr)) begin
          if (addr < RegT2Shadow) t1[!ptr][addr[7:2]] = entry_value(merged);
          else t2[!ptr][addr[7:2]] = entry_value(merged);
        end
      end
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Closure, restarts and blocks
  // --------------------------------------------------------------------------
  function void close(longint unsigned edge_index);
    closed = 1'b1;
    if (reload_edge < edge_index + ClosureEdges) reload_edge = edge_index + ClosureEdges;
  endfunction

  function void open_block(longint unsigned edge_index, bit measure, bit after_restart,
                           longint unsigned first_record);
    measuring   = measure;
    open_edge   = edge_index;
    record_edge = after_restart ? first_record : 0;
    pair_count  = 0;
    block_pairs = 1 << block_log2;
    if (!after_restart) hds_dpd_model_block(model);
    set_state(measure ? StMeasure : StCollect, edge_index);
  endfunction

  // A restart or stop drops the pass's arm, and software's arm stays
  local function void drop_pass_arm();
    if (pass_armed && software_armed) cov.event_seen(CovArmKept);
    pass_armed = 1'b0;
  endfunction

  // BUSY of a dropped pass falls at the edge after the restart or stop. The
  // model cannot see the end of a pass in strobe mode, so BUSY is open then,
  // because that pass may have armed and cleared it already.
  local function void drop_busy(longint unsigned edge_index);
    if (!busy) return;
    busy_falling   = 1'b1;
    busy_fall_edge = edge_index + 1;
    busy_unseen    = pass_unseen;
  endfunction

  function void restart(longint unsigned edge_index);
    hds_log::info($sformatf("model: restart at edge %0d", edge_index));
    restarts++;
    drop_pass_arm();
    drop_busy(edge_index);
    hds_dpd_model_restart(model);
    close(edge_index);
    open_block(edge_index, 1'b1, 1'b1, edge_index);
  endfunction

  function void stop(longint unsigned edge_index);
    drop_pass_arm();
    drop_busy(edge_index);
    close(edge_index);
    set_state(StOff, edge_index);
  endfunction

  function void swap(longint unsigned edge_index, bit publish);
    hds_log::info($sformatf("model: swap decided at edge %0d%s", edge_index,
                            publish ? ", publishing an update" : ""));
    swaps++;
    swap_pending   = 1'b1;
    swap_ptr_edge  = edge_index + 1;
    swap_publish   = publish;
    software_armed = 1'b0;
    pass_armed     = 1'b0;
    last_swap_edge = edge_index;
    close(edge_index);
  endfunction

  // End of the pass: every entry is in the shadow
  function void pass_end(longint unsigned edge_index);
    hds_log::info($sformatf("model: pass ends at edge %0d, %0d bins clamped", edge_index,
                            pass_clamped));
    for (int b = 0; b < Entries; b++) begin
      t1[!ptr][b] = pass_t1[b];
      t2[!ptr][b] = pass_t2[b];
    end
    last_clamped = 7'(pass_clamped);
    if (pass_clamped != 0) begin
      status[StLimited] = 1'b1;
      clamp_count++;
      cov.event_seen(CovPassClamped);
    end
    busy = 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // One edge. The scoreboard has stored the record presented at this edge.
  // --------------------------------------------------------------------------
  function void step(hds_dpd_cycle cycle);
    longint unsigned n = cycle.edge_index;
    bit              was_active = active();
    bit              pre_closed = closed;
    bit              pre_busy = busy;
    bit              completing;
    bit              continuing;
    bit              pass_swap;
    bit              pass_arm;
    bit              strobe_swap;
    bit              irq_known;
    bit [31:0]       mask;
    bit              has_alternative;
    bit [31:0]       alternative;
    bit [31:0]       rdata;

    // APB: the response of a transfer that goes on into the next cycle takes
    // the contents held before this edge
    completing = apb_open && cycle.psel && cycle.penable && resp_ready;
    continuing = cycle.psel && !completing;
    if (continuing) begin
      rdata = read_value(cycle.paddr, mask, has_alternative, alternative);
      if (!(apb_open && held)) begin
        resp_rdata           = rdata;
        resp_mask            = mask;
        resp_has_alternative = has_alternative;
        resp_alternative     = alternative;
        resp_content_edge    = n;
      end
      resp_error = access_error(cycle.pwrite, cycle.paddr, cycle.pwdata, cycle.pstrb);
    end

    // BUSY of a pass dropped at edge r is high in the cycle that ends at r + 1,
    // so pre_busy keeps it for a strobe at r + 1, which finds the shadow
    // closed by the restart or stop as well
    if (busy_falling && n >= busy_fall_edge) begin
      busy         = 1'b0;
      busy_falling = 1'b0;
    end

    // Pairing at this edge, with the settings held before it
    if (was_active && (state == StMeasure || state == StCollect)) pair(cycle);

    // Block tests and the pass
    if (state == StDecide && n == decision_edge) decide(n);
    pass_swap = 1'b0;
    pass_arm  = 1'b0;
    if (state == StPass) begin
      bit rises = window.irq_after(n + 1, irq_known) && !irq;
      if (!swap_mode && rises) begin
        pass_end(n);
        pass_swap = 1'b1;
      end else if (swap_mode && cycle.frame_strobe && rises) begin
        // The strobe swapped, so the pass had armed before this edge
        pass_end(n);
        pass_armed = 1'b1;
        set_state(StWait, n);
        pre_busy = 1'b0;
      end else if (n >= pass_deadline) begin
        if (!swap_mode) begin
          hds_log::error($sformatf("the pass decided at edge %0d did not swap within %0d edges",
                                   decision_edge, PassMaxEdges));
          pass_end(n);
          pass_swap = 1'b1;
        end else begin
          pass_end(n);
          pass_arm = 1'b1;
        end
      end
    end

    // APB write that completes here comes first for the strobe
    pass_unseen = swap_mode;
    if (completing) begin
      if (cycle.pwrite) apb_writes++;
      else apb_reads++;
      if (resp_error) apb_errors++;
      if (cycle.pwrite && !resp_error) apply_write(cycle.paddr, cycle.pwdata, cycle.pstrb, n);
    end

    // Swaps decided here
    strobe_swap = 1'b0;
    if (pass_swap) begin
      // No pair counts until the pointer edge opens the next block
      cov.event_seen(CovSwapPass);
      swap(n, 1'b1);
      open_edge = '1;
      set_state(StCollect, n);
    end else if (cycle.frame_strobe && armed()) begin
      if (!pre_closed && !pre_busy && !swap_pending) begin
        cov.event_seen(state == StWait ? CovSwapStrobeUpdate : CovSwapStrobe);
        strobe_swap = 1'b1;
        swap(n, state == StWait);
      end else begin
        cov.event_seen(pre_busy ? CovMissedBusy : CovMissedClosed);
        status[StMissed] = 1'b1;
        missed++;
      end
    end

    // The pass's arm comes after this edge's DISARM and strobe, and a
    // restart or stop at this edge drops it with the pass
    if (pass_arm && state == StPass) begin
      pass_armed = 1'b1;
      set_state(StWait, n);
    end

    // Pointer change of a swap decided at the edge before
    if (swap_pending && n == swap_ptr_edge) pointer_edge(n);

    // Reload of the shadow
    if (closed && n >= reload_edge) begin
      for (int b = 0; b < Entries; b++) begin
        t1[!ptr][b] = t1[ptr][b];
        t2[!ptr][b] = t2[ptr][b];
      end
      a1[!ptr] = a1[ptr];
      a2[!ptr] = a2[ptr];
      o1[!ptr] = o1[ptr];
      o2[!ptr] = o2[ptr];
      closed   = 1'b0;
    end

    // APB response of the next cycle
    if (continuing) begin
      apb_open   = 1'b1;
      resp_ready = !(cycle.pwrite && is_shadow(cycle.paddr) && closed);
      if (!resp_ready && !held) begin
        held_writes++;
        cov.event_seen(CovHeldWrite);
      end
      held = !resp_ready;
    end else begin
      apb_open   = 1'b0;
      resp_ready = 1'b1;
      held       = 1'b0;
    end

    tready    = cfg.adapt;
    irq       = |(status & int_en);
    irq_fuzzy = state == StPass && swap_mode && int_en[StLimited];
    if (records.exists(n - 300)) records.delete(n - 300);
  endfunction

  // --------------------------------------------------------------------------
  // Pointer edge s + 1: SWAPPED, UPDATE_COUNT and the restart rules
  // --------------------------------------------------------------------------
  function void pointer_edge(longint unsigned n);
    bit scalars_change;
    swap_pending = 1'b0;
    scalars_change = a1[0] != a1[1] || a2[0] != a2[1] || o1[0] != o1[1] || o2[0] != o2[1];
    ptr = !ptr;
    status[StSwapped] = 1'b1;
    if (swap_publish) begin
      update_count++;
      published++;
      if (last_publish_edge != 0 && n - last_publish_edge > longest_period) begin
        longest_period = n - last_publish_edge;
      end
      last_publish_edge = n;
    end
    if (!active()) return;
    if (!swap_publish) begin
      cov.event_seen(CovRestartSwap);
      restart(n);
    end else if (scalars_change) begin
      cov.event_seen(CovRestartScalars);
      restart(n);
    end else begin
      open_block(n, 1'b0, 1'b0, n);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Pairing rule of the alignment line
  // --------------------------------------------------------------------------
  function void pair(hds_dpd_cycle cycle);
    longint unsigned n = cycle.edge_index;
    longint          m = longint'(n) - longint'(delay);
    longint unsigned record_index;
    hds_dpd_record   record;
    if (!cycle.beat()) return;
    if (n <= open_edge) return;
    if (m <= longint'(record_edge)) return;
    if (m < 0) return;
    record_index = m;
    if (!records.exists(record_index)) return;
    record = records[record_index];
    if (!record.valid || record.ptr != ptr) return;
    if (pair_count >= block_pairs) return;
    hds_dpd_model_pair(model, int'(record.phase1), int'(record.phase2), int'(record.corrected1),
                       int'(record.corrected2), rail(cycle.fb_tdata[15:0]),
                       rail(cycle.fb_tdata[31:16]), int'(a1[ptr]), int'(a2[ptr]), int'(o1[ptr]),
                       int'(o2[ptr]));
    foreach (observers[index]) begin
      observers[index].paired(model, record, rail(cycle.fb_tdata[15:0]),
                              rail(cycle.fb_tdata[31:16]), int'(a1[ptr]), int'(a2[ptr]),
                              int'(o1[ptr]), int'(o2[ptr]));
    end
    cov.pair(int'(delay), int'(block_log2), state);
    pair_count++;
    pairs_total++;
    if (pair_count == block_pairs) begin
      last_pair_edge = n;
      decision_edge  = n + DecisionEdges;
      set_state(StDecide, n);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Decision edge: block tests, then the pass or the next block
  // --------------------------------------------------------------------------
  function void decide(longint unsigned n);
    int quality;
    int reason;
    int active_t1[Entries];
    int active_t2[Entries];
    reason = hds_dpd_model_decide(model, int'(qmin), quality);
    hds_log::info($sformatf({"model: %s block of %0d pairs, last pair at edge %0d, decided ",
                             "at edge %0d: reason %0d, quality %0d"},
                            measuring ? "measuring" : "update", pair_count, last_pair_edge, n,
                            reason, quality));
    foreach (observers[index]) observers[index].decided(model, n, measuring, reason, quality);
    blocks_decided++;
    last_decision       = n;
    last_decided_reason = reason;
    last_quality        = 16'(quality);
    last_reason         = 2'(reason);
    if (reason != ReasonNone) begin
      status[StRefused] = 1'b1;
      refuse_count++;
      blocks_refused++;
      cov.event_seen(reason == ReasonEnergy ? CovRefuseEnergy : CovRefuseQuality);
      open_block(n, measuring, 1'b0, n);
      return;
    end
    if (measuring) begin
      cov.event_seen(CovAcceptMeasure);
      open_block(n, 1'b0, 1'b0, n);
      return;
    end
    cov.event_seen(CovAcceptUpdate);
    for (int b = 0; b < Entries; b++) begin
      active_t1[b] = t1[ptr][b];
      active_t2[b] = t2[ptr][b];
    end
    pass_clamped = hds_dpd_model_pass(model, int'(step_exp), int'(kappa_exp), int'(eta_exp),
                                      int'(limit), int'(a1[ptr]), int'(a2[ptr]), active_t1,
                                      active_t2, pass_t1, pass_t2);
    foreach (observers[index]) begin
      observers[index].passed(model, n, int'(step_exp), int'(limit), active_t1, active_t2,
                              pass_clamped);
    end
    passes++;
    pass_deadline = last_pair_edge + PassMaxEdges;
    busy          = 1'b1;
    set_state(StPass, n);
    if (!swap_mode && !(int_en[StSwapped] && !irq && !int_en[StLimited])) begin
      hds_log::error({"bench: the end of the pass cannot be seen, because irq is not ",
                      "SWAPPED alone (INT_EN 0x4 and STATUS clear)"});
    end
  endfunction

  // --------------------------------------------------------------------------
  // Reads compared some edges late, with the open fields masked
  // --------------------------------------------------------------------------
  function void queue_read(bit [11:0] addr, bit [31:0] seen);
    hds_dpd_read_check check = new();
    check.content_edge    = resp_content_edge;
    check.addr            = addr;
    check.seen            = seen;
    check.expected        = resp_rdata;
    check.mask            = resp_mask;
    check.has_alternative = resp_has_alternative;
    check.alternative     = resp_alternative;
    reads.push_back(check);
  endfunction

  function void check_reads(longint unsigned n);
    while (reads.size() > 0 && reads[0].content_edge + 3 <= n) begin
      hds_dpd_read_check check = reads.pop_front();
      bit [31:0] mask = check.mask;
      if (check.addr == RegBankStatus) begin
        bank_reads.push_back(check);
        if (bank_reads.size() > 8) void'(bank_reads.pop_front());
      end
      if (check.addr == RegBankStatus &&
          (check.seen & BankStateMask) != (check.expected & BankStateMask)) begin
        foreach (state_changes[index]) begin
          if (state_changes[index] + state_late[index] + 1 >= check.content_edge &&
              state_changes[index] <= check.content_edge + 1) begin
            mask &= ~BankStateMask;
            late_state_reads++;
          end
        end
      end
      if (check.has_alternative && check.seen == check.alternative) begin
        hds_log::passed();
      end else begin
        hds_log::check((check.seen & mask) == (check.expected & mask),
                       $sformatf({"APB read 0x%03h of the contents at edge %0d: 0x%08h, ",
                                  "expected 0x%08h under mask 0x%08h"},
                                 check.addr, check.content_edge, check.seen, check.expected,
                                 mask));
      end
    end
  endfunction
endclass
