// ============================================================================
// hds_cfr_regs.sv : engine registers, coefficient bank and interrupt
// ============================================================================

// pprot is an unused port by design, waived for slang in this module only
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-port"
// verilog_format: on

module hds_cfr_regs
  import hds_cfr_pkg::*;
#(
    parameter int unsigned Stages       = 2,
    parameter int unsigned Cpgs         = 8,
    parameter int unsigned HalfLength   = 32,
    parameter int unsigned Latency      = engine_latency(Stages, HalfLength),
    parameter int unsigned ClosureEdges = closure_edges(Stages, HalfLength)
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [ApbAddrWidth-1:0] paddr,
    // pprot has no effect, and no field lies above bit 16
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ApbDataWidth-1:0] pwdata,
    input  logic [             3:0] pstrb,
    input  logic [             2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    pready,
    output logic [ApbDataWidth-1:0] prdata,
    output logic                    pslverr,

    input logic frame_strobe,

    // Control and bank
    output logic                                                        regs_top_enable,
    output logic                                                        regs_top_ptr,
    output hds_cfr_stage_cfg_t [Stages-1:0][         1:0]               regs_stage_cfg,
    output logic               [       1:0][HalfLength:0][TapWidth-1:0] regs_stage_pulse,

    // Events
    input logic                              top_regs_underflow,
    input logic                              top_regs_overflow,
    input hds_cfr_stage_event_t [Stages-1:0] stage_regs_event,

    output logic irq
);

  // ==========================================================================
  // Build checks
  // ==========================================================================
  if (Stages < 1 || Stages > MaxStages || Cpgs < 1 || Cpgs > MaxCpgs || HalfLength < 1 ||
      HalfLength > MaxHalfLength || Latency > 16'hFFFF || ClosureEdges < 2) begin : g_build_check
    $fatal(1, "hds_cfr_regs: parameters out of range");
  end

  // ==========================================================================
  // Register map
  // ==========================================================================
  localparam logic [ApbDataWidth-1:0] IdValue = 32'h4844_4346;  // "HDCF"
  localparam logic [ApbDataWidth-1:0] VersionValue = 32'h0001_0000;
  localparam logic [ApbDataWidth-1:0] BuildValue = {
    16'(Latency), 2'b00, 6'(HalfLength), 4'(Cpgs), 2'b00, 2'(Stages)
  };

  // Pages of 64 words, paddr[11:8]
  localparam int unsigned WordLsb = 2;
  localparam int unsigned WordWidth = 6;
  localparam int unsigned PageLsb = WordLsb + WordWidth;
  localparam int unsigned PageWidth = ApbAddrWidth - PageLsb;
  localparam logic [PageWidth-1:0] PageControl = 4'h0;
  localparam logic [PageWidth-1:0] PagePulseShadow = 4'h1;
  localparam logic [PageWidth-1:0] PagePulseActive = 4'h2;

  // Words of the control page
  localparam logic [WordWidth-1:0] WordId = 6'h00;
  localparam logic [WordWidth-1:0] WordVersion = 6'h01;
  localparam logic [WordWidth-1:0] WordBuild = 6'h02;
  localparam logic [WordWidth-1:0] WordCtrl = 6'h04;
  localparam logic [WordWidth-1:0] WordStatus = 6'h05;
  localparam logic [WordWidth-1:0] WordIntEn = 6'h06;
  localparam logic [WordWidth-1:0] WordBankStatus = 6'h07;
  localparam logic [WordWidth-1:0] WordOverflowCount = 6'h08;

  // Stage registers in groups of four words, the stage in the low two bits
  localparam int unsigned StageIndexWidth = 2;
  localparam int unsigned GroupWidth = WordWidth - StageIndexWidth;
  localparam logic [GroupWidth-1:0] GroupStageCount = 4'h3;
  localparam logic [GroupWidth-1:0] GroupStageShadow = 4'h4;
  localparam logic [GroupWidth-1:0] GroupStageActive = 4'h5;

  localparam int unsigned TapIndexWidth = WordWidth;
  localparam int unsigned StageSlots = 2 ** StageIndexWidth;
  localparam int unsigned TapSlots = 2 ** TapIndexWidth;

  // Control fields
  localparam int unsigned CtrlEnableBit = 0;
  localparam int unsigned CtrlArmBit = 2;
  localparam int unsigned CtrlDisarmBit = 3;

  // Bits 16:0 hold every writable field, in byte lanes 0 to 2
  localparam int unsigned FieldWidth = 17;
  localparam int unsigned LaneCount = 3;

  typedef enum logic [3:0] {
    TargetNone,
    TargetId,
    TargetVersion,
    TargetBuild,
    TargetCtrl,
    TargetStatus,
    TargetIntEn,
    TargetBankStatus,
    TargetOverflowCount,
    TargetStageCount,
    TargetStageShadow,
    TargetStageActive,
    TargetPulseShadow,
    TargetPulseActive
  } hds_cfr_regs_target_e;

  typedef struct packed {
    logic missed;
    logic swap_done;
    logic overflow;
    logic skipped;
    logic saturated;
    logic underflow;
  } hds_cfr_regs_status_t;

  localparam int unsigned StatusWidth = $bits(hds_cfr_regs_status_t);

  typedef struct packed {
    logic armed;
    logic closed;
    logic ptr;
  } hds_cfr_regs_bank_status_t;

  typedef struct packed {
    logic                     write;
    hds_cfr_regs_target_e     target;
    logic [TapIndexWidth-1:0] index;
    logic [LaneCount-1:0]     strobe;
    logic [FieldWidth-1:0]    data;
  } hds_cfr_regs_access_t;

  // ==========================================================================
  // Address decode
  // ==========================================================================
  logic                 [      PageWidth-1:0] addr_page;
  logic                 [      WordWidth-1:0] addr_word;
  logic                 [StageIndexWidth-1:0] addr_stage;
  logic                                       addr_stage_mapped;
  logic                                       addr_tap_mapped;
  hds_cfr_regs_target_e                       addr_target;
  logic                                       addr_read_only;
  logic                                       addr_shadow;

  assign addr_page = paddr[PageLsb+:PageWidth];
  assign addr_word = paddr[WordLsb+:WordWidth];
  assign addr_stage = addr_word[StageIndexWidth-1:0];
  assign addr_stage_mapped = (32'(addr_stage) < Stages);
  assign addr_tap_mapped = (32'(addr_word) <= HalfLength);

  always_comb begin
    addr_target = TargetNone;
    if (paddr[WordLsb-1:0] == '0) begin
      if (addr_page == PageControl) begin
        case (addr_word)
          WordId:            addr_target = TargetId;
          WordVersion:       addr_target = TargetVersion;
          WordBuild:         addr_target = TargetBuild;
          WordCtrl:          addr_target = TargetCtrl;
          WordStatus:        addr_target = TargetStatus;
          WordIntEn:         addr_target = TargetIntEn;
          WordBankStatus:    addr_target = TargetBankStatus;
          WordOverflowCount: addr_target = TargetOverflowCount;
          default: begin
            if (addr_stage_mapped) begin
              if (addr_word[WordWidth-1-:GroupWidth] == GroupStageCount) begin
                addr_target = TargetStageCount;
              end
              if (addr_word[WordWidth-1-:GroupWidth] == GroupStageShadow) begin
                addr_target = TargetStageShadow;
              end
              if (addr_word[WordWidth-1-:GroupWidth] == GroupStageActive) begin
                addr_target = TargetStageActive;
              end
            end
          end
        endcase
      end
      if ((addr_page == PagePulseShadow) && addr_tap_mapped) begin
        addr_target = TargetPulseShadow;
      end
      if ((addr_page == PagePulseActive) && addr_tap_mapped) begin
        addr_target = TargetPulseActive;
      end
    end
  end

  assign addr_read_only = (addr_target inside {
    TargetId,
    TargetVersion,
    TargetBuild,
    TargetBankStatus,
    TargetOverflowCount,
    TargetStageCount,
    TargetStageActive,
    TargetPulseActive
  });

  assign addr_shadow = (addr_target == TargetStageShadow) || (addr_target == TargetPulseShadow);

  // ==========================================================================
  // Transfer state
  // ==========================================================================
  logic                 pready_q;
  logic                 pslverr_q;
  hds_cfr_regs_access_t access_q;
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
          strobe: pstrb[LaneCount-1:0],
          data: pwdata[FieldWidth-1:0]
      };
    end
  end

  // pready is high only in an access phase, so it also stands for psel and penable
  assign write_done = pready_q && access_q.write && !pslverr_q;

  logic [FieldWidth-1:0] lane_mask;
  logic                  lane_any;

  assign lane_mask = {access_q.strobe[2], {8{access_q.strobe[1]}}, {8{access_q.strobe[0]}}};
  assign lane_any  = |access_q.strobe;

  // ==========================================================================
  // Control
  // ==========================================================================
  logic enable_q;
  logic ctrl_write;
  logic arm;
  logic disarm;

  assign ctrl_write = write_done && (access_q.target == TargetCtrl) && access_q.strobe[0];
  assign arm        = ctrl_write && access_q.data[CtrlArmBit];
  assign disarm     = ctrl_write && access_q.data[CtrlDisarmBit];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else if (ctrl_write) begin
      enable_q <= access_q.data[CtrlEnableBit];
    end
  end

  // ==========================================================================
  // Swap and closure
  // ==========================================================================
  // A swap decided at edge s changes the pointer at s + 1, closes the bank
  // from s and reloads the shadow at s + ClosureEdges, when it opens again.
  localparam int unsigned ClosureWidth = $clog2(ClosureEdges);
  localparam logic [ClosureWidth-1:0] ClosureLast = ClosureWidth'(ClosureEdges - 1);

  logic                    armed_q;
  logic                    armed_seen;
  logic                    swap;
  logic                    missed;
  logic                    flip_q;
  logic                    ptr_q;
  logic                    closed_q;
  logic                    closed_next;
  logic                    reload;
  logic [ClosureWidth-1:0] closure_count_q;

  // A command landing at the strobe's edge counts, and ARM wins over DISARM
  always_comb begin
    armed_seen = armed_q;
    if (disarm) begin
      armed_seen = 1'b0;
    end
    if (arm) begin
      armed_seen = 1'b1;
    end
  end

  assign swap        = frame_strobe && armed_seen && !closed_q;
  assign missed      = frame_strobe && armed_seen && closed_q;
  assign reload      = closed_q && (closure_count_q == '0);
  assign closed_next = swap || (closed_q && !reload);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q  <= 1'b0;
      flip_q   <= 1'b0;
      closed_q <= 1'b0;
    end else begin
      armed_q  <= armed_seen && !swap;
      flip_q   <= swap;
      closed_q <= closed_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptr_q <= 1'b0;
    end else if (flip_q) begin
      ptr_q <= !ptr_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closure_count_q <= '0;
    end else if (swap) begin
      closure_count_q <= ClosureLast;
    end else if (closed_q && !reload) begin
      closure_count_q <= closure_count_q - 1'b1;
    end
  end

  // ==========================================================================
  // Bank copies
  // ==========================================================================
  hds_cfr_stage_cfg_t [         1:0][  Stages-1:0]               stage_cfg_q;
  logic               [         1:0][HalfLength:0][TapWidth-1:0] pulse_q;
  hds_cfr_stage_cfg_t [  Stages-1:0]                             stage_shadow;
  hds_cfr_stage_cfg_t [  Stages-1:0]                             stage_active;
  logic               [HalfLength:0][TapWidth-1:0]               pulse_shadow;
  logic               [HalfLength:0][TapWidth-1:0]               pulse_active;

  assign stage_shadow = stage_cfg_q[!ptr_q];
  assign stage_active = stage_cfg_q[ptr_q];
  assign pulse_shadow = pulse_q[!ptr_q];
  assign pulse_active = pulse_q[ptr_q];

  // Shadow writes, merged by byte lane into the copy they land on
  logic                                     stage_write;
  logic                                     pulse_write;
  logic               [StageIndexWidth-1:0] write_stage;
  logic               [  TapIndexWidth-1:0] write_tap;
  hds_cfr_stage_cfg_t                       stage_old;
  hds_cfr_stage_cfg_t                       stage_value;
  logic               [       TapWidth-1:0] pulse_old;
  logic               [       TapWidth-1:0] pulse_value;

  assign stage_write = write_done && (access_q.target == TargetStageShadow) && lane_any;
  assign pulse_write = write_done && (access_q.target == TargetPulseShadow) && lane_any;
  assign write_stage = access_q.index[StageIndexWidth-1:0];
  assign write_tap   = access_q.index;

  always_comb begin
    stage_old = stage_shadow[0];
    pulse_old = pulse_shadow[0];
    for (int unsigned stage = 0; stage < Stages; stage++) begin
      if (32'(write_stage) == stage) begin
        stage_old = stage_shadow[stage];
      end
    end
    for (int unsigned tap = 0; tap <= HalfLength; tap++) begin
      if (32'(write_tap) == tap) begin
        pulse_old = pulse_shadow[tap];
      end
    end
  end

  assign stage_value = hds_cfr_stage_cfg_t'((FieldWidth'(stage_old) & ~lane_mask) |
                                            (access_q.data & lane_mask));
  assign pulse_value = (pulse_old & ~lane_mask[TapWidth-1:0]) |
                       (access_q.data[TapWidth-1:0] & lane_mask[TapWidth-1:0]);

  // Only the shadow is loaded, by a write while open or by the reload, which
  // copies every field of the active set
  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    logic shadow;

    assign shadow = (int'(ptr_q) != copy);

    for (genvar stage = 0; stage < Stages; stage++) begin : g_stage
      logic stage_load;

      assign stage_load = shadow && (reload || (stage_write && (32'(write_stage) == stage)));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stage_cfg_q[copy][stage] <= ResetStageCfg;
        end else if (stage_load) begin
          stage_cfg_q[copy][stage] <= reload ? stage_active[stage] : stage_value;
        end
      end
    end

    for (genvar tap = 0; tap <= HalfLength; tap++) begin : g_tap
      localparam logic [TapWidth-1:0] ResetTap = (tap == 0) ? UnitTap : '0;

      logic pulse_load;

      assign pulse_load = shadow && (reload || (pulse_write && (32'(write_tap) == tap)));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pulse_q[copy][tap] <= ResetTap;
        end else if (pulse_load) begin
          pulse_q[copy][tap] <= reload ? pulse_active[tap] : pulse_value;
        end
      end
    end
  end

  // ==========================================================================
  // Status and interrupt
  // ==========================================================================
  hds_cfr_regs_status_t status_q;
  hds_cfr_regs_status_t status_next;
  hds_cfr_regs_status_t status_set;
  hds_cfr_regs_status_t status_clear;
  hds_cfr_regs_status_t int_enable_q;
  hds_cfr_regs_status_t int_enable_next;
  hds_cfr_regs_status_t write_status;
  logic                 int_enable_write;
  logic                 irq_q;

  always_comb begin
    status_set = '{
        missed: missed,
        swap_done: flip_q,
        overflow: top_regs_overflow,
        skipped: 1'b0,
        saturated: 1'b0,
        underflow: top_regs_underflow
    };
    for (int unsigned stage = 0; stage < Stages; stage++) begin
      status_set.skipped   = status_set.skipped || stage_regs_event[stage].skipped;
      status_set.saturated = status_set.saturated || stage_regs_event[stage].saturated;
    end
  end

  // Every flag lies in byte lane 0
  assign write_status = access_q.strobe[0] ? hds_cfr_regs_status_t'(access_q.data[StatusWidth-1:0]) :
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
  // Counters
  // ==========================================================================
  logic [CountWidth-1:0] overflow_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_count_q <= '0;
    end else if (top_regs_overflow) begin
      overflow_count_q <= overflow_count_q + 1'b1;
    end
  end

  logic [Stages-1:0][CountWidth-1:0] peak_count_q;
  logic [Stages-1:0][CountWidth-1:0] skip_count_q;

  for (genvar stage = 0; stage < Stages; stage++) begin : g_count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        peak_count_q[stage] <= '0;
      end else if (stage_regs_event[stage].peak) begin
        peak_count_q[stage] <= peak_count_q[stage] + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        skip_count_q[stage] <= '0;
      end else if (stage_regs_event[stage].skipped) begin
        skip_count_q[stage] <= skip_count_q[stage] + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================
  hds_cfr_regs_bank_status_t                                      bank_status;
  logic                      [  StageSlots-1:0][ApbDataWidth-1:0] stage_count_words;
  logic                      [  StageSlots-1:0][ApbDataWidth-1:0] stage_shadow_words;
  logic                      [  StageSlots-1:0][ApbDataWidth-1:0] stage_active_words;
  logic                      [    TapSlots-1:0][    TapWidth-1:0] pulse_shadow_words;
  logic                      [    TapSlots-1:0][    TapWidth-1:0] pulse_active_words;
  logic                      [ApbDataWidth-1:0]                   read_value;

  assign bank_status = '{armed: armed_q, closed: closed_q, ptr: ptr_q};

  // Every word is formed from registers alone, so the address arrives only
  // at the final select
  always_comb begin
    stage_count_words  = '0;
    stage_shadow_words = '0;
    stage_active_words = '0;
    pulse_shadow_words = '0;
    pulse_active_words = '0;
    for (int unsigned stage = 0; stage < Stages; stage++) begin
      stage_count_words[stage]  = {skip_count_q[stage], peak_count_q[stage]};
      stage_shadow_words[stage] = 32'(stage_shadow[stage]);
      stage_active_words[stage] = 32'(stage_active[stage]);
    end
    for (int unsigned tap = 0; tap <= HalfLength; tap++) begin
      pulse_shadow_words[tap] = pulse_shadow[tap];
      pulse_active_words[tap] = pulse_active[tap];
    end
  end

  always_comb begin
    case (addr_target)
      TargetId:            read_value = IdValue;
      TargetVersion:       read_value = VersionValue;
      TargetBuild:         read_value = BuildValue;
      TargetCtrl:          read_value = 32'(enable_q);
      TargetStatus:        read_value = 32'(status_q);
      TargetIntEn:         read_value = 32'(int_enable_q);
      TargetBankStatus:    read_value = 32'(bank_status);
      TargetOverflowCount: read_value = 32'(overflow_count_q);
      TargetStageCount:    read_value = stage_count_words[addr_stage];
      TargetStageShadow:   read_value = stage_shadow_words[addr_stage];
      TargetStageActive:   read_value = stage_active_words[addr_stage];
      TargetPulseShadow:   read_value = 32'(pulse_shadow_words[addr_word]);
      TargetPulseActive:   read_value = 32'(pulse_active_words[addr_word]);
      TargetNone:          read_value = '0;
      default:             read_value = '0;
    endcase
  end

  // ==========================================================================
  // Response
  // ==========================================================================
  logic                    access_error;
  logic                    hold;
  logic                    pready_next;
  logic                    pslverr_next;
  logic [ApbDataWidth-1:0] prdata_next;
  logic [ApbDataWidth-1:0] prdata_q;

  assign access_error = (addr_target == TargetNone) || (pwrite && addr_read_only);

  // A shadow write waits while the bank is closed in its access phase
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
  assign pready           = pready_q;
  assign pslverr          = pslverr_q;
  assign prdata           = prdata_q;
  assign regs_top_enable  = enable_q;
  assign regs_top_ptr     = ptr_q;
  assign regs_stage_pulse = pulse_q;
  assign irq              = irq_q;

  for (genvar stage = 0; stage < Stages; stage++) begin : g_stage_cfg
    for (genvar copy = 0; copy < 2; copy++) begin : g_stage_copy
      assign regs_stage_cfg[stage][copy] = stage_cfg_q[copy][stage];
    end
  end

endmodule

// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
