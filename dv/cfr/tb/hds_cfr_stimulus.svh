// ============================================================================
// hds_cfr_stimulus.svh : sample payloads, stimulus files and bank settings
// ============================================================================

// Payloads, drawn with $urandom, never randomize()
class hds_cfr_stimulus;
  static function bit [31:0] pack(int i, int q);
    return {16'(q), 16'(i)};
  endfunction

  static function int clip16(int value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return value;
  endfunction

  static function real uniform();
    return (real'($urandom()) + 0.5) / 4294967296.0;
  endfunction

  static function real magnitude(bit [31:0] word);
    real i_value = real'(word_i(word));
    real q_value = real'(word_q(word));
    return $sqrt(i_value * i_value + q_value * q_value);
  endfunction

  // Envelope uniform in [low, high] input LSB, phase uniform, inside the 16-bit square
  static function bit [31:0] polar(real low, real high);
    real envelope = low + (high - low) * uniform();
    real angle    = TwoPi * uniform();
    return pack(clip16(int'($floor(envelope * $cos(angle) + 0.5))),
                clip16(int'($floor(envelope * $sin(angle) + 0.5))));
  endfunction

  static function bit [31:0] at_angle(real envelope, real angle);
    return pack(clip16(int'($floor(envelope * $cos(angle) + 0.5))),
                clip16(int'($floor(envelope * $sin(angle) + 0.5))));
  endfunction

  // Complex Gaussian with the given RMS envelope, clipped to the input range
  static function bit [31:0] gaussian(real rms);
    real radius = rms * $sqrt(-$ln(uniform()));
    return polar(radius, radius);
  endfunction

  // Hex words, one a line; lines that do not start with a hex digit are comments
  static function bit read_words(string path, ref bit [31:0] words[$]);
    int        fd;
    string     line;
    bit [31:0] word;
    words.delete();
    fd = $fopen(path, "r");
    if (fd == 0) return 1'b0;
    while (!$feof(fd)) begin
      line = "";
      if ($fgets(line, fd) == 0) break;
      if (line.len() == 0 || !is_hex_digit(line[0])) continue;
      if ($sscanf(line, "%h", word) == 1) words.push_back(word);
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  static function bit is_hex_digit(byte character);
    return (character >= "0" && character <= "9") || (character >= "a" && character <= "f") ||
           (character >= "A" && character <= "F");
  endfunction

  // RMS envelope of a waveform, input LSB
  static function real rms_of(ref bit [31:0] words[$]);
    real sum = 0.0;
    real i_value;
    real q_value;
    if (words.size() == 0) return 0.0;
    foreach (words[index]) begin
      i_value = real'(word_i(words[index]));
      q_value = real'(word_q(words[index]));
      sum += i_value * i_value + q_value * q_value;
    end
    return $sqrt(sum / real'(words.size()));
  endfunction

  static function bit [15:0] threshold_db(real rms, real db);
    real value = rms * $pow(10.0, db / 20.0);
    if (value > 65535.0) return 16'hFFFF;
    return 16'(int'($floor(value + 0.5)));
  endfunction
endclass

// Contents of one bank copy as software writes it
class hds_cfr_setting;
  bit        enable[MaxStages];
  bit [15:0] threshold[MaxStages];
  bit [15:0] taps[MaxHalfLength + 1];

  function new();
    foreach (enable[stage]) enable[stage] = 1'b0;
    foreach (threshold[stage]) threshold[stage] = ResetThreshold;
    foreach (taps[k]) taps[k] = k == 0 ? UnitTap : 16'h0;
  endfunction

  function hds_cfr_setting clone();
    hds_cfr_setting copy = new();
    copy.enable    = enable;
    copy.threshold = threshold;
    copy.taps      = taps;
    return copy;
  endfunction

  function void set_taps(ref bit [15:0] pulse[$]);
    foreach (taps[k]) taps[k] = k < pulse.size() ? pulse[k] : 16'h0;
  endfunction

  // Stage 1 at the threshold, each later stage 3 LSB above the one before
  function void cascade(bit [15:0] first, int unsigned stages);
    for (int stage = 0; stage < int'(MaxStages); stage++) begin
      enable[stage]    = stage < int'(stages);
      threshold[stage] = 16'(int'(first) + 3 * stage > 65535 ? 65535 : int'(first) + 3 * stage);
    end
  endfunction

  function string image(int unsigned stages);
    string text = "";
    for (int stage = 0; stage < int'(stages); stage++) begin
      text = {text, $sformatf("stage %0d %s T %0d; ", stage + 1, enable[stage] ? "on" : "off",
                              threshold[stage])};
    end
    return {text, $sformatf("p(0) 0x%04h p(1) 0x%04h", taps[0], taps[1])};
  endfunction
endclass

// Random bank contents, drawn with randomize()
class hds_cfr_setting_draw;
  rand int unsigned stage_on_mask;
  rand int          threshold_tenth_db;   // stage 1, against the stream's RMS
  rand int unsigned later_step;           // added per later stage, LSB
  rand int unsigned pulse_kind;           // 0 file pulse, 1 scaled, 2 random taps
  rand int unsigned scale_percent;

  constraint c_stages { stage_on_mask inside {[0 : 7]}; stage_on_mask dist {7 := 6, [0 : 6] :/ 4}; }
  constraint c_threshold { threshold_tenth_db inside {[-20 : 90]}; }
  constraint c_step { later_step inside {[0 : 400]}; later_step dist {2 := 5, [0 : 400] :/ 5}; }
  constraint c_pulse { pulse_kind inside {[0 : 2]}; pulse_kind dist {0 := 6, 1 := 3, 2 := 1}; }
  constraint c_scale { scale_percent inside {[50 : 120]}; }

  function hds_cfr_setting make(real rms, int unsigned stages, int unsigned half_length,
                                ref bit [15:0] pulse[$]);
    hds_cfr_setting setting = new();
    int             value;
    setting.set_taps(pulse);
    for (int stage = 0; stage < int'(MaxStages); stage++) begin
      setting.enable[stage] = stage < int'(stages) && stage_on_mask[stage];
      value = int'(hds_cfr_stimulus::threshold_db(rms, real'(threshold_tenth_db) / 10.0)) +
              stage * int'(later_step);
      setting.threshold[stage] = value > 65535 ? 16'hFFFF : 16'(value);
    end
    if (pulse_kind == 1) begin
      foreach (setting.taps[k]) begin
        setting.taps[k] = 16'(int'($signed(setting.taps[k])) * int'(scale_percent) / 100);
      end
    end else if (pulse_kind == 2) begin
      foreach (setting.taps[k]) setting.taps[k] = 16'($urandom_range(0, 32767) - 16384);
      setting.taps[0] = 16'($urandom_range(12000, 20000));
    end
    for (int k = int'(half_length) + 1; k <= int'(MaxHalfLength); k++) setting.taps[k] = 16'h0;
    return setting;
  endfunction
endclass

// Stream scenario: lengths and gaps, drawn with randomize()
class hds_cfr_stream_scenario;
  rand int unsigned beats;
  rand int unsigned gap_permille;
  rand int unsigned long_gap_permille;
  rand int unsigned long_gap_max;
  rand int unsigned start_gap;

  constraint c_beats { beats inside {[300 : 3000]}; }
  constraint c_gaps {
    gap_permille inside {[0 : 300]};
    long_gap_permille inside {[0 : 20]};
    long_gap_max inside {[8 : 200]};
    start_gap inside {[0 : 40]};
  }

  function int unsigned draw_gap();
    int unsigned roll = $urandom_range(0, 999);
    if (roll < long_gap_permille) return $urandom_range(8, long_gap_max);
    if (roll < long_gap_permille + gap_permille) return $urandom_range(1, 4);
    return 0;
  endfunction
endclass
