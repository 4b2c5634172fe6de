The calibration unit (hds_cal) estimates the complex gains G1 and G2 of the
two branches from the observation receiver. It pairs every feedback sample y
with the Cartesian branch samples s1 and s2 that produced it, accumulates
correlation sums over blocks of 4,096 pairs, and solves the least-squares fit
y = G1 s1 + G2 s2 for each block. A block that fits well moves the branch
amplitudes and phase offsets a damped step toward the values that match the
two branches, and the unit hands them to the branch shadow. The estimate does
not depend on the coefficients in use, because s1 and s2 are the samples that
were actually sent.

Calibration needs the Cartesian outputs, so it exists only in the default
build.

Unit ports
----------

hds_cal has the ports in the table below. All are synchronous to ``clk``
except ``rst_n``.

======================  =====  =========================  ===============================================
Port                    Dir    Type                       Function
======================  =====  =========================  ===============================================
clk                     in     logic                      Clock
rst_n                   in     logic                      Reset, active low, asynchronous
fb_axis_tdata           in     logic [31:0]               Feedback, I in bits 15:0, Q in bits 31:16
fb_axis_tvalid          in     logic                      Feedback valid
fb_axis_tready          out    logic                      Feedback ready (see Feedback port)
combine_cal_branch      in     hds_branch_out_t           Branch output register (the reference)
regs_cal_config         in     hds_cal_config_t           enable, delay d, step k, min_quality, nominal
regs_cal_branch_ptr     in     logic                      Active branch bank copy
regs_cal_branch_bank    in     hds_branch_bank_t [1:0]    Branch bank copies
cal_regs_update         out    hds_cal_update_t           a1, a2, offset1, offset2 for the branch shadow
cal_regs_update_valid   out    logic                      Update offered
regs_cal_update_ready   in     logic                      Update taken at an edge with valid high
cal_regs_result         out    hds_cal_result_t           Results of the last solved block
cal_regs_event          out    hds_cal_event_t            One-cycle pulses: accepted, refused, overrun
cal_regs_sums           out    hds_cal_sums_t             Nine sums of the last completed block
======================  =====  =========================  ===============================================

Edges are counted as on the block's ports. A reference sample is presented at
edge m when ``combine_cal_branch`` takes its value at edge m. A feedback beat
is accepted at edge n when ``fb_axis_tvalid`` and ``fb_axis_tready`` are both
high at edge n. The settings in ``regs_cal_config`` are read at every edge.

Feedback port
-------------

``fb_axis_tready`` is low in reset, rises at the first edge after reset and
stays high until the next reset, whether calibration is enabled or not. Beats
are therefore accepted from the second edge after reset on, and beats accepted
while calibration is disabled are discarded. The feedback I and Q are signed
16-bit numbers, ``fb_axis_tdata[15:0]`` and ``fb_axis_tdata[31:16]``, and the
full range from -32768 to 32767 is used as it arrives.

Alignment
---------

The reference presented at edge m pairs with the feedback beat accepted at
edge m + d, where d is the programmed delay (``regs_cal_config.delay``, 0 to
255). Both ends of the range are exact. A plant that returns the output of
edge m as a beat accepted at edge m + 1 therefore needs d = 1.

A pair is accumulated when the reference is valid (``valid`` of
``combine_cal_branch``), a beat is accepted at edge m + d, and the pair
belongs to the current block (see below). A pair without a beat, or with an
idle reference, adds nothing and does not count.

The branch samples and their valid bit (57 bits) are written into a delay
line of 256 words in a two-port RAM in every cycle in which calibration is
enabled. The contents of the line are not reset. The fill count of the line
restarts with every block and must pass d before a pair is taken, so no pair
ever uses a word written before the block started.

Blocks
------

A block starts at edge B when the unit sees, at edge B, one of the following:

* calibration enabled, after it was disabled at edge B - 1 (also the first
  edge after reset);
* calibration enabled and a delay d different from the delay at edge B - 1.

Such a start is a restart. It clears the accumulators, the pair count and the
fill count, and the new block contains only pairs with m >= B, taken with the
delay of edge B. While calibration is disabled no pair is accumulated, and
every edge at which the unit sees calibration disabled acts on the block in
progress exactly like a restart at that edge.

