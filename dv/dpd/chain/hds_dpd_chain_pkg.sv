// ============================================================================
// hds_dpd_chain_pkg.sv : engine, separator and predistorter on the plant
// ============================================================================

package hds_dpd_chain_pkg;
  timeunit 1ns;
  timeprecision 1ps;

  import hds_env_pkg::*;
  import hds_cfr_chain_pkg::*;

  // Predistorter latency, default build
  localparam int unsigned DpdLatency  = 31;
  localparam int unsigned PlantDelay  = 4;
  localparam int unsigned CalCommits  = 12;
  localparam int unsigned Updates     = 32;
  localparam real         BranchRatio = 0.891250938;  // a2 / a1, 1 dB
  localparam real         PlantSnrDb  = 50.0;

  // --------------------------------------------------------------------------
  // The separator's feedback: the beats that the plant returns to the
  // predistorter, offered to both blocks at the same edges
  // --------------------------------------------------------------------------
  class hds_dpd_chain_feedback extends hds_stream_source;
    hds_dpd_env_pkg::hds_dpd_fb_driver fb;

    function new(hds_dpd_env_pkg::hds_dpd_fb_driver fb);
      this.fb = fb;
    endfunction

    virtual function bit next_beat(longint unsigned edge_index, output bit [31:0] tdata);
      tdata = '0;
      if (!fb.beats.exists(edge_index)) return 1'b0;
      tdata = fb.beats[edge_index];
      return 1'b1;
    endfunction
  endclass

  // Beats that the separator accepted, by edge
  class hds_dpd_chain_input_log extends hds_cycle_listener;
    bit [31:0]   beats[longint unsigned];
    int unsigned numbers[longint unsigned];
    int unsigned accepted;

    virtual function void observe(hds_cycle cycle);
      if (!cycle.rst_n || !cycle.accepted()) return;
      beats[cycle.edge_index]   = cycle.s_tdata;
      numbers[cycle.edge_index] = accepted;
      accepted++;
    endfunction
  endclass

  // Plant output and feedback beat of every presented slot while logging,
  // with its edge
  class hds_dpd_chain_plant_log extends hds_dpd_env_pkg::hds_dpd_plant_listener;
    hds_dpd_env_pkg::hds_dpd_fb_driver fb;
    longint unsigned                   presented_edges[$];
    real                               out_re[$];
    real                               out_im[$];
    bit [31:0]                         fb_beats[$];
    int unsigned                       missing;
    bit                                logging;

    function new(hds_dpd_env_pkg::hds_dpd_fb_driver fb);
      this.fb = fb;
    endfunction

    virtual function void plant_output(longint unsigned presented_edge, bit [15:0] phase1,
                                       bit [15:0] phase2, real out_re, real out_im);
      bit [31:0] beat = '0;
      if (!logging) return;
      if (fb.beats.exists(presented_edge + fb.delay)) beat = fb.beats[presented_edge+fb.delay];
      else missing++;
      presented_edges.push_back(presented_edge);
      this.out_re.push_back(out_re);
      this.out_im.push_back(out_im);
      fb_beats.push_back(beat);
    endfunction
  endclass

  // Edges at which the predistorter presented a valid slot; a cycle record
  // holds the outputs of the edge before its own
  class hds_dpd_chain_valid_log extends hds_dpd_env_pkg::hds_dpd_cycle_listener;
    bit valid[longint unsigned];

    virtual function void observe(hds_dpd_env_pkg::hds_dpd_cycle cycle);
      if (cycle.rst_n && cycle.out_valid) valid[cycle.edge_index - 1] = 1'b1;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // chain: the separator calibrates on the plant with zero tables and holds
  // its bank, the predistorter takes a1, a2, o1 and o2 from it and adapts
  // --------------------------------------------------------------------------
  class hds_dpd_chain_test extends hds_cfr_chain_test;
    hds_dpd_env_pkg::hds_dpd_env predistorter;
    hds_dpd_chain_input_log      input_log;
    hds_dpd_chain_plant_log      plant_log;
    hds_dpd_chain_valid_log      valid_log;
    bit [15:0]                   plant_a1;
    bit [15:0]                   plant_a2;
    bit [15:0]                   bank_a1;
    bit [15:0]                   bank_a2;
    bit [15:0]                   bank_o1;
    bit [15:0]                   bank_o2;
    longint unsigned             publish_edges[$];
    bit                          watching;

    function new();
      super.new("chain", 0);
    endfunction

    virtual function bit dumps_samples();
      return 1'b0;
    endfunction

    virtual function int unsigned watchdog_cycles();
      return 1_500_000;
    endfunction

    function void attach_predistorter(hds_dpd_env_pkg::hds_dpd_env predistorter);
      this.predistorter = predistorter;
      input_log = new();
      plant_log = new(predistorter.fb);
      valid_log = new();
      separator.monitor.add_listener(input_log);
      predistorter.fb.add_listener(plant_log);
      predistorter.monitor.add_listener(valid_log);
    endfunction

    // The predistorter's inputs come from the separator, so its own sample
    // driver does not run
    task start_predistorter();
      fork
        predistorter.monitor.run();
        predistorter.scoreboard.run();
        predistorter.sweeper();
      join_none
    endtask

    task finish_predistorter();
      predistorter.finish();
    endtask

    // Every block comes out of reset at the same edge
    task reset_all(int unsigned cycles = 4);
      if (!at_drive_point()) next_cycle();
      separator.assert_reset(1'b1);
      engine.assert_reset();
      predistorter.sys.rst_n = 1'b0;
      predistorter.strobe.clear();
      wait_cycles(cycles);
      separator.release_reset();
      engine.release_reset();
      predistorter.sys.rst_n = 1'b1;
    endtask

    task watch_updates();
      int unsigned seen = predistorter.regs.published;
      watching = 1'b1;
      fork
        while (watching) begin
          next_cycle();
          if (predistorter.regs.published != seen) begin
            seen = predistorter.regs.published;
            publish_edges.push_back(predistorter.regs.last_publish_edge);
          end
        end
      join_none
    endtask

    virtual task run();
      real                   total;
      bit [31:0]             value;
      hds_dpd_chain_feedback feedback;
      int unsigned           cal_delay = 1 + DpdLatency + PlantDelay;
      int unsigned           repeats = 5;
      load_input();
      load_pulse();
      if (words.size() == 0 || taps.size() == 0) return;
      choose_settings();

      // Plant branches 1 dB apart with the separator's a1 + a2
      total    = 2.0 * real'(amplitude);
      plant_a1 = 16'(int'($floor(total / (1.0 + BranchRatio) + 0.5)));
      plant_a2 = 16'(int'($floor(total * BranchRatio / (1.0 + BranchRatio) + 0.5)));
      note($sformatf("plant a1 %0d a2 %0d, delay %0d; separator calibration delay %0d", plant_a1,
                     plant_a2, PlantDelay, cal_delay));

      reset_all();
      wait_cycles(2);

      // Separator: matched bank, calibration on the plant's feedback. The
      // separator's output register is one edge ahead of the predistorter's
      // input, so its delay is one more than the predistorter's latency plus
      // the plant's.
      separator.program_banks(16'h4000, amplitude, amplitude, 16'h0, 16'h0);
      separator.apb.write(RegStatus, 32'h1FF);
      separator.apb.write(RegIntEn, 32'h1 << StCalAccept);
      separator.apb.write(RegCalCfg, {21'h0, 3'd1, 8'(cal_delay)});
      separator.apb.write(RegCalNom, {16'h0, amplitude});
      feedback = new(predistorter.fb);
      separator.feedback.source = feedback;
      separator.start_tracker();

      // Predistorter: zero tables, correction on, the plant on its outputs
      predistorter.set_ctrl(1'b1);
      predistorter.fb.use_plant(hds_dpd_env_pkg::FbPlantOut, hds_dpd_env_pkg::PlantHarsh,
                                int'($urandom()), PlantDelay, int'(plant_a1), int'(plant_a2),
                                PlantSnrDb);
      predistorter.write(hds_dpd_env_pkg::RegDelay, 32'(PlantDelay));

      program_engine(6'h1 << CfrStOverflow);
      separator.write_ctrl(1'b1, 1'b1);
      engine.write_ctrl(1'b1);

      // The waveform, repeated to cover both phases
      for (int k = 0; k < repeats; k++) push_input();

      // Calibration, then held
      while (separator.regs.commit_count < CalCommits && engine.source.busy()) wait_cycles(1000);
      check(separator.regs.commit_count >= CalCommits,
            $sformatf("%0d calibration commits, %0d expected", separator.regs.commit_count,
                      CalCommits));
      separator.write_ctrl(1'b1, 1'b0);
      wait_cycles(200);
      separator.wait_open();
      separator.apb.read(RegA1Active, value);
      bank_a1 = value[15:0];
      separator.apb.read(RegA2Active, value);
      bank_a2 = value[15:0];
      separator.apb.read(RegOffset1Active, value);
      bank_o1 = value[15:0];
      separator.apb.read(RegOffset2Active, value);
      bank_o2 = value[15:0];
      note($sformatf("separator held after %0d commits: a1 %0d a2 %0d o1 0x%04h o2 0x%04h",
                     separator.regs.commit_count, bank_a1, bank_a2, bank_o1, bank_o2));
      separator.apb.read(RegCalQuality, value);
      note($sformatf("last calibration fit quality %.4f", real'(value[15:0]) / 65536.0));
      separator.apb.read(RegCalCount, value);
      check(value[31:16] == 16'h0, $sformatf("%0d calibration blocks refused", value[31:16]));

      // Predistorter: the separator's scalars, then adaptation
      predistorter.write_shadow_scalars(bank_a1, bank_a2, bank_o1, bank_o2);
      predistorter.swap_in();
      plant_log.logging = 1'b1;
      watch_updates();
      predistorter.start_adaptation();
      predistorter.wait_updates(Updates, longint'(Updates + 2) * 20_000);
      wait_cycles(8192);
      plant_log.logging = 1'b0;
      watching          = 1'b0;
      check(engine.source.busy(), "the input ran out before the last window");
      predistorter.read_status();
      engine.source.flush();
      engine.write_ctrl(1'b0);
      wait_cycles(32'(CfrLatency + cfg.latency + DpdLatency) + 64);
      write_dump();
    endtask

    // A sample presented by the predistorter at edge q entered it at
    // q - DpdLatency. The separator samples a beat at edge n and loads it into
    // its output register at n + L - 1, so the predistorter takes it at n + L.
    function void write_dump();
      int              fd;
      int unsigned     update = 0;
      int unsigned     written = 0;
      int unsigned     missing = 0;
      longint unsigned entry;
      longint unsigned source_edge;
      string           path = {cfg.out_dir, "/dpd_plant.txt"};
      fd = $fopen(path, "w");
      if (fd == 0) begin
        fail($sformatf("cannot write %s", path));
        return;
      end
      $fdisplay(fd, "# test chain");
      $fdisplay(fd, "# amplitudes %0d %0d", bank_a1, bank_a2);
      $fdisplay(fd, "# snr_db %.1f", PlantSnrDb);
      $fdisplay(fd, "# index update out_re out_im fb_i fb_q ref_re ref_im");
      foreach (plant_log.presented_edges[index]) begin
        longint unsigned presented = plant_log.presented_edges[index];
        bit [31:0]       beat;
        bit [31:0]       fb_beat = plant_log.fb_beats[index];
        int              fb_i = int'($signed(fb_beat[15:0]));
        int              fb_q = int'($signed(fb_beat[31:16]));
        if (!valid_log.valid.exists(presented)) continue;
        entry       = presented - DpdLatency;
        source_edge = entry - cfg.latency;
        if (!input_log.beats.exists(source_edge)) begin
          missing++;
          continue;
        end
        while (update < publish_edges.size() && publish_edges[update] < entry) update++;
        beat = input_log.beats[source_edge];
        $fdisplay(fd, "%0d %0d %.9e %.9e %0d %0d %.9e %.9e", input_log.numbers[source_edge],
                  update, plant_log.out_re[index], plant_log.out_im[index], fb_i, fb_q,
                  real'($signed(beat[15:0])) / 32768.0, real'($signed(beat[31:16])) / 32768.0);
        written++;
      end
      $fclose(fd);
      check(missing == 0, $sformatf("%0d presented samples without a separator input beat",
                                    missing));
      check(written > 0, "no plant output was logged");
      check(plant_log.missing == 0, $sformatf("%0d logged slots without a feedback beat",
                                              plant_log.missing));
      note($sformatf("%0d plant outputs over %0d updates written to %s", written,
                     publish_edges.size(), path));
    endfunction
  endclass

  function automatic hds_dpd_chain_test create_dpd_chain_test(string name);
    case (name)
      "chain": begin
        hds_dpd_chain_test test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
