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

Arithmetic
~~~~~~~~~~

The solver works on signed integers in 54-bit two's complement words with one
multiplier, one adder, one divider and one vectoring CORDIC. In the formulas
below ">>" is an arithmetic shift right, which rounds toward minus infinity,
"<<" is a shift left, and every other operation is exact unless its rounding
is stated. The operators behave as given in the table below.

==============  ==================================================================
Operator        Behaviour
==============  ==================================================================
multiply        Signed 24 x 24 bits to 48 bits. Every operand the solver
                multiplies lies in [-2^23, 2^23), so every product is exact and
                no product bit is dropped.
add, subtract   54 bits, formed as three 18-bit limbs with a registered carry.
                No operand or result leaves [-2^53, 2^53), so every sum and
                difference is exact.
divide          div(x, d, F) = sign(x) floor(abs(x) 2^F / d), truncated toward
                zero (see Divider).
CORDIC          Magnitude and angle of a 20-bit vector (see Magnitudes and
                angles).
==============  ==================================================================

Groups of values are brought to a fixed width by a common shift. The span of
a group is the smallest integer b, at least 0, for which every value of the
group lies in [-2^b, 2^b). To normalize a group to w bits, each value v is
shifted by s = b - w, to v >> s when s >= 0 and to v << -s when s < 0. The
normalized values lie in [-2^w, 2^w), and the largest magnitude is at least
2^(w-1) unless every value is zero. A right shift drops the low bits, rounding
toward minus infinity, and a left shift is exact. The solver normalizes the
groups in the table below.

================  =============================================  =====  ===================
Group             Values                                         w      Shift
================  =============================================  =====  ===================
References        R11, R22, R12_RE, R12_IM                       23     c, never left
Correlations      P1_RE, P1_IM, P2_RE, P2_IM, 48 bits            23     cp, never left
Numerators        N1re, N1im, N2re, N2im                         19     sn
Determinant       det                                            19     sd
Fit               a                                              19     sa
Feedback energy   EYY, the whole 48-bit sum                      19     se
Vector k          the CORDIC vector of gain k, after its turn    17     sk (s1, s2)
Magnitudes        the two scaled CORDIC magnitudes               16     sm
================  =============================================  =====  ===================

Normalization
~~~~~~~~~~~~~

The sums are shifted right into 24-bit mantissas by two counts. With b the
span of the four reference sums R11, R22, R12_RE and R12_IM, the common count
is c = max(0, b - 23), and they are shifted by c, to the mantissas r11, r22,
r12re and r12im, each the sum >> c. With bp the span of the four correlations
P1_RE, P1_IM, P2_RE and P2_IM, their count is cp = max(0, bp - 23), and they
are shifted by cp, to the mantissas p1re, p1im, p2re and p2im, each the
sum >> cp. Sums whose span is below 23 are not shifted. The mantissas r11 and
r22 are never negative. EYY takes no part in either span and is not shifted
to a mantissa. The energy test and the quality use the whole 48-bit sum.

R11 or R22 sets c, because abs(R12) never exceeds the larger of the two. The
correlations have their own count, so they keep full-width mantissas whether
the feedback signal is weaker or stronger than the references, and cp can be
smaller or larger than c. The solution scales with 2^(cp - c), which the
quality exponent carries (see Fit and quality), and it cancels in the ratio
and angles of the gains.

Energy and singularity
~~~~~~~~~~~~~~~~~~~~~~

The energy test refuses the block when r11 = 0, r22 = 0 or EYY = 0, with
EYY the whole 48-bit sum. The determinant

::

   det = r11 r22 - r12re^2 - r12im^2

is exact, and the singularity test refuses the block when
det - (r11 r22 >> 12) <= 0, that is, when 4096 det <= r11 r22. A block that
passes has det > 0.

Gains
~~~~~

The numerators of G1 = (r22 p1 - r12 p2) / det and
G2 = (r11 p2 - conj(r12) p1) / det are formed exactly:

::

   N1re = r22 p1re - r12re p2re + r12im p2im
   N1im = r22 p1im - r12re p2im - r12im p2re
   N2re = r11 p2re - r12re p1re - r12im p1im
   N2im = r11 p2im - r12re p1im + r12im p1re

Each product is below 2^46 in magnitude, so the numerators are below 2^48.
The four numerators are normalized together to 19 bits with the shift sn,
which gives n1re, n1im, n2re and n2im in [-2^19, 2^19). det is normalized to
19 bits with the shift sd, which gives D in [2^18, 2^19). Each gain component
is then one division with 17 fraction bits:

