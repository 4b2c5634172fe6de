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
  localparam int unsigned SumIndexWidth = 4;

  // ==========================================================================
  // Address decode
  // ==========================================================================
  hds_regs_reg_e                     reg_sel;
  logic          [SumIndexWidth-1:0] sum_index;
  logic                              sum_high;

  // Sums are two words apart from 0x080, LO first
  assign sum_index = paddr[SumIndexWidth+2:3];
  assign sum_high  = paddr[2];

  always_comb begin
    reg_sel = RegNone;
    case (paddr)
      AddrId:            reg_sel = RegId;
      AddrVersion:       reg_sel = RegVersion;
      AddrBuild:         reg_sel = RegBuild;
      AddrCtrl:          reg_sel = RegCtrl;
      AddrStatus:        reg_sel = RegStatus;
      AddrIntEn:         reg_sel = RegIntEn;
      AddrBankStatus:    reg_sel = RegBankStatus;
      AddrGainShadow:    reg_sel = RegGainShadow;
      AddrGainActive:    reg_sel = RegGainActive;
      AddrA1Shadow:      reg_sel = RegA1Shadow;
      AddrA2Shadow:      reg_sel = RegA2Shadow;
      AddrOffset1Shadow: reg_sel = RegOffset1Shadow;
      AddrOffset2Shadow: reg_sel = RegOffset2Shadow;
      AddrA1Active:      reg_sel = RegA1Active;
      AddrA2Active:      reg_sel = RegA2Active;
      AddrOffset1Active: reg_sel = RegOffset1Active;
      AddrOffset2Active: reg_sel = RegOffset2Active;
      AddrCalCfg:        reg_sel = RegCalCfg;
      AddrCalQmin:       reg_sel = RegCalQmin;
      AddrCalNom:        reg_sel = RegCalNom;
      AddrCalQuality:    reg_sel = RegCalQuality;
      AddrCalGain1:      reg_sel = RegCalGain1;
      AddrCalGain2:      reg_sel = RegCalGain2;
      AddrCalCount:      reg_sel = RegCalCount;
      default: begin
        if ((paddr >= AddrSumFirst) && (paddr <= AddrSumLast) && (paddr[1:0] == 2'b00)) begin
          reg_sel = RegSum;
        end
      end
    endcase
  end

  logic read_only;
  logic branch_field;
  logic amplitude_field;
  logic bank_target_gain;
  logic cal_setting;

  assign read_only = reg_sel inside {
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
    RegCalCount,
    RegSum
  };

  assign branch_field = (reg_sel == RegA1Shadow) || (reg_sel == RegA2Shadow) ||
                        (reg_sel == RegOffset1Shadow) || (reg_sel == RegOffset2Shadow);
  assign amplitude_field = (reg_sel == RegA1Shadow) || (reg_sel == RegA2Shadow);
  assign bank_target_gain = (reg_sel == RegGainShadow);
  assign cal_setting = (reg_sel == RegCalCfg) || (reg_sel == RegCalQmin) || (reg_sel == RegCalNom);

  // ==========================================================================
  // Transfer state
  // ==========================================================================
  logic                    pready_q;
  logic                    pslverr_q;
  logic [ApbDataWidth-1:0] prdata_q;
  logic [  CoeffWidth-1:0] lane_mask;
  logic                    transfer_next;
  logic                    write_done;

  assign lane_mask = {{8{pstrb[1]}}, {8{pstrb[0]}}};

  // Outputs are registered, so the next cycle's answer is formed now
  assign transfer_next = psel && (!penable || !pready_q);
  assign write_done    = psel && penable && pready_q && pwrite && !pslverr_q;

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
  logic                              irq_q;
  logic             [DelayWidth-1:0] delay_q;
  logic             [ StepWidth-1:0] step_q;
  logic             [          15:0] min_quality_q;
  logic             [  AmpWidth-1:0] nominal_q;
  logic                              ctrl_write;
  logic                              arm;
  logic                              disarm;

  assign ctrl_write = write_done && (reg_sel == RegCtrl) && pstrb[0];
  assign arm        = ctrl_write && pwdata[CtrlArmBit];
  assign disarm     = ctrl_write && pwdata[CtrlDisarmBit];

  always_comb begin
    cal_enable_d = cal_enable_q;
    if (CAL && ctrl_write) begin
      cal_enable_d = pwdata[CtrlCalEnBit];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q     <= 1'b0;
      cal_enable_q <= 1'b0;
    end else if (ctrl_write) begin
      enable_q     <= pwdata[CtrlEnableBit];
      cal_enable_q <= cal_enable_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_q <= ResetDelay;
    end else if (write_done && (reg_sel == RegCalCfg) && pstrb[0]) begin
      delay_q <= pwdata[DelayWidth-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= ResetStep;
    end else if (write_done && (reg_sel == RegCalCfg) && pstrb[1]) begin
      step_q <= pwdata[StepLsb+:StepWidth];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_quality_q <= ResetQmin;
    end else if (write_done && (reg_sel == RegCalQmin)) begin
      min_quality_q <= (min_quality_q & ~lane_mask) | (pwdata[15:0] & lane_mask);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nominal_q <= ResetNominal;
    end else if (write_done && (reg_sel == RegCalNom)) begin
      nominal_q <= (nominal_q & ~lane_mask) | (pwdata[15:0] & lane_mask);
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

  // Shadow field under the address, and its bank write
  always_comb begin
    shadow_field = '0;
    field        = FieldNone;
    if (reg_sel == RegGainShadow) begin
      shadow_field = gain_shadow.gain;
      field        = FieldGain;
    end
    if (reg_sel == RegA1Shadow) begin
      shadow_field = branch_shadow.a1;
      field        = FieldA1;
    end
    if (reg_sel == RegA2Shadow) begin
      shadow_field = branch_shadow.a2;
      field        = FieldA2;
    end
    if (reg_sel == RegOffset1Shadow) begin
      shadow_field = branch_shadow.offset1;
      field        = FieldOffset1;
    end
    if (reg_sel == RegOffset2Shadow) begin
      shadow_field = branch_shadow.offset2;
      field        = FieldOffset2;
    end
  end

  // A write without a strobe in lanes 0 and 1 leaves the bank alone
  assign bank_write.field = (write_done && (pstrb[1:0] != 2'b00)) ? field : FieldNone;
  assign bank_write.value = (shadow_field & ~lane_mask) | (pwdata[15:0] & lane_mask);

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

  assign status_lanes = hds_regs_status_t'({pstrb[1], {8{pstrb[0]}}});
  assign status_data  = hds_regs_status_t'(pwdata[StatusWidth-1:0]);

  always_comb begin
    status_clear = '0;
    int_enable_d = int_enable_q;
    if (write_done && (reg_sel == RegStatus)) begin
      status_clear = status_data & status_lanes;
    end
    if (write_done && (reg_sel == RegIntEn)) begin
      int_enable_d = (int_enable_q & ~status_lanes) | (status_data & status_lanes);
    end
  end

  // A set in the same cycle as its clear wins
  assign status_d = (status_q & ~status_clear) | status_set;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q     <= '0;
      int_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      status_q     <= status_d;
      int_enable_q <= int_enable_d;
      irq_q        <= |(status_d & int_enable_d);
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================
  logic [ApbDataWidth-1:0] read_value;
  logic [    SumWidth-1:0] sum_word;

  always_comb begin
    case (sum_index)
      4'd0:    sum_word = cal_regs_sums.r11;
      4'd1:    sum_word = cal_regs_sums.r22;
      4'd2:    sum_word = cal_regs_sums.r12_re;
      4'd3:    sum_word = cal_regs_sums.r12_im;
      4'd4:    sum_word = cal_regs_sums.p1_re;
      4'd5:    sum_word = cal_regs_sums.p1_im;
      4'd6:    sum_word = cal_regs_sums.p2_re;
      4'd7:    sum_word = cal_regs_sums.p2_im;
      4'd8:    sum_word = cal_regs_sums.eyy;
      default: sum_word = '0;
    endcase
  end

  always_comb begin
    read_value = '0;
    case (reg_sel)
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
      RegCalCfg:        read_value = 32'({step_q, delay_q});
      RegCalQmin:       read_value = 32'(min_quality_q);
      RegCalNom:        read_value = 32'(nominal_q);
      RegCalQuality:    read_value = 32'({cal_regs_result.reason, cal_regs_result.quality});
      RegCalGain1: begin
        read_value = {cal_regs_result.gain1_angle, cal_regs_result.gain1_mag};
      end
      RegCalGain2: begin
        read_value = {cal_regs_result.gain2_angle, cal_regs_result.gain2_mag};
      end
      RegCalCount: begin
        read_value = {cal_regs_result.refused, cal_regs_result.accepted};
      end
      RegSum: begin
        if (sum_high) begin
          read_value = 32'(sum_word[SumWidth-1:ApbDataWidth]);
        end else begin
          read_value = sum_word[ApbDataWidth-1:0];
        end
      end
      RegNone:          read_value = '0;
      default:          read_value = '0;
    endcase

    // Calibration registers read as zero without calibration
    if (!CAL && (cal_setting || (reg_sel == RegCalQuality) || (reg_sel == RegCalGain1) ||
                 (reg_sel == RegCalGain2) || (reg_sel == RegCalCount) || (reg_sel == RegSum))) begin
      read_value = '0;
    end
  end

  // ==========================================================================
  // Response
  // ==========================================================================
  logic                    static_error;
  logic                    hold;
  logic                    zero_error;
  logic [    AmpWidth-1:0] amplitude_next;
  logic [    AmpWidth-1:0] amplitude_merged;
  logic                    pready_d;
  logic                    pslverr_d;
  logic [ApbDataWidth-1:0] prdata_d;

  always_comb begin
    static_error = (reg_sel == RegNone);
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

  assign amplitude_next = (reg_sel == RegA1Shadow) ? a1_next : a2_next;
  assign amplitude_merged = (amplitude_next & ~lane_mask) | (pwdata[15:0] & lane_mask);
  assign zero_error = pwrite && amplitude_field && (amplitude_merged == '0);

  assign pready_d = transfer_next && !hold;
  assign pslverr_d = pready_d && (static_error || zero_error);
  assign prdata_d = (pready_d && !pwrite && !static_error) ? read_value : '0;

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
