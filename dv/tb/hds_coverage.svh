// ============================================================================
// hds_coverage.svh : cover points of the test plan
// ============================================================================

class hds_coverage;
  // Sampled fields
  bit          cartesian;
  bit          cal;
  bit          saturated;
  bit          upper;
  bit          lower;
  bit          zero;
  int unsigned gap_length;
  bit          gap_at_start;
  int          swap_kind;
  bit          swap_underflow;
  int          apb_error;
  int          apb_strobes;
  bit          apb_held;
  int          reset_kind;

  // Counts that tests read to show that their case happened
  int unsigned hits_saturated;
  int unsigned hits_upper;
  int unsigned hits_lower;
  int unsigned hits_zero;
  int unsigned hits_gap_one;
  int unsigned hits_gap_long;
  int unsigned hits_gap_start;
  int unsigned hits_gap_start_one;
  int unsigned hits_swap_underflow;
  int unsigned hits_missed_preparing;
  int unsigned hits_held;
  int unsigned hits_apb_error[7];
  int unsigned hits_reset_traffic;

  covergroup build_cg;
    cp_cartesian: coverpoint cartesian;
    cp_cal:       coverpoint cal;
  endgroup

  covergroup slot_cg;
    cp_saturated: coverpoint saturated { bins hit = {1'b1}; }
    cp_upper:     coverpoint upper { bins hit = {1'b1}; }
    cp_lower:     coverpoint lower { bins hit = {1'b1}; }
    cp_zero:      coverpoint zero { bins hit = {1'b1}; }
  endgroup

  covergroup gap_cg;
    cp_length: coverpoint gap_length {
      bins one         = {1};
      bins short_gap   = {[2:7]};
      bins medium_gap  = {[8:63]};
      bins long_gap    = {[64:100000]};
    }
    cp_where: coverpoint gap_at_start;
    length_by_where: cross cp_length, cp_where;
  endgroup

  covergroup swap_cg;
    cp_kind: coverpoint swap_kind {
      bins gain_only        = {SwapGainOnly};
      bins both_banks       = {SwapBoth};
      bins commit           = {SwapCommit};
      bins missed           = {SwapMissed};
      bins missed_preparing = {SwapMissedPreparing};
    }
    cp_underflow: coverpoint swap_underflow;
  endgroup

  covergroup apb_cg;
    cp_error: coverpoint apb_error {
      bins none      = {ApbErrorNone};
      bins unmapped  = {ApbErrorUnmapped};
      bins read_only = {ApbErrorReadOnly};
      bins zero      = {ApbErrorZero};
      bins cal_owned = {ApbErrorCalOwned};
      bins no_cal    = {ApbErrorNoCal};
    }
    cp_strobes: coverpoint apb_strobes {
      bins all_lanes = {15};
      bins none      = {0};
      bins partial   = {[1:14]};
    }
  endgroup

  covergroup held_cg;
    cp_held: coverpoint apb_held { bins held = {1'b1}; }
  endgroup

  covergroup reset_cg;
    cp_kind: coverpoint reset_kind {
      bins idle        = {ResetIdle};
      bins traffic     = {ResetTraffic};
    }
  endgroup

  function new(bit cartesian, bit cal);
    build_cg       = new();
    slot_cg        = new();
    gap_cg         = new();
    swap_cg        = new();
    apb_cg         = new();
    held_cg        = new();
    reset_cg       = new();
    this.cartesian = cartesian;
    this.cal       = cal;
    build_cg.sample();
  endfunction

  function void sample_slot(bit saturated, bit upper, bit lower, bit zero);
    this.saturated = saturated;
    this.upper     = upper;
    this.lower     = lower;
    this.zero      = zero;
    slot_cg.sample();
    if (saturated) hits_saturated++;
    if (upper) hits_upper++;
    if (lower) hits_lower++;
    if (zero) hits_zero++;
  endfunction

  function void sample_gap(int unsigned length, bit at_start);
    gap_length   = length;
    gap_at_start = at_start;
    gap_cg.sample();
    if (at_start) hits_gap_start++;
    if (at_start && length == 1) hits_gap_start_one++;
    else if (length == 1) hits_gap_one++;
    else if (length >= 64) hits_gap_long++;
  endfunction

  function void sample_swap(int kind, bit underflow);
    swap_kind      = kind;
    swap_underflow = underflow;
    swap_cg.sample();
    if (underflow) hits_swap_underflow++;
    if (kind == SwapMissedPreparing) hits_missed_preparing++;
  endfunction

  function void sample_apb(int error_kind, bit [3:0] strobes, bit held);
    apb_held = held;
    if (held) begin
      held_cg.sample();
      hits_held++;
      return;
    end
    apb_error   = error_kind;
    apb_strobes = int'(strobes);
    apb_cg.sample();
    if (error_kind >= 0 && error_kind < 7) hits_apb_error[error_kind]++;
  endfunction

  function void sample_reset(int kind);
    reset_kind = kind;
    reset_cg.sample();
    if (kind == ResetTraffic) hits_reset_traffic++;
  endfunction

  function string summary();
    return $sformatf({"saturated %0d, upper %0d, lower %0d, zero %0d, gaps of one %0d, long %0d, ",
                      "at start %0d (of one %0d), swaps with underflow %0d, ",
                      "missed while preparing %0d, held cycles %0d, ",
                      "PSLVERR unmapped %0d read-only %0d zero %0d ",
                      "calibration-owned %0d no-calibration %0d"},
                     hits_saturated, hits_upper, hits_lower, hits_zero, hits_gap_one, hits_gap_long,
                     hits_gap_start, hits_gap_start_one, hits_swap_underflow,
                     hits_missed_preparing, hits_held,
                     hits_apb_error[ApbErrorUnmapped], hits_apb_error[ApbErrorReadOnly],
                     hits_apb_error[ApbErrorZero], hits_apb_error[ApbErrorCalOwned],
                     hits_apb_error[ApbErrorNoCal]);
  endfunction
endclass