::

   g1re = div(n1re, D, 17)    g1im = div(n1im, D, 17)
   g2re = div(n2re, D, 17)    g2im = div(n2im, D, 17)

Each lies in [-2^18, 2^18], and the largest magnitude among the four is at
least 2^16 unless all are zero. Up to the truncations,
Gk = (gkre + j gkim) 2^(sn - sd - 17 + cp - c).

Divider
~~~~~~~

The divider is a restoring divider that forms one quotient bit per cycle. It
takes the magnitude of the dividend, shifts it left by F, divides it by the
positive divisor to a quotient of the stated number of bits, truncating, and
gives the quotient the sign of the dividend. Every use keeps
abs(x) 2^F < d 2^bits, so the result is exactly div(x, d, F) and no quotient
bit is lost. The uses are listed in the table below.

==========  ===============  ==============  ===  =============  ===================
Use         Dividend x       Divisor d       F    Quotient bits  Result
==========  ===============  ==============  ===  =============  ===================
Gains       n1re to n2im     D               17   19             [-2^18, 2^18]
Quality     A_n              E_n             17   18             [2^16, 2^18)
Targets     NOM M1, NOM M2   M1 + M2         9    25             [0, 2^25)
==========  ===============  ==============  ===  =============  ===================

Fit and quality
~~~~~~~~~~~~~~~

The fit quality is Q = Re(conj(G1) P1 + conj(G2) P2) / Eyy, which is
1 - Eres / Eyy with the residual energy
Eres = Eyy - Re(conj(G1) P1 + conj(G2) P2). The unit compares Eres against
(1 - Qmin) Eyy by a multiplication, without a division, and reports Q
through the divider. Q is formed with the whole sum Eyy, so a weak feedback
signal keeps its precision. The fit is formed from the gain components and the
mantissas:

::

   a = g1re p1re + g1im p1im + g2re p2re + g2im p2im

A fit a <= 0 is not positive, and the block is refused for quality. The fit
is normalized to 19 bits with the shift sa, which gives A_n, and the whole
48-bit sum EYY is normalized to 19 bits with the shift se, which gives E_n in
[2^18, 2^19). The fit is formed from mantissas of the correlations, each
scaled by 2^-cp, and from gains scaled by 2^-(sn - sd - 17 + cp - c), so the
quality exponent

::

   t = 2 cp - c - 1 + sn - sd + sa - se

counts every shift, so that 2^16 Q = A_n 2^t / E_n, a signed integer. For a
positive fit A_n lies in [2^18, 2^19) and A_n / E_n in (1/2, 2). The
products of the fit are below 2^42 in magnitude and a is below 2^44.

The quality test compares two integers. X = Qmin E_n, with Qmin the 16-bit
``min_quality``, is exact. Y is A_n << min(t, 17) when t > 0 and
A_n >> min(-t, 63) when t <= 0. The block is refused for quality when
Y - X < 0. The limits of 17 and 63 do not change the outcome, because
A_n 2^17 is at least 2^35 and exceeds every X, and A_n >> 63 is 0 for a
positive fit. For a positive fit the block is therefore refused when
floor(A_n 2^t) < Qmin E_n.

The reported quality is formed through the divider. With
q = div(A_n, E_n, 17) = floor(A_n 2^17 / E_n), which lies in [2^16, 2^18) for
a positive fit, and u = 17 - t, the value v is q >> min(u, 63) when u >= 0 and
q << min(-u, 17) when u < 0. The ``quality`` field is 0xFFFF when v >= 2^16,
v otherwise, and 0 for a fit that is not positive. Because q >= 2^16, every
t >= 17 gives 0xFFFF, and for t < 17 the field is
min(0xFFFF, floor(A_n 2^t / E_n)), so the shift limits never show. A block
with a positive fit is refused for quality exactly when its ``quality`` is
below ``min_quality``.

Magnitudes and angles
~~~~~~~~~~~~~~~~~~~~~

A vectoring CORDIC gives the magnitude and angle of (x, y) = (gkre, gkim) for
each gain, G1 first. x and y are signed 20-bit words and z is an angle of 20
fraction bits of a turn, taken modulo 2^20. A vector with x < 0 is first
turned by half a turn: x and y are negated and z starts at 2^19. Otherwise z
starts at 0. The turned vector is then normalized to 17 bits with its own
shift sk, which puts x and y in [-2^17, 2^17), so a weak gain keeps as many
bits in the iterations as a strong one. A zero vector has span 0 and stays
zero. Then 18 iterations, i = 0 to 17, each form the new x, y and z from the
old values:

