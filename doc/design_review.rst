=====================================
Honeydew-SCS architecture review
=====================================

.. sectnum::

Findings
========

The architecture was reviewed before design work by readers who had no part
in it. They worked concrete cases through it and recomputed its budgets, and
each fault they could show is listed below with its fix and the test or run
that covers it. A covering test is named by its bench and test name in the
regression list (``make test``). The table below gives the first review.

======  ========  ===============================================  ===============================================  ====================================
ID      Severity  Failing case                                     Fix                                              Covered by
======  ========  ===============================================  ===============================================  ====================================
DR-1    high      a1 = 16384, a2 = 16380, input (4, 1). An         The envelope leaves the polar stage still        phase-accuracy sweep of small inputs
                  envelope scaled back to input units seeds the    normalized, with its shift count, so the seed    (``top phase_small``),
                  reciprocal 3 % off, and one Newton step leaves   keeps its precision at every envelope.           ``arg`` unit bench
                  both branch angles about 59 LSB off.
DR-2    high      Feedback-path phase of 178 degrees with the      The offset difference is wrapped into            calibration convergence across the
                  branches at +5 and -5 degrees. Halving the       [-1/2, 1/2) turn before it is halved, and every  feedback-path phase
                  plain angle difference aims the offsets at       step is taken on the wrapped difference.         (``top cal_converge_wrap``)
                  +175 and -175 degrees.
DR-3    medium    Input (20000, 0) normalized to the top of        The larger component is normalized into          full-scale and diagonal corners
                  the 20-bit path overflows once the CORDIC gain   [2^16, 2^17), and the CORDIC shifts are          (``top corners``), range assertion
                  of 1.647 is applied.                             rounded.                                         in the polar checker
DR-4    medium    A split accumulator copied and cleared in one    Three 16-bit segments, each copied and cleared   block sums compared bit for bit
                  cycle moves the last pair's carry into the next  in the cycle the last carry reaches it.          (``cal sums``)
                  block.
DR-5    high      A swap closes the old bank. A calibration        The bank is closed from the swap until the last  ``top swap_dr5``,
                  commit 90 cycles later is not held, and the      slot using it has left and it has been           ``top cal_commit_closure``
                  reload then overwrites half of it, so a mixed    reloaded. APB writes and commits are held, and
                  bank goes live.                                  held writes land after the reload.
DR-6    high      Calibration disabled mid-solve. The solver       A separate gain bank swapped only by the frame   ``top cal_disable``,
                  later writes a1, and a calibration swap          strobe. Clearing the calibration enable          ``top gain_armed_cal``,
                  publishes a software edit in mid-frame.          discards the solve and pending update and        ``top cal_update_discard``
                                                                   reloads the branch shadow.
DR-7    medium    After a short reset in mid-traffic the outputs   A reset-cleared live bit selects a fixed idle    ``top reset_traffic``,
                  carry dropped slots for about 117 cycles, and    pair until live slots arrive, and a reset-       ``top cal_reset_d255``
                  the uninitialized delay line misaligns the       cleared fill count must pass d before pairs
                  first calibration block.                         accumulate.
DR-8    high      With the direction rule sign(x) sign(t - y)      The direction is +1 only when y is below the     last 4,000 energy codes below S and
                  the arcsine settles on pi - asin(x) near 1, up   target and x is not negative, and the argument   above T (``top phase_limits``),
                  to 27.5 LSB off.                                 never exceeds 1/sqrt(2).                         ``asin`` unit bench
DR-9    high      The arcsine near abs(x) = 1 needs about 31-bit   The argument solver also forms sin(alpha) from   phase-accuracy tests, latency check
                  paths, which take three to four stages per       the triangle height sqrt(P), and the arcsine     against the build register
                  iteration under the stage rule and push the      takes the smaller of cos and sin on 20-bit
                  latency to 134 to 151 cycles.                    paths.
DR-10   medium    With 16-bit fields and step 2^-k, a truncated    The calibration state keeps eight more fraction  ``cal update_k5``, ``cal update_k7``
                  step stops short of the target by up to 2^k      bits than the bank and writes the rounded
                  LSB.                                             value.
DR-11   high      a1 = 16384, a2 = 14602, input (4915, 0). The     In cosine mode alpha = pi/2 + asin(v) when       mismatched phase-accuracy sweep
                  weaker branch has a negative cosine, and         x_k is negative.                                 (``top phase_mismatch``)
                  pi/2 - asin(v) puts it a quarter turn off.
