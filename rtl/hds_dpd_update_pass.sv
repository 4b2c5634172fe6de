// ============================================================================
// hds_dpd_update_pass.sv : block tests and per-bin pass sequencer
// ============================================================================

module hds_dpd_update_pass
  import hds_dpd_pkg::*;
  import hds_dpd_update_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    update_pass_flush,
    input  logic                                    update_pass_decide,     // start the tests
    input  logic                                    update_pass_start,      // start the pass
    input  hds_dpd_block_t                          update_pass_sums,
    input  hds_dpd_table_t                          update_pass_table1,     // active copy
    input  hds_dpd_table_t                          update_pass_table2,
    input  logic              [       AmpWidth-1:0] update_pass_amp1,
    input  logic              [       AmpWidth-1:0] update_pass_amp2,
    input  logic              [   StepExpWidth-1:0] update_pass_step_exp,
    input  logic              [  KappaExpWidth-1:0] update_pass_kappa_exp,
    input  logic              [    EtaExpWidth-1:0] update_pass_eta_exp,
    input  logic signed       [      WordWidth-1:0] update_pass_limit,
    input  logic signed       [      WordWidth-1:0] update_pass_neg_limit,
    input  hds_dpd_bin_t                            accum_update_bin,
    output hds_dpd_bin_read_t                       update_accum_read,
    output logic                                    pass_update_decided,    // tests done
    output logic              [ ThresholdWidth-1:0] pass_update_threshold,
    output logic              [      WordWidth-1:0] pass_update_quality,    // int(q 2^16)
    output hds_dpd_float_t                          pass_update_gain_re,    // t C_re
    output hds_dpd_float_t                          pass_update_gain_im,    // t C_im
    output logic                                    pass_update_write,
    output logic              [     IndexWidth-1:0] pass_update_bin,
    output hds_dpd_entry_t                          pass_update_table1,
    output hds_dpd_entry_t                          pass_update_table2,
    output logic                                    pass_update_done,       // with the last write
    output logic              [ClampCountWidth-1:0] pass_update_clamped,
    output logic                                    pass_update_finished    // last bin retired
);

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  localparam logic [RegIndexWidth-1:0] RegRefPower = 5'd0;
  localparam logic [RegIndexWidth-1:0] RegLambda = 5'd1;
  localparam logic [RegIndexWidth-1:0] RegBranch = 5'd2;  // D

  // Tests
  localparam logic [RegIndexWidth-1:0] RegFbPower = 5'd3;
  localparam logic [RegIndexWidth-1:0] RegCorrRe = 5'd4;
  localparam logic [RegIndexWidth-1:0] RegCorrIm = 5'd5;
  localparam logic [RegIndexWidth-1:0] RegEy = 5'd6;
  localparam logic [RegIndexWidth-1:0] RegCorrPower = 5'd7;  // P
  localparam logic [RegIndexWidth-1:0] RegQuality = 5'd8;
  localparam logic [RegIndexWidth-1:0] RegThreshold = 5'd9;
  localparam logic [RegIndexWidth-1:0] RegRatio = 5'd10;  // t
  localparam logic [RegIndexWidth-1:0] RegQualityInt = 5'd11;
  localparam logic [RegIndexWidth-1:0] RegGainRe = 5'd12;
  localparam logic [RegIndexWidth-1:0] RegGainIm = 5'd13;
  localparam logic [RegIndexWidth-1:0] RegTemp0 = 5'd14;
  localparam logic [RegIndexWidth-1:0] RegTemp1 = 5'd15;
  localparam logic [RegIndexWidth-1:0] RegTemp2 = 5'd16;

  // Bins
  localparam logic [RegIndexWidth-1:0] RegCommonInt = 5'd3;  // c2, then c2'
  localparam logic [RegIndexWidth-1:0] RegDiffInt = 5'd4;  // d2, then d2'
  localparam logic [RegIndexWidth-1:0] RegScc = 5'd5;
  localparam logic [RegIndexWidth-1:0] RegSdd = 5'd6;
  localparam logic [RegIndexWidth-1:0] RegRc = 5'd7;
  localparam logic [RegIndexWidth-1:0] RegRd = 5'd8;
  localparam logic [RegIndexWidth-1:0] RegBinCount = 5'd9;
  localparam logic [RegIndexWidth-1:0] RegRidge = 5'd10;
  localparam logic [RegIndexWidth-1:0] RegCommon = 5'd11;
  localparam logic [RegIndexWidth-1:0] RegDiff = 5'd12;
  localparam logic [RegIndexWidth-1:0] RegCross = 5'd13;  // SCD
  localparam logic [RegIndexWidth-1:0] RegA11 = 5'd14;
  localparam logic [RegIndexWidth-1:0] RegA22 = 5'd15;
  localparam logic [RegIndexWidth-1:0] RegPullC = 5'd16;
  localparam logic [RegIndexWidth-1:0] RegPullD = 5'd17;
  localparam logic [RegIndexWidth-1:0] RegDet = 5'd18;
  localparam logic [RegIndexWidth-1:0] RegDiag = 5'd19;
  localparam logic [RegIndexWidth-1:0] RegB1 = 5'd20;
  localparam logic [RegIndexWidth-1:0] RegB2 = 5'd21;
  localparam logic [RegIndexWidth-1:0] RegTermC1 = 5'd22;
  localparam logic [RegIndexWidth-1:0] RegTermC2 = 5'd23;
  localparam logic [RegIndexWidth-1:0] RegTermD1 = 5'd24;
  localparam logic [RegIndexWidth-1:0] RegTermD2 = 5'd25;
  localparam logic [RegIndexWidth-1:0] RegDeltaC = 5'd26;
  localparam logic [RegIndexWidth-1:0] RegDeltaD = 5'd27;
  localparam logic [RegIndexWidth-1:0] RegStepC = 5'd28;
  localparam logic [RegIndexWidth-1:0] RegStepD = 5'd29;
  localparam logic [RegIndexWidth-1:0] RegTable1 = 5'd30;
  localparam logic [RegIndexWidth-1:0] RegTable2 = 5'd31;

  localparam logic [PcWidth-1:0] PcDecide = 7'd0;
  localparam logic [PcWidth-1:0] PcPrepare = 7'd16;
  localparam logic [PcWidth-1:0] PcBin = 7'd32;

  // --------------------------------------------------------------------------
  // Programs
  // --------------------------------------------------------------------------
  function automatic hds_dpd_instr_t instr(hds_dpd_op_e op, logic [RegIndexWidth-1:0] dst,
                                           logic [SourceWidth-1:0] src_a,
                                           logic [SourceWidth-1:0] src_b);
    return '{op: op, dst: dst, src_a: src_a, src_b: src_b, scale: ScaleEta};
  endfunction

  function automatic hds_dpd_instr_t scale(logic [RegIndexWidth-1:0] dst,
                                           logic [SourceWidth-1:0] src_a, hds_dpd_scale_e amount);
    return '{op: OpScale, dst: dst, src_a: src_a, src_b: SrcNone, scale: amount};
  endfunction

  function automatic logic [SourceWidth-1:0] r(logic [RegIndexWidth-1:0] index);
    return SourceWidth'(index);
  endfunction

  function automatic hds_dpd_instr_t microcode(logic [PcWidth-1:0] pc);
    hds_dpd_instr_t line;
    line = instr(OpEnd, '0, SrcNone, SrcNone);
    case (pc)
      // Block tests and gain inverse
      7'd0: line = instr(OpConvert, RegRefPower, SrcRefPower, SrcNone);
      7'd1: line = instr(OpConvert, RegFbPower, SrcFbPower, SrcNone);
      7'd2: line = instr(OpConvert, RegCorrRe, SrcCorrRe, SrcNone);
      7'd3: line = instr(OpConvert, RegCorrIm, SrcCorrIm, SrcNone);
      7'd4: line = instr(OpMul, RegEy, r(RegRefPower), r(RegFbPower));
      7'd5: line = instr(OpMul, RegTemp0, r(RegCorrRe), r(RegCorrRe));
      7'd6: line = instr(OpMul, RegTemp1, r(RegCorrIm), r(RegCorrIm));
      7'd7: line = instr(OpAdd, RegCorrPower, r(RegTemp0), r(RegTemp1));
      7'd8: line = instr(OpDiv, RegQuality, r(RegCorrPower), r(RegEy));
      7'd9: line = scale(RegTemp2, r(RegQuality), ScaleUp16);
      7'd10: line = instr(OpInt, RegQualityInt, r(RegTemp2), SrcNone);
      7'd11: line = instr(OpThreshold, RegThreshold, r(RegCorrPower), r(RegEy));
      7'd12: line = instr(OpDiv, RegRatio, r(RegRefPower), r(RegCorrPower));
      7'd13: line = instr(OpMul, RegGainRe, r(RegRatio), r(RegCorrRe));
      7'd14: line = instr(OpMul, RegGainIm, r(RegRatio), r(RegCorrIm));
      // Once per pass: lambda and D
      7'd16: line = scale(RegLambda, r(RegRefPower), ScaleKappa);
      7'd17: line = instr(OpIntAdd, RegTemp0, SrcAmp1, SrcAmp2);
      7'd18: line = instr(OpIntSub, RegTemp1, SrcAmp1, SrcAmp2);
      7'd19: line = instr(OpConvert, RegTemp0, r(RegTemp0), SrcNone);
      7'd20: line = instr(OpConvert, RegTemp1, r(RegTemp1), SrcNone);
      7'd21: line = instr(OpMul, RegTemp2, r(RegTemp0), r(RegTemp1));
      7'd22: line = instr(OpMul, RegTemp2, r(RegTemp2), SrcBranchPower);
      7'd23: line = scale(RegBranch, r(RegTemp2), ScaleDown16);
      // One bin
      7'd32: line = instr(OpIntAdd, RegCommonInt, SrcEntry1, SrcEntry2);
      7'd33: line = instr(OpIntSub, RegDiffInt, SrcEntry1, SrcEntry2);
      7'd34: line = instr(OpConvert, RegScc, SrcBinScc, SrcNone);
      7'd35: line = instr(OpConvert, RegSdd, SrcBinSdd, SrcNone);
      7'd36: line = instr(OpConvert, RegRc, SrcBinRc, SrcNone);
      7'd37: line = instr(OpConvert, RegRd, SrcBinRd, SrcNone);
      7'd38: line = instr(OpConvert, RegBinCount, SrcBinCount, SrcNone);
      7'd39: line = instr(OpAdd, RegRidge, r(RegScc), r(RegSdd));
      7'd40: line = instr(OpConvert, RegCommon, r(RegCommonInt), SrcNone);
      7'd41: line = instr(OpConvert, RegDiff, r(RegDiffInt), SrcNone);
      7'd42: line = instr(OpMul, RegCross, r(RegBinCount), r(RegBranch));
      7'd43: line = instr(OpAdd, RegA11, r(RegScc), r(RegLambda));
      7'd44: line = instr(OpAdd, RegA22, r(RegSdd), r(RegLambda));
      7'd45: line = instr(OpMul, RegPullC, r(RegCommon), SrcRadian);
      7'd46: line = instr(OpMul, RegPullD, r(RegDiff), SrcRadian);
      7'd47: line = scale(RegRidge, r(RegRidge), ScaleEta);
      7'd48: line = instr(OpMul, RegDet, r(RegCross), r(RegCross));
      7'd49: line = instr(OpAdd, RegA11, r(RegA11), r(RegRidge));
      7'd50: line = instr(OpAdd, RegA22, r(RegA22), r(RegRidge));
      7'd51: line = instr(OpMul, RegPullC, r(RegRidge), r(RegPullC));
      7'd52: line = instr(OpMul, RegPullD, r(RegRidge), r(RegPullD));
      7'd53: line = instr(OpMul, RegDiag, r(RegA11), r(RegA22));
      7'd54: line = instr(OpAdd, RegB1, r(RegRc), r(RegPullC));
      7'd55: line = instr(OpAdd, RegB2, r(RegRd), r(RegPullD));
      7'd56: line = instr(OpSub, RegDet, r(RegDiag), r(RegDet));
      7'd57: line = instr(OpMul, RegTermC1, r(RegA22), r(RegB1));
      7'd58: line = instr(OpMul, RegTermC2, r(RegCross), r(RegB2));
      7'd59: line = instr(OpMul, RegTermD1, r(RegA11), r(RegB2));
      7'd60: line = instr(OpMul, RegTermD2, r(RegCross), r(RegB1));
      7'd61: line = instr(OpSub, RegDeltaC, r(RegTermC1), r(RegTermC2));
      7'd62: line = instr(OpSub, RegDeltaD, r(RegTermD1), r(RegTermD2));
      7'd63: line = instr(OpDiv, RegDeltaC, r(RegDeltaC), r(RegDet));
      7'd64: line = instr(OpMul, RegDeltaC, r(RegDeltaC), SrcStep);
      7'd65: line = instr(OpDiv, RegDeltaD, r(RegDeltaD), r(RegDet));
      7'd66: line = scale(RegDeltaC, r(RegDeltaC), ScaleStep);
      7'd67: line = instr(OpInt, RegStepC, r(RegDeltaC), SrcNone);
      7'd68: line = instr(OpIntSub, RegCommonInt, r(RegCommonInt), r(RegStepC));
      7'd69: line = instr(OpClamp, RegCommonInt, r(RegCommonInt), SrcNone);
      7'd70: line = instr(OpMul, RegDeltaD, r(RegDeltaD), SrcStep);
      7'd71: line = scale(RegDeltaD, r(RegDeltaD), ScaleStep);
      7'd72: line = instr(OpInt, RegStepD, r(RegDeltaD), SrcNone);
      7'd73: line = instr(OpIntSub, RegDiffInt, r(RegDiffInt), r(RegStepD));
      7'd74: line = instr(OpClamp, RegDiffInt, r(RegDiffInt), SrcNone);
      7'd75: line = instr(OpIntAdd, RegTable1, r(RegCommonInt), r(RegDiffInt));
      7'd76: line = instr(OpIntSub, RegTable2, r(RegCommonInt), r(RegDiffInt));
      7'd77: line = instr(OpWrite, '0, r(RegTable1), r(RegTable2));
      default: line = instr(OpEnd, '0, SrcNone, SrcNone);
    endcase
    return line;
  endfunction

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  typedef enum logic [2:0] {
    SeqIdle,
    SeqDecide,
    SeqPrepare,
    SeqRead,
    SeqFetch,
    SeqBin
  } seq_state_e;

  localparam int unsigned FetchWidth = 3;

  seq_state_e                           seq_q;
  logic           [        PcWidth-1:0] pc_q;
  logic           [     IndexWidth-1:0] bin_q;
  logic           [     FetchWidth-1:0] fetch_q;
  logic           [       RegCount-1:0] pending_q;
  logic           [ClampCountWidth-1:0] clamp_count_q;
  logic                                 bin_clamped_q;
  logic                                 divider_busy;
  logic                                 running;
  logic                                 program_done;
  logic                                 issue_ready;
  logic                                 fetch_done;
  hds_dpd_instr_t                       code;

  assign running = seq_q == SeqDecide || seq_q == SeqPrepare || seq_q == SeqBin;
  assign code = microcode(pc_q);
  assign program_done = running && code.op == OpEnd && pending_q == '0 && !divider_busy;
  assign fetch_done = seq_q == SeqFetch && fetch_q == FetchWidth'(BinReadLatency);

  // Operands wait for their results, and a destination waits for the result
  // already on its way so that two units never write one register out of order.
  function automatic logic source_pending(logic [RegCount-1:0] pending,
                                          logic [SourceWidth-1:0] src);
    return !src[SourceWidth-1] && pending[src[RegIndexWidth-1:0]];
  endfunction

  always_comb begin
    issue_ready = running && code.op != OpEnd;
    if (source_pending(pending_q, code.src_a) || source_pending(pending_q, code.src_b)) begin
      issue_ready = 1'b0;
    end
    if (code.op != OpWrite && pending_q[code.dst]) begin
      issue_ready = 1'b0;
    end
    if ((code.op == OpDiv || code.op == OpThreshold) && divider_busy) begin
      issue_ready = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q   <= SeqIdle;
      pc_q    <= '0;
      bin_q   <= '0;
      fetch_q <= '0;
    end else if (update_pass_flush) begin
      seq_q   <= SeqIdle;
      pc_q    <= '0;
      bin_q   <= '0;
      fetch_q <= '0;
    end else begin
      case (seq_q)
        SeqIdle: begin
          if (update_pass_decide) begin
            seq_q <= SeqDecide;
            pc_q  <= PcDecide;
          end else if (update_pass_start) begin
            seq_q <= SeqPrepare;
            pc_q  <= PcPrepare;
          end
        end
        SeqDecide: begin
          if (issue_ready) begin
            pc_q <= pc_q + 1'b1;
          end else if (program_done) begin
            seq_q <= SeqIdle;
          end
        end
        SeqPrepare: begin
          if (issue_ready) begin
            pc_q <= pc_q + 1'b1;
          end else if (program_done) begin
            seq_q <= SeqRead;
            bin_q <= '0;
          end
        end
        SeqRead: begin
          seq_q   <= SeqFetch;
          fetch_q <= '0;
        end
        SeqFetch: begin
          fetch_q <= fetch_q + 1'b1;
          if (fetch_done) begin
            seq_q <= SeqBin;
            pc_q  <= PcBin;
          end
        end
        SeqBin: begin
          if (issue_ready) begin
            pc_q <= pc_q + 1'b1;
          end else if (program_done) begin
            if (bin_q == IndexWidth'(Entries - 1)) begin
              seq_q <= SeqIdle;
            end else begin
              seq_q <= SeqRead;
              bin_q <= bin_q + 1'b1;
            end
          end
        end
        default: begin
          seq_q <= SeqIdle;
        end
      endcase
    end
  end

  assign update_accum_read = '{read: seq_q == SeqRead, bin: bin_q};
  assign pass_update_decided = seq_q == SeqDecide && program_done;
  assign pass_update_finished = seq_q == SeqBin && program_done &&
      bin_q == IndexWidth'(Entries - 1);

  // --------------------------------------------------------------------------
  // Bin operands
  // --------------------------------------------------------------------------
  // The bin sums are answered BinReadLatency edges after the read and are
  // held here for the bin's program.
  hds_dpd_bin_t   bin_sums_q;
  hds_dpd_entry_t entry1_q;
  hds_dpd_entry_t entry2_q;

  always_ff @(posedge clk) begin
    if (fetch_done) begin
      bin_sums_q <= accum_update_bin;
    end
    if (seq_q == SeqRead) begin
      entry1_q <= update_pass_table1[bin_q];
      entry2_q <= update_pass_table2[bin_q];
    end
  end

  // --------------------------------------------------------------------------
  // Register file
  // --------------------------------------------------------------------------
  logic            [WordWidth-1:0] file_q         [   RegCount];
  hds_dpd_result_t                 results        [ResultPorts];
  hds_dpd_result_t                 result_convert;
  hds_dpd_result_t                 result_scale;
  hds_dpd_result_t                 result_mul;
  hds_dpd_result_t                 result_add;
  hds_dpd_result_t                 result_int;
  hds_dpd_result_t                 result_integer;
  hds_dpd_result_t                 result_divider;
  logic                            result_clamped;

  assign results[0] = result_convert;
  assign results[1] = result_scale;
  assign results[2] = result_mul;
  assign results[3] = result_add;
  assign results[4] = result_int;
  assign results[5] = result_integer;
  assign results[6] = result_divider;

  always_ff @(posedge clk) begin
    for (int unsigned port = 0; port < ResultPorts; port++) begin
      if (results[port].valid) begin
        file_q[results[port].dst] <= results[port].data;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Issue
  // --------------------------------------------------------------------------
  localparam hds_dpd_float_t RadianFloat = '{
      sign: 1'b0,
      exp: ExpWidth'(RadianExp),
      mant: RadianMant
  };
  localparam hds_dpd_float_t StepFloat = '{sign: 1'b0, exp: ExpWidth'(StepExp), mant: StepMant};
  localparam hds_dpd_float_t BranchFloat = '{
      sign: 1'b0,
      exp: ExpWidth'(13),
      mant: MantWidth'(BranchPower << 4)
  };

  function automatic logic signed [IntWidth-1:0] source_int(
      logic [SourceWidth-1:0] src, logic [WordWidth-1:0] word, hds_dpd_block_t sums,
      hds_dpd_bin_t bin, hds_dpd_entry_t entry1, hds_dpd_entry_t entry2, logic [AmpWidth-1:0] amp1,
      logic [AmpWidth-1:0] amp2);
    logic signed [IntWidth-1:0] value;
    value = IntWidth'(signed'(word));
    case (src)
      SrcRefPower: value = signed'(IntWidth'(sums.ref_power));
      SrcFbPower:  value = signed'(IntWidth'(sums.fb_power));
      SrcCorrRe:   value = IntWidth'(sums.corr_re);
      SrcCorrIm:   value = IntWidth'(sums.corr_im);
      SrcBinRc:    value = bin.rc;
      SrcBinRd:    value = bin.rd;
      SrcBinScc:   value = signed'(IntWidth'(bin.scc));
      SrcBinSdd:   value = signed'(IntWidth'(bin.sdd));
      SrcBinCount: value = signed'(IntWidth'(bin.count));
      SrcEntry1:   value = IntWidth'(entry1);
      SrcEntry2:   value = IntWidth'(entry2);
      SrcAmp1:     value = signed'(IntWidth'(amp1));
      SrcAmp2:     value = signed'(IntWidth'(amp2));
      default:     value = IntWidth'(signed'(word));
    endcase
    return value;
  endfunction

  function automatic hds_dpd_float_t source_float(logic [SourceWidth-1:0] src,
                                                  logic [WordWidth-1:0] word);
    hds_dpd_float_t value;
    case (src)
      SrcRadian:      value = RadianFloat;
      SrcStep:        value = StepFloat;
      SrcBranchPower: value = BranchFloat;
      default:        value = float_of(word);
    endcase
    return value;
  endfunction

  logic           [ WordWidth-1:0] word_a;
  logic           [ WordWidth-1:0] word_b;
  logic signed    [ShiftWidth-1:0] scale_amount;
  logic signed    [ShiftWidth-1:0] kappa_amount_q;
  logic signed    [ShiftWidth-1:0] step_amount_q;
  // The exponent does not decide whether det is above zero
  /* verilator lint_off UNUSEDSIGNAL */
  hds_dpd_float_t                  det;
  /* verilator lint_on UNUSEDSIGNAL */
  hds_dpd_issue_t                  issue;

  assign word_a = file_q[code.src_a[RegIndexWidth-1:0]];
  assign word_b = file_q[code.src_b[RegIndexWidth-1:0]];
  assign det = float_of(file_q[RegDet]);

  // Scale amounts of the settings, formed at the start of a pass
  always_ff @(posedge clk) begin
    if (update_pass_start) begin
      kappa_amount_q <= -signed'(ShiftWidth'(update_pass_kappa_exp)) - ShiftWidth'(6);
      step_amount_q  <= -signed'(ShiftWidth'(update_pass_step_exp));
    end
  end

  always_comb begin
    case (code.scale)
      ScaleEta:    scale_amount = ~signed'(ShiftWidth'(update_pass_eta_exp));
      ScaleKappa:  scale_amount = kappa_amount_q;
      ScaleStep:   scale_amount = step_amount_q;
      ScaleUp16:   scale_amount = ShiftWidth'(16);
      ScaleDown16: scale_amount = -ShiftWidth'(16);
      default:     scale_amount = '0;
    endcase
  end

  always_comb begin
    issue.valid = issue_ready && code.op != OpWrite && !update_pass_flush;
    issue.op = code.op;
    issue.dst = code.dst;
    issue.int_a = source_int(
      code.src_a,
      word_a,
      update_pass_sums,
      bin_sums_q,
      entry1_q,
      entry2_q,
      update_pass_amp1,
      update_pass_amp2
    );
    issue.int_b = WordWidth'(source_int(
      code.src_b,
      word_b,
      update_pass_sums,
      bin_sums_q,
      entry1_q,
      entry2_q,
      update_pass_amp1,
      update_pass_amp2
    ));
    issue.float_a = source_float(code.src_a, word_a);
    issue.float_b = source_float(code.src_b, word_b);
    issue.shift = scale_amount;
    issue.gate = seq_q == SeqBin && (det.sign || float_zero(det.mant));
  end

  // --------------------------------------------------------------------------
  // Operand register
  // --------------------------------------------------------------------------
  // The decoded operation and its operands are registered before any unit
  // sees them, so that the decode and the register file select stay out of
  // every first stage. The pending bits are set at issue and cleared by the
  // result, so the extra cycle needs no other dependency rule.
  logic           operand_valid_q;
  hds_dpd_issue_t operand_q;
  hds_dpd_issue_t operand;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      operand_valid_q <= 1'b0;
    end else begin
      operand_valid_q <= issue.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue.valid) begin
      operand_q <= issue;
    end
  end

  always_comb begin
    operand       = operand_q;
    operand.valid = operand_valid_q;
  end

  // --------------------------------------------------------------------------
  // Scoreboard
  // --------------------------------------------------------------------------
  logic [RegCount-1:0] pending_next;

  always_comb begin
    pending_next = pending_q;
    for (int unsigned port = 0; port < ResultPorts; port++) begin
      if (results[port].valid) begin
        pending_next[results[port].dst] = 1'b0;
      end
    end
    if (issue.valid) begin
      pending_next[code.dst] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if (update_pass_flush) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_next;
    end
  end

  // --------------------------------------------------------------------------
  // Units
  // --------------------------------------------------------------------------
  hds_dpd_update_float u_float (
      .clk                 (clk),
      .rst_n               (rst_n),
      .pass_float_flush    (update_pass_flush),
      .pass_float_issue    (operand),
      .pass_float_limit    (update_pass_limit),
      .pass_float_neg_limit(update_pass_neg_limit),
      .float_pass_convert  (result_convert),
      .float_pass_scale    (result_scale),
      .float_pass_mul      (result_mul),
      .float_pass_add      (result_add),
      .float_pass_int      (result_int),
      .float_pass_integer  (result_integer),
      .float_pass_clamped  (result_clamped)
  );

  hds_dpd_update_divider u_divider (
      .clk                (clk),
      .rst_n              (rst_n),
      .pass_divider_flush (update_pass_flush),
      .pass_divider_issue (operand),
      .divider_pass_result(result_divider),
      .divider_pass_busy  (divider_busy)
  );

  // --------------------------------------------------------------------------
  // Shadow writes
  // --------------------------------------------------------------------------
  // T' = floor(sum / 2), kept modulo 2^24
  logic                  write_now;
  logic [EntryWidth-1:0] table1_half;
  logic [EntryWidth-1:0] table2_half;

  assign write_now   = seq_q == SeqBin && issue_ready && code.op == OpWrite && !update_pass_flush;
  assign table1_half = word_a[EntryWidth:1];
  assign table2_half = word_b[EntryWidth:1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_clamped_q       <= 1'b0;
      clamp_count_q       <= '0;
      pass_update_write   <= 1'b0;
      pass_update_done    <= 1'b0;
      pass_update_clamped <= '0;
    end else if (update_pass_flush) begin
      bin_clamped_q       <= 1'b0;
      clamp_count_q       <= '0;
      pass_update_write   <= 1'b0;
      pass_update_done    <= 1'b0;
      pass_update_clamped <= '0;
    end else begin
      pass_update_write <= write_now;
      pass_update_done  <= write_now && bin_q == IndexWidth'(Entries - 1);
      if (update_pass_start) begin
        clamp_count_q <= '0;
      end else if (write_now) begin
        clamp_count_q       <= clamp_count_q + ClampCountWidth'(bin_clamped_q);
        pass_update_clamped <= clamp_count_q + ClampCountWidth'(bin_clamped_q);
      end
      if (fetch_done) begin
        bin_clamped_q <= 1'b0;
      end else if (result_clamped) begin
        bin_clamped_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_now) begin
      pass_update_bin    <= bin_q;
      pass_update_table1 <= signed'(table1_half);
      pass_update_table2 <= signed'(table2_half);
    end
  end

  // --------------------------------------------------------------------------
  // Test results
  // --------------------------------------------------------------------------
  assign pass_update_threshold = ThresholdWidth'(file_q[RegThreshold]);
  assign pass_update_quality   = file_q[RegQualityInt];
  assign pass_update_gain_re   = float_of(file_q[RegGainRe]);
  assign pass_update_gain_im   = float_of(file_q[RegGainIm]);

endmodule
