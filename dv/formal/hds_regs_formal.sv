// ============================================================================
// hds_regs_formal.sv : formal harness of the register unit
// ============================================================================

module hds_regs_formal
  import hds_pkg::*;
#(
    parameter bit          CAL     = 1'b1,
    parameter int unsigned LATENCY = 6
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               psel,
    input logic                               penable,
    input logic                               pwrite,
    input logic            [ApbAddrWidth-1:0] paddr,
    input logic            [ApbDataWidth-1:0] pwdata,
    input logic            [             3:0] pstrb,
    input logic            [             2:0] pprot,
    input logic                               frame_strobe,
    input logic                               in_regs_underflow,
    input logic                               in_regs_saturated,
    input logic                               polar_regs_upper,
    input logic                               polar_regs_lower,
    input hds_cal_update_t                    cal_regs_update,
    input logic                               cal_regs_update_valid,
    input hds_cal_result_t                    cal_regs_result,
    input hds_cal_event_t                     cal_regs_event,
    input hds_cal_sums_t                      cal_regs_sums
);

  // ==========================================================================
  // Timing of the register section
  // ==========================================================================
  localparam int unsigned AgeWidth = 8;
  localparam int unsigned PrepEdges = 50;  // landing of a1 or a2 to the store
  localparam int unsigned ReloadAge = LATENCY + 1;  // pointer change to the reload
  localparam int unsigned OpenAge = LATENCY + 2;  // first edge with the bank open again
  localparam int unsigned SwapGap = LATENCY + 3;  // pointer change to the next one
  localparam int unsigned WriteWaitMax = LATENCY + 2;  // wait cycles of a held write
  localparam int unsigned ReadyWaitMax = LATENCY + 52;  // cycles without update ready
  localparam logic [AgeWidth-1:0] AgeLimit = AgeWidth'(SwapGap);
  localparam int unsigned CoeffWidth = 16;

  // Datasheet addresses and control bits
  localparam logic [ApbAddrWidth-1:0] GainShadowAddr = 12'h020;
  localparam logic [ApbAddrWidth-1:0] A1ShadowAddr = 12'h030;
  localparam logic [ApbAddrWidth-1:0] A2ShadowAddr = 12'h034;
  localparam logic [ApbAddrWidth-1:0] Offset1ShadowAddr = 12'h038;
  localparam logic [ApbAddrWidth-1:0] Offset2ShadowAddr = 12'h03C;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  logic                                pready;
  logic                                pslverr;
  logic             [ApbDataWidth-1:0] prdata;
  logic                                regs_in_enable;
  logic                                gain_ptr;
  logic                                branch_ptr;
  hds_gain_bank_t   [             1:0] gain_bank;
  hds_branch_bank_t [             1:0] branch_bank;
  hds_cal_config_t                     cal_config;
  logic                                update_ready;
  logic                                irq;

  hds_regs #(
      .CARTESIAN(1'b1),
      .CAL      (CAL),
      .LATENCY  (LATENCY)
  ) u_regs (
      .clk                  (clk),
      .rst_n                (rst_n),
      .psel                 (psel),
      .penable              (penable),
      .pwrite               (pwrite),
      .paddr                (paddr),
      .pwdata               (pwdata),
      .pstrb                (pstrb),
      .pprot                (pprot),
      .pready               (pready),
      .prdata               (prdata),
      .pslverr              (pslverr),
      .frame_strobe         (frame_strobe),
      .regs_in_enable       (regs_in_enable),
      .regs_in_gain_ptr     (gain_ptr),
      .regs_in_branch_ptr   (branch_ptr),
      .regs_path_gain_bank  (gain_bank),
      .regs_path_branch_bank(branch_bank),
      .in_regs_underflow    (in_regs_underflow),
      .in_regs_saturated    (in_regs_saturated),
      .polar_regs_upper     (polar_regs_upper),
      .polar_regs_lower     (polar_regs_lower),
      .regs_cal_config      (cal_config),
      .cal_regs_update      (cal_regs_update),
      .cal_regs_update_valid(cal_regs_update_valid),
      .regs_cal_update_ready(update_ready),
      .cal_regs_result      (cal_regs_result),
      .cal_regs_event       (cal_regs_event),
      .cal_regs_sums        (cal_regs_sums),
      .irq                  (irq)
  );

  // ==========================================================================
  // Reference timing model
  // ==========================================================================
  logic                              armed;
  hds_gain_bank_t                    gain_shadow;
  hds_branch_bank_t                  branch_shadow;
  logic                              check;
  logic                              write_land;
  logic                              gain_land;
  logic                              a1_land;
  logic                              a2_land;
  logic                              offset1_land;
  logic                              offset2_land;
  logic                              arm_land;
  logic                              disarm_land;
  logic                              cal_en_next;
  logic                              update_land;
  logic                              strobe_armed;
  logic             [CoeffWidth-1:0] written;
  logic                              gain_ptr_q;
  logic                              branch_ptr_q;
  logic                              cal_en_q;
  logic                              gain_flip;
  logic                              branch_flip;
  logic                              cal_en_change;
  logic             [  AgeWidth-1:0] gain_age_q;
  logic             [  AgeWidth-1:0] branch_age_q;
  logic             [  AgeWidth-1:0] gain_age;
  logic             [  AgeWidth-1:0] branch_age;
  logic                              reload_gain;
  logic                              reload_branch;
  logic             [  AgeWidth-1:0] prep_left_q;
  logic                              pending_q;
  logic                              commit_land;
  logic                              prep_store;
  logic             [  AgeWidth-1:0] write_wait_q;
  logic             [  AgeWidth-1:0] ready_wait_q;
  logic                              armed_model_q;
  logic                              gain_decided_q;
  logic                              branch_decided_q;
  logic                              missed_set;

  assign armed         = u_regs.u_bank.armed_q;
  assign gain_shadow   = gain_bank[!gain_ptr];
  assign branch_shadow = branch_bank[!branch_ptr];

  hds_regs_reference #(
      .LATENCY(LATENCY)
  ) u_reference (
      .clk               (clk),
      .rst_n             (rst_n),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pready            (pready),
      .pslverr           (pslverr),
      .frame_strobe      (frame_strobe),
      .armed             (armed),
      .gain_ptr          (gain_ptr),
      .branch_ptr        (branch_ptr),
      .gain_shadow       (gain_shadow),
      .branch_shadow     (branch_shadow),
      .cal_en            (cal_config.enable),
      .update_valid      (cal_regs_update_valid),
      .update_ready      (update_ready),
      .check             (check),
      .write_land        (write_land),
      .gain_land         (gain_land),
      .a1_land           (a1_land),
      .a2_land           (a2_land),
      .offset1_land      (offset1_land),
      .offset2_land      (offset2_land),
      .arm_land          (arm_land),
      .disarm_land       (disarm_land),
      .cal_en_next       (cal_en_next),
      .cal_en_change_land(),
      .update_land       (update_land),
      .strobe_armed      (strobe_armed),
      .written           (written),
      .gain_ptr_q        (gain_ptr_q),
      .branch_ptr_q      (branch_ptr_q),
      .cal_en_q          (cal_en_q),
      .gain_flip         (gain_flip),
      .branch_flip       (branch_flip),
      .cal_en_change     (cal_en_change),
      .gain_age_q        (gain_age_q),
      .branch_age_q      (branch_age_q),
      .gain_age          (gain_age),
      .branch_age        (branch_age),
      .gain_reload       (reload_gain),
      .branch_reload     (reload_branch),
      .prep_left_q       (prep_left_q),
      .pending_q         (pending_q),
      .commit_land       (commit_land),
      .prep_store        (prep_store),
      .write_wait_q      (write_wait_q),
      .ready_wait_q      (ready_wait_q),
      .armed_model_q     (armed_model_q),
      .gain_decided_q    (gain_decided_q),
      .branch_decided_q  (branch_decided_q),
      .gain_decide       (),
      .branch_decide     (),
      .missed_set        (missed_set)
  );

  // ==========================================================================
  // Reset history
  // ==========================================================================
  // The proof starts in reset, which the initial value of this flag forces
  logic first_q = 1'b1;
  logic live2_q;
  logic check2;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live2_q <= 1'b0;
    end else begin
      live2_q <= check;
    end
  end

  // check2: out of reset also in the cycle before the previous one
  assign check2 = check && live2_q;

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
  end

  // ==========================================================================
  // APB master
  // ==========================================================================
  logic                    setup;
  logic                    access;
  logic                    done;
  logic                    setup_q;
  logic                    wait_q;
  logic                    done_q;
  logic [ApbAddrWidth-1:0] paddr_q;
  logic                    pwrite_q;
  logic [ApbDataWidth-1:0] pwdata_q;
  logic [             3:0] pstrb_q;

  assign setup  = psel && !penable;
  assign access = psel && penable;
  assign done   = access && pready;

  always_ff @(posedge clk) begin
    setup_q  <= setup;
    wait_q   <= access && !pready;
    done_q   <= done;
    paddr_q  <= paddr;
    pwrite_q <= pwrite;
    pwdata_q <= pwdata;
    pstrb_q  <= pstrb;
  end

  always_comb begin
    if (penable) begin
      assume (psel);
    end
    if (check && (setup_q || wait_q)) begin
      assume (access && (paddr == paddr_q) && (pwrite == pwrite_q) && (pwdata == pwdata_q) &&
              (pstrb == pstrb_q));
    end
    if (rst_n && penable) begin
      assume (check && (setup_q || wait_q));
    end
    if (check && done_q) begin
      assume (!penable);
    end
  end

  // ==========================================================================
  // Calibration unit, as its handshake is documented
  // ==========================================================================
  logic            offer_q;
  logic            taken_q;
  hds_cal_update_t offered_q;

  always_ff @(posedge clk) begin
    offer_q   <= cal_regs_update_valid;
    taken_q   <= cal_regs_update_valid && update_ready;
    offered_q <= cal_regs_update;
  end

  always_comb begin
    if (!rst_n || !cal_config.enable || !CAL) begin
      assume (!cal_regs_update_valid);
    end
    if (cal_regs_update_valid) begin
      assume ((cal_regs_update.a1 != '0) && (cal_regs_update.a2 != '0));
    end
    if (check && offer_q && !taken_q && cal_config.enable) begin
      assume (cal_regs_update_valid && (cal_regs_update == offered_q));
    end
    if (check && taken_q) begin
      assume (!cal_regs_update_valid);
    end
  end

  // ==========================================================================
  // Previous cycle
  // ==========================================================================
  hds_gain_bank_t   [           1:0] gain_bank_q;
  hds_branch_bank_t [           1:0] branch_bank_q;
  logic                              armed_q;
  logic                              armed_qq;
  logic                              gain_land_q;
  logic                              a1_land_q;
  logic                              a2_land_q;
  logic                              offset1_land_q;
  logic                              offset2_land_q;
  logic                              update_land_q;
  logic                              disarm_only_q;
  logic                              disarm_only_qq;
  logic                              prep_store_q;
  logic             [CoeffWidth-1:0] written_q;
  hds_cal_update_t                   update_q;
  logic                              strobe_gain_q;
  logic                              strobe_gain_qq;
  logic                              strobe_branch_q;
  logic                              strobe_branch_qq;
  logic                              commit_q;
  logic                              commit_qq;
  logic                              ready_q;

  always_ff @(posedge clk) begin
    gain_bank_q      <= gain_bank;
    branch_bank_q    <= branch_bank;
    armed_q          <= armed;
    armed_qq         <= armed_q;
    gain_land_q      <= gain_land;
    a1_land_q        <= a1_land;
    a2_land_q        <= a2_land;
    offset1_land_q   <= offset1_land;
    offset2_land_q   <= offset2_land;
    update_land_q    <= update_land;
    disarm_only_q    <= disarm_land && !arm_land;
    disarm_only_qq   <= disarm_only_q;
    prep_store_q     <= prep_store;
    written_q        <= written;
    update_q         <= cal_regs_update;
    strobe_gain_q    <= strobe_armed;
    strobe_gain_qq   <= strobe_gain_q;
    strobe_branch_q  <= strobe_armed && !cal_en_next;
    strobe_branch_qq <= strobe_branch_q;
    commit_q         <= commit_land;
    commit_qq        <= commit_q;
    ready_q          <= update_ready;
  end

  // ==========================================================================
  // Swap decisions against the datasheet table
  // ==========================================================================
  logic gain_decided_qq;
  logic branch_decided_qq;
  logic missed_q;
  logic missed_status_q;
  logic swap_done_status_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_decided_qq   <= 1'b0;
      branch_decided_qq <= 1'b0;
      missed_q          <= 1'b0;
    end else begin
      gain_decided_qq   <= gain_decided_q;
      branch_decided_qq <= branch_decided_q;
      missed_q          <= missed_set;
    end
  end

  always_ff @(posedge clk) begin
    missed_status_q    <= u_regs.status_q.missed;
    swap_done_status_q <= u_regs.status_q.swap_done;
  end


  always_comb begin
    if (rst_n) begin
      assert (armed == armed_model_q);
      assert (gain_flip == gain_decided_qq);
      assert (branch_flip == branch_decided_qq);
      if (missed_q) begin
        assert (u_regs.status_q.missed);
      end
      if (gain_flip) begin
        assert (u_regs.status_q.swap_done);
      end
    end
    if (check && u_regs.status_q.missed && !missed_status_q) begin
      assert (missed_q);
    end
    if (check && u_regs.status_q.swap_done && !swap_done_status_q) begin
      assert (gain_flip);
    end
  end

  // ==========================================================================
  // Copies in use are never written
  // ==========================================================================
  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    always_comb begin
      if (check && (gain_ptr_q == copy)) begin
        assert (gain_bank[copy] == gain_bank_q[copy]);
      end
      if (check && (branch_ptr_q == copy)) begin
        assert (branch_bank[copy] == branch_bank_q[copy]);
      end
    end
  end

  // The copy left by the last swap is read by slots until edge p + L, so it
  // keeps its contents through that edge
  always_comb begin
    if (check && (gain_bank[!gain_ptr_q] != gain_bank_q[!gain_ptr_q])) begin
      assert (gain_age >= AgeWidth'(ReloadAge));
    end
    if (check && (branch_bank[!branch_ptr_q] != branch_bank_q[!branch_ptr_q])) begin
      assert (branch_age >= AgeWidth'(ReloadAge));
    end
  end

  // ==========================================================================
  // Swaps
  // ==========================================================================
  always_comb begin
    // A bank swaps only on an armed strobe or, for the branch bank, a commit
    if (check2 && gain_flip) begin
      assert (strobe_gain_qq);
    end
    if (check2 && branch_flip) begin
      assert (strobe_branch_qq || commit_qq);
    end

    // A closed bank does not swap again
    if (gain_flip) begin
      assert (gain_age_q >= AgeWidth'(SwapGap - 1));
    end
    if (branch_flip) begin
      assert (branch_age_q >= AgeWidth'(SwapGap - 1));
    end

    // The reload copies the new active set into the shadow
    if (check && (gain_age == AgeWidth'(ReloadAge))) begin
      assert (gain_bank[!gain_ptr] == gain_bank[gain_ptr]);
    end
    if (check && (branch_age == AgeWidth'(ReloadAge))) begin
      assert (branch_bank[!branch_ptr] == branch_bank[branch_ptr]);
    end
  end

  // The armed state falls only at a gain swap decision or a disarm, and a
  // gain swap always clears it
  always_comb begin
    if (check2 && armed_qq && !armed_q && !disarm_only_qq) begin
      assert (gain_flip);
    end
    if (check && gain_flip) begin
      assert (!armed_q);
    end
  end

  // ==========================================================================
  // APB writes to the shadows
  // ==========================================================================
  always_comb begin
    // A write lands once, at the edge at which it completes, and on the
    // reloaded copy
    if (check && gain_land_q) begin
      assert (gain_bank[!gain_ptr_q].gain == written_q);
      assert (gain_age >= AgeWidth'(OpenAge));
    end
    if (check && a1_land_q) begin
      assert (branch_bank[!branch_ptr_q].a1 == written_q);
    end
    if (check && a2_land_q) begin
      assert (branch_bank[!branch_ptr_q].a2 == written_q);
    end
    if (check && offset1_land_q) begin
      assert (branch_bank[!branch_ptr_q].offset1 == written_q);
    end
    if (check && offset2_land_q) begin
      assert (branch_bank[!branch_ptr_q].offset2 == written_q);
    end
    if (check && (a1_land_q || a2_land_q || offset1_land_q || offset2_land_q)) begin
      assert (branch_age >= AgeWidth'(OpenAge));
      assert (!cal_en_q);
    end

    // The bank is written from the transfer that completes, and at no other time
    if (rst_n && (u_regs.bank_write.field != hds_regs_pkg::FieldNone)) begin
      assert (write_land);
    end
  end

  // A shadow write ends in error only for the reasons in the error table, so
  // none is lost, and the zero check sees the copy that it lands on
  logic write_done;

  assign write_done = done && pwrite;

  always_comb begin
    if (rst_n && write_done && (paddr == GainShadowAddr)) begin
      assert (!pslverr);
    end
    if (rst_n && write_done && ((paddr == Offset1ShadowAddr) || (paddr == Offset2ShadowAddr))) begin
      assert (pslverr == cal_config.enable);
    end
    if (rst_n && write_done && ((paddr == A1ShadowAddr) || (paddr == A2ShadowAddr))) begin
      assert (pslverr == (cal_config.enable || (written == '0)));
    end
  end

  // Shadow fields change only when something lands in them
  hds_gain_bank_t   gain_old;
  hds_gain_bank_t   gain_new;
  hds_branch_bank_t branch_old;
  hds_branch_bank_t branch_new;

  assign gain_old   = gain_bank_q[!gain_ptr_q];
  assign gain_new   = gain_bank[!gain_ptr_q];
  assign branch_old = branch_bank_q[!branch_ptr_q];
  assign branch_new = branch_bank[!branch_ptr_q];

  always_comb begin
    if (check && (gain_new != gain_old)) begin
      assert (gain_land_q || reload_gain);
    end
    if (check && (branch_new.a1 != branch_old.a1)) begin
      assert (a1_land_q || update_land_q || reload_branch);
    end
    if (check && (branch_new.a2 != branch_old.a2)) begin
      assert (a2_land_q || update_land_q || reload_branch);
    end
    if (check && (branch_new.offset1 != branch_old.offset1)) begin
      assert (offset1_land_q || update_land_q || reload_branch);
    end
    if (check && (branch_new.offset2 != branch_old.offset2)) begin
      assert (offset2_land_q || update_land_q || reload_branch);
    end
    if (check && ({branch_new.upper, branch_new.lower, branch_new.diff, branch_new.recip1,
                   branch_new.recip1_shift, branch_new.recip2, branch_new.recip2_shift} !=
                  {branch_old.upper, branch_old.lower, branch_old.diff, branch_old.recip1,
                   branch_old.recip1_shift, branch_old.recip2, branch_old.recip2_shift})) begin
      assert (prep_store_q || reload_branch);
    end
    if (check && cal_en_change && (branch_age >= AgeWidth'(OpenAge))) begin
      assert (branch_bank[!branch_ptr] == branch_bank[branch_ptr]);
    end
  end

  // ==========================================================================
  // Progress of a held write
  // ==========================================================================
  always_comb begin
    if (rst_n && access && !pready) begin
      assert (write_wait_q < AgeWidth'(WriteWaitMax));
    end
  end

  // ==========================================================================
  // Calibration updates
  // ==========================================================================
  always_comb begin
    // Ready only while calibration owns an open shadow and nothing is pending
    if (rst_n && update_ready) begin
      assert (CAL && cal_config.enable && !pending_q);
      assert (branch_age >= AgeWidth'(ReloadAge));
    end
    if (check && ready_q) begin
      assert (!branch_flip);
    end

    // The update lands whole at the handshake
    if (check && update_land_q) begin
      assert (branch_new.a1 == update_q.a1 && branch_new.a2 == update_q.a2 &&
              branch_new.offset1 == update_q.offset1 && branch_new.offset2 == update_q.offset2);
    end

    // Exactly one commit per kept update, none after a disable
    if (check2 && commit_qq) begin
      assert (branch_flip);
    end
    if (check2 && branch_flip && cal_en_q) begin
      assert (commit_qq);
    end

    // Pending and preparing states as the datasheet times them
    if (rst_n) begin
      assert (u_regs.u_bank.pending_q == pending_q);
      assert (u_regs.u_bank.prep_busy == (prep_left_q != '0));
      if (pending_q) begin
        assert (cal_config.enable);
      end
    end

    // Ready returns within a bound while calibration stays enabled
    if (rst_n && cal_config.enable && !update_ready) begin
      assert (ready_wait_q < AgeWidth'(ReadyWaitMax));
    end
  end

  // ==========================================================================
  // Interrupt
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      assert (irq == |(u_regs.status_q & u_regs.int_enable_q));
    end else begin
      assert (!irq);
    end
  end

  // ==========================================================================
  // Internal state against the reference timing
  // ==========================================================================
  // These invariants tie the unit's counters to the ages and counts above, so
  // that the induction needs only a few steps.
  localparam int unsigned PrepRunFirst = PrepEdges - 1;

  logic       gain_swap_state;
  logic       gain_closed_state;
  logic       branch_swap_state;
  logic       branch_closed_state;
  logic [7:0] gain_count;
  logic [7:0] branch_count;
  logic [1:0] prep_state;
  logic [7:0] prep_step;
  logic       gain_target;
  logic       branch_target;

  assign gain_swap_state = u_regs.u_bank.gain_flip;
  assign gain_closed_state = u_regs.u_bank.gain_closed && !gain_swap_state;
  assign branch_swap_state = u_regs.u_bank.branch_flip;
  assign branch_closed_state = u_regs.u_bank.branch_closed && !branch_swap_state;
  assign gain_count = 8'(u_regs.u_bank.u_gain_closure.count_q);
  assign branch_count = 8'(u_regs.u_bank.u_branch_closure.count_q);
  assign prep_state = u_regs.u_bank.u_prep.state_q;
  assign prep_step = 8'(u_regs.u_bank.u_prep.step_q);
  assign gain_target = (paddr == GainShadowAddr);
  assign branch_target       = (paddr == A1ShadowAddr) || (paddr == A2ShadowAddr) ||
      (paddr == Offset1ShadowAddr) || (paddr == Offset2ShadowAddr);

  always_comb begin
    if (rst_n) begin
      assert (gain_age_q <= AgeLimit && branch_age_q <= AgeLimit);

      // Closure: closed for edges p to p + L after the pointer change at p
      if (gain_closed_state) begin
        assert (gain_age <= AgeWidth'(LATENCY) && gain_count == 8'(LATENCY) - 8'(gain_age));
      end else begin
        assert (gain_age >= AgeWidth'(ReloadAge));
      end
      if (branch_closed_state) begin
        assert (branch_age <= AgeWidth'(LATENCY) && branch_count == 8'(LATENCY) - 8'(branch_age));
      end else begin
        assert (branch_age >= AgeWidth'(ReloadAge));
      end
      if (gain_swap_state) begin
        assert (gain_age >= AgeWidth'(SwapGap - 1));
      end
      if (branch_swap_state) begin
        assert (branch_age >= AgeWidth'(SwapGap - 1));
      end

      // Preparation: load at w, run from w + 1, store at w + 49
      case (prep_left_q)
        AgeWidth'(0): assert (prep_state == 2'd0);
        AgeWidth'(1'b1): assert (prep_state == 2'd3);
        AgeWidth'(PrepEdges): assert (prep_state == 2'd1);
        default: begin
          assert (prep_state == 2'd2 && prep_left_q < AgeWidth'(PrepEdges) &&
                  prep_step == 8'(PrepRunFirst) - 8'(prep_left_q));
        end
      endcase
      assert (!(u_regs.u_bank.prep_busy && u_regs.u_bank.branch_closed));
      assert (u_regs.cal_enable_q == (CAL && cal_config.enable));

      // Transfer state: the setup copy matches the bus, ready only in access
      if (pready) begin
        assert (access);
      end
      if (access) begin
        assert (u_regs.access_q.write == pwrite &&
                u_regs.access_q.data == pwdata[CoeffWidth-1:0] &&
                u_regs.access_q.strobe == pstrb[1:0]);
      end
    end

    if (check) begin
      // Update ready is the registered form of its documented condition
      assert (update_ready == (CAL && cal_config.enable && !u_regs.u_bank.branch_closed &&
                               !pending_q));

      // A write waits only on a closed bank, counted from its swap decision
      if (access && !pready) begin
        assert (pwrite && (gain_target || branch_target));
        if (gain_target) begin
          assert ((gain_swap_state && write_wait_q == '0) ||
                  (gain_closed_state && write_wait_q <= gain_age + 1'b1));
        end
        if (branch_target) begin
          assert ((branch_swap_state && write_wait_q == '0) ||
                  (branch_closed_state && write_wait_q <= branch_age + 1'b1));
        end
      end

      // Calibration waits at most for one preparation and one closure
      if (cal_config.enable && pending_q) begin
        assert (ready_wait_q == AgeWidth'(PrepEdges) - prep_left_q);
      end
      if (cal_config.enable && branch_swap_state) begin
        assert (ready_wait_q <= AgeWidth'(PrepEdges));
      end
      if (cal_config.enable && branch_closed_state) begin
        assert (ready_wait_q <= AgeWidth'(PrepEdges + 1) + branch_age);
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always_comb begin
    cover (check2 && gain_flip);
    cover (check2 && branch_flip && !gain_flip);
    cover (check && gain_land_q && (gain_age == AgeWidth'(OpenAge)));
    cover (check && a1_land_q && (branch_age == AgeWidth'(OpenAge)));
    cover (rst_n && access && !pready && (write_wait_q == AgeWidth'(WriteWaitMax - 1)));
    cover (check && update_land_q);
    cover (check2 && commit_qq && branch_flip);
    cover (rst_n && cal_config.enable && !update_ready &&
           (ready_wait_q == AgeWidth'(ReadyWaitMax - 1)));
    cover (check && missed_q && !gain_flip);
    cover (rst_n && write_done && (paddr == A1ShadowAddr) && pslverr && !cal_config.enable &&
           (branch_age == AgeWidth'(OpenAge)));
    cover (check2 && gain_flip && branch_flip && cal_en_q);
  end

endmodule