DR-12   medium    A zero input leaves the vectoring CORDIC at      The zero input is flagged and theta forced to    ``top corners``, ``top underflow``
                  0.277 turn, so idle slots differ from the        zero.
                  fixed idle pair.
======  ========  ===============================================  ===============================================  ====================================

Second review
=============

A second reading of the architecture found the cases below. The table gives
each case that held, its fix, and the test that covers it.

======  ========  ===============================================  ===============================================  ====================================
ID      Severity  Failing case                                     Fix                                              Covered by
======  ========  ===============================================  ===============================================  ====================================
SR-1    high      With calibration enabled, a commit swaps the     Only a frame strobe that swaps the gain bank     ``top gain_armed_cal``
                  branch bank and clears the one armed bit, so a   clears the armed bit. With calibration enabled
                  gain edit armed for the next frame strobe is     the gain swap does not wait for the branch
                  lost without a missed-swap flag.                 shadow.
SR-2    high      Offsets of 0.5 turn each, plant difference       One step of 2^-k times the wrapped error of the  ``cal offset_half_turn``
                  0.02 turn. Damping each offset toward its own    offset difference, added half to offset1 and
                  target moves them in opposite directions, and    taken half from offset2, which also keeps the
                  the pair passes through antiphase.               common phase.
SR-3    medium    Calibration re-enabled 96 pairs before a block   Enabling calibration clears the accumulators,    ``cal enable_clears``
                  ends. The block is almost all old pairs, its     the pair and fill counts and starts an empty
                  quality passes, and the update pulls a correct   block.
                  setting back toward the old one.
SR-4    medium    Feedback tready held low while calibration is    Feedback tready is high whenever out of reset    ``top cal_fb_queue``
                  off. A receiver adapter's queue fills and        in builds with calibration, and beats are
                  then adds its depth to the feedback delay, so    discarded while calibration is off.
                  every block is refused.
======  ========  ===============================================  ===============================================  ====================================

Review of the solver's normalization
====================================

The solver gives the feedback correlations a shift of their own, so that weak
feedback keeps its precision. This change to the calibration section was
reviewed the same way by a reader who had no part in it. The reader
modelled the text, compared it with a double-precision solve on sample-based
and random extreme blocks, and checked every stated width, range and budget.
The table gives each fault shown, its fix, and the test that covers it.

======  ========  ===============================================  ===============================================  ====================================
ID      Severity  Failing case                                     Fix                                              Covered by
======  ========  ===============================================  ===============================================  ====================================
NR-1    medium    References at 1,000 of 8,191 and feedback at     The common shift c is taken from the four        ``cal strong_feedback``
                  10,000 rms. EYY sets the common shift to 16,     reference sums only, and P1 and P2 keep their
                  r11 keeps 16 bits, and the quality is 40 LSB     own shift.
                  from the double-precision solve.
NR-2    low       Full-scale references and feedback of 2 LSB      The energy test looks at the whole EYY sum.      ``cal strong_feedback``
                  rms. EYY shifted by c is zero, so a block with
                  Q = 0.96 is refused for energy.
NR-3    low       Gain 2 at 1/64 of gain 1, or reference 2 at      None. The two references of the block are its    known issues in the README
                  1/16 of reference 1. The divider and the         own branch outputs, of equal constant
                  16-bit magnitude leave the weaker angle 8 to 17  amplitude, so the reference case does not
                  LSB off, past the accuracy table.                arise in the block. A plant with a weak branch
                                                                   sets such gains, and the accuracy table is
                                                                   stated down to a gain ratio of 1/4. The
                                                                   requirements need accuracy only through the
                                                                   convergence target at up to 1 dB of mismatch.
======  ========  ===============================================  ===============================================  ====================================

Review of the crest-factor reduction engine
===========================================

The engine's part of the architecture was reviewed the same way before its
design began, by a reader who had no part in it. The reader worked cases
through the plan at limits, errors and mode changes and recounted the latency
budget, which became the plan's figure of about 89 cycles a stage. The table
gives each fault shown, its fix, and the test that covers it. The tests are
those of the engine's bench in the regression list. CFR-6 was found later,
while the epoch rule was specified, and is fixed in the specification.