::

   y >= 0:   x' = x + (y >> i)    y' = y - (x >> i)    z' = z + T(i)
   y <  0:   x' = x - (y >> i)    y' = y + (x >> i)    z' = z - T(i)

T(i) = floor(2^20 atan(2^-i) / (2 pi) + 1/2), as listed in the table below. x
and y never wrap, and the final x lies in [0, 2^19).

=====  ========  =====  ========  =====  ========
i      T(i)      i      T(i)      i      T(i)
=====  ========  =====  ========  =====  ========
0      131072    6      2607      12     41
1      77376     7      1304      13     20
2      40884     8      652       14     10
3      20753     9      326       15     5
4      10417     10     163       16     3
5      5213      11     81        17     1
=====  ========  =====  ========  =====  ========

The final x, which lies in [0, 2^19), is scaled back by the normalizing
shift to the magnitude xk, x << sk when sk >= 0 and x >> -sk when sk < 0.
sk lies in [-17, 2], so xk is below 2^21. The magnitude carries the CORDIC
gain of about 1.6468. The gain is not removed, because it is common to both
magnitudes and only their ratio is used. The angle is the final z rounded to 16 bits, to nearest
with ties up and modulo 2^16, W = ((z >> 4) + bit 3 of z) mod 2^16. A zero
gain gives x = 0 and W = 0x4707, the rounded sum of the table.

The two magnitudes x1 and x2 are normalized together to 16 bits with the
shift sm, which gives M1 and M2 in [0, 2^16), the larger of them in
[2^15, 2^16), or both zero when both gains are zero. The larger magnitude is
above 2^16, so sm is at least 1 and a magnitude that was shifted right by
-sk is shifted right again. Mk is therefore exactly floor(x 2^(sk - sm)). gain1_mag and gain2_mag report M1 and M2,
and gain1_angle and gain2_angle report W1 and W2.

Targets
~~~~~~~

An accepted block forms the two amplitude targets from the reported
magnitudes and ``nominal`` (NOM) with the divider:

::

   U1 = div(NOM M1, M1 + M2, 9) = floor(NOM M1 2^9 / (M1 + M2))
   U2 = div(NOM M2, M1 + M2, 9) = floor(NOM M2 2^9 / (M1 + M2))

U1 and U2 are 25-bit integers, and they are limited into [256, 2^24 - 1] to
form the targets T1 and T2 of the step (see Update). An accepted block has a
positive fit, so M1 + M2 is at least 2^15.

Refusals
~~~~~~~~

The tests are made in the order of the table below, and the first that fails
refuses the block with its reason. A block that fails both the quality test
on Y - X and the test of a positive fit is refused once, for quality.

============  ======================  ==========================================================
Order         Reason                  Refused when
============  ======================  ==========================================================
1             RefuseEnergy (3)        r11 = 0, r22 = 0 or EYY = 0
2             RefuseSingular (2)      4096 det <= r11 r22
3             RefuseQuality (1)       a <= 0, or floor(A_n 2^t) < Qmin E_n
============  ======================  ==========================================================

A block refused for energy or singularity reports no quality, magnitude or
angle, and those fields keep the values of the last block that reported them.
A block refused for quality reports its quality, magnitudes and angles, all
formed as above, and forms no targets.

Accuracy
~~~~~~~~

The reported values are compared with the double-precision solution of the
same block sums. For a block with det >= 2^-4 r11 r22, Q >= 0.9 and neither
abs(G1) / abs(G2) nor abs(G2) / abs(G1) below 1/4, the table below gives the
largest difference. With a smaller det the error of the magnitudes and angles
grows in proportion to r11 r22 / det, and a poor fit has less precise gains
because its correlations are small beside Eyy.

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
quality       UQ0.16        floor(2^16 Q), limited to 0xFFFF, 0 for a fit that is not
                            positive (see Fit and quality)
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
reports quality 0 and both magnitudes as zero. Its angles have no meaning,
and both are 0x4707, the angle the vectoring CORDIC leaves for a zero vector.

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
least one bank LSB. A state of 0xFFFF80 or more rounds to 0x10000, and the
field is then limited to 0xFFFF. A target at its limit of 2^24 - 1 takes the
state there, at once with k = 0 and within a few blocks with a larger k. The
stronger branch reaches that limit when NOM Mk / (M1 + M2) is at least 2^15,
for example with NOM = 0xFFFF and abs(G1) just above abs(G2).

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
step, min_quality, nominal    read by the solver, and the Registers section (Calibration settings)
                              gives when they can be written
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
and EYY is zero, and a block whose fit is not positive is refused at f + 391
like any other quality refusal. All four edges stay well inside the
specification's limit of f + 1008.
