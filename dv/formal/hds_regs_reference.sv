// ============================================================================
// hds_regs_reference.sv : register unit reference timing model
// ============================================================================

module hds_regs_reference
  import hds_pkg::*;
#(
    parameter  int unsigned LATENCY    = 6,
    localparam int unsigned AgeWidth   = 8,
    localparam int unsigned CoeffWidth = 16
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                psel,
    input  logic                                penable,
    input  logic                                pwrite,
    input  logic             [ApbAddrWidth-1:0] paddr,
    // Only the coefficient lanes and the control bits are written
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             [ApbDataWidth-1:0] pwdata,
    input  logic             [             3:0] pstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                pready,
    input  logic                                pslverr,
    input  logic                                frame_strobe,
    input  logic                                armed,
    input  logic                                gain_ptr,
    input  logic                                branch_ptr,
    input  hds_gain_bank_t                      gain_shadow,
    // The model reads only the fields that the bus writes
    /* verilator lint_off UNUSEDSIGNAL */
    input  hds_branch_bank_t                    branch_shadow,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                cal_en,
    input  logic                                update_valid,
    input  logic                                update_ready,
    output logic                                check,
    output logic                                write_land,
    output logic                                gain_land,
    output logic                                a1_land,
    output logic                                a2_land,
    output logic                                offset1_land,
    output logic                                offset2_land,
    output logic                                arm_land,
    output logic                                disarm_land,
    output logic                                cal_en_next,
    output logic                                cal_en_change_land,
    output logic                                update_land,
    output logic                                strobe_armed,
    output logic             [  CoeffWidth-1:0] written,
    output logic                                gain_ptr_q,
    output logic                                branch_ptr_q,
    output logic                                cal_en_q,
    output logic                                gain_flip,
    output logic                                branch_flip,
    output logic                                cal_en_change,
    output logic             [    AgeWidth-1:0] gain_age_q,
    output logic             [    AgeWidth-1:0] branch_age_q,
    output logic             [    AgeWidth-1:0] gain_age,
    output logic             [    AgeWidth-1:0] branch_age,
    output logic                                gain_reload,
    output logic                                branch_reload,
    output logic             [    AgeWidth-1:0] prep_left_q,
    output logic                                pending_q,
    output logic                                commit_land,
    output logic                                prep_store,
    output logic             [    AgeWidth-1:0] write_wait_q,
    output logic             [    AgeWidth-1:0] ready_wait_q,
    output logic                                armed_model_q,
    output logic                                gain_decided_q,
    output logic                                branch_decided_q,
    output logic                                gain_decide,
    output logic                                branch_decide,
    output logic                                missed_set
);

  // ==========================================================================
  // Timing of the register section
  // ==========================================================================
  localparam int unsigned PrepEdges = 50;  // landing of a1 or a2 to the store
  localparam int unsigned ReloadAge = LATENCY + 1;  // pointer change to the reload
  localparam int unsigned OpenAge = LATENCY + 2;  // first edge with the bank open again
  localparam int unsigned SwapGap = LATENCY + 3;  // pointer change to the next one
  localparam logic [AgeWidth-1:0] AgeLimit = AgeWidth'(SwapGap);

  // Datasheet addresses and control bits
  localparam logic [ApbAddrWidth-1:0] CtrlAddr = 12'h010;
  localparam logic [ApbAddrWidth-1:0] GainShadowAddr = 12'h020;
  localparam logic [ApbAddrWidth-1:0] A1ShadowAddr = 12'h030;
  localparam logic [ApbAddrWidth-1:0] A2ShadowAddr = 12'h034;
  localparam logic [ApbAddrWidth-1:0] Offset1ShadowAddr = 12'h038;
  localparam logic [ApbAddrWidth-1:0] Offset2ShadowAddr = 12'h03C;
  localparam int unsigned CalEnBit = 1;
  localparam int unsigned ArmBit = 2;
  localparam int unsigned DisarmBit = 3;

  // ==========================================================================
  // Events that land at the coming edge
  // ==========================================================================
  logic                  lanes;
  logic [CoeffWidth-1:0] lane_mask;
  logic                  ctrl_land;
  logic                  amplitude_land;

  assign write_land         = psel && penable && pready && pwrite && !pslverr;
  assign lanes              = (pstrb[1:0] != 2'b00);
  assign lane_mask          = {{8{pstrb[1]}}, {8{pstrb[0]}}};
  assign gain_land          = write_land && lanes && (paddr == GainShadowAddr);
  assign a1_land            = write_land && lanes && (paddr == A1ShadowAddr);
  assign a2_land            = write_land && lanes && (paddr == A2ShadowAddr);
  assign offset1_land       = write_land && lanes && (paddr == Offset1ShadowAddr);
  assign offset2_land       = write_land && lanes && (paddr == Offset2ShadowAddr);
  assign ctrl_land          = write_land && pstrb[0] && (paddr == CtrlAddr);
  assign arm_land           = ctrl_land && pwdata[ArmBit];
  assign disarm_land        = ctrl_land && pwdata[DisarmBit];

  // CAL_EN after the coming edge, and an update taken there that is kept
  assign cal_en_next        = ctrl_land ? pwdata[CalEnBit] : cal_en;
  assign cal_en_change_land = (cal_en_next != cal_en);
  assign update_land        = update_valid && update_ready && !cal_en_change_land;
  assign amplitude_land     = a1_land || a2_land || update_land;

  // The armed state as the strobe sees it, after a write at the same edge
  assign strobe_armed       = frame_strobe && (arm_land || (armed && !disarm_land));

  // Shadow field under the address after merging the strobed lanes
  logic [CoeffWidth-1:0] shadow_field;

  always_comb begin
    shadow_field = gain_shadow.gain;
    if (paddr == A1ShadowAddr) begin
      shadow_field = branch_shadow.a1;
    end
    if (paddr == A2ShadowAddr) begin
      shadow_field = branch_shadow.a2;
    end
    if (paddr == Offset1ShadowAddr) begin
      shadow_field = branch_shadow.offset1;
    end
    if (paddr == Offset2ShadowAddr) begin
      shadow_field = branch_shadow.offset2;
    end
  end

  assign written = (shadow_field & ~lane_mask) | (pwdata[CoeffWidth-1:0] & lane_mask);

  // ==========================================================================
  // Pointer ages: edges since each pointer last changed
  // ==========================================================================
  logic live_q;

  // check: out of reset in this and the previous cycle
  assign check = rst_n && live_q;
  assign gain_flip = check && (gain_ptr != gain_ptr_q);
  assign branch_flip = check && (branch_ptr != branch_ptr_q);
  assign cal_en_change = check && (cal_en != cal_en_q);

  assign gain_age = gain_flip ? '0 : (gain_age_q == AgeLimit) ? AgeLimit : gain_age_q + 1'b1;
  assign branch_age = branch_flip ? '0 :
      (branch_age_q == AgeLimit) ? AgeLimit : branch_age_q + 1'b1;

  assign gain_reload = (gain_age == AgeWidth'(ReloadAge));
  assign branch_reload = (branch_age == AgeWidth'(ReloadAge)) ||
      (cal_en_change && (branch_age >= AgeWidth'(OpenAge)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q       <= 1'b0;
      gain_ptr_q   <= 1'b0;
      branch_ptr_q <= 1'b0;
      cal_en_q     <= 1'b0;
      gain_age_q   <= AgeLimit;
      branch_age_q <= AgeLimit;
    end else begin
      live_q       <= 1'b1;
      gain_ptr_q   <= gain_ptr;
      branch_ptr_q <= branch_ptr;
      cal_en_q     <= cal_en;
      gain_age_q   <= gain_age;
      branch_age_q <= branch_age;
    end
  end

  // ==========================================================================
  // Preparation and pending update
  // ==========================================================================
  // Preparation runs from the landing of a1 or a2 at w to the store at w + 50
  assign commit_land = pending_q && (prep_left_q == AgeWidth'(1'b1)) && !cal_en_change_land;
  assign prep_store  = (prep_left_q == AgeWidth'(1'b1)) && !amplitude_land && !cal_en_change_land;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_left_q <= '0;
      pending_q   <= 1'b0;
    end else begin
      if (amplitude_land) begin
        prep_left_q <= AgeWidth'(PrepEdges);
      end else if (cal_en_change_land) begin
        prep_left_q <= '0;
      end else if (prep_left_q != '0) begin
        prep_left_q <= prep_left_q - 1'b1;
      end
      if (update_land) begin
        pending_q <= 1'b1;
      end else if (commit_land || cal_en_change_land) begin
        pending_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Waits of a held write and of update ready
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_wait_q <= '0;
      ready_wait_q <= '0;
    end else begin
      write_wait_q <= (psel && penable && !pready) ? write_wait_q + 1'b1 : '0;
      ready_wait_q <= (cal_en && !update_ready) ? ready_wait_q + 1'b1 : '0;
    end
  end

  // ==========================================================================
  // Swap decisions of the datasheet table
  // ==========================================================================
  // The strobe at edge s sees the APB write that lands there. A bank is open
  // when it neither swaps nor waits for its reload, and the branch shadow is
  // ready when it is open, not preparing and not being changed at s.
  logic armed_model_seen;
  logic gain_open;
  logic branch_ready_now;

  assign armed_model_seen = arm_land || (armed_model_q && !disarm_land);
  assign gain_open = (gain_age >= AgeWidth'(ReloadAge)) && !gain_decided_q;
  assign branch_ready_now = (branch_age >= AgeWidth'(ReloadAge)) && !branch_decided_q &&
      (prep_left_q == '0) && !a1_land && !a2_land && !cal_en_change_land;
  assign gain_decide = frame_strobe && armed_model_seen && gain_open &&
      (cal_en_next || branch_ready_now);
  assign branch_decide = (frame_strobe && armed_model_seen && gain_open && !cal_en_next &&
                          branch_ready_now) || commit_land;
  assign missed_set = frame_strobe && armed_model_seen && !gain_decide;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_decided_q   <= 1'b0;
      branch_decided_q <= 1'b0;
      armed_model_q    <= 1'b0;
    end else begin
      gain_decided_q   <= gain_decide;
      branch_decided_q <= branch_decide;
      armed_model_q    <= armed_model_seen && !gain_decide;
    end
  end

endmodule