======  ========  ===============================================  ===============================================  ====================================
ID      Severity  Failing case                                     Fix                                              Covered by
======  ========  ===============================================  ===============================================  ====================================
CFR-1   high      The main-path delay line keeps about 86 slots    The valid, tag and epoch bits travel in a        ``cfr reset_traffic``,
                  with their valid bits in storage that reset      reset shift register beside the line, and data   ``cfr random_init``, the top
                  leaves alone. After a three-cycle reset in       read back for a slot that is not valid is        checker's assertion on
                  mid-traffic about 85 old beats reach the         forced to zero.                                  ``m_axis_tvalid`` after reset
                  separator, and from power-up the valid bits
                  are unknown.
CFR-2   medium    A beat sits in the output register while the     A hold register keeps the beat presented until   ``cfr tready_low_one``,
                  separator is in reset with tready low. The next  it is accepted. Valid slots that arrive while    ``cfr tready_low_many``,
                  slot overwrites it, so tvalid falls without a    it is full are dropped, counted and set          ``chain chain_reset``
                  handshake or tdata changes under tvalid.         OVERFLOW.
CFR-3   medium    Every stage disabled, input I = -32768,          A slot that received no tap leaves its stage     ``cfr bypass``
                  Q = 100. The symmetric limit turns I into        unchanged and sets no flag.
                  -32767 and raises SATURATED, so the bypass is
                  not bit for bit.
CFR-4   medium    A burst ends on a peak with A = 26,000 against   An epoch number counts the rises of the enable.  ``cfr enable_epoch``
                  T = 18,426, and the enable is cleared and set.   Every slot and CPG carries it, taps land only
                  The next burst starts 4 samples later, and taps  on their own epoch, and the peak test counts a
                  4 to 32 of the old pulse move its first sample   neighbour of another epoch as zero.
                  by about 1,700 LSB.
CFR-5   medium    A peak of (16,000, 12,000) cut to T = 18,426     Each later stage is programmed at its            ``cfr isolated_peak``,
                  leaves at 18,426.4 after per-rail rounding and   predecessor's threshold plus 3, the stated       ``cfr skips_5db``
                  is still a local maximum, so a second stage      rounding bound of 2.5 LSB rounded up, and the
                  with the same threshold spends a CPG for 65      CPG count of the no-skip target is taken from
                  cycles on a 0.4 LSB correction.                  the bit-exact model and the RTL.
CFR-6   medium    One epoch bit, a peak at the end of a burst,     The epoch is a 4-bit count. Because the enable   ``cfr enable_epoch``
                  and the enable cleared, set, cleared and set     can rise at most once in four cycles, bursts
                  again within 20 cycles. The third burst has the  with equal numbers are at least 64 slots apart,
                  first one's epoch bit, and the old pulse's late  more than the 32 slots a pulse reaches.
                  taps land on it.
======  ========  ===============================================  ===============================================  ====================================

Review of the engine's specification
====================================

The engine's specification was reviewed the same way by a reader who had no
part in it and read no RTL. The reader modelled the arithmetic section,
recounted the latency, closure, epoch and width budgets, and worked requests
that meet through the register section. ER-5 was found while the bit-exact
model was written from the specification. The table gives each fault shown,
its fix, and the test that covers it.

======  ========  ===============================================  ===============================================  ====================================
ID      Severity  Failing case                                     Fix                                              Covered by
======  ========  ===============================================  ===============================================  ====================================
ER-1    medium    One stage at T = 8,000 with eight peaks two      The 4 LSB and 1 LSB RMS figures are stated for   ``cfr accuracy``,
                  slots apart. The errors of the eight correction  the seeded test waveform, and the per-slot       ``cfr targets_7db``,
                  scalars add on the slot between them, which      bound that grows with the overlapping taps is    known issues in the README
                  leaves 4.09 LSB against the double-precision     stated beside them.
                  reference, past an unconditional 4 LSB.
ER-2    low       A shadow register read while the bank is         None in the logic, as in the separator. The      ``cfr held_writes``
                  closed returns the old set. A read-modify-write  specification tells software to read a shadow
                  then writes the old threshold back, and the      for a read-modify-write only while CLOSED is
                  next swap publishes it.                          low.
ER-3    low       ARM shares byte lane 0 of CTRL with ENABLE, so   None in the logic, as in the separator. ARM      ``cfr registers``
                  a write of ARM alone clears ENABLE and stops     and DISARM read as zero, and the specification
                  the input in mid-frame.                          says that a read-modify-write keeps ENABLE.