A block holds exactly 4,096 accumulated pairs. It ends with its 4,096th pair,
and the next block starts with the next accumulated pair, without a gap. A
restart at edge R discards the block in progress. Let f be the edge at which
the feedback beat of a block's 4,096th pair is accepted. A restart at one of
the edges f + 1 to f + 5 discards the block. A restart at one of the edges
f + 6 to f + 8 still lets its sums be copied, but the block is not solved. A
later restart abandons its solve, if one is in progress.

Correlation sums
~~~~~~~~~~~~~~~~

With s1 = i1 + j q1 and s2 = i2 + j q2 the signed 14-bit reference samples,
and y = yi + j yq the feedback, each accumulated pair adds the products in the
table below to the nine sums. The sums are exact signed 48-bit integers and
never wrap. The bound column gives the largest magnitude a block can reach.

=========  ============================  ============
Sum        Added per pair                Bound
=========  ============================  ============
R11        i1 i1 + q1 q1                 2^39
R22        i2 i2 + q2 q2                 2^39
R12_RE     i1 i2 + q1 q2                 2^39
R12_IM     i1 q2 - q1 i2                 2^39
P1_RE      i1 yi + q1 yq                 2^41
P1_IM      i1 yq - q1 yi                 2^41
P2_RE      i2 yi + q2 yq                 2^41
P2_IM      i2 yq - q2 yi                 2^41
EYY        yi yi + yq yq                 2^43
=========  ============================  ============

These are R11 = sum abs(s1)^2, R22 = sum abs(s2)^2, R12 = sum conj(s1) s2,
P1 = sum conj(s1) y, P2 = sum conj(s2) y and Eyy = sum abs(y)^2.

Each accumulator is held as three 16-bit segments with registered carries.
For a block whose 4,096th pair has its feedback beat accepted at edge f, the
segments are copied to ``cal_regs_sums`` and cleared at the edges in the table
below. Edge f + 8 is the end of the block.

===========  ======
Sum bits     Edge
===========  ======
15:0         f + 6
31:16        f + 7
47:32        f + 8
===========  ======

``cal_regs_sums`` changes only at these edges, for every completed block,
including a block that is dropped because the solver is busy. It is zero
after reset and is not changed by a restart or by disabling calibration.

Solver
------

The solver starts at the end of the block and works on the copied sums. Every
outcome is reported at most 1,000 cycles after the end of the block. The
solver is busy from the end of the block until its outcome is reported and,
for an accepted block, until the update is taken. A block that ends while the
solver is busy, that is, while a solve is in progress or
``cal_regs_update_valid`` is high in the cycle that ends at the block's end
edge, is dropped. Its sums are still copied, ``cal_regs_event.overrun`` is
high in the cycle after the end edge, and nothing else changes.

Normalization
~~~~~~~~~~~~~

The nine sums are shifted right by one common count into 24-bit mantissas.
With b the smallest integer, at least 0, for which every sum lies in
[-2^b, 2^b), the count is c = max(0, b - 23), and each mantissa is the sum
divided by 2^c and rounded toward minus infinity. The mantissas of R11, R22,
R12, P1, P2 and Eyy are written r11, r22, r12, p1, p2 and e below. A common
count leaves the solution unchanged.

Tests
~~~~~

The tests below are made in order on the mantissas, and the first that fails
refuses the block with its reason. The energy and singularity tests are exact.

============  ======================  ==========================================================
Order         Reason                  Refused when
============  ======================  ==========================================================
1             RefuseEnergy (3)        r11 = 0, r22 = 0 or e = 0
2             RefuseSingular (2)      4096 det <= r11 r22, where det = r11 r22 - abs(r12)^2
3             RefuseQuality (1)       quality < min_quality, or the fit is not positive
============  ======================  ==========================================================

A block that passes the first two tests is solved:

::

   G1 = (r22 p1 - r12 p2) / det
   G2 = (r11 p2 - conj(r12) p1) / det
   Q  = Re(conj(G1) P1 + conj(G2) P2) / Eyy

Q is the fit quality, 1 - Eres / Eyy with the residual energy
Eres = Eyy - Re(conj(G1) P1 + conj(G2) P2). G1 and G2 are the same whether
they are formed from the mantissas or from the sums. Q is formed with the
whole sum Eyy rather than its mantissa, so a weak feedback signal keeps its
precision. The unit compares Eres against (1 - Qmin) Eyy by a multiplication,
without a division, and reports Q through the divider. Both use the same
operands, so a block is refused for quality exactly when its reported quality
is below ``min_quality``, and whenever the fit
Re(conj(G1) P1 + conj(G2) P2) is zero or negative. A block refused for
quality still reports its quality, magnitudes and angles.

