// ============================================================================
// hds_cfr_chain_env.svh : engine side of the chain and the link probes
// ============================================================================

class hds_cfr_chain_engine;
  virtual hds_sys_if       sys;
  virtual hds_stream_if    in_vif;
  hds_stream_driver        source;
  hds_apb_driver           apb;
  hds_strobe_driver        strobe;
  hds_cfr_chain_regs       regs;
  hds_cfr_chain_scoreboard scoreboard;

  function new(virtual hds_sys_if sys, virtual hds_stream_if in_vif,
               virtual hds_stream_if out_vif, virtual hds_strobe_if strobe_vif,
               virtual hds_apb_if apb_vif, virtual hds_cfr_chain_irq_if irq_vif);
    this.sys        = sys;
    this.in_vif     = in_vif;
    this.source     = new("engine input", in_vif);
    this.apb        = new(apb_vif, sys);
    this.strobe     = new(strobe_vif);
    this.regs       = new();
    this.scoreboard = new(sys, in_vif, out_vif, strobe_vif, apb_vif, irq_vif, regs);
  endfunction

  task start();
    fork
      source.run();
      scoreboard.run();
    join_none
  endtask

  function void assert_reset();
    sys.rst_n = 1'b0;
    strobe.clear();
    source.flush();
    in_vif.tvalid = 1'b0;
  endfunction

  function void release_reset();
    sys.rst_n = 1'b1;
  endfunction

  task next_cycle();
    @(posedge sys.clk);
    #1;
  endtask

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  task write_ctrl(bit enable, bit arm = 1'b0, bit disarm = 1'b0);
    apb.write(CfrRegCtrl, {28'h0, disarm, arm, 1'b0, enable});
  endtask

  task check_identity();
    apb.read_expect(CfrRegId, CfrIdValue, '1, "ID");
    apb.read_expect(CfrRegVersion, CfrVersionValue, '1, "VERSION");
    apb.read_expect(CfrRegBuild, CfrBuildValue, '1, "BUILD of the default build");
  endtask

  task wait_open();
    while (regs.closed) next_cycle();
  endtask

  // Writes the shadow, swaps it in with a frame strobe and reads the active
  // copy back; thresholds and enables of stages 1 to S, taps p(0) to p(M)
  task program_bank(bit [15:0] thresholds[], bit enables[], bit [15:0] taps[]);
    int unsigned swaps;
    bit          ptr;
    wait_open();
    for (int stage = 0; stage < CfrStages; stage++) begin
      apb.write(cfr_stage_addr(CfrRegStageShadow, stage),
                {15'h0, enables[stage], thresholds[stage]});
    end
    for (int k = 0; k <= CfrHalfLength; k++) begin
      apb.write(cfr_pulse_addr(CfrRegPulseShadow, k), {16'h0, taps[k]});
    end
    write_ctrl(regs.enable, 1'b1);
    apb.read_expect(CfrRegBankStatus, 32'h1 << CfrBankArmed, 32'h7, "armed, open");
    ptr   = regs.ptr;
    swaps = regs.swaps;
    strobe.pulse();
    next_cycle();
    hds_log::check(regs.swaps == swaps + 1, "engine bank programming strobe did not swap");
    apb.read_expect(CfrRegBankStatus, {29'h0, 1'b0, 1'b1, !ptr}, 32'h7, "swapped, closed");
    for (int stage = 0; stage < CfrStages; stage++) begin
      apb.read_expect(cfr_stage_addr(CfrRegStageActive, stage),
                      {15'h0, enables[stage], thresholds[stage]}, '1,
                      $sformatf("STAGE%0d_ACTIVE", stage + 1));
    end
    for (int k = 0; k <= CfrHalfLength; k++) begin
      apb.read_expect(cfr_pulse_addr(CfrRegPulseActive, k), {16'h0, taps[k]}, '1,
                      $sformatf("PULSE%0d_ACTIVE", k));
    end
  endtask
endclass

// ----------------------------------------------------------------------------
// The separator's view of the link: the first beat that it accepts after
// each of its resets
// ----------------------------------------------------------------------------
class hds_cfr_chain_link_probe extends hds_cycle_listener;
  bit              waiting;
  int unsigned     resets;
  int unsigned     accepted;
  bit [31:0]       first_beats[$];
  longint unsigned first_edges[$];

  virtual function void observe(hds_cycle cycle);
    if (!cycle.rst_n) begin
      if (!waiting) resets++;
      waiting = 1'b1;
      return;
    end
    if (!cycle.accepted()) return;
    accepted++;
    if (waiting && resets > 0) begin
      first_beats.push_back(cycle.s_tdata);
      first_edges.push_back(cycle.edge_index);
    end
    waiting = 1'b0;
  endfunction
endclass

// With INT_EN holding UPPER alone, the separator's irq must never rise
class hds_cfr_chain_upper_probe extends hds_cycle_listener;
  bit          armed;
  int unsigned cycles_high;

  virtual function void observe(hds_cycle cycle);
    if (!armed || !cycle.rst_n) return;
    if (cycle.irq) begin
      cycles_high++;
      if (cycles_high == 1) hds_log::error("the separator's UPPER flag is set (irq high)");
    end else begin
      hds_log::passed();
    end
  endfunction
endclass
