// ============================================================================
// hds_dpd_coverage.svh : cover points of the predistorter's test plan
// ============================================================================

// Kinds of event that the bank and adaptation model reports
typedef enum int {
  CovRestartEnable,     // CTRL write that sets adaptation active
  CovRestartDelay,      // DELAY write that changes D while active
  CovRestartSwap,       // swap while active that publishes nothing
  CovRestartScalars,    // published swap that changes a1, a2, o1 or o2
  CovStop,              // CTRL write that stops adaptation
  CovSwapPass,          // end-of-pass swap
  CovSwapStrobe,        // strobe swap of software's shadow
  CovSwapStrobeUpdate,  // strobe swap of a waiting update
  CovMissedClosed,      // armed strobe while closed
  CovMissedBusy,        // armed strobe while the pass writes
  CovDisarmWaiting,     // DISARM drops a waiting update
  CovHeldWrite,         // shadow write held while closed
  CovErrUnmapped,
  CovErrReadOnly,
  CovErrRange,
  CovErrTableActive,    // shadow table write while adaptation is active
  CovAcceptMeasure,
  CovAcceptUpdate,
  CovRefuseEnergy,
  CovRefuseQuality,
  CovPassClamped,
  CovSwapInGap,         // pointer change at the edge of an input gap
  CovResetMidBlock,
  CovResetMidPass,
  CovApbFirstCycle,     // APB setup phase in the first cycle after reset
  CovSampleFirstCycle,  // valid sample in the first cycle after reset
  CovArmKept,           // software's arm kept over a restart or stop
  CovEventKinds
} hds_dpd_cov_event_e;

class hds_dpd_coverage;
  int unsigned counts[CovEventKinds];

  // Sample values
  int  entry;
  int  fraction_kind;  // 0 on the boundary, 1 last step before it, 2 other
  bit  enable;
  bit  valid;
  int  delay_kind;     // 0 for d = 0, 1 for 255, 2 other
  int  block_log2;
  int  event_kind;
  int  state;

  covergroup dpd_slot_cg;
    cp_entry: coverpoint entry {bins entries[] = {[0:63]};}
    cp_fraction: coverpoint fraction_kind {bins boundary = {0}; bins last = {1}; bins inner = {2};}
    cp_enable: coverpoint enable;
    cp_valid: coverpoint valid;
    x_entry_fraction: cross cp_entry, cp_fraction;
  endgroup

  covergroup dpd_pair_cg;
    cp_delay: coverpoint delay_kind {bins zero = {0}; bins top = {1}; bins other = {2};}
    cp_block: coverpoint block_log2 {bins sizes[] = {[12:16]};}
    cp_state: coverpoint state {bins measuring = {StMeasure}; bins collecting = {StCollect};}
  endgroup

  covergroup dpd_event_cg;
    cp_event: coverpoint event_kind {bins kinds[] = {[0:CovEventKinds-1]};}
  endgroup

  function new();
    dpd_slot_cg  = new();
    dpd_pair_cg  = new();
    dpd_event_cg = new();
  endfunction

  function void slot(bit [15:0] phase1, bit [15:0] phase2, bit enable, bit valid);
    bit [15:0] delta = phase1 - phase2;
    this.entry         = int'(delta[15:10]);
    this.fraction_kind = delta[9:0] == 10'd0 ? 0 : (delta[9:0] == 10'h3FF ? 1 : 2);
    this.enable        = enable;
    this.valid         = valid;
    dpd_slot_cg.sample();
  endfunction

  function void pair(int delay, int block_log2, int state);
    this.delay_kind = delay == 0 ? 0 : (delay == 255 ? 1 : 2);
    this.block_log2 = block_log2;
    this.state      = state;
    dpd_pair_cg.sample();
  endfunction

  function void event_seen(hds_dpd_cov_event_e kind);
    counts[kind]++;
    event_kind = int'(kind);
    dpd_event_cg.sample();
  endfunction

  function string summary();
    string text = "events:";
    for (int kind = 0; kind < CovEventKinds; kind++) begin
      hds_dpd_cov_event_e name = hds_dpd_cov_event_e'(kind);
      if (counts[kind] != 0) text = {text, $sformatf(" %s %0d", name.name(), counts[kind])};
    end
    return text;
  endfunction
endclass