Accuracy
~~~~~~~~

The reported values are compared with the double-precision solution of the
same block sums. For a block with det >= 2^-4 r11 r22 and Q >= 0.9, the
table below gives the largest difference. With a smaller det the error of the
magnitudes and angles grows in proportion to r11 r22 / det, and a poor fit
has less precise gains because its correlations are small beside Eyy.

=====================================  ==============================
Result                                 Largest difference
=====================================  ==============================
quality                                4 LSB of UQ0.16
gain2_mag / gain1_mag                  2^-12, relative
gain1_angle, gain2_angle               2 LSB of 16-bit turns
=====================================  ==============================

Results
-------

The result fields in ``cal_regs_result`` are listed in the table below. They
are zero after reset and are not cleared by disabling calibration.

============  ============  =============================================================
Field         Format        Content
============  ============  =============================================================
quality       UQ0.16        floor(2^16 Q), limited to 0 to 0xFFFF, 0 for a fit that is
                            not positive
gain1_mag     unsigned 16   abs(G1) on a common scale with gain2_mag
gain2_mag     unsigned 16   abs(G2) on a common scale, the larger of the two lies in
                            0x8000 to 0xFFFF
gain1_angle   16-bit turn   angle of G1, rounded to nearest, in [0, 1) turn
gain2_angle   16-bit turn   angle of G2
accepted      unsigned 16   accepted blocks since reset, wraps
refused       unsigned 16   refused blocks since reset, wraps
reason        hds_refuse_e  reason of the last refused block, RefuseNone until the first
============  ============  =============================================================

Only the ratio of the two magnitudes is significant. The magnitudes carry no
common scale, because the feedback path's own gain is unknown and cancels in
the update. A block whose fit is zero (G1 = G2 = 0, for example a feedback
signal that correlates with neither branch) is refused for quality and
reports both magnitudes as zero. Its angles have no meaning and carry
whatever value the vectoring CORDIC leaves for a zero vector.

Every solved block ends at one edge, the outcome edge, at which the fields of
its outcome change and its event pulse is set. The pulse is high in the cycle
after that edge. The table below gives what changes for each outcome.

=============  ===================================================  =========================
Outcome        Fields changed                                       Pulse
=============  ===================================================  =========================
accepted       quality, magnitudes, angles, accepted, the update    ``accepted``
quality        quality, magnitudes, angles, refused, reason         ``refused``
singular       refused, reason                                      ``refused``
energy         refused, reason                                      ``refused``
=============  ===================================================  =========================

Update
------

Sign convention
~~~~~~~~~~~~~~~

The rotators give s_k = A exp(j 2 pi phase_k), with phase1 = theta + alpha1 +
offset1 and phase2 = theta - alpha2 + offset2. The separator chooses alpha1
and alpha2 so that a1 exp(j alpha1) + a2 exp(-j alpha2) = r, a real number. The
plant returns

::

   y = abs(G1) A exp(j (angle G1 + offset1)) exp(j (theta + alpha1))
     + abs(G2) A exp(j (angle G2 + offset2)) exp(j (theta - alpha2))

and y is proportional to r exp(j theta) exactly when
abs(G1) : abs(G2) = a1 : a2 and angle G1 + offset1 = angle G2 + offset2. The
amplitudes must therefore follow the branch gains, and the offset difference
must reach

::

   offset1 - offset2 = angle G2 - angle G1

For example, a branch 2 that lags branch 1 by 5 degrees is corrected by an
offset difference of -5 degrees, which retards branch 1 by 2.5 degrees and
advances branch 2 by 2.5 degrees. A branch 1 whose gain is 1 dB above branch
2 is matched by a1 / a2 = 1.122, so that the separator's angles are computed
for the amplitudes the branches really have. The gain and phase of the
feedback path are common to G1 and G2 and cancel in both rules. The mean
amplitude is set by ``nominal``, and the common phase offset is left as it is.

State
~~~~~

The unit keeps a1, a2, offset1 and offset2 as state with eight more fraction
bits than the bank. A1 and A2 are unsigned 24 bit (UQ1.23), and O1 and O2 are
24-bit turns. At every edge at which calibration was disabled at the edge
before, the state is loaded from the active branch bank copy
(``regs_cal_branch_bank[regs_cal_branch_ptr]``) with the extra bits zero, so
the load at the enabling edge is the one that is used.

