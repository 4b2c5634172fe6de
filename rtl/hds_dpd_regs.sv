// ============================================================================
// hds_dpd_regs.sv : predistorter registers, settings, status and interrupt
// ============================================================================

// pprot is an unused port by design, waived for slang in this module only
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-port"
// verilog_format: on

module hds_dpd_regs
  import hds_dpd_pkg::*;
#(
    parameter bit          Cartesian    = 1'b1,
    parameter bit          Adapt        = 1'b1,
    parameter int unsigned Latency      = path_latency(Cartesian),
    parameter int unsigned TableEntries = Entries
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [ApbAddrWidth-1:0] paddr,
    // pprot has no effect, and no field lies above bit 27
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ApbDataWidth-1:0] pwdata,
    input  logic [             3:0] pstrb,
    input  logic [             2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    pready,
    output logic [ApbDataWidth-1:0] prdata,
    output logic                    pslverr,

    input  logic frame_strobe,
    output logic irq,

    // Bank and control
    output hds_dpd_table_t     [1:0] regs_apply_table1,
    output hds_dpd_table_t     [1:0] regs_apply_table2,
    output logic                     regs_top_enable,
    output hds_dpd_regs_ctrl_t       regs_adapt_ctrl,
    output hds_dpd_settings_t        regs_adapt_settings,
    output hds_dpd_scalars_t         regs_adapt_scalars,

    // Pass requests and events
    input hds_dpd_update_regs_t update_regs_req
);

  // ==========================================================================
  // Build checks
  // ==========================================================================
  if (Latency < 1 || Latency > MaxLatency || TableEntries < 1 || TableEntries > Entries)
  begin : g_build_check
    $fatal(1, "hds_dpd_regs: parameters out of range");
  end

  // ==========================================================================
  // Register map
  // ==========================================================================
  localparam logic [ApbDataWidth-1:0] IdValue = 32'h4844_4450;  // "HDDP"
  localparam logic [ApbDataWidth-1:0] VersionValue = 32'h0001_0000;
  localparam logic [ApbDataWidth-1:0] BuildValue = {16'(Latency), 14'd0, Adapt, Cartesian};

  // Pages of 64 words, paddr[11:8]
  localparam int unsigned WordLsb = 2;
  localparam int unsigned WordWidth = 6;
  localparam int unsigned PageLsb = WordLsb + WordWidth;
  localparam int unsigned PageWidth = ApbAddrWidth - PageLsb;
  localparam logic [PageWidth-1:0] PageControl = 4'h0;
  localparam logic [PageWidth-1:0] PageTable1Shadow = 4'h1;
  localparam logic [PageWidth-1:0] PageTable2Shadow = 4'h2;
  localparam logic [PageWidth-1:0] PageTable1Active = 4'h3;
  localparam logic [PageWidth-1:0] PageTable2Active = 4'h4;

  // Words of the control page
  localparam logic [WordWidth-1:0] WordId = 6'h00;
  localparam logic [WordWidth-1:0] WordVersion = 6'h01;
  localparam logic [WordWidth-1:0] WordBuild = 6'h02;
  localparam logic [WordWidth-1:0] WordCtrl = 6'h04;
  localparam logic [WordWidth-1:0] WordStatus = 6'h05;
  localparam logic [WordWidth-1:0] WordIntEn = 6'h06;
  localparam logic [WordWidth-1:0] WordBankStatus = 6'h07;
  localparam logic [WordWidth-1:0] WordDelay = 6'h08;
  localparam logic [WordWidth-1:0] WordBlock = 6'h09;
  localparam logic [WordWidth-1:0] WordLimit = 6'h0A;
  localparam logic [WordWidth-1:0] WordQmin = 6'h0B;
  localparam logic [WordWidth-1:0] WordRefuseCount = 6'h0C;
  localparam logic [WordWidth-1:0] WordUpdateCount = 6'h0D;
  localparam logic [WordWidth-1:0] WordClampCount = 6'h0E;
  localparam logic [WordWidth-1:0] WordLastQuality = 6'h0F;
  localparam logic [WordWidth-1:0] WordLastPass = 6'h10;

  // Scalars in groups of four words, a1, a2, o1, o2
  localparam int unsigned ScalarIndexWidth = 2;
  localparam int unsigned GroupWidth = WordWidth - ScalarIndexWidth;
  localparam logic [GroupWidth-1:0] GroupScalarShadow = 4'h8;
  localparam logic [GroupWidth-1:0] GroupScalarActive = 4'hC;

  // Control fields
  localparam int unsigned CtrlEnableBit = 0;
  localparam int unsigned CtrlAdaptBit = 1;
  localparam int unsigned CtrlSwapModeBit = 2;
  localparam int unsigned CtrlArmBit = 4;
  localparam int unsigned CtrlDisarmBit = 5;

  // Bits 27:0 hold every writable field
  localparam int unsigned FieldWidth = 28;

  typedef enum logic [4:0] {
    TargetNone,
    TargetId,
    TargetVersion,
    TargetBuild,
    TargetCtrl,
    TargetStatus,
    TargetIntEn,
    TargetBankStatus,
    TargetDelay,
    TargetBlock,
    TargetLimit,
    TargetQmin,
    TargetRefuseCount,
    TargetUpdateCount,
    TargetClampCount,
    TargetLastQuality,
    TargetLastPass,
    TargetScalarShadow,
    TargetScalarActive,
    TargetTable1Shadow,
    TargetTable2Shadow,
    TargetTable1Active,
    TargetTable2Active
  } hds_dpd_regs_target_e;

  typedef struct packed {
    logic missed;
    logic swapped;
    logic limited;
    logic refused;
  } hds_dpd_regs_status_t;

  localparam int unsigned StatusWidth = $bits(hds_dpd_regs_status_t);

  typedef struct packed {
    hds_dpd_state_e state;
    logic           busy;
    logic           armed;
    logic           closed;
    logic           ptr;
  } hds_dpd_regs_bank_status_t;

  typedef struct packed {
    logic                  write;
    hds_dpd_regs_target_e  target;
    logic [WordWidth-1:0]  index;
    logic [3:0]            strobe;
    logic [FieldWidth-1:0] data;
  } hds_dpd_regs_access_t;

  // ==========================================================================
  // Requests of the pass
  // ==========================================================================
  hds_dpd_update_regs_t request;

  assign request = Adapt ? update_regs_req : '0;

  // ==========================================================================
  // Address decode
  // ==========================================================================
  logic                 [PageWidth-1:0] addr_page;
  logic                 [WordWidth-1:0] addr_word;
  hds_dpd_regs_target_e                 addr_target;
  logic                                 addr_read_only;
  logic                                 addr_shadow;
  logic                                 addr_table_shadow;

  assign addr_page = paddr[PageLsb+:PageWidth];
  assign addr_word = paddr[WordLsb+:WordWidth];

  always_comb begin
    addr_target = TargetNone;
    if (paddr[WordLsb-1:0] == '0) begin
      case (addr_page)
        PageControl: begin
          case (addr_word)
            WordId:          addr_target = TargetId;
            WordVersion:     addr_target = TargetVersion;
            WordBuild:       addr_target = TargetBuild;
            WordCtrl:        addr_target = TargetCtrl;
            WordStatus:      addr_target = TargetStatus;
            WordIntEn:       addr_target = TargetIntEn;
            WordBankStatus:  addr_target = TargetBankStatus;
            WordDelay:       addr_target = TargetDelay;
            WordBlock:       addr_target = TargetBlock;
            WordLimit:       addr_target = TargetLimit;
            WordQmin:        addr_target = TargetQmin;
            WordRefuseCount: addr_target = TargetRefuseCount;
            WordUpdateCount: addr_target = TargetUpdateCount;
            WordClampCount:  addr_target = TargetClampCount;
            WordLastQuality: addr_target = TargetLastQuality;
            WordLastPass:    addr_target = TargetLastPass;
            default: begin
              if (addr_word[WordWidth-1-:GroupWidth] == GroupScalarShadow) begin
                addr_target = TargetScalarShadow;
              end
              if (addr_word[WordWidth-1-:GroupWidth] == GroupScalarActive) begin
                addr_target = TargetScalarActive;
              end
            end
          endcase
        end
        PageTable1Shadow: addr_target = TargetTable1Shadow;
        PageTable2Shadow: addr_target = TargetTable2Shadow;
        PageTable1Active: addr_target = TargetTable1Active;
        PageTable2Active: addr_target = TargetTable2Active;
        default:          addr_target = TargetNone;
      endcase
    end
  end

  assign addr_read_only = (addr_target inside {
    TargetId,
    TargetVersion,
    TargetBuild,
    TargetBankStatus,
    TargetRefuseCount,
    TargetUpdateCount,
    TargetClampCount,
    TargetLastQuality,
    TargetLastPass,
    TargetScalarActive,
    TargetTable1Active,
    TargetTable2Active
  });

  assign addr_table_shadow = (addr_target == TargetTable1Shadow) ||
                             (addr_target == TargetTable2Shadow);
  assign addr_shadow = addr_table_shadow || (addr_target == TargetScalarShadow);

  // ==========================================================================
  // Transfer state
  // ==========================================================================
  logic                 pready_q;
  logic                 pslverr_q;
  hds_dpd_regs_access_t access_q;
  logic                 transfer_next;
  logic                 write_done;

  // The outputs are registered, so the answer for the next cycle is formed
  // in the setup phase, or in an access phase that is being held
  assign transfer_next = psel && (!penable || !pready_q);

  // Writes land from this copy of the setup phase, which the bus holds to
  // the end of the transfer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_q <= '0;
    end else if (transfer_next) begin
      access_q <= '{
          write: pwrite,
          target: addr_target,
          index: addr_word,
          strobe: pstrb,
          data: pwdata[FieldWidth-1:0]
      };
    end
  end

  // pready is high only in an access phase, so it also stands for psel and penable
  assign write_done = pready_q && access_q.write && !pslverr_q;

  // ==========================================================================
  // Control
  // ==========================================================================
  logic enable_q;
  logic adapt_q;
  logic swap_mode_q;
  logic active_q;
  logic enable_next;
  logic adapt_next;
  logic active_next;
  logic ctrl_write;
  logic arm;
  logic disarm;

  assign ctrl_write = write_done && (access_q.target == TargetCtrl) && access_q.strobe[0];
  assign arm = ctrl_write && access_q.data[CtrlArmBit];
  assign disarm = ctrl_write && access_q.data[CtrlDisarmBit];

  // Without the estimator ADAPT reads zero and ignores writes
  assign enable_next = ctrl_write ? access_q.data[CtrlEnableBit] : enable_q;
  assign adapt_next = ctrl_write ? (Adapt && access_q.data[CtrlAdaptBit]) : adapt_q;
  assign active_next = enable_next && adapt_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q    <= 1'b0;
      adapt_q     <= 1'b0;
      swap_mode_q <= 1'b0;
      active_q    <= 1'b0;
    end else begin
      enable_q <= enable_next;
      adapt_q  <= adapt_next;
      active_q <= active_next;
      if (ctrl_write) begin
        swap_mode_q <= access_q.data[CtrlSwapModeBit];
      end
    end
  end

  // ==========================================================================
  // Settings
  // ==========================================================================
  logic [    DelayWidth-1:0] delay_q;
  logic [BlockLog2Width-1:0] block_log2_q;
  logic [  StepExpWidth-1:0] step_exp_q;
  logic [ KappaExpWidth-1:0] kappa_exp_q;
  logic [   EtaExpWidth-1:0] eta_exp_q;
  logic [    LimitWidth-1:0] limit_q;
  logic [     QminWidth-1:0] qmin_q;
  logic                      delay_write;
  logic                      delay_change;
  logic                      block_write;
  logic                      limit_write;
  logic                      qmin_write;

  assign delay_write  = write_done && (access_q.target == TargetDelay) && access_q.strobe[0];
  assign delay_change = delay_write && (access_q.data[DelayWidth-1:0] != delay_q);
  assign block_write  = write_done && (access_q.target == TargetBlock);
  assign limit_write  = write_done && (access_q.target == TargetLimit);
  assign qmin_write   = write_done && (access_q.target == TargetQmin);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_q <= '0;
    end else if (delay_write) begin
      delay_q <= access_q.data[DelayWidth-1:0];
    end
  end

  // One byte lane for each field of BLOCK
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_log2_q <= ResetBlockLog2;
      step_exp_q   <= ResetStepExp;
      kappa_exp_q  <= ResetKappaExp;
      eta_exp_q    <= ResetEtaExp;
    end else if (block_write) begin
      if (access_q.strobe[0]) begin
        block_log2_q <= access_q.data[BlockLog2Width-1:0];
      end
      if (access_q.strobe[1]) begin
        step_exp_q <= access_q.data[8+:StepExpWidth];
      end
      if (access_q.strobe[2]) begin
        kappa_exp_q <= access_q.data[16+:KappaExpWidth];
      end
      if (access_q.strobe[3]) begin
        eta_exp_q <= access_q.data[24+:EtaExpWidth];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_q <= ResetLimit;
      qmin_q  <= ResetQmin;
    end else begin
      if (limit_write && access_q.strobe[0]) begin
        limit_q[7:0] <= access_q.data[7:0];
      end
      if (limit_write && access_q.strobe[1]) begin
        limit_q[LimitWidth-1:8] <= access_q.data[LimitWidth-1:8];
      end
      if (qmin_write && access_q.strobe[0]) begin
        qmin_q[7:0] <= access_q.data[7:0];
      end
      if (qmin_write && access_q.strobe[1]) begin
        qmin_q[QminWidth-1:8] <= access_q.data[QminWidth-1:8];
      end
    end
  end

  // ==========================================================================
  // Bank
  // ==========================================================================
  logic                   write_lanes;
  logic                   scalar_write;
  logic                   table1_write;
  logic                   table2_write;
  hds_dpd_scalars_t [1:0] scalars;
  logic                   restart;
  logic                   published;
  logic                   discarded;
  logic                   ptr;
  logic                   closed;
  logic                   closed_next;
  logic                   close;
  logic                   reload;
  logic                   armed;
  logic                   swapped;
  logic                   missed;
  logic                   update;

  assign write_lanes  = |access_q.strobe[2:0];
  assign scalar_write = write_done && (access_q.target == TargetScalarShadow) && write_lanes;
  assign table1_write = write_done && (access_q.target == TargetTable1Shadow) && write_lanes;
  assign table2_write = write_done && (access_q.target == TargetTable2Shadow) && write_lanes;

  hds_dpd_regs_bank #(
      .TableEntries(TableEntries)
  ) u_bank (
      .clk                  (clk),
      .rst_n                (rst_n),
      .frame_strobe         (frame_strobe),
      .apb_bank_scalar_write(scalar_write),
      .apb_bank_table1_write(table1_write),
      .apb_bank_table2_write(table2_write),
      .apb_bank_index       (access_q.index),
      .apb_bank_strobe      (access_q.strobe[2:0]),
      .apb_bank_data        (access_q.data[EntryWidth-1:0]),
      .apb_bank_arm         (arm),
      .apb_bank_disarm      (disarm),
      .apb_bank_delay_change(delay_change),
      .apb_bank_active      (active_q),
      .apb_bank_active_next (active_next),
      .update_regs_req      (request),
      .regs_apply_table1    (regs_apply_table1),
      .regs_apply_table2    (regs_apply_table2),
      .bank_apb_scalars     (scalars),
      .bank_apb_restart     (restart),
      .bank_apb_published   (published),
      .bank_apb_discarded   (discarded),
      .bank_apb_ptr         (ptr),
      .bank_apb_closed      (closed),
      .bank_apb_closed_next (closed_next),
      .bank_apb_close       (close),
      .bank_apb_reload      (reload),
      .bank_apb_armed       (armed),
      .bank_apb_swapped     (swapped),
      .bank_apb_missed      (missed),
      .bank_apb_update      (update)
  );

  // ==========================================================================
  // Status and interrupt
  // ==========================================================================
  hds_dpd_regs_status_t status_q;
  hds_dpd_regs_status_t status_next;
  hds_dpd_regs_status_t status_set;
  hds_dpd_regs_status_t status_clear;
  hds_dpd_regs_status_t int_enable_q;
  hds_dpd_regs_status_t int_enable_next;
  hds_dpd_regs_status_t write_status;
  logic                 refused;
  logic                 limited;
  logic                 int_enable_write;
  logic                 irq_q;

  assign refused = request.decided && request.refused;
  assign limited = request.pass_done && (request.clamped != '0);

  assign status_set = '{missed: missed, swapped: swapped, limited: limited, refused: refused};

  // Every flag lies in byte lane 0
  assign write_status = access_q.strobe[0] ? hds_dpd_regs_status_t'(access_q.data[StatusWidth-1:0]) :
                                             '0;
  assign status_clear = (write_done && (access_q.target == TargetStatus)) ? write_status : '0;

  // A set at the edge of its clear wins
  assign status_next = (status_q & ~status_clear) | status_set;

  assign int_enable_write = write_done && (access_q.target == TargetIntEn) && access_q.strobe[0];
  assign int_enable_next = int_enable_write ? write_status : int_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_enable_q <= '0;
    end else if (int_enable_write) begin
      int_enable_q <= int_enable_next;
    end
  end

  // irq is formed from the next flags and enables, so it changes with them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
      irq_q    <= 1'b0;
    end else begin
      status_q <= status_next;
      irq_q    <= |(status_next & int_enable_next);
    end
  end

  // ==========================================================================
  // Counters and results
  // ==========================================================================
  logic            [   CounterWidth-1:0] refuse_count_q;
  logic            [   CounterWidth-1:0] update_count_q;
  logic            [   CounterWidth-1:0] clamp_count_q;
  logic            [   QualityWidth-1:0] last_quality_q;
  logic            [ClampCountWidth-1:0] last_clamped_q;
  hds_dpd_reason_e                       last_reason_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refuse_count_q <= '0;
      update_count_q <= '0;
      clamp_count_q  <= '0;
    end else begin
      if (refused) begin
        refuse_count_q <= refuse_count_q + 1'b1;
      end
      if (update) begin
        update_count_q <= update_count_q + 1'b1;
      end
      if (limited) begin
        clamp_count_q <= clamp_count_q + 1'b1;
      end
    end
  end

  // An energy refusal reports no quality
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_quality_q <= '0;
      last_reason_q  <= ReasonNone;
    end else if (request.decided) begin
      last_quality_q <= (refused && (request.reason == ReasonEnergy)) ? '0 : request.quality;
      last_reason_q  <= refused ? request.reason : ReasonNone;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_clamped_q <= '0;
    end else if (request.pass_done) begin
      last_clamped_q <= request.clamped;
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================
  hds_dpd_regs_bank_status_t                                  bank_status;
  hds_dpd_table_t                                             table1_shadow;
  hds_dpd_table_t                                             table2_shadow;
  hds_dpd_table_t                                             table1_active;
  hds_dpd_table_t                                             table2_active;
  logic                      [             3:0][AmpWidth-1:0] scalar_shadow_words;
  logic                      [             3:0][AmpWidth-1:0] scalar_active_words;
  logic                      [ApbDataWidth-1:0]               read_value;

  assign bank_status = '{
          state: request.state,
          busy: request.busy,
          armed: armed,
          closed: closed,
          ptr: ptr
      };

  assign table1_shadow = regs_apply_table1[!ptr];
  assign table2_shadow = regs_apply_table2[!ptr];
  assign table1_active = regs_apply_table1[ptr];
  assign table2_active = regs_apply_table2[ptr];

  assign scalar_shadow_words = {
    scalars[!ptr].o2, scalars[!ptr].o1, scalars[!ptr].a2, scalars[!ptr].a1
  };
  assign scalar_active_words = {scalars[ptr].o2, scalars[ptr].o1, scalars[ptr].a2, scalars[ptr].a1};

  // Bits 31:24 of an entry read as its sign
  function automatic logic [ApbDataWidth-1:0] entry_word(hds_dpd_entry_t entry);
    return {{(ApbDataWidth - EntryWidth) {entry[EntryWidth-1]}}, entry};
  endfunction

  // Every word is formed from registers alone, so the address arrives only
  // at the final select
  always_comb begin
    case (addr_target)
      TargetId:           read_value = IdValue;
      TargetVersion:      read_value = VersionValue;
      TargetBuild:        read_value = BuildValue;
      TargetCtrl:         read_value = 32'({swap_mode_q, adapt_q, enable_q});
      TargetStatus:       read_value = 32'(status_q);
      TargetIntEn:        read_value = 32'(int_enable_q);
      TargetBankStatus:   read_value = 32'(bank_status);
      TargetDelay:        read_value = 32'(delay_q);
      TargetBlock: begin
        read_value = {4'd0, eta_exp_q, 5'd0, kappa_exp_q, 5'd0, step_exp_q, 3'd0, block_log2_q};
      end
      TargetLimit:        read_value = 32'(limit_q);
      TargetQmin:         read_value = 32'(qmin_q);
      TargetRefuseCount:  read_value = 32'(refuse_count_q);
      TargetUpdateCount:  read_value = 32'(update_count_q);
      TargetClampCount:   read_value = 32'(clamp_count_q);
      TargetLastQuality:  read_value = 32'(last_quality_q);
      TargetLastPass:     read_value = 32'({last_reason_q, 1'b0, last_clamped_q});
      TargetScalarShadow: read_value = 32'(scalar_shadow_words[addr_word[1:0]]);
      TargetScalarActive: read_value = 32'(scalar_active_words[addr_word[1:0]]);
      TargetTable1Shadow: read_value = entry_word(table1_shadow[addr_word]);
      TargetTable2Shadow: read_value = entry_word(table2_shadow[addr_word]);
      TargetTable1Active: read_value = entry_word(table1_active[addr_word]);
      TargetTable2Active: read_value = entry_word(table2_active[addr_word]);
      TargetNone:         read_value = '0;
      default:            read_value = '0;
    endcase
  end

  // ==========================================================================
  // Response
  // ==========================================================================
  logic                    block_error;
  logic                    table_error;
  logic                    access_error;
  logic                    hold;
  logic                    pready_next;
  logic                    pslverr_next;
  logic [ApbDataWidth-1:0] prdata_next;
  logic [ApbDataWidth-1:0] prdata_q;

  // BLOCK is checked as it would be after the write, and the pass owns the
  // shadow tables while adaptation is active
  assign block_error = (addr_target == TargetBlock) && pstrb[0] &&
      ((32'(pwdata[BlockLog2Width-1:0]) < BlockLog2Min) ||
       (32'(pwdata[BlockLog2Width-1:0]) > BlockLog2Max));
  assign table_error = addr_table_shadow && active_q;
  assign access_error = (addr_target == TargetNone) ||
      (pwrite && (addr_read_only || block_error || table_error));

  // Any write to a shadow register waits while the shadow is closed in its
  // access phase, whatever its lanes and whether it will end in an error
  assign hold = pwrite && addr_shadow && closed_next;

  assign pready_next = transfer_next && !hold;
  assign pslverr_next = pready_next && access_error;
  assign prdata_next = (transfer_next && !pwrite) ? read_value : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q  <= pready_next;
      pslverr_q <= pslverr_next;
      prdata_q  <= prdata_next;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign pready = pready_q;
  assign pslverr = pslverr_q;
  assign prdata = prdata_q;
  assign irq = irq_q;
  assign regs_top_enable = enable_q;

  assign regs_adapt_ctrl = '{
          active: active_q,
          restart: restart,
          published: published,
          discarded: discarded,
          ptr: ptr
      };

  assign regs_adapt_settings = '{
          swap_on_strobe: swap_mode_q,
          delay: delay_q,
          block_log2: block_log2_q,
          step_exp: step_exp_q,
          kappa_exp: kappa_exp_q,
          eta_exp: eta_exp_q,
          limit: limit_q,
          qmin: qmin_q
      };

  assign regs_adapt_scalars = scalars[ptr];

endmodule

// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
