// ============================================================================
// hds_regs.sv : APB4 registers, status and interrupt
// ============================================================================

// pprot is an unused port by design, waived for slang in this module only
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-port"
// verilog_format: on

module hds_regs
  import hds_pkg::*;
  import hds_regs_pkg::*;
#(
    parameter bit          CARTESIAN = 1'b1,
    parameter bit          CAL       = 1'b1,
    parameter int unsigned LATENCY   = 119
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [ApbAddrWidth-1:0] paddr,
    input  logic [ApbDataWidth-1:0] pwdata,
    // pprot has no effect, and no writable field lies in byte lanes 2 and 3
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [             3:0] pstrb,
    input  logic [             2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    pready,
    output logic [ApbDataWidth-1:0] prdata,
    output logic                    pslverr,

    input logic frame_strobe,

    // Sample path
    output logic                   regs_in_enable,
    output logic                   regs_in_gain_ptr,
    output logic                   regs_in_branch_ptr,
    output hds_gain_bank_t   [1:0] regs_path_gain_bank,
    output hds_branch_bank_t [1:0] regs_path_branch_bank,
    input  logic                   in_regs_underflow,
    input  logic                   in_regs_saturated,
    input  logic                   polar_regs_upper,
    input  logic                   polar_regs_lower,

    // Calibration
    output hds_cal_config_t regs_cal_config,
    input  hds_cal_update_t cal_regs_update,
    input  logic            cal_regs_update_valid,
    output logic            regs_cal_update_ready,
    input  hds_cal_result_t cal_regs_result,
    input  hds_cal_event_t  cal_regs_event,
    input  hds_cal_sums_t   cal_regs_sums,

    output logic irq
);

  localparam logic [7:0] LatencyField = 8'(LATENCY);
  localparam logic [ApbDataWidth-1:0] BuildValue = {16'h0, LatencyField, 6'h0, CAL, CARTESIAN};

  // ==========================================================================
  // Address decode
  // ==========================================================================
  logic          [WordWidth-1:0] reg_word;
  hds_regs_reg_e                 reg_sel;
  logic                          reg_in_range;
  logic                          reg_mapped;
  logic                          sum_sel;

  assign reg_word = paddr[WordLsb+:WordWidth];
  assign reg_sel = hds_regs_reg_e'(reg_word);
  assign reg_in_range = (paddr[ApbAddrWidth-1:WordLsb+WordWidth] == '0) &&
                        (paddr[WordLsb-1:0] == '0);
  assign sum_sel = (reg_word >= SumWordFirst) && (reg_word <= SumWordLast);

  assign reg_mapped = reg_in_range && (sum_sel || (reg_sel inside {
    RegId,
    RegVersion,
    RegBuild,
    RegCtrl,
    RegStatus,
    RegIntEn,
    RegBankStatus,
    RegGainShadow,
    RegGainActive,
    RegA1Shadow,
    RegA2Shadow,
    RegOffset1Shadow,
    RegOffset2Shadow,
    RegA1Active,
    RegA2Active,
    RegOffset1Active,
    RegOffset2Active,
    RegCalCfg,
    RegCalQmin,
    RegCalNom,
    RegCalQuality,
    RegCalGain1,
    RegCalGain2,
    RegCalCount
  }));

  logic read_only;
  logic branch_field;
  logic amplitude_field;
  logic bank_target_gain;
  logic cal_setting;

  assign read_only = sum_sel || (reg_sel inside {
    RegId,
    RegVersion,
    RegBuild,
    RegBankStatus,
    RegGainActive,
    RegA1Active,
    RegA2Active,
    RegOffset1Active,
    RegOffset2Active,
    RegCalQuality,
    RegCalGain1,
    RegCalGain2,
    RegCalCount
  });

  assign branch_field = (reg_sel == RegA1Shadow) || (reg_sel == RegA2Shadow) ||
                        (reg_sel == RegOffset1Shadow) || (reg_sel == RegOffset2Shadow);
  assign amplitude_field = (reg_sel == RegA1Shadow) || (reg_sel == RegA2Shadow);
  assign bank_target_gain = (reg_sel == RegGainShadow);
  assign cal_setting = (reg_sel == RegCalCfg) || (reg_sel == RegCalQmin) || (reg_sel == RegCalNom);

  // ==========================================================================
  // Transfer state
  // ==========================================================================
  logic                                pready_q;
  logic                                pslverr_q;
  logic             [ApbDataWidth-1:0] prdata_q;
  hds_regs_access_t                    access_q;
  logic             [  CoeffWidth-1:0] lane_mask;
  logic                                transfer_next;
  logic                                write_done;

  // Outputs are registered, so the next cycle's answer is formed now
  assign transfer_next = psel && (!penable || !pready_q);

  // Writes land from this copy of the setup phase, which the bus holds to the
  // end of the transfer, so no port reaches the bank logic
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_q <= '0;
    end else if (transfer_next) begin
      access_q <= '{
          write: pwrite,
          target: reg_sel,
          strobe: pstrb[1:0],
          data: pwdata[CoeffWidth-1:0]
      };
    end
  end

  // pready is high only in an access phase, where the bus keeps psel and
  // penable high, so the end of a write needs neither
  assign write_done = pready_q && access_q.write && !pslverr_q;
  assign lane_mask  = {{8{access_q.strobe[1]}}, {8{access_q.strobe[0]}}};

  // ==========================================================================
  // Control, status and settings
  // ==========================================================================
  logic                              enable_q;
  logic                              cal_enable_q;
  logic                              cal_enable_d;
  hds_regs_status_t                  status_q;
  hds_regs_status_t                  status_d;
  hds_regs_status_t                  status_set;
  hds_regs_status_t                  status_clear;
  hds_regs_status_t                  int_enable_q;
  hds_regs_status_t                  int_enable_d;
  hds_regs_status_t                  int_enable_next;
  logic                              int_enable_write;
  logic                              irq_q;
  logic             [DelayWidth-1:0] delay_q;
  logic             [ StepWidth-1:0] step_q;
  logic             [          15:0] min_quality_q;
  logic             [  AmpWidth-1:0] nominal_q;
  logic                              ctrl_write;
  logic                              arm;
  logic                              disarm;

  assign ctrl_write = write_done && (access_q.target == RegCtrl) && access_q.strobe[0];
  assign arm        = ctrl_write && access_q.data[CtrlArmBit];
  assign disarm     = ctrl_write && access_q.data[CtrlDisarmBit];

  always_comb begin
    cal_enable_d = cal_enable_q;
    if (CAL && ctrl_write) begin
      cal_enable_d = access_q.data[CtrlCalEnBit];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q     <= 1'b0;
      cal_enable_q <= 1'b0;
    end else if (ctrl_write) begin
      enable_q     <= access_q.data[CtrlEnableBit];
      cal_enable_q <= cal_enable_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_q <= ResetDelay;
    end else if (write_done && (access_q.target == RegCalCfg) && access_q.strobe[0]) begin
      delay_q <= access_q.data[DelayWidth-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= ResetStep;
    end else if (write_done && (access_q.target == RegCalCfg) && access_q.strobe[1]) begin
      step_q <= access_q.data[StepLsb+:StepWidth];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_quality_q <= ResetQmin;
    end else if (write_done && (access_q.target == RegCalQmin)) begin
      min_quality_q <= (min_quality_q & ~lane_mask) | (access_q.data & lane_mask);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nominal_q <= ResetNominal;
    end else if (write_done && (access_q.target == RegCalNom)) begin
      nominal_q <= (nominal_q & ~lane_mask) | (access_q.data & lane_mask);
    end
  end

  // ==========================================================================
  // Banks
  // ==========================================================================
  hds_regs_bank_write_t                   bank_write;
  hds_regs_bank_status_t                  bank_status;
  logic                                   gain_closed_next;
  logic                                   branch_closed_next;
  logic                  [  AmpWidth-1:0] a1_next;
  logic                  [  AmpWidth-1:0] a2_next;
  logic                                   swap_done;
  logic                                   missed;
  hds_gain_bank_t                         gain_shadow;
  hds_gain_bank_t                         gain_active;
  hds_cal_update_t                        branch_shadow;
  hds_cal_update_t                        branch_active;
  logic                  [CoeffWidth-1:0] shadow_field;
  hds_regs_field_e                        field;

  assign gain_shadow = regs_path_gain_bank[!regs_in_gain_ptr];
  assign gain_active = regs_path_gain_bank[regs_in_gain_ptr];
  assign branch_shadow = '{
          a1: regs_path_branch_bank[!regs_in_branch_ptr].a1,
          a2: regs_path_branch_bank[!regs_in_branch_ptr].a2,
          offset1: regs_path_branch_bank[!regs_in_branch_ptr].offset1,
          offset2: regs_path_branch_bank[!regs_in_branch_ptr].offset2
      };
  assign branch_active = '{
          a1: regs_path_branch_bank[regs_in_branch_ptr].a1,
          a2: regs_path_branch_bank[regs_in_branch_ptr].a2,
          offset1: regs_path_branch_bank[regs_in_branch_ptr].offset1,
          offset2: regs_path_branch_bank[regs_in_branch_ptr].offset2
      };

  // Shadow field under the written address, and its bank write
  always_comb begin
    shadow_field = '0;
    field        = FieldNone;
    if (access_q.target == RegGainShadow) begin
      shadow_field = gain_shadow.gain;
      field        = FieldGain;
    end
    if (access_q.target == RegA1Shadow) begin
      shadow_field = branch_shadow.a1;
      field        = FieldA1;
    end
    if (access_q.target == RegA2Shadow) begin
      shadow_field = branch_shadow.a2;
      field        = FieldA2;
    end
    if (access_q.target == RegOffset1Shadow) begin
      shadow_field = branch_shadow.offset1;
      field        = FieldOffset1;
    end
    if (access_q.target == RegOffset2Shadow) begin
      shadow_field = branch_shadow.offset2;
      field        = FieldOffset2;
    end
  end

  // A write without a strobe in lanes 0 and 1 leaves the bank alone
  assign bank_write.field = (write_done && (access_q.strobe != 2'b00)) ? field : FieldNone;
  assign bank_write.value = (shadow_field & ~lane_mask) | (access_q.data & lane_mask);

  hds_regs_bank #(
      .CAL    (CAL),
      .LATENCY(LATENCY)
  ) u_bank (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .frame_strobe               (frame_strobe),
      .apb_bank_write             (bank_write),
      .apb_bank_arm               (arm),
      .apb_bank_disarm            (disarm),
      .apb_bank_cal_enable        (cal_enable_q),
      .apb_bank_cal_enable_next   (cal_enable_d),
      .cal_regs_update            (cal_regs_update),
      .cal_regs_update_valid      (cal_regs_update_valid),
      .regs_cal_update_ready      (regs_cal_update_ready),
      .regs_in_gain_ptr           (regs_in_gain_ptr),
      .regs_in_branch_ptr         (regs_in_branch_ptr),
      .regs_path_gain_bank        (regs_path_gain_bank),
      .regs_path_branch_bank      (regs_path_branch_bank),
      .bank_apb_status            (bank_status),
      .bank_apb_gain_closed_next  (gain_closed_next),
      .bank_apb_branch_closed_next(branch_closed_next),
      .bank_apb_a1_next           (a1_next),
      .bank_apb_a2_next           (a2_next),
      .bank_apb_swap_done         (swap_done),
      .bank_apb_missed            (missed)
  );

  // ==========================================================================
  // Status and interrupt
  // ==========================================================================
  assign status_set = '{
          cal_overrun: cal_regs_event.overrun,
          cal_refuse: cal_regs_event.refused,
          cal_accept: cal_regs_event.accepted,
          missed: missed,
          swap_done: swap_done,
          lower: polar_regs_lower,
          upper: polar_regs_upper,
          saturated: in_regs_saturated,
          underflow: in_regs_underflow
      };

  hds_regs_status_t status_lanes;
  hds_regs_status_t status_data;

  assign status_lanes = hds_regs_status_t'({access_q.strobe[1], {8{access_q.strobe[0]}}});
  assign status_data  = hds_regs_status_t'(access_q.data[StatusWidth-1:0]);

  always_comb begin
    status_clear = '0;
    if (write_done && (access_q.target == RegStatus)) begin
      status_clear = status_data & status_lanes;
    end
  end

  // A set in the same cycle as its clear wins
  assign status_d = (status_q & ~status_clear) | status_set;

  assign int_enable_write = write_done && (access_q.target == RegIntEn);
  assign int_enable_d = (int_enable_q & ~status_lanes) | (status_data & status_lanes);
  assign int_enable_next = int_enable_write ? int_enable_d : int_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_enable_q <= '0;
    end else if (int_enable_write) begin
      int_enable_q <= int_enable_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
      irq_q    <= 1'b0;
    end else begin
      status_q <= status_d;
      irq_q    <= |(status_d & int_enable_next);
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================
  localparam int unsigned WordCount = 2 ** WordWidth;
  localparam int unsigned SumCount = 9;
  localparam int unsigned SumIndexWidth = $clog2(SumCount);
  localparam int unsigned SumHighWidth = SumWidth - ApbDataWidth;

  logic [ ApbDataWidth-1:0]                   read_value;
  logic [    WordCount-1:0][ApbDataWidth-1:0] read_words;
  logic [    WordWidth-1:0]                   read_word;
  logic [  SumIndexWidth:0]                   sum_offset;
  logic [SumIndexWidth-1:0]                   sum_select;
  logic [     SumCount-1:0][    SumWidth-1:0] sum_words;

  assign sum_words[0] = cal_regs_sums.r11;
  assign sum_words[1] = cal_regs_sums.r22;
  assign sum_words[2] = cal_regs_sums.r12_re;
  assign sum_words[3] = cal_regs_sums.r12_im;
  assign sum_words[4] = cal_regs_sums.p1_re;
  assign sum_words[5] = cal_regs_sums.p1_im;
  assign sum_words[6] = cal_regs_sums.p2_re;
  assign sum_words[7] = cal_regs_sums.p2_im;
  assign sum_words[8] = cal_regs_sums.eyy;

  // High bits of the sum last read as a LO word
  logic                     sum_low_word;
  logic [SumIndexWidth-1:0] sum_low_index;
  logic [ SumHighWidth-1:0] sum_low_high;
  logic                     sum_capture;
  logic                     sum_held_q;
  logic [SumIndexWidth-1:0] sum_held_index_q;
  logic [ SumHighWidth-1:0] sum_held_high_q;

  // LO word under the address
  always_comb begin
    sum_low_word  = 1'b0;
    sum_low_index = '0;
    sum_low_high  = '0;
    for (int unsigned sum = 0; sum < SumCount; sum++) begin
      if (reg_word == SumWordFirst + WordWidth'(2 * sum)) begin
        sum_low_word  = 1'b1;
        sum_low_index = SumIndexWidth'(sum);
        sum_low_high  = sum_words[sum][SumWidth-1:ApbDataWidth];
      end
    end
  end

  // Taken at the same edge as the LO word's read data
  assign sum_capture = CAL && transfer_next && !pwrite && reg_in_range && sum_low_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_held_q       <= 1'b0;
      sum_held_index_q <= '0;
      sum_held_high_q  <= '0;
    end else if (sum_capture) begin
      sum_held_q       <= 1'b1;
      sum_held_index_q <= sum_low_index;
      sum_held_high_q  <= sum_low_high;
    end
  end

  // Every word of the map is formed from registers alone, so the address
  // arrives only at the final select
  always_comb begin
    for (int unsigned word = 0; word < WordCount; word++) begin
      read_word  = WordWidth'(word);
      read_value = '0;
      sum_offset = (SumIndexWidth + 1)'(read_word - SumWordFirst);
      sum_select = sum_offset[SumIndexWidth:1];
      case (hds_regs_reg_e'(read_word))
        RegId:            read_value = IdValue;
        RegVersion:       read_value = VersionValue;
        RegBuild:         read_value = BuildValue;
        RegCtrl:          read_value = 32'({cal_enable_q, enable_q});
        RegStatus:        read_value = 32'(status_q);
        RegIntEn:         read_value = 32'(int_enable_q);
        RegBankStatus:    read_value = 32'(bank_status);
        RegGainShadow:    read_value = 32'(gain_shadow.gain);
        RegGainActive:    read_value = 32'(gain_active.gain);
        RegA1Shadow:      read_value = 32'(branch_shadow.a1);
        RegA2Shadow:      read_value = 32'(branch_shadow.a2);
        RegOffset1Shadow: read_value = 32'(branch_shadow.offset1);
        RegOffset2Shadow: read_value = 32'(branch_shadow.offset2);
        RegA1Active:      read_value = 32'(branch_active.a1);
        RegA2Active:      read_value = 32'(branch_active.a2);
        RegOffset1Active: read_value = 32'(branch_active.offset1);
        RegOffset2Active: read_value = 32'(branch_active.offset2);
        RegCalCfg:        read_value = CAL ? 32'({step_q, delay_q}) : '0;
        RegCalQmin:       read_value = CAL ? 32'(min_quality_q) : '0;
        RegCalNom:        read_value = CAL ? 32'(nominal_q) : '0;
        RegCalQuality: begin
          read_value = CAL ? 32'({cal_regs_result.reason, cal_regs_result.quality}) : '0;
        end
        RegCalGain1: begin
          read_value = CAL ? {cal_regs_result.gain1_angle, cal_regs_result.gain1_mag} : '0;
        end
        RegCalGain2: begin
          read_value = CAL ? {cal_regs_result.gain2_angle, cal_regs_result.gain2_mag} : '0;
        end
        RegCalCount: begin
          read_value = CAL ? {cal_regs_result.refused, cal_regs_result.accepted} : '0;
        end
        default: begin
          // Block sums, LO word first, HI word from the latch after a LO read of its sum
          if (CAL && (read_word >= SumWordFirst) && (read_word <= SumWordLast)) begin
            if (sum_offset[0] && sum_held_q && (sum_held_index_q == sum_select)) begin
              read_value = 32'(sum_held_high_q);
            end else if (sum_offset[0]) begin
              read_value = 32'(sum_words[sum_select][SumWidth-1:ApbDataWidth]);
            end else begin
              read_value = sum_words[sum_select][ApbDataWidth-1:0];
            end
          end
        end
      endcase
      read_words[word] = read_value;
    end
  end

  // ==========================================================================
  // Response
  // ==========================================================================
  logic                    static_error;
  logic                    hold;
  logic                    zero_error;
  logic [  CoeffWidth-1:0] setup_lane_mask;
  logic [    AmpWidth-1:0] amplitude_next;
  logic [    AmpWidth-1:0] amplitude_merged;
  logic                    pready_d;
  logic                    pslverr_d;
  logic [ApbDataWidth-1:0] prdata_d;

  always_comb begin
    static_error = !reg_mapped;
    if (pwrite) begin
      if (read_only) begin
        static_error = 1'b1;
      end
      if (branch_field && cal_enable_q) begin
        static_error = 1'b1;
      end
      if (!CAL && cal_setting) begin
        static_error = 1'b1;
      end
      if (!CAL && (reg_sel == RegCtrl) && pstrb[0] && pwdata[CtrlCalEnBit]) begin
        static_error = 1'b1;
      end
    end
  end

  // A write to a closed bank waits, and its zero check sees the reloaded copy
  assign hold = pwrite && !static_error &&
                ((bank_target_gain && gain_closed_next) || (branch_field && branch_closed_next));

  assign setup_lane_mask = {{8{pstrb[1]}}, {8{pstrb[0]}}};
  assign amplitude_next = (reg_sel == RegA1Shadow) ? a1_next : a2_next;
  assign amplitude_merged = (amplitude_next & ~setup_lane_mask) |
                            (pwdata[AmpWidth-1:0] & setup_lane_mask);
  assign zero_error = pwrite && amplitude_field && (amplitude_merged == '0);

  assign pready_d = transfer_next && !hold;
  assign pslverr_d = pready_d && (static_error || zero_error);

  // Reads are never held, and an unmapped word in range already reads zero,
  // so the read data needs neither the hold nor the full error decode
  assign prdata_d = (transfer_next && !pwrite && reg_in_range) ? read_words[reg_word] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q  <= pready_d;
      pslverr_q <= pslverr_d;
      prdata_q  <= prdata_d;
    end
  end

  assign pready         = pready_q;
  assign pslverr        = pslverr_q;
  assign prdata         = prdata_q;

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign regs_in_enable = enable_q;
  assign irq            = irq_q;

  always_comb begin
    regs_cal_config = '0;
    if (CAL) begin
      regs_cal_config = '{
          enable: cal_enable_q,
          delay: delay_q,
          step: step_q,
          min_quality: min_quality_q,
          nominal: nominal_q
      };
    end
  end

endmodule

// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
