Every step below is exact integer arithmetic, and a bit-exact model follows
it. Slots are numbered n in the order in which they enter a stage. The input
of a stage is x(n) = (I(n), Q(n)), and a gap slot has x(n) = (0, 0). The slot's
copy is the bank copy that its tag names, and T and E are the threshold and
enable of the stage in that copy.

Rounded shift
-------------

The CORDIC iterations shift with rounding. For an integer v and i >= 1,
rsh(v, i) = floor((v + 2^(i-1)) / 2^i), and rsh(v, 0) = v.

Magnitude and angle
-------------------

A quadrant step maps the sample into the right half plane, in units of a
quarter LSB:

==========  ====================  ====================  =====
Condition   x0                    y0                    flip
==========  ====================  ====================  =====
I >= 0      4 I                   4 Q                   0
I < 0       -4 I                  -4 Q                  1
==========  ====================  ====================  =====

Eighteen vectoring iterations follow, for i = 0 to 17. Direction d_i is 1
when y_i >= 0 and 0 otherwise.

==========  ===============================  ===============================
d_i         x_(i+1)                          y_(i+1)
==========  ===============================  ===============================
1           x_i + rsh(y_i, i)                y_i - rsh(x_i, i)
0           x_i - rsh(y_i, i)                y_i + rsh(x_i, i)
==========  ===============================  ===============================

Every x_i and y_i fits in 20 signed bits. The angle of the sample is kept as
the flip bit and the eighteen directions, and the magnitude in quarter LSB is

  A = floor((x_18 * 159188 + 2^17) / 2^18)

where 159188 = round(2^18 / K) and K = 1.6467602581 is the gain of eighteen
iterations. A is unsigned and at most 185,364 (19 bits). A zero sample has
A = 0.

Peak test
---------

For the neighbours m = n - 1 and m = n + 1 of slot n, A'(m) = A(m) when slot m
is valid and has the epoch of slot n, and A'(m) = 0 otherwise. Slot n is a
peak when all of the following hold:

* slot n is valid and E = 1,
* A(n) > 4 T,
* A(n) >= A'(n - 1),
* A(n) > A'(n + 1).

Two neighbouring valid slots are therefore never both peaks, because they are
always of one epoch (a new epoch starts only after gap slots). On a plateau of equal
magnitudes the last slot of the plateau is the peak, if the slot after it is
lower.

Correction scalar
-----------------

For a peak, e = A(n) - 4 T is positive and at most 185,364 (18 bits). It is scaled by
the inverse gain into eighth LSB,

  u_0 = floor((e * 159188 + 2^16) / 2^17),  v_0 = 0

and rotated back by the sample's angle in eighteen iterations, i = 0 to 17,
with the directions of the vectoring iterations:

==========  ===============================  ===============================
d_i         u_(i+1)                          v_(i+1)
==========  ===============================  ===============================
1           u_i - rsh(v_i, i)                v_i + rsh(u_i, i)
0           u_i + rsh(v_i, i)                v_i - rsh(u_i, i)
==========  ===============================  ===============================

The correction scalar in eighth LSB is c = (c_I, c_Q) = (u_18, v_18) when
flip = 0 and (-u_18, -v_18) when flip = 1. It approximates
(A - T) e^(j angle(x)) and fits in 20 signed bits per rail.

CPG allocation
--------------

Each stage has CPGS pulse generators, numbered from 0. The peaks of a stage
are taken in slot order. A CPG that took the peak of slot n' is busy for the
peaks of slots n' + 1 to n' + 2M and free again for a peak at slot n' + 2M + 1
or later, so a peak found in the slot in which a CPG frees takes that CPG. A
peak takes the free CPG with the lowest number. When no CPG is free, the peak
is skipped. It then sets the sticky SKIPPED flag and counts in the stage's
SKIPS counter, and its slot leaves the stage as if it were no peak. Every peak,
taken or skipped, counts in the stage's PEAKS counter.

The CPG that took the peak of slot n latches its c, tag and epoch, and offers
one tap to each slot m = n + k for k = -M to M, with the value
c p(\|k\|) read from the pulse of its tag's copy. The tap lands on slot m only
when slot m is valid and has the epoch of slot n. A tap that does not land is
discarded. Slot m received a tap when at least one tap landed on it, whatever
its value, p(\|k\|) = 0 included.

Cancellation sum
----------------

The products are exact, c_I p(\|k\|) and c_Q p(\|k\|) in units of 2^-17 LSB,
at most 36 signed bits. For each slot m, S_I(m) and S_Q(m) are the exact sums
of the products of the taps that landed on it (40 signed bits), and they are
rounded once, to nearest with ties toward plus infinity:

  r_I(m) = floor((S_I(m) + 2^16) / 2^17),  r_Q(m) likewise.

Subtract and saturate
---------------------

A valid slot that received a tap leaves the stage as

  y_I(m) = min(max(I(m) - r_I(m), -32767), 32767),  y_Q(m) likewise.

A rail that is limited sets the sticky SATURATED flag. A valid slot that
received no tap leaves unchanged, y(m) = x(m), and sets no flag. A gap slot
leaves as (0, 0).

Rounding bound of an isolated peak
----------------------------------

When a peak's pulse has p(0) = 1.0 (0x4000), no other tap lands on its slot,
and no rail saturates, the slot leaves with a magnitude within 2.5 LSB of T:

  T - 2.5 < sqrt(y_I(n)^2 + y_Q(n)^2) < T + 2.5.

The bound covers the quantization of A, the rounding of u_0 and of the CORDIC
shifts, the angle left after eighteen iterations, and the per-rail rounding of
the output. The largest departures found by a search over the inputs are
-2.10 and +2.05 LSB. A later stage is therefore programmed at its
predecessor's threshold plus 3, the bound rounded up to a whole LSB, so that it
does not spend a CPG on a peak that the earlier stage has already cut to T.

Event edges
-----------

The table below gives the edge at which each event of a slot happens, for a
beat accepted at edge n that passes stage k (1 to S) with L_S = 57 + M.

===================================================  ==================================
Event                                                Edge
===================================================  ==================================
UNDERFLOW of a gap slot that enters at edge n        n
Peak of the slot counted in PEAKS, skip in SKIPS     n + (k - 1) L_S + 45
SATURATED from the slot's subtract in stage k        n + k L_S
Slot loaded into the output register, or dropped     n + L - 1
with OVERFLOW and OVERFLOW_COUNT                     
===================================================  ==================================

Double-precision reference
--------------------------

A double-precision reference of the method, given the same input and the same
peaks (the slots whose peaks took a CPG in each stage), computes for each
peak c = x(n) (1 - T / \|x(n)\|) from its own stage input, and
y(m) = x(m) - sum of c p(\|m - n\|) / 16384 over the peaks whose taps land on
m, limited to +-32767 only where a tap landed. The formula holds for every
shared peak, also where a later stage's double-precision input at the peak is
at or below T, which gives a small correction of the opposite sign.

On the seeded OFDM-like 64-QAM test waveform (RMS envelope 12 dB below full
scale, thresholds from 5 dB above the RMS up), the engine's output stays within
4 LSB of the reference on each rail, and within 1 LSB RMS over the valid beats.
The bound is not general. Each correction scalar is within about 1.25 LSB of
its exact value per rail, and where several pulses overlap on one slot, their
errors add, weighted by the taps. A slot of one stage can therefore differ by
up to about 0.5 + 1.25 W LSB per rail, where W is the sum of \|p\| / 16384
over the taps that landed on it. With the test pulse and eight peaks two slots
apart (W = 3.45) an input can be built that leaves one slot 4.1 LSB off.
