// ============================================================================
// hds_dpd_regs_checker.sv : assertions bound to hds_dpd_regs
// ============================================================================

module hds_dpd_regs_checker
  import hds_dpd_pkg::*;
#(
    parameter bit          Cartesian    = 1'b1,
    parameter bit          Adapt        = 1'b1,
    parameter int unsigned Latency      = path_latency(Cartesian),
    parameter int unsigned TableEntries = Entries
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       psel,
    input logic                                       penable,
    input logic                                       pwrite,
    input logic                 [   ApbAddrWidth-1:0] paddr,
    input logic                 [   ApbDataWidth-1:0] pwdata,
    input logic                 [                3:0] pstrb,
    input logic                                       pready,
    input logic                 [   ApbDataWidth-1:0] prdata,
    input logic                                       pslverr,
    input logic                                       frame_strobe,
    input logic                                       irq,
    input hds_dpd_table_t       [                1:0] regs_apply_table1,
    input hds_dpd_table_t       [                1:0] regs_apply_table2,
    input logic                                       regs_top_enable,
    input hds_dpd_regs_ctrl_t                         regs_adapt_ctrl,
    input hds_dpd_settings_t                          regs_adapt_settings,
    input hds_dpd_scalars_t                           regs_adapt_scalars,
    // The entry data of a pass write is checked only where it lands
    /* verilator lint_off UNUSEDSIGNAL */
    input hds_dpd_update_regs_t                       update_regs_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                       adapt_q,
    input logic                                       armed,
    input logic                                       swapped,
    input logic                                       closed,
    input logic                                       close,
    input logic                                       reload,
    input hds_dpd_scalars_t     [                1:0] scalars,
    input logic                 [                3:0] status_q,
    input logic                 [                3:0] int_enable_q,
    input logic                 [   CounterWidth-1:0] refuse_count_q,
    input logic                 [   CounterWidth-1:0] update_count_q,
    input logic                 [   CounterWidth-1:0] clamp_count_q,
    input logic                 [   QualityWidth-1:0] last_quality_q,
    input logic                 [ClampCountWidth-1:0] last_clamped_q,
    input hds_dpd_reason_e                            last_reason_q
);

  // --------------------------------------------------------------------------
  // Datasheet map
  // --------------------------------------------------------------------------
  localparam logic [ApbAddrWidth-1:0] AddrId = 12'h000;
  localparam logic [ApbAddrWidth-1:0] AddrVersion = 12'h004;
  localparam logic [ApbAddrWidth-1:0] AddrBuild = 12'h008;
  localparam logic [ApbAddrWidth-1:0] AddrCtrl = 12'h010;
  localparam logic [ApbAddrWidth-1:0] AddrStatus = 12'h014;
  localparam logic [ApbAddrWidth-1:0] AddrIntEn = 12'h018;
  localparam logic [ApbAddrWidth-1:0] AddrBankStatus = 12'h01C;
  localparam logic [ApbAddrWidth-1:0] AddrDelay = 12'h020;
  localparam logic [ApbAddrWidth-1:0] AddrBlock = 12'h024;
  localparam logic [ApbAddrWidth-1:0] AddrLimit = 12'h028;
  localparam logic [ApbAddrWidth-1:0] AddrQmin = 12'h02C;
  localparam logic [ApbAddrWidth-1:0] AddrRefuseCount = 12'h030;
  localparam logic [ApbAddrWidth-1:0] AddrUpdateCount = 12'h034;
  localparam logic [ApbAddrWidth-1:0] AddrClampCount = 12'h038;
  localparam logic [ApbAddrWidth-1:0] AddrLastQuality = 12'h03C;
  localparam logic [ApbAddrWidth-1:0] AddrLastPass = 12'h040;
  localparam logic [ApbAddrWidth-1:0] AddrScalarShadow = 12'h080;
  localparam logic [ApbAddrWidth-1:0] AddrScalarActive = 12'h0C0;
  localparam logic [ApbAddrWidth-1:0] AddrTable1Shadow = 12'h100;
  localparam logic [ApbAddrWidth-1:0] AddrTable2Shadow = 12'h200;
  localparam logic [ApbAddrWidth-1:0] AddrTable1Active = 12'h300;
  localparam logic [ApbAddrWidth-1:0] AddrTable2Active = 12'h400;

  localparam logic [ApbDataWidth-1:0] IdValue = 32'h4844_4450;
  localparam logic [ApbDataWidth-1:0] VersionValue = 32'h0001_0000;
  localparam logic [ApbDataWidth-1:0] BuildValue = {16'(Latency), 14'd0, Adapt, Cartesian};

  localparam int unsigned MissedFlag = 3;

  // --------------------------------------------------------------------------
  // Decode of the bus address
  // --------------------------------------------------------------------------
  logic                              aligned;
  logic           [             5:0] word;
  logic                              scalar_shadow_hit;
  logic                              scalar_active_hit;
  logic                              table1_shadow_hit;
  logic                              table2_shadow_hit;
  logic                              table1_active_hit;
  logic                              table2_active_hit;
  logic                              table_shadow_hit;
  logic                              shadow_target;
  logic                              read_only;
  logic                              mapped;
  logic                              block_bad;
  logic                              ptr;
  logic                              active;
  logic                              busy;
  hds_dpd_state_e                    state;
  logic           [ApbDataWidth-1:0] expected_read;

  assign aligned = (paddr[1:0] == 2'b00);
  assign word = paddr[7:2];
  assign ptr = regs_adapt_ctrl.ptr;
  assign active = regs_adapt_ctrl.active;
  assign busy = Adapt && update_regs_req.busy;
  assign state = Adapt ? update_regs_req.state : StateOff;

  assign scalar_shadow_hit = aligned && (paddr[11:4] == AddrScalarShadow[11:4]);
  assign scalar_active_hit = aligned && (paddr[11:4] == AddrScalarActive[11:4]);
  assign table1_shadow_hit = aligned && (paddr[11:8] == AddrTable1Shadow[11:8]);
  assign table2_shadow_hit = aligned && (paddr[11:8] == AddrTable2Shadow[11:8]);
  assign table1_active_hit = aligned && (paddr[11:8] == AddrTable1Active[11:8]);
  assign table2_active_hit = aligned && (paddr[11:8] == AddrTable2Active[11:8]);
  assign table_shadow_hit = table1_shadow_hit || table2_shadow_hit;
  assign shadow_target = table_shadow_hit || scalar_shadow_hit;

  assign read_only = (paddr inside {AddrId, AddrVersion, AddrBuild, AddrBankStatus,
                                    AddrRefuseCount, AddrUpdateCount, AddrClampCount,
                                    AddrLastQuality, AddrLastPass}) ||
                     scalar_active_hit || table1_active_hit || table2_active_hit;
  assign mapped = read_only || shadow_target ||
      (paddr inside {AddrCtrl, AddrStatus, AddrIntEn, AddrDelay, AddrBlock, AddrLimit, AddrQmin});
  assign block_bad = (paddr == AddrBlock) && pstrb[0] &&
      ((pwdata[4:0] < 5'(BlockLog2Min)) || (pwdata[4:0] > 5'(BlockLog2Max)));

  function automatic logic [ApbDataWidth-1:0] entry_word(hds_dpd_entry_t entry);
    return {{8{entry[EntryWidth-1]}}, entry};
  endfunction

  function automatic logic [AmpWidth-1:0] scalar_field(hds_dpd_scalars_t value, logic [1:0] index);
    case (index)
      2'd0:    return value.a1;
      2'd1:    return value.a2;
      2'd2:    return value.o1;
      default: return value.o2;
    endcase
  endfunction

  always_comb begin
    expected_read = '0;
    case (paddr)
      AddrId:          expected_read = IdValue;
      AddrVersion:     expected_read = VersionValue;
      AddrBuild:       expected_read = BuildValue;
      AddrCtrl: begin
        expected_read = 32'({regs_adapt_settings.swap_on_strobe, adapt_q, regs_top_enable});
      end
      AddrStatus:      expected_read = 32'(status_q);
      AddrIntEn:       expected_read = 32'(int_enable_q);
      AddrBankStatus:  expected_read = 32'({state, busy, armed, closed, ptr});
      AddrDelay:       expected_read = 32'(regs_adapt_settings.delay);
      AddrBlock: begin
        expected_read = {
          4'd0,
          regs_adapt_settings.eta_exp,
          5'd0,
          regs_adapt_settings.kappa_exp,
          5'd0,
          regs_adapt_settings.step_exp,
          3'd0,
          regs_adapt_settings.block_log2
        };
      end
      AddrLimit:       expected_read = 32'(regs_adapt_settings.limit);
      AddrQmin:        expected_read = 32'(regs_adapt_settings.qmin);
      AddrRefuseCount: expected_read = 32'(refuse_count_q);
      AddrUpdateCount: expected_read = 32'(update_count_q);
      AddrClampCount:  expected_read = 32'(clamp_count_q);
      AddrLastQuality: expected_read = 32'(last_quality_q);
      AddrLastPass:    expected_read = 32'({last_reason_q, 1'b0, last_clamped_q});
      default: begin
        if (scalar_shadow_hit) begin
          expected_read = 32'(scalar_field(scalars[!ptr], word[1:0]));
        end
        if (scalar_active_hit) begin
          expected_read = 32'(scalar_field(scalars[ptr], word[1:0]));
        end
        if (table1_shadow_hit) begin
          expected_read = entry_word(regs_apply_table1[!ptr][word]);
        end
        if (table2_shadow_hit) begin
          expected_read = entry_word(regs_apply_table2[!ptr][word]);
        end
        if (table1_active_hit) begin
          expected_read = entry_word(regs_apply_table1[ptr][word]);
        end
        if (table2_active_hit) begin
          expected_read = entry_word(regs_apply_table2[ptr][word]);
        end
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // Transfers and their effects
  // --------------------------------------------------------------------------
  logic       setup;
  logic       access;
  logic       done;
  logic       write_lands;
  logic       ctrl_write;
  logic       arm;
  logic       disarm;
  logic       armed_seen;
  logic       software_seen_q;
  logic       software_armed;
  logic       shadow_write;
  logic [2:0] status_clear;
  logic [2:0] status_set_events;

  assign setup = psel && !penable;
  assign access = psel && penable;
  assign done = access && pready;
  assign write_lands = done && pwrite && !pslverr;
  assign ctrl_write = write_lands && (paddr == AddrCtrl) && pstrb[0];
  assign arm = ctrl_write && pwdata[4];
  assign disarm = ctrl_write && pwdata[5];
  assign armed_seen = arm || (armed && !disarm);
  assign shadow_write = access && pwrite && shadow_target;

  assign status_clear = (write_lands && (paddr == AddrStatus) && pstrb[0]) ? pwdata[2:0] : '0;

  // Software arm from the CTRL writes. The swap of an edge shows as swapped
  // only in the next cycle, so the arm is held as the edge saw it and the
  // swap is applied after the flop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      software_seen_q <= 1'b0;
    end else begin
      software_seen_q <= arm || (software_armed && !disarm);
    end
  end

  assign software_armed = software_seen_q && !swapped;

  // Flags whose event is an input of this edge
  always_comb begin
    status_set_events    = '0;
    status_set_events[0] = Adapt && update_regs_req.decided && update_regs_req.refused;
    status_set_events[1] = Adapt && update_regs_req.pass_done && (update_regs_req.clamped != '0);
  end

  // --------------------------------------------------------------------------
  // APB protocol, master side
  // --------------------------------------------------------------------------
  a_apb_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> access)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_apb_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) setup || (access && !pready) |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_apb_wait_kept :
  assert property (@(posedge clk) disable iff (!rst_n) access && !pready |=> access)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // --------------------------------------------------------------------------
  // APB protocol, slave side
  // --------------------------------------------------------------------------
  // A bench may hold rst_n low from time zero without a falling edge, so the
  // outputs are checked from the second edge of a reset on
  a_apb_ready_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !pready && !pslverr && !irq)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_apb_ready_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> access)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_apb_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // Only a shadow write waits, exactly while the shadow is closed
  a_apb_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && access && !(pwrite && shadow_target) |-> pready)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_apb_shadow_wait :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && shadow_write |-> pready == !closed)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_apb_error_decode :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> pslverr == (!mapped || (pwrite && (
      read_only || block_bad || (table_shadow_hit && active)))))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // A read returns the contents of its setup phase
  a_apb_read_data :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && done && !pwrite && !pslverr |-> prdata == $past(
      expected_read
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // A held write completes in the first cycle with the shadow open
  a_held_write_completes :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_write && !pready ##1 !closed |-> pready)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // --------------------------------------------------------------------------
  // Copies
  // --------------------------------------------------------------------------
  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    // The active copy is never written
    a_active_table1_kept :
    assert property (@(posedge clk) disable iff (!rst_n) (int'(ptr) == copy) |=> $stable(
        regs_apply_table1[copy]
    ))
    else begin
      hds_sva_pkg::failed();
      $error;
    end

    a_active_table2_kept :
    assert property (@(posedge clk) disable iff (!rst_n) (int'(ptr) == copy) |=> $stable(
        regs_apply_table2[copy]
    ))
    else begin
      hds_sva_pkg::failed();
      $error;
    end

    a_active_scalars_kept :
    assert property (@(posedge clk) disable iff (!rst_n) (int'(ptr) == copy) |=> $stable(
        scalars[copy]
    ))
    else begin
      hds_sva_pkg::failed();
      $error;
    end

    // While closed, the shadow changes only by the reload
    a_closed_kept :
    assert property (@(posedge clk) disable iff (!rst_n) closed && !reload |=> $stable(
        regs_apply_table1[copy]
    ) && $stable(
        regs_apply_table2[copy]
    ) && $stable(
        scalars[copy]
    ))
    else begin
      hds_sva_pkg::failed();
      $error;
    end

    // The pass owns the shadow tables while adaptation is active: outside a
    // reload only a pass write changes them
    a_pass_owns_tables :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && $past(
        active && !reload
    ) && ($changed(
        regs_apply_table1[copy]
    ) || $changed(
        regs_apply_table2[copy]
    )) |-> $past(
        update_regs_req.write
    ))
    else begin
      hds_sva_pkg::failed();
      $error;
    end
  end

  // No APB table write lands while adaptation is active
  a_apb_table_write_refused :
  assert property (@(posedge clk) disable iff (!rst_n) write_lands && table_shadow_hit |-> !active)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // A pass write to an open shadow lands at its edge
  if (Adapt) begin : g_pass
    a_pass_write_lands :
    assert property (@(posedge clk) disable iff (!rst_n)
        update_regs_req.write && active && !closed && (32'(update_regs_req.bin) < TableEntries)
        |=> regs_apply_table1[!ptr][$past(
        update_regs_req.bin
    )] == $past(
        update_regs_req.table1
    ) && regs_apply_table2[!ptr][$past(
        update_regs_req.bin
    )] == $past(
        update_regs_req.table2
    ))
    else begin
      hds_sva_pkg::failed();
      $error;
    end
  end

  a_active_scalars_out :
  assert property (@(posedge clk) disable iff (!rst_n) regs_adapt_scalars == scalars[ptr])
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // --------------------------------------------------------------------------
  // Swaps, closure and reload
  // --------------------------------------------------------------------------
  // Every swap, restart, stop and discard closes the shadow at its edge
  a_swap_closes :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n, 2
  ) && $changed(
      ptr
  ) |-> $past(
      close, 2
  ) && closed)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_restart_closes :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_adapt_ctrl.restart || regs_adapt_ctrl.discarded |-> $past(
      close
  ) && closed)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_stop_closes :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $fell(
      active
  ) |-> $past(
      close
  ) && closed)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_pointer_cause :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n, 2
  ) && $changed(
      ptr
  ) |-> $past(
      !closed, 2
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // The reload follows ClosureEdges after the last closing event
  a_reload_after_closure :
  assert property (@(posedge clk) disable iff (!rst_n)
      close ##1 !close [* ClosureEdges - 1] |=> reload)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_reload_closed :
  assert property (@(posedge clk) disable iff (!rst_n) reload |-> closed)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_closure_length :
  assert property (@(posedge clk) disable iff (!rst_n) close |=> closed [* ClosureEdges])
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_opens_at_reload :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(closed) |-> $past(reload))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_reload_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      reload |=> regs_apply_table1[!ptr] == regs_apply_table1[ptr] &&
      regs_apply_table2[!ptr] == regs_apply_table2[ptr] && scalars[!ptr] == scalars[ptr])
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // --------------------------------------------------------------------------
  // Frame strobe
  // --------------------------------------------------------------------------
  a_strobe_swaps :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_strobe && armed_seen && !closed && !busy |=> !armed ##1 $changed(
      ptr
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_missed_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_strobe && armed_seen && closed |=> status_q[MissedFlag] && armed ##1 !$changed(
      ptr
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_missed_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_strobe && armed_seen && !closed && busy && !update_regs_req.swap |=> status_q[
      MissedFlag] && armed)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_missed_cause :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $rose(
      status_q[MissedFlag]
  ) |-> $past(
      frame_strobe && armed_seen && (closed || busy)
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // A restart, stop or discard drops only the update of the pass
  a_halt_keeps_software_arm :
  assert property (@(posedge clk) disable iff (!rst_n)
      (regs_adapt_ctrl.restart || regs_adapt_ctrl.discarded || ($past(
      rst_n
  ) && $fell(
      active
  ))) && software_armed |-> armed)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_disarm_at_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_strobe && disarm && !arm && !(Adapt && update_regs_req.swap) |=> !status_q[
      MissedFlag] || $past(
      status_q[MissedFlag]
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // --------------------------------------------------------------------------
  // Status, interrupt and counters
  // --------------------------------------------------------------------------
  a_status_rule :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> status_q[2:0] == (($past(
      status_q[2:0]
  ) & ~$past(
      status_clear[2:0]
  )) | $past(
      status_set_events[2:0]
  ) | {$changed(
      ptr
  ), 2'b00}))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_int_enable_rule :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> int_enable_q == ($past(
      write_lands && (paddr == AddrIntEn) && pstrb[0]
  ) ? $past(
      pwdata[3:0]
  ) : $past(
      int_enable_q
  )))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_irq_rule :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(status_q & int_enable_q))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_refuse_count :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> refuse_count_q == $past(
      refuse_count_q
  ) + CounterWidth'($past(
      status_set_events[0]
  )))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_clamp_count :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> clamp_count_q == $past(
      clamp_count_q
  ) + CounterWidth'($past(
      status_set_events[1]
  )))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_update_count :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $changed(
      update_count_q
  ) |-> $changed(
      ptr
  ) && update_count_q == $past(
      update_count_q
  ) + 1'b1)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_published_counts :
  assert property (@(posedge clk) disable iff (!rst_n) regs_adapt_ctrl.published |-> $changed(
      update_count_q
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // --------------------------------------------------------------------------
  // Control pulses
  // --------------------------------------------------------------------------
  a_restart_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_adapt_ctrl.restart || regs_adapt_ctrl.published || regs_adapt_ctrl.discarded |-> active)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_restart_on_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $rose(
      active
  ) |-> regs_adapt_ctrl.restart)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_one_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {regs_adapt_ctrl.restart, regs_adapt_ctrl.published, regs_adapt_ctrl.discarded}
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_delay_restart :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && active && $past(
      active
  ) && $changed(
      regs_adapt_settings.delay
  ) |-> regs_adapt_ctrl.restart)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  c_held_write :
  cover property (@(posedge clk) disable iff (!rst_n) access && !pready ##1 done);

  c_swap :
  cover property (@(posedge clk) disable iff (!rst_n) $changed(ptr));

  c_missed :
  cover property (@(posedge clk) disable iff (!rst_n) frame_strobe && armed_seen && closed);

  c_strobe_meets_arm :
  cover property (@(posedge clk) disable iff (!rst_n) frame_strobe && arm && !closed);

  c_strobe_meets_disarm :
  cover property (@(posedge clk) disable iff (!rst_n) frame_strobe && disarm && armed);

  c_strobe_meets_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_strobe && armed_seen && !closed && write_lands && shadow_target);

  c_table_write_refused :
  cover property (@(posedge clk) disable iff (!rst_n) done && pwrite && table_shadow_hit && active);

  c_restart :
  cover property (@(posedge clk) disable iff (!rst_n) regs_adapt_ctrl.restart);

  c_halt_meets_both_arms :
  cover property (@(posedge clk) disable iff (!rst_n)
      software_armed && (state == StateWait) ##1 (regs_adapt_ctrl.restart || $fell(
      active
  )));

  c_published :
  cover property (@(posedge clk) disable iff (!rst_n) regs_adapt_ctrl.published);

  c_discarded :
  cover property (@(posedge clk) disable iff (!rst_n) regs_adapt_ctrl.discarded);

endmodule

bind hds_dpd_regs hds_dpd_regs_checker #(
    .Cartesian   (Cartesian),
    .Adapt       (Adapt),
    .Latency     (Latency),
    .TableEntries(TableEntries)
) u_checker (.*);
