// ============================================================================
// hds_stimulus.svh : sample payloads and bank settings
// ============================================================================

// Payloads, drawn with $urandom, never randomize()
class hds_stimulus;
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

  // Envelope uniform in [low, high] input LSB, phase uniform
  static function bit [31:0] polar(real low, real high);
    real envelope = low + (high - low) * uniform();
    real angle    = TwoPi * uniform();
    return pack(clip16(int'($floor(envelope * $cos(angle) + 0.5))),
                clip16(int'($floor(envelope * $sin(angle) + 0.5))));
  endfunction

  static function bit [31:0] full_scale_random();
    return $urandom();
  endfunction

  // Integer square root, floor
  static function longint unsigned isqrt(longint unsigned value);
    longint unsigned root = longint'($floor($sqrt(real'(value))));
    while (root * root > value) root--;
    while ((root + 1) * (root + 1) <= value) root++;
    return root;
  endfunction

  // Every lattice point (I, Q) inside the input range with low <= I^2 + Q^2 < high,
  // as tdata words, shuffled
  static function void annulus(longint unsigned low, longint unsigned high,
                               ref bit [31:0] words[$]);
    longint unsigned q_low;
    longint unsigned q_high;
    longint unsigned i_limit = isqrt(high);
    longint unsigned ii;
    int              i;
    int              q;
    words.delete();
    if (i_limit > 32767) i_limit = 32767;
    for (longint unsigned i_abs = 0; i_abs <= i_limit; i_abs++) begin
      ii     = i_abs * i_abs;
      if (ii >= high) break;
      q_low  = ii >= low ? 0 : isqrt(low - ii - 1) + 1;
      q_high = isqrt(high - ii - 1);
      if (low == 0 && ii == 0) q_low = 0;
      if (q_high > 32767) q_high = 32767;
      for (longint unsigned q_abs = q_low; q_abs <= q_high; q_abs++) begin
        for (int sign = 0; sign < 4; sign++) begin
          if (i_abs == 0 && sign[0]) continue;
          if (q_abs == 0 && sign[1]) continue;
          i = sign[0] ? -int'(i_abs) : int'(i_abs);
          q = sign[1] ? -int'(q_abs) : int'(q_abs);
          words.push_back(pack(i, q));
        end
      end
    end
    words.shuffle();
  endfunction
endclass

// Branch bank settings, drawn with randomize()
class hds_bank_setting;
  rand bit [15:0] gain;
  rand bit [15:0] amplitude1;
  rand bit [15:0] amplitude2;
  rand bit [15:0] offset1;
  rand bit [15:0] offset2;
  rand int        mismatch_centi_db;   // amplitude2 against amplitude1, hundredths of a dB
  rand int        apart_lsb;           // amplitude1 - amplitude2 for close branches
  rand bit        close_branches;

  constraint c_gain { gain inside {[16'h2000 : 16'h6000]}; }
  constraint c_mismatch {
    mismatch_centi_db inside {[-100 : 100]};
    apart_lsb inside {[-16 : 16]};
  }
  constraint c_amplitude { amplitude1 inside {[16'h3000 : 16'h4800]}; }

  // amplitude2 follows amplitude1 and the mismatch; the offsets stay within +-10 degrees
  function void post_randomize();
    real ratio = $pow(10.0, -real'(mismatch_centi_db) / 2000.0);
    if (close_branches) amplitude2 = 16'(int'(amplitude1) - apart_lsb);
    else amplitude2 = 16'(int'($floor(real'(amplitude1) * ratio + 0.5)));
    offset1 = 16'($urandom_range(0, 2 * OffsetTenDegrees) - OffsetTenDegrees);
    offset2 = 16'($urandom_range(0, 2 * OffsetTenDegrees) - OffsetTenDegrees);
  endfunction

  function string image();
    return $sformatf("gain 0x%04h a1 0x%04h a2 0x%04h offset1 0x%04h offset2 0x%04h",
                     gain, amplitude1, amplitude2, offset1, offset2);
  endfunction
endclass

// Stream scenario: lengths and gaps, drawn with randomize()
class hds_stream_scenario;
  rand int unsigned beats;
  rand int unsigned gap_percent;
  rand int unsigned long_gap_percent;
  rand int unsigned long_gap_max;
  rand int unsigned start_gap;

  constraint c_beats { beats inside {[500 : 3000]}; }
  constraint c_gaps {
    gap_percent inside {[0 : 20]};
    long_gap_percent inside {[0 : 3]};
    long_gap_max inside {[64 : 300]};
    start_gap inside {[0 : 40]};
  }

  // Gap before one beat
  function int unsigned draw_gap();
    int unsigned roll = $urandom_range(0, 999);
    if (roll < long_gap_percent * 10) return $urandom_range(64, long_gap_max);
    if (roll < gap_percent * 10) return $urandom_range(1, 7);
    return 0;
  endfunction
endclass
