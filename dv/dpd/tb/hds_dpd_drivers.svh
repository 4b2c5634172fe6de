// ============================================================================
// hds_dpd_drivers.svh : phase word and feedback drivers with their sources
// ============================================================================

// ----------------------------------------------------------------------------
// Phase word sources, asked once per cycle when no directed sample waits
// ----------------------------------------------------------------------------
class hds_dpd_phase_source;
  virtual function void next(longint unsigned edge_index, output bit valid,
                             output bit [15:0] phase1, output bit [15:0] phase2);
    valid  = 1'b0;
    phase1 = 16'h4000;
    phase2 = 16'hC000;
  endfunction
endclass

// Uniform phase words with gaps at a rate in 1/1000; a gap carries the idle
// pair or random words
class hds_dpd_random_source extends hds_dpd_phase_source;
  int unsigned gap_permille;
  bit          random_gaps;

  function new(int unsigned gap_permille = 0, bit random_gaps = 1'b1);
    this.gap_permille = gap_permille;
    this.random_gaps  = random_gaps;
  endfunction

  virtual function void next(longint unsigned edge_index, output bit valid,
                             output bit [15:0] phase1, output bit [15:0] phase2);
    valid = $urandom_range(999) >= gap_permille;
    if (valid || random_gaps) begin
      phase1 = 16'($urandom());
      phase2 = 16'($urandom());
    end else begin
      phase1 = 16'h4000;
      phase2 = 16'hC000;
    end
  endfunction
endclass

// Outphasing angles from a list, each with a random common phase
class hds_dpd_delta_source extends hds_dpd_phase_source;
  bit [15:0]   deltas[$];
  int unsigned index;

  virtual function void next(longint unsigned edge_index, output bit valid,
                             output bit [15:0] phase1, output bit [15:0] phase2);
    bit [15:0] common = 16'($urandom());
    valid  = 1'b1;
    phase1 = common;
    phase2 = common - (deltas.size() == 0 ? 16'h0 : deltas[index % deltas.size()]);
    index++;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Phase word driver: drives once after every rising edge
// ----------------------------------------------------------------------------
class hds_dpd_sample_driver;
  virtual hds_dpd_in_if vif;
  hds_dpd_phase_source  source;
  bit [32:0]            directed[$];  // {valid, phase1, phase2}
  longint unsigned      driven;
  longint unsigned      valid_driven;

  function new(virtual hds_dpd_in_if vif);
    this.vif = vif;
  endfunction

  function void push(bit valid, bit [15:0] phase1, bit [15:0] phase2);
    directed.push_back({valid, phase1, phase2});
  endfunction

  function int unsigned queued();
    return directed.size();
  endfunction

  function void flush();
    directed.delete();
  endfunction

  function void drive_next();
    bit        valid;
    bit [15:0] phase1;
    bit [15:0] phase2;
    if (directed.size() > 0) begin
      {valid, phase1, phase2} = directed.pop_front();
    end else if (source != null) begin
      source.next(edge_now() + 1, valid, phase1, phase2);
    end else begin
      valid  = 1'b0;
      phase1 = 16'h4000;
      phase2 = 16'hC000;
    end
    vif.in_valid  = valid;
    vif.in_phase1 = phase1;
    vif.in_phase2 = phase2;
    driven++;
    if (valid) valid_driven++;
  endfunction

  // Two nanoseconds after the edge, so that a test that pushes at the drive
  // point is served in the same cycle
  task run();
    forever begin
      @(posedge vif.clk);
      #2;
      drive_next();
    end
  endtask
endclass

// ----------------------------------------------------------------------------
// Feedback sources
// ----------------------------------------------------------------------------
typedef enum int {
  FbOff,       // tvalid low
  FbZero,      // a zero beat every cycle
  FbRandom,    // random beats
  FbPlantOut,  // the plant on the presented outputs, delay of 1 or more
  FbPlantIn    // the plant on the input words, as if presented uncorrected
} hds_dpd_fb_mode_e;

// Receiver gain between the plant and the port: each rail of a plant beat is
// scaled, rounded to the nearest integer and saturated to 16 bits
class hds_dpd_fb_scaler;
  real             scale;
  longint unsigned rails;
  longint unsigned saturated;

  function new(real scale = 1.0);
    this.scale = scale;
  endfunction

  function int rail_value(int value);
    real scaled = $floor(real'(value) * scale + 0.5);
    rails++;
    if (scaled > 32767.0) begin
      saturated++;
      return 32767;
    end
    if (scaled < -32768.0) begin
      saturated++;
      return -32768;
    end
    return int'(scaled);
  endfunction
endclass

// Tests that follow the plant's output see each presented sample here
class hds_dpd_plant_listener;
  virtual function void plant_output(longint unsigned presented_edge, bit [15:0] phase1,
                                     bit [15:0] phase2, real out_re, real out_im);
  endfunction
endclass

// Drives at the falling edge before the edge that should accept the beat, so
// a plant delay of one edge pairs at d = 1
class hds_dpd_fb_driver;
  virtual hds_dpd_fb_if      vif;
  virtual hds_dpd_out_if     out_vif;
  virtual hds_dpd_in_if      in_vif;
  virtual hds_sys_if         sys;
  hds_dpd_fb_mode_e          mode;
  int unsigned               delay;         // edges from presentation to acceptance
  int unsigned               gap_permille;  // beats withheld
  longint unsigned           latency;
  chandle                    plant;
  bit [31:0]                 beats[longint unsigned];
  hds_dpd_plant_listener     listeners[$];
  hds_dpd_fb_scaler          scaler;        // none: the plant's beats as they are
  longint unsigned           offered;

  function new(virtual hds_dpd_fb_if vif, virtual hds_dpd_out_if out_vif,
               virtual hds_dpd_in_if in_vif, virtual hds_sys_if sys, longint unsigned latency);
    this.vif     = vif;
    this.out_vif = out_vif;
    this.in_vif  = in_vif;
    this.sys     = sys;
    this.latency = latency;
    this.mode    = FbOff;
    this.delay   = 1;
  endfunction

  // A plant of the given variant with the bank's amplitudes
  function void use_plant(hds_dpd_fb_mode_e mode, int variant, int seed, int unsigned delay,
                          int a1 = AmpReset, int a2 = AmpReset, real snr_db = 50.0);
    if (plant != null) hds_dpd_plant_free(plant);
    plant = hds_dpd_plant_new(variant, seed, a1, a2, snr_db);
    set_mode(mode, delay);
  endfunction

  function void set_mode(hds_dpd_fb_mode_e mode, int unsigned delay = 1);
    if (mode == FbPlantOut && delay == 0) begin
      hds_log::error("a plant on the outputs needs a delay of at least one edge");
      delay = 1;
    end
    if ((mode == FbPlantOut || mode == FbPlantIn) && plant == null) begin
      plant = hds_dpd_plant_new(PlantHarsh, 1, AmpReset, AmpReset, 50.0);
    end
    this.mode  = mode;
    this.delay = delay;
    beats.delete();
  endfunction

  function void add_listener(hds_dpd_plant_listener listener);
    listeners.push_back(listener);
  endfunction

  local function void plant_beat(longint unsigned presented_edge, bit [15:0] phase1,
                                 bit [15:0] phase2);
    int  fb_i;
    int  fb_q;
    real out_re;
    real out_im;
    hds_dpd_plant_sample(plant, int'(phase1), int'(phase2), fb_i, fb_q, out_re, out_im);
    if (scaler != null) begin
      fb_i = scaler.rail_value(fb_i);
      fb_q = scaler.rail_value(fb_q);
    end
    beats[presented_edge+delay] = {16'(fb_q), 16'(fb_i)};
    foreach (listeners[index]) begin
      listeners[index].plant_output(presented_edge, phase1, phase2, out_re, out_im);
    end
  endfunction

  // Called at the falling edge before edge edge_index, ahead of the monitor
  function void step(longint unsigned edge_index);
    bit [31:0] beat;
    bit        valid;
    if (sys.rst_n === 1'b1) begin
      if (mode == FbPlantOut) plant_beat(edge_index - 1, out_vif.out_phase1, out_vif.out_phase2);
      if (mode == FbPlantIn) plant_beat(edge_index + latency, in_vif.in_phase1, in_vif.in_phase2);
    end
    case (mode)
      FbOff: begin
        valid = 1'b0;
        beat  = '0;
      end
      FbZero: begin
        valid = 1'b1;
        beat  = '0;
      end
      FbRandom: begin
        valid = 1'b1;
        beat  = $urandom();
      end
      default: begin
        valid = beats.exists(edge_index);
        beat  = valid ? beats[edge_index] : '0;
        if (valid) beats.delete(edge_index);
      end
    endcase
    if (valid && gap_permille != 0 && $urandom_range(999) < gap_permille) valid = 1'b0;
    vif.tvalid = valid;
    vif.tdata  = valid ? beat : 32'($urandom());
    if (valid) offered++;
  endfunction
endclass
