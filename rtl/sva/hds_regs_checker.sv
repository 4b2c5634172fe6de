// ============================================================================
// hds_regs_checker.sv : assertions bound to hds_regs
// ============================================================================

module hds_regs_checker
  import hds_pkg::*;
  import hds_regs_pkg::*;
#(
    parameter bit          CAL     = 1'b1,
    parameter int unsigned LATENCY = 119
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     psel,
    input logic                                     penable,
    input logic                                     pwrite,
    input logic                  [ApbAddrWidth-1:0] paddr,
    input logic                  [ApbDataWidth-1:0] pwdata,
    input logic                  [             3:0] pstrb,
    input logic                                     pready,
    input logic                  [ApbDataWidth-1:0] prdata,
    input logic                                     pslverr,
    input logic                                     frame_strobe,
    input logic                                     regs_in_enable,
    input logic                                     regs_in_gain_ptr,
    input logic                                     regs_in_branch_ptr,
    input hds_gain_bank_t        [             1:0] regs_path_gain_bank,
    input hds_branch_bank_t      [             1:0] regs_path_branch_bank,
    // Read only in builds with calibration
    /* verilator lint_off UNUSEDSIGNAL */
    input hds_cal_update_t                          cal_regs_update,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                     cal_regs_update_valid,
    input logic                                     regs_cal_update_ready,
    input hds_cal_config_t                          regs_cal_config,
    input hds_cal_sums_t                            cal_regs_sums,
    input logic                                     irq,
    input hds_regs_reg_e                            reg_sel,
    input logic                                     reg_mapped,
    input hds_regs_access_t                         access_q,
    input hds_regs_status_t                         status_q,
    input hds_regs_status_t                         int_enable_q,
    input hds_regs_bank_status_t                    bank_status,
    input hds_regs_bank_write_t                     bank_write,
    input logic                                     arm,
    input logic                                     disarm,
    input logic                                     ctrl_write,
    input logic                                     enable_q,
    input logic                                     cal_enable_q,
    input logic                                     cal_enable_d
);

  // --------------------------------------------------------------------------
  // Protocol phases and targets
  // --------------------------------------------------------------------------
  logic setup;
  logic access;
  logic done;
  logic gain_target;
  logic branch_target;
  logic calibrating;
  logic enable_change;

  assign setup = psel && !penable;
  assign access = psel && penable;
  assign done = access && pready;
  assign gain_target = reg_mapped && (reg_sel == RegGainShadow);
  assign branch_target = reg_mapped &&
      (reg_sel inside {RegA1Shadow, RegA2Shadow, RegOffset1Shadow, RegOffset2Shadow});
  assign calibrating = cal_enable_d;
  assign enable_change = (cal_enable_d != cal_enable_q);

  // --------------------------------------------------------------------------
  // APB protocol, master side
  // --------------------------------------------------------------------------
  a_apb_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> access)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_apb_setup_stable :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> $stable(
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

  a_apb_wait_stable :
  assert property (@(posedge clk) disable iff (!rst_n) access && !pready |=> access && $stable(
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

  a_apb_read_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      setup
  ) && access && !pwrite |-> pready)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // The only wait is a write to the shadow of a closed bank
  a_apb_wait_reason :
  assert property (@(posedge clk) disable iff (!rst_n) access && !pready && $past(
      rst_n
  ) |-> pwrite &&
      ((gain_target && bank_status.gain_closed) || (branch_target && bank_status.branch_closed)))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_apb_open_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      setup && !(pwrite && (gain_target || branch_target)) |=> pready)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_apb_unmapped_error :
  assert property (@(posedge clk) disable iff (!rst_n) done && !reg_mapped |-> pslverr)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // Writes land from the copy taken in the setup phase, which must match the bus
  a_apb_access_captured :
  assert property (@(posedge clk) disable iff (!rst_n) access |->
      access_q.write == pwrite && access_q.target == reg_sel &&
      access_q.strobe == pstrb[1:0] && access_q.data == pwdata[CoeffWidth-1:0])
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_apb_cal_owned_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && pwrite && branch_target && cal_enable_q |-> pslverr)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // An erroring write changes nothing
  a_apb_error_no_effect :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && pslverr |-> bank_write.field == FieldNone && !arm && !disarm && !ctrl_write)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_apb_error_no_control :
  assert property (@(posedge clk) disable iff (!rst_n) done && pwrite && pslverr |=> $stable(
      enable_q
  ) && $stable(
      cal_enable_q
  ) && $stable(
      int_enable_q
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // --------------------------------------------------------------------------
  // Active copies
  // --------------------------------------------------------------------------
  hds_gain_bank_t   gain_inactive;
  hds_branch_bank_t branch_inactive;

  assign gain_inactive   = regs_path_gain_bank[!regs_in_gain_ptr];
  assign branch_inactive = regs_path_branch_bank[!regs_in_branch_ptr];

  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    a_gain_active_kept :
    assert property (@(posedge clk) disable iff (!rst_n) (regs_in_gain_ptr == copy) |=> $stable(
        regs_path_gain_bank[copy]
    ))
    else begin
      hds_sva_pkg::failed();
      $error;
    end

    a_branch_active_kept :
    assert property (@(posedge clk) disable iff (!rst_n) (regs_in_branch_ptr == copy) |=> $stable(
        regs_path_branch_bank[copy]
    ))
    else begin
      hds_sva_pkg::failed();
      $error;
    end
  end

  a_pointer_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_status.gain_ptr == regs_in_gain_ptr && bank_status.branch_ptr == regs_in_branch_ptr)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // --------------------------------------------------------------------------
  // Closed copies
  // --------------------------------------------------------------------------
  a_gain_old_copy_kept :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      regs_in_gain_ptr
  ) |=> ($stable(
      gain_inactive
  ) && $stable(
      regs_in_gain_ptr
  )) [* LATENCY])
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_branch_old_copy_kept :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      regs_in_branch_ptr
  ) |=> ($stable(
      branch_inactive
  ) && $stable(
      regs_in_branch_ptr
  )) [* LATENCY])
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_gain_write_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_write.field == FieldGain |-> !bank_status.gain_closed)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_branch_write_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bank_write.field inside {FieldA1, FieldA2, FieldOffset1, FieldOffset2})
      |-> !bank_status.branch_closed && !cal_enable_q)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_amplitude_write_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bank_write.field inside {FieldA1, FieldA2}) |-> bank_write.value != '0)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  if (CAL) begin : g_cal
    a_update_ready_open :
    assert property (@(posedge clk) disable iff (!rst_n)
        regs_cal_update_ready |-> cal_enable_q && !bank_status.branch_closed
                                  && !bank_status.cal_pending)
    else begin
      hds_sva_pkg::failed();
      $error;
    end

    a_update_nonzero :
    assert property (@(posedge clk) disable iff (!rst_n)
        cal_regs_update_valid && regs_cal_update_ready
        |-> cal_regs_update.a1 != '0 && cal_regs_update.a2 != '0)
    else begin
      hds_sva_pkg::failed();
      $error;
    end

    a_update_lands :
    assert property (@(posedge clk) disable iff (!rst_n)
        cal_regs_update_valid && regs_cal_update_ready && !enable_change
        |=> branch_inactive.a1 == $past(
        cal_regs_update.a1
    ) && branch_inactive.a2 == $past(
        cal_regs_update.a2
    ) && branch_inactive.offset1 == $past(
        cal_regs_update.offset1
    ) && branch_inactive.offset2 == $past(
        cal_regs_update.offset2
    ) && bank_status.cal_pending && bank_status.preparing)
    else begin
      hds_sva_pkg::failed();
      $error;
    end

    a_cal_config_enable :
    assert property (@(posedge clk) regs_cal_config.enable == cal_enable_q)
    else begin
      hds_sva_pkg::failed();
      $error;
    end

    a_cal_config_written :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && !$stable(
        {regs_cal_config.delay, regs_cal_config.step,
                                  regs_cal_config.min_quality, regs_cal_config.nominal}
    ) |-> $past(
        done && pwrite && !pslverr && reg_mapped &&
        (reg_sel inside {RegCalCfg, RegCalQmin, RegCalNom})
    ))
    else begin
      hds_sva_pkg::failed();
      $error;
    end
  end else begin : g_no_cal
    a_cal_config_build :
    assert property (@(posedge clk) regs_cal_config == '0 && !regs_cal_update_ready)
    else begin
      hds_sva_pkg::failed();
      $error;
    end

    a_cal_enable_zero :
    assert property (@(posedge clk) !cal_enable_q)
    else begin
      hds_sva_pkg::failed();
      $error;
    end
  end

  a_prepare_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(bank_status.preparing && bank_status.branch_closed))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_ready_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_status.branch_ready == (!bank_status.branch_closed && !bank_status.preparing))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_amplitudes_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_path_branch_bank[0].a1 != '0 && regs_path_branch_bank[0].a2 != '0 &&
      regs_path_branch_bank[1].a1 != '0 && regs_path_branch_bank[1].a2 != '0)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // --------------------------------------------------------------------------
  // Swap events
  // --------------------------------------------------------------------------
  // A swap decided at edge s changes the pointer at s + 1, which $changed
  // sees at s + 2.
  logic armed_seen;

  assign armed_seen = arm || (bank_status.armed && !disarm);

  a_gain_swap_cause :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n, 2
  ) && $changed(
      regs_in_gain_ptr
  ) |-> $past(
      frame_strobe && armed_seen && !bank_status.gain_closed, 2
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_branch_swap_cause :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n, 2
  ) && $changed(
      regs_in_branch_ptr
  ) |-> $past(
      (frame_strobe && armed_seen && !calibrating && !bank_status.gain_closed
       && bank_status.branch_ready && !enable_change)
      || (bank_status.cal_pending && cal_enable_q && !enable_change),
      2
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // Without calibration both banks swap together
  a_swap_together :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n, 2
  ) && $past(
      !calibrating, 2
  ) && $changed(
      regs_in_branch_ptr
  ) |-> $changed(
      regs_in_gain_ptr
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // The armed state falls only for a gain swap or a disarm
  a_armed_fall :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_status.armed ##1 !bank_status.armed ##0 !$past(
      disarm
  ) |=> $changed(
      regs_in_gain_ptr
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // An armed strobe with calibration on and the gain bank open always swaps
  a_armed_strobe_swaps :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_strobe && bank_status.armed && !disarm && cal_enable_q && !enable_change
      && !bank_status.gain_closed |=> ##1 $changed(
      regs_in_gain_ptr
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_swap_done_flag :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $changed(
      regs_in_gain_ptr
  ) |-> status_q.swap_done)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_missed_no_swap :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $rose(
      status_q.missed
  ) |-> bank_status.armed ##1 !$changed(
      regs_in_gain_ptr
  ))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // --------------------------------------------------------------------------
  // Block sum pairs
  // --------------------------------------------------------------------------
  localparam int unsigned SumCount = 9;
  localparam int unsigned SumIndexWidth = $clog2(SumCount);
  localparam int unsigned SumHighWidth = SumWidth - ApbDataWidth;

  logic [     SumCount-1:0][SumWidth-1:0] sum_values;
  logic                                   sum_address;
  logic                                   sum_high;
  logic [SumIndexWidth-1:0]               sum_index;
  logic [ SumHighWidth-1:0]               sum_live_high;
  logic [ SumHighWidth-1:0]               sum_taken_high_q;
  logic                                   low_seen_q;
  logic [SumIndexWidth-1:0]               low_index_q;
  logic [ SumHighWidth-1:0]               low_high_q;
  logic                                   sum_held;

  assign sum_values[0] = cal_regs_sums.r11;
  assign sum_values[1] = cal_regs_sums.r22;
  assign sum_values[2] = cal_regs_sums.r12_re;
  assign sum_values[3] = cal_regs_sums.r12_im;
  assign sum_values[4] = cal_regs_sums.p1_re;
  assign sum_values[5] = cal_regs_sums.p1_im;
  assign sum_values[6] = cal_regs_sums.p2_re;
  assign sum_values[7] = cal_regs_sums.p2_im;
  assign sum_values[8] = cal_regs_sums.eyy;

  always_comb begin
    sum_address   = 1'b0;
    sum_high      = 1'b0;
    sum_index     = '0;
    sum_live_high = '0;
    for (int unsigned word = 0; word < 2 * SumCount; word++) begin
      if (paddr == AddrSumFirst + ApbAddrWidth'(4 * word)) begin
        sum_address   = 1'b1;
        sum_high      = (word % 2) == 1;
        sum_index     = SumIndexWidth'(word / 2);
        sum_live_high = CAL ? sum_values[word/2][SumWidth-1:ApbDataWidth] : '0;
      end
    end
  end

  // A read returns the contents of the cycle before it completes
  always_ff @(posedge clk) begin
    sum_taken_high_q <= sum_live_high;
  end

  // The last LO read since reset and the high bits of its sum
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_seen_q  <= 1'b0;
      low_index_q <= '0;
      low_high_q  <= '0;
    end else if (done && !pwrite && sum_address && !sum_high) begin
      low_seen_q  <= 1'b1;
      low_index_q <= sum_index;
      low_high_q  <= sum_taken_high_q;
    end
  end

  assign sum_held = low_seen_q && (low_index_q == sum_index);

  a_sum_high_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && !pwrite && sum_address && sum_high && sum_held
      |-> prdata == ApbDataWidth'(low_high_q))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_sum_high_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && !pwrite && sum_address && sum_high && !sum_held
      |-> prdata == ApbDataWidth'(sum_taken_high_q))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  if (!CAL) begin : g_no_cal_sums
    a_sum_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        done && !pwrite && sum_address |-> prdata == '0)
    else begin
      hds_sva_pkg::failed();
      $error;
    end
  end

  // --------------------------------------------------------------------------
  // Interrupt and outputs
  // --------------------------------------------------------------------------
  a_irq_rule :
  assert property (@(posedge clk) irq == |(status_q & int_enable_q))
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_irq_reset :
  assert property (@(posedge clk) !rst_n |-> !irq)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  a_enable_output :
  assert property (@(posedge clk) regs_in_enable == enable_q)
  else begin
    hds_sva_pkg::failed();
    $error;
  end

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  c_held_write :
  cover property (@(posedge clk) disable iff (!rst_n) access && !pready ##1 done);

  c_strobe_swap :
  cover property (@(posedge clk) disable iff (!rst_n) $changed(regs_in_gain_ptr));

  c_commit_swap :
  cover property (@(posedge clk) disable iff (!rst_n) $changed(
      regs_in_branch_ptr
  ) && !$changed(
      regs_in_gain_ptr
  ));

  c_strobe_with_commit :
  cover property (@(posedge clk) disable iff (!rst_n) $changed(
      regs_in_branch_ptr
  ) && $changed(
      regs_in_gain_ptr
  ) && cal_enable_q);

  c_missed :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(status_q.missed));

  c_update_taken :
  cover property (@(posedge clk) disable iff (!rst_n)
      cal_regs_update_valid && regs_cal_update_ready);

  c_sum_high_latched :
  cover property (@(posedge clk) disable iff (!rst_n)
      done && !pwrite && sum_address && sum_high && sum_held && (low_high_q != sum_taken_high_q));

  c_update_discarded :
  cover property (@(posedge clk) disable iff (!rst_n)
      cal_regs_update_valid && regs_cal_update_ready && enable_change);

endmodule

bind hds_regs hds_regs_checker #(
    .CAL    (CAL),
    .LATENCY(LATENCY)
) u_checker (.*);