ER-4    low       The requests table called a write "in the swap   The row names the access phase, which must end   ``cfr held_writes``
                  cycle" held, while the strobe row publishes a    after edge s for the write to be held.
                  write that completes at edge s.
ER-5    medium    Input (31,467, 28,018) as an isolated peak at    The bound is 2.5 LSB, and later stages are       ``cfr isolated_peak``,
                  T = 6,211 leaves 2.10 LSB below T, outside the   programmed 3 LSB above their predecessor.        ``cfr targets_7db``,
                  stated bound of 2 LSB, because the magnitude's                                                    ``cfr skips_5db``
                  rounding and the per-rail rounding add.
======  ========  ===============================================  ===============================================  ====================================

Adaptive predistorter
=====================

The predistorter's plan was reviewed by a reader who had no part in it. The
reader recounted the correction path at 33 cycles or less, found that the
pass fits in the adaptation period, that the cross term of each bin is
n·(a1² − a2²), and that both RAMs map to two-port macros, and showed the four
faults DPD-1 to DPD-4 below. DPD-5 came out of a double-precision run of the
fixed method. The table gives each fault with its fix and the test that covers
it.

======  ========  ===============================================  ===============================================  ====================================
ID      Severity  Failing case                                     Fix                                              Covered by
======  ========  ===============================================  ===============================================  ====================================
DPD-1   high      The separator's calibration converged on the     The bank holds o1 and o2 beside a1 and a2,       ``dpdchain chain``,
                  plant leaves offsets of about -8 and +8          copied from the separator's active bank. The     ``dpd offsets``
                  degrees. A reference built from the raw phase    reference uses theta_k - o_k, and a swap that
                  words then differs from the limited input by     changes any of the four restarts adaptation.
                  -17 dB EVM, and the predistorter drives the
                  output toward it (the chain ends near -17 dB).
DPD-2   high      Lower-limited and idle samples have an           No clamp on the outphasing. Only the programmed  ``dpd lower_limit``,
                  outphasing of exactly a half turn (bin 32).      limit on c and d applies, so a correction may    ``dpd lower_limit_mirror``
                  The plant turns the branches by +10 and -8       cross the half turn.
                  degrees there, and the best correction
                  (d = -8.6, c = +4.3 degrees) is reachable, but
                  a clamp to the bin's side of the half turn
                  pins d of bin 32 at zero, and the lower-limited
                  samples alone leave -29 dB.
DPD-3   high      The bin RAM is not reset, and a restart drops    A 64-bit touched mask, cleared by reset, at      ``dpd restart_between_blocks``,
                  the pass that would have cleared it. After a     every restart and at every block start: the      ``dpd restart_mid_pass``,
                  reset the first block adds to unknown words,     first update of a bin in a block writes instead  ``dpd reset_mid_pass``,
                  and after a delay change in mid-block the next   of adding, and the pass reads an unmarked bin    ``dpd delay_change``,
                  block adds to 2,000 misaligned pairs. Both       as empty.                                        ``dpd random_init_random``,
                  pass the block-level quality test.                                                                bin read-modify-write proof
DPD-4   medium    The uncorrected plant gives -12.8 dB EVM, a      Qmin compares rho squared and defaults to 0.90,  ``dpd first_blocks`` on 8 seeds,
                  normalized correlation of 0.950. Over 37         between the population of a delay off by one     ``dpd delay_off_by_one``
                  blocks it ran from 0.946 to 0.954, and 13 were   (0.80) and that of the correct delay.
                  refused at a threshold of 0.95, so the first
                  updates depended on the seed and the
                  adaptation period was missed.
DPD-5   high      With DPD-2's clamp removed, the per-bin solve    A ridge rho = eta·(Scc + Sdd)/2 toward zero in   ``dpd converge`` (stability from
                  converged to -45.6 dB on the plant and decayed   each bin's solve, with eta = 1/64. In double     the 16th to the 64th update),
                  to -41.6 dB over 32 updates, and the mirrored    precision the plant then holds -45.0 dB or       ``dpd mirror``
                  plant fell from -35 to -24 dB. Near the null     better from the 16th to the 64th update, and
                  s_c and s_d are nearly parallel, and the common  the mirror improves to -38.7 dB.
                  correction of bins 29 to 32 drifted to the
                  45 degree limit.
======  ========  ===============================================  ===============================================  ====================================