Step
~~~~

For an accepted block, with the reported magnitudes M1 and M2, the reported
angles W1 and W2, NOM = ``nominal`` and k = ``step``, the state moves as
follows. All values are integers, ">>" is an arithmetic shift right (rounding
toward minus infinity), and "mod" gives a result in [0, 2^24).

::

   T1  = min(2^24 - 1, max(256, floor(NOM * M1 * 2^9 / (M1 + M2))))
   T2  = min(2^24 - 1, max(256, floor(NOM * M2 * 2^9 / (M1 + M2))))
   A1' = A1 + ((T1 - A1) >> k)
   A2' = A2 + ((T2 - A2) >> k)

   E   = wrap(((W2 - W1) mod 2^16) * 256 - O1 + O2)
   H   = E >> (k + 1)
   O1' = (O1 + H) mod 2^24
   O2' = (O2 - H) mod 2^24

wrap(x) is x modulo 2^24 taken as a signed 24-bit number in [-2^23, 2^23),
so the difference is wrapped into [-1/2, 1/2) turn before the step. T1 and T2
are the targets ak = 2 NOM abs(Gk) / (abs(G1) + abs(G2)) with eight extra
fraction bits. The offset difference moves by 2H, and offset1 + offset2 is
kept exactly. With k from 0 to 7 and the eight extra bits, a fixed target is
reached within one bank LSB.

The update written to the branch shadow is the rounded state:

::

   a1      = min(0xFFFF, floor((A1' + 128) / 256))
   a2      = min(0xFFFF, floor((A2' + 128) / 256))
   offset1 = floor((O1' + 128) / 256) mod 2^16
   offset2 = floor((O2' + 128) / 256) mod 2^16

a1 and a2 are never zero, because the targets and the loaded values are at
least one bank LSB.

Handshake
~~~~~~~~~

At the outcome edge of an accepted block the state takes its new value,
``cal_regs_update`` is loaded with the rounded state and
``cal_regs_update_valid`` rises. The update is taken at the first edge at which
``cal_regs_update_valid`` and ``regs_cal_update_ready`` are both high. Valid
and data stay unchanged until then, and valid is low after that edge. The
register unit writes the four fields into the branch shadow, prepares it and
swaps the bank (the commit).

Enable, disable and delay changes
---------------------------------

The table below gives what the settings do. Edges are those at which the unit
sees the setting.

============================  =====================================================================
Event                         Effect
============================  =====================================================================
enable rises at edge B        a restart, and the state is loaded from the active bank at B
enable low                    no pair is accumulated, beats are discarded, the state follows the
                              active bank, a solve in progress is abandoned without an outcome,
                              and ``cal_regs_update_valid`` is low in every cycle in which
                              enable is low, so an offered update is withdrawn
delay changes at edge B       a restart with the new delay, and a solve in progress is abandoned
                              without an outcome, while an update already offered stays offered
                              (see the blocks section for a block that ends just before)
step, min_quality, nominal    read by the solver, so they are changed only while calibration is
                              disabled or between solves
rst_n low                     accumulators, counts, state, results, sums and events cleared
============================  =====================================================================

An abandoned solve changes no result, counter or event, and the state keeps
its value, so a later accepted block starts from the last offered update.

Timing summary
--------------

The table below collects the timing of one block. f is the edge at which the
feedback beat of the block's 4,096th pair is accepted.

=====================================  =====================================
Event                                  Edge
=====================================  =====================================
Sum bits 15:0, 31:16, 47:32 copied     f + 6, f + 7, f + 8
End of block, solve starts             f + 8
overrun pulse (solver busy)            high in the cycle after f + 8
Outcome edge, accepted                 f + 478
Outcome edge, refused for quality      f + 391
Outcome edge, singular                 f + 81
Outcome edge, energy                   f + 54
Update taken                           first edge with valid and ready
=====================================  =====================================

Each outcome has one edge, fixed by the solver's sequence and independent of
the block's values. An energy refusal leaves at f + 54 whichever of r11, r22
and e is zero, and a block whose fit is not positive is refused at f + 391
like any other quality refusal. All four edges stay well inside the
specification's limit of f + 1008.
