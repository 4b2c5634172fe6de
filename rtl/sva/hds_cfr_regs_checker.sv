// ============================================================================
// hds_cfr_regs_checker.sv : assertions bound to hds_cfr_regs
// ============================================================================

module hds_cfr_regs_checker
  import hds_cfr_pkg::*;
#(
    parameter int unsigned Stages       = 2,
    parameter int unsigned Cpgs         = 8,
    parameter int unsigned HalfLength   = 32,
    parameter int unsigned Latency      = engine_latency(Stages, HalfLength),
    parameter int unsigned ClosureEdges = closure_edges(Stages, HalfLength)
) (
    input logic                                                                  clk,
    input logic                                                                  rst_n,
    input logic                                                                  psel,
    input logic                                                                  penable,
    input logic                                                                  pwrite,
    input logic                 [ApbAddrWidth-1:0]                               paddr,
    input logic                 [ApbDataWidth-1:0]                               pwdata,
    input logic                 [             3:0]                               pstrb,
    input logic                                                                  pready,
    input logic                 [ApbDataWidth-1:0]                               prdata,
    input logic                                                                  pslverr,
    input logic                                                                  frame_strobe,
    input logic                                                                  regs_top_enable,
    input logic                                                                  regs_top_ptr,
    input hds_cfr_stage_cfg_t   [      Stages-1:0][           1:0]               regs_stage_cfg,
    input logic                 [             1:0][  HalfLength:0][TapWidth-1:0] regs_stage_pulse,
    input logic                                                                  top_regs_underflow,
    input logic                                                                  top_regs_overflow,
    input hds_cfr_stage_event_t [      Stages-1:0]                               stage_regs_event,
    input logic                                                                  irq,
    input logic                                                                  armed_q,
    input logic                                                                  closed_q,
    input logic                 [             5:0]                               status_q,
    input logic                 [             5:0]                               int_enable_q,
    input logic                 [  CountWidth-1:0]                               overflow_count_q,
    input logic                 [      Stages-1:0][CountWidth-1:0]               peak_count_q,
    input logic                 [      Stages-1:0][CountWidth-1:0]               skip_count_q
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
  localparam logic [ApbAddrWidth-1:0] AddrOverflowCount = 12'h020;
  localparam logic [ApbAddrWidth-1:0] AddrStageCount = 12'h030;
  localparam logic [ApbAddrWidth-1:0] AddrStageShadow = 12'h040;
  localparam logic [ApbAddrWidth-1:0] AddrStageActive = 12'h050;
  localparam logic [ApbAddrWidth-1:0] AddrPulseShadow = 12'h100;
  localparam logic [ApbAddrWidth-1:0] AddrPulseActive = 12'h200;

  localparam logic [ApbDataWidth-1:0] IdValue = 32'h4844_4346;
  localparam logic [ApbDataWidth-1:0] VersionValue = 32'h0001_0000;
  localparam logic [ApbDataWidth-1:0] BuildValue = {
    16'(Latency), 2'b00, 6'(HalfLength), 4'(Cpgs), 2'b00, 2'(Stages)
  };

  // --------------------------------------------------------------------------
  // Decode of the bus address
  // --------------------------------------------------------------------------
  logic                                                stage_count_hit;
  logic                                                stage_shadow_hit;
  logic                                                stage_active_hit;
  logic                                                pulse_shadow_hit;
  logic                                                pulse_active_hit;
  logic               [             1:0]               stage_index;
  logic               [             5:0]               tap_index;
  logic                                                mapped;
  logic                                                read_only;
  logic                                                shadow_target;
  logic               [ApbDataWidth-1:0]               expected_read;

  hds_cfr_stage_cfg_t [      Stages-1:0]               shadow_cfg;
  hds_cfr_stage_cfg_t [      Stages-1:0]               active_cfg;
  logic               [    HalfLength:0][TapWidth-1:0] shadow_pulse;
  logic               [    HalfLength:0][TapWidth-1:0] active_pulse;

  always_comb begin
    for (int unsigned stage = 0; stage < Stages; stage++) begin
      shadow_cfg[stage] = regs_stage_cfg[stage][!regs_top_ptr];
      active_cfg[stage] = regs_stage_cfg[stage][regs_top_ptr];
    end
    shadow_pulse = regs_stage_pulse[!regs_top_ptr];
    active_pulse = regs_stage_pulse[regs_top_ptr];
  end

  always_comb begin
    stage_count_hit  = 1'b0;
    stage_shadow_hit = 1'b0;
    stage_active_hit = 1'b0;
    pulse_shadow_hit = 1'b0;
    pulse_active_hit = 1'b0;
    stage_index      = '0;
    tap_index        = '0;
    for (int unsigned stage = 0; stage < Stages; stage++) begin
      if (paddr == AddrStageCount + ApbAddrWidth'(4 * stage)) begin
        stage_count_hit = 1'b1;
        stage_index     = 2'(stage);
      end
      if (paddr == AddrStageShadow + ApbAddrWidth'(4 * stage)) begin
        stage_shadow_hit = 1'b1;
        stage_index      = 2'(stage);
      end
      if (paddr == AddrStageActive + ApbAddrWidth'(4 * stage)) begin
        stage_active_hit = 1'b1;
        stage_index      = 2'(stage);
      end
    end
    for (int unsigned tap = 0; tap <= HalfLength; tap++) begin
      if (paddr == AddrPulseShadow + ApbAddrWidth'(4 * tap)) begin
        pulse_shadow_hit = 1'b1;
        tap_index        = 6'(tap);
      end
      if (paddr == AddrPulseActive + ApbAddrWidth'(4 * tap)) begin
        pulse_active_hit = 1'b1;
        tap_index        = 6'(tap);
      end
    end
  end

  assign read_only = (paddr inside {AddrId, AddrVersion, AddrBuild, AddrBankStatus,
                                    AddrOverflowCount}) ||
                     stage_count_hit || stage_active_hit || pulse_active_hit;
  assign shadow_target = stage_shadow_hit || pulse_shadow_hit;
  assign mapped = read_only || shadow_target || (paddr inside {AddrCtrl, AddrStatus, AddrIntEn});

  always_comb begin
    expected_read = '0;
    case (paddr)
      AddrId:            expected_read = IdValue;
      AddrVersion:       expected_read = VersionValue;
      AddrBuild:         expected_read = BuildValue;
      AddrCtrl:          expected_read = 32'(regs_top_enable);
      AddrStatus:        expected_read = 32'(status_q);
      AddrIntEn:         expected_read = 32'(int_enable_q);
      AddrBankStatus:    expected_read = 32'({armed_q, closed_q, regs_top_ptr});
      AddrOverflowCount: expected_read = 32'(overflow_count_q);
      default: begin
        if (stage_count_hit) begin
          expected_read = {skip_count_q[stage_index], peak_count_q[stage_index]};
        end
        if (stage_shadow_hit) begin
          expected_read = 32'(shadow_cfg[stage_index]);
        end
        if (stage_active_hit) begin
          expected_read = 32'(active_cfg[stage_index]);
        end
        if (pulse_shadow_hit) begin
          expected_read = 32'(shadow_pulse[tap_index]);
        end
        if (pulse_active_hit) begin
          expected_read = 32'(active_pulse[tap_index]);
        end
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // Transfers and their effects
  // --------------------------------------------------------------------------
  logic                              setup;
  logic                              access;
  logic                              done;
  logic                              write_lands;
  logic                              ctrl_write;
  logic                              arm;
  logic                              disarm;
  logic                              armed_seen;
  logic               [         5:0] status_clear;
  logic               [         5:0] status_set;
  logic               [        16:0] lane_mask;
  hds_cfr_stage_cfg_t                stage_merged;
  logic               [TapWidth-1:0] pulse_merged;

  assign setup = psel && !penable;
  assign access = psel && penable;
  assign done = access && pready;
  assign write_lands = done && pwrite && !pslverr;
  assign ctrl_write = write_lands && (paddr == AddrCtrl) && pstrb[0];
  assign arm = ctrl_write && pwdata[2];
  assign disarm = ctrl_write && pwdata[3];
  assign armed_seen = arm || (armed_q && !disarm);

  assign lane_mask = {pstrb[2], {8{pstrb[1]}}, {8{pstrb[0]}}};
  assign stage_merged = hds_cfr_stage_cfg_t'((17'(shadow_cfg[stage_index]) & ~lane_mask) |
                                             (pwdata[16:0] & lane_mask));
  assign pulse_merged = (shadow_pulse[tap_index] & ~lane_mask[15:0]) |
                        (pwdata[15:0] & lane_mask[15:0]);

  assign status_clear = (write_lands && (paddr == AddrStatus) && pstrb[0]) ? pwdata[5:0] : '0;

  always_comb begin
    status_set    = '0;
    status_set[0] = top_regs_underflow;
    status_set[3] = top_regs_overflow;
    status_set[5] = frame_strobe && armed_seen && closed_q;
    for (int unsigned stage = 0; stage < Stages; stage++) begin
      status_set[1] = status_set[1] || stage_regs_event[stage].saturated;
      status_set[2] = status_set[2] || stage_regs_event[stage].skipped;
    end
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
  a_apb_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready && !pslverr)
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

  // Only a shadow write waits, exactly while the bank is closed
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
  ) && access && pwrite && shadow_target |-> pready == !closed_q)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_apb_error_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
      done |-> pslverr == (!mapped || (pwrite && read_only)))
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

  // --------------------------------------------------------------------------
  // Copies
  // --------------------------------------------------------------------------
  // Each property names the ports themselves, so the sampled values need no
  // combinational copy
  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    a_active_pulse_kept :
    assert property (@(posedge clk) disable iff (!rst_n) (int'(regs_top_ptr) == copy) |=> $stable(
        regs_stage_pulse[copy]
    ))
    else begin
      hds_sva_pkg::failed();
      $error;
    end

    // While closed, the shadow changes only by the reload as the bank opens
    a_closed_pulse_kept :
    assert property (@(posedge clk) disable iff (!rst_n) closed_q |=> $stable(
        regs_stage_pulse[copy]
    ) || ($fell(
        closed_q
    ) && int'(regs_top_ptr) != copy))
    else begin
      hds_sva_pkg::failed();
      $error;
    end

    // A copy changes only by a write that lands on it or by the reload
    a_pulse_cause :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && $changed(
        regs_stage_pulse[copy]
    ) |-> $fell(
        closed_q
    ) || $past(
        write_lands && pulse_shadow_hit && (pstrb[1:0] != '0) && int'(regs_top_ptr) != copy
    ))
    else begin
      hds_sva_pkg::failed();
      $error;
    end

    a_reload_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        closed_q
    ) && int'(regs_top_ptr) != copy |-> regs_stage_pulse[copy] == regs_stage_pulse[1-copy])
    else begin
      hds_sva_pkg::failed();
      $error;
    end

    for (genvar stage = 0; stage < Stages; stage++) begin : g_cfg
      a_active_cfg_kept :
      assert property (@(posedge clk) disable iff (!rst_n) (int'(regs_top_ptr) == copy) |=> $stable(
          regs_stage_cfg[stage][copy]
      ))
      else begin
        hds_sva_pkg::failed();
        $error;
      end

      a_closed_cfg_kept :
      assert property (@(posedge clk) disable iff (!rst_n) closed_q |=> $stable(
          regs_stage_cfg[stage][copy]
      ) || ($fell(
          closed_q
      ) && int'(regs_top_ptr) != copy))
      else begin
        hds_sva_pkg::failed();
        $error;
      end

      a_cfg_cause :
      assert property (@(posedge clk) disable iff (!rst_n) $past(
          rst_n
      ) && $changed(
          regs_stage_cfg[stage][copy]
      ) |-> $fell(
          closed_q
      ) || $past(
          write_lands && stage_shadow_hit && (pstrb[2:0] != '0) && int'(regs_top_ptr) != copy
      ))
      else begin
        hds_sva_pkg::failed();
        $error;
      end

      a_reload_cfg :
      assert property (@(posedge clk) disable iff (!rst_n) $fell(
          closed_q
      ) && int'(regs_top_ptr) != copy |-> regs_stage_cfg[stage][copy] ==
          regs_stage_cfg[stage][1-copy])
      else begin
        hds_sva_pkg::failed();
        $error;
      end
    end
  end

  a_stage_write_merged :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_lands && stage_shadow_hit && (pstrb[2:0] != '0) |=> shadow_cfg[$past(
      stage_index
  )] == $past(
      stage_merged
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_pulse_write_merged :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_lands && pulse_shadow_hit && (pstrb[1:0] != '0) |=> shadow_pulse[$past(
      tap_index
  )] == $past(
      pulse_merged
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // --------------------------------------------------------------------------
  // Swaps and closure
  // --------------------------------------------------------------------------
  a_swap_cause :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $rose(
      closed_q
  ) |-> $past(
      frame_strobe && armed_seen
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_armed_strobe_swaps :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_strobe && armed_seen && !closed_q |=> $rose(
      closed_q
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_closure_length :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      closed_q
  ) |-> closed_q [* ClosureEdges] ##1 !closed_q)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_pointer_after_swap :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(closed_q) |=> $changed(regs_top_ptr))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_pointer_cause :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n, 2
  ) && $changed(
      regs_top_ptr
  ) |-> $past(
      $rose(closed_q)
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_swap_clears_armed :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(closed_q) |-> !armed_q)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_armed_rule :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> armed_q == $past(
      armed_seen && !(frame_strobe && !closed_q)
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_missed_cause :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $rose(
      status_q[5]
  ) |-> $past(
      frame_strobe && armed_seen && closed_q
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_missed_stays_armed :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_strobe && armed_seen && closed_q |=> status_q[5] && armed_q && !$rose(
      closed_q
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // --------------------------------------------------------------------------
  // Status, interrupt and control
  // --------------------------------------------------------------------------
  a_status_rule :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> status_q == (($past(
      status_q
  ) & ~$past(
      status_clear
  )) | $past(
      status_set
  ) | {1'b0, $changed(
      regs_top_ptr
  ), 4'b0}))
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
      pwdata[5:0]
  ) : $past(
      int_enable_q
  )))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_irq_rule :
  assert property (@(posedge clk) irq == |(status_q & int_enable_q))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_enable_rule :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> regs_top_enable == ($past(
      ctrl_write
  ) ? $past(
      pwdata[0]
  ) : $past(
      regs_top_enable
  )))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  a_overflow_count :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> overflow_count_q == $past(
      overflow_count_q
  ) + CountWidth'($past(
      top_regs_overflow
  )))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  for (genvar stage = 0; stage < Stages; stage++) begin : g_counters
    a_skip_is_peak :
    assert property (@(posedge clk) disable iff (!rst_n)
        stage_regs_event[stage].skipped |-> stage_regs_event[stage].peak)
    else begin
      hds_sva_pkg::failed();
      $error;
    end

    a_peak_count :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> peak_count_q[stage] == $past(
        peak_count_q[stage]
    ) + CountWidth'($past(
        stage_regs_event[stage].peak
    )))
    else begin
      hds_sva_pkg::failed();
      $error;
    end

    a_skip_count :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> skip_count_q[stage] == $past(
        skip_count_q[stage]
    ) + CountWidth'($past(
        stage_regs_event[stage].skipped
    )))
    else begin
      hds_sva_pkg::failed();
      $error;
    end
  end

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  c_held_write :
  cover property (@(posedge clk) disable iff (!rst_n) access && !pready ##1 done);

  c_swap :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(closed_q));

  c_missed :
  cover property (@(posedge clk) disable iff (!rst_n) frame_strobe && armed_seen && closed_q);

  c_strobe_meets_arm :
  cover property (@(posedge clk) disable iff (!rst_n) frame_strobe && arm && !closed_q);

  c_strobe_meets_disarm :
  cover property (@(posedge clk) disable iff (!rst_n) frame_strobe && disarm && armed_q);

  c_strobe_meets_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_strobe && armed_seen && !closed_q && write_lands && shadow_target);

  c_overflow_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) top_regs_overflow && (&overflow_count_q));

endmodule

bind hds_cfr_regs hds_cfr_regs_checker #(
    .Stages      (Stages),
    .Cpgs        (Cpgs),
    .HalfLength  (HalfLength),
    .Latency     (Latency),
    .ClosureEdges(ClosureEdges)
) u_checker (.*);
