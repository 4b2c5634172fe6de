================================================
Honeydew-SCS adaptive predistorter arithmetic
================================================

.. sectnum::

Conventions
===========

This document gives every step of the predistorter bit for bit, so that a
model that follows it matches the block exactly. All quantities are integers
unless a step says otherwise. floor(a / 2^s) is an arithmetic shift right. A
phase word is an unsigned 16-bit number of turns (1 LSB = 2^-16 turn), and
"mod 2^16" keeps the low 16 bits. rnd_s(a) = floor((a + 2^(s−1)) / 2^s) for
s ≥ 1 and rnd_0(a) = a. sat_w(a) limits a to the signed w-bit range
[−2^(w−1), 2^(w−1) − 1].

Correction
==========

Tables
------

An entry is a signed 24-bit number with 8 fraction bits in phase LSB, so the
entries span ±2^15 LSB (a half turn) in steps of 1/256 LSB. A copy holds
T1[0..63] and T2[0..63].

Interpolation
-------------

For a slot with phase words θ1 and θ2 the steps below are taken for each
table T (T1 for branch 1, T2 for branch 2) of the copy that the slot's pointer
names.

=====  =================================================  ========================
Step   Value                                              Width
=====  =================================================  ========================
1      Δ = (θ1 − θ2) mod 2^16                             16 bits, unsigned
2      i = floor(Δ / 2^10), f = Δ mod 2^10,               6, 10 bits
       j = (i + 1) mod 64
3      acc = T[i] · 2^10 + f · (T[j] − T[i])              36 bits, signed, exact
4      corr = rnd_18(acc) mod 2^16                        16 bits
5      θk' = (θk + corr) mod 2^16                         16 bits
=====  =================================================  ========================

With CTRL.ENABLE clear in the slot, corr = 0 for both branches. acc holds 18
fraction bits, and step 4 rounds once to the phase LSB, so the applied
correction is within 1/2 LSB of a double-precision interpolation of the same
entries. With T1 = T2 both branches get the same corr, so
θ1' + θ2' − θ1 − θ2 = 2·corr modulo 2^16 exactly.

Cartesian outputs
-----------------

In the default build out_i_k and out_q_k are the separator's rotator applied
to θk', in the separator's Cartesian format (signed 14 bits at amplitude
8,000), exactly as the separator's specification gives it for its own branch
outputs (*Honeydew-SCS signal component separator*, hds_combine). R(φ) below
names that function, which maps a phase word φ to a pair (I, Q).

Estimator
=========

Per pair
--------

For a counted pair, with the record's phase words θ1, θ2 and corrected phase
words θ1', θ2', the feedback beat y = (y_I, y_Q) and the active copy's a1, a2,
o1 and o2, the estimator forms the values below. The I and Q rails of a
complex value are computed separately with the same rule.

=====  ==========================================================  ==================
Step   Value                                                       Width
=====  ==========================================================  ==================
1      u1 = R((θ1 − o1) mod 2^16), u2 = R((θ2 − o2) mod 2^16)      14 bits per rail
2      v1 = R(θ1'), v2 = R(θ2')                                    14 bits per rail
3      x = rnd_14(a1·u1 + a2·u2) per rail                          18 bits, signed
4      p_k = rnd_14(a_k·v_k) per rail, k = 1, 2                    17 bits, signed
5      s_c = j(p1 + p2): s_c,I = −(p1,Q + p2,Q),                   18 bits, signed
       s_c,Q = p1,I + p2,I
6      s_d = j(p1 − p2): s_d,I = −(p1,Q − p2,Q),                   18 bits, signed
       s_d,Q = p1,I − p2,I
7      g_I = h_re·y_I − h_im·y_Q, g_Q = h_re·y_Q + h_im·y_I        35 bits, signed
8      e = sat_20(rnd_sh(g) − x) per rail                          20 bits, signed
9      bin b = floor(((θ1 − θ2) mod 2^16 + 512) / 2^10) mod 64     6 bits
10     rc = s_c,I·e_I + s_c,Q·e_Q,  rd = s_d,I·e_I + s_d,Q·e_Q     39 bits, signed
11     scc = s_c,I² + s_c,Q²,  sdd = s_d,I² + s_d,Q²               33 bits, unsigned
12     c = x_I·y_I + x_Q·y_Q + j(x_I·y_Q − x_Q·y_I)               34 bits per rail
13     ex = x_I² + x_Q²,  ey = y_I² + y_Q²                         36, 32 bits
=====  ==========================================================  ==================

a1 and a2 are unsigned UQ1.15 integers (0 to 65,535). h = (h_re + j h_im) ·
2^−sh is the gain inverse of the last accepted block (see Gain inverse), with
h_re and h_im signed 19-bit integers and sh from 0 to 47. In a measuring block
h is zero and steps 7 to 11 do not matter, because no pass reads them.
The bin of step 9 is the entry nearest to the uncorrected outphasing, and
bin 0 takes the outphasing angles within half an entry of zero on both sides.

Bin and block sums
------------------

Each counted pair adds rc, rd, scc and sdd and one count to its bin b, and
c, ex and ey to the block sums. For each block, from its first pair:

==============================  ==========================  ===================
Sum                             Definition                  Width
==============================  ==========================  ===================
Rc_b, Rd_b                      Σ rc, Σ rd over bin b       56 bits, signed
Scc_b, Sdd_b                    Σ scc, Σ sdd over bin b     50 bits, unsigned
n_b                             pairs in bin b              17 bits
C = C_re + j C_im               Σ c                         51 bits per rail
E                               Σ ex                        52 bits, unsigned
Y                               Σ ey                        48 bits, unsigned
==============================  ==========================  ===================

The widths hold 2^16 pairs without overflow. Sums from before the block's
first pair never take part, whatever the block before it was or whether a
reset or a restart came between. A bin that no pair of the block reached
reads as zero in every sum.

Pass arithmetic
===============

Pass numbers
------------

The tests and the pass compute in a small floating-point format. A pass
number v has a sign s, an 18-bit magnitude M and an exponent X, and is worth
(−1)^s · M · 2^(X − 17). M is either zero, and then v is zero (s = 0, X = 0),
or lies in [2^17, 2^18). The exponent is a signed 10-bit integer, which no
input can overflow. The operations below are exact definitions, and every
truncation in them drops bits toward zero magnitude.

**From an integer a.** If a = 0 the result is zero. Otherwise let A = |a| and
w the number of bits of A (2^(w−1) ≤ A < 2^w). Then s is the sign of a,
X = w − 1, and M = floor(A / 2^(w−18)) when w > 18, else A · 2^(18−w).

**Scaling by 2^k.** X + k, and zero stays zero.

**Negation.** The sign inverts, and zero stays zero.

**Product a ⊗ b.** Zero if either is zero. Otherwise P = M_a · M_b (36 bits).
If P ≥ 2^35, M = floor(P / 2^18) and X = X_a + X_b + 1, else
M = floor(P / 2^17) and X = X_a + X_b. The sign is s_a XOR s_b.

**Sum a ⊕ b.** If one is zero the result is the other. Otherwise name the
operands so that X_a ≥ X_b (either way when equal) and let
M_b' = floor(M_b / 2^(X_a − X_b)), which is zero for a difference of 18 or
more.

* Same sign: S = M_a + M_b'. If S ≥ 2^18, M = floor(S / 2) and X = X_a + 1,
  else M = S and X = X_a. The sign is the common sign.
* Opposite signs: S = M_a − M_b'. If S = 0 the result is zero. If S < 0, the
  result takes b's sign and |S|, otherwise a's sign and S. The magnitude is
  shifted left by the number of places z that brings its top bit to bit 17,
  so M = |S| · 2^z and X = X_a − z.

a ⊖ b is a ⊕ (−b).

**Quotient a ⊘ b**, b not zero. Zero if a is zero. Otherwise
Q = floor(M_a · 2^18 / M_b), which lies in [2^17, 2^19). If Q ≥ 2^18,
M = floor(Q / 2) and X = X_a − X_b, else M = Q and X = X_a − X_b − 1. The sign
is s_a XOR s_b.

**Comparison a < b** is exact on the values.

**To an integer**, int(v) = (−1)^s · floor(M · 2^(X−17) + 1/2), which is
M · 2^(X−17) for X ≥ 17, floor((M + 2^(16−X)) / 2^(17−X)) for
−1 ≤ X < 17, and zero for X < −1. Its magnitude saturates at 2^26 − 1.

Block tests
-----------

At the decision edge the block sums are tested. Values written in capitals
below are pass numbers made from the integers of the same name.

1. **Energy.** The block is refused for energy when E = 0, Y = 0, or C_re and
   C_im are both zero. LAST_QUALITY is then zero.
2. **Quality.** P = (C_re ⊗ C_re) ⊕ (C_im ⊗ C_im), EY = E ⊗ Y and
   q = P ⊘ EY. LAST_QUALITY = min(int(q · 2^16), 65,535), which is
   ρ² = |C|²/(E·Y) in UQ0.16. The block is refused for quality when
   P < QMIN ⊗ EY, where QMIN is the 16-bit register value scaled by 2^−16.
   A QMIN of zero refuses nothing.

The tests use QMIN at the decision edge.

Gain inverse
------------

An accepted block (measuring or not) sets the gain inverse that the following
blocks use, h = E / C = E · C* / |C|²:

1. t = E ⊘ P, hr = t ⊗ C_re and hi = −(t ⊗ C_im).
2. Let X_h be the larger exponent of the non-zero values among hr and hi. The
   mantissas are aligned to it: h_re = (−1)^s · floor(M / 2^(X_h − X)) of hr,
   and h_im the same of hi, a zero value giving zero.
3. sh = 17 − X_h, limited to the range 0 to 47.

Then h · y = (h_re + j h_im) · y · 2^−sh is the feedback in the units of x.
The upper limit is never reached from the ports. Every non-zero x has
|x| ≥ 1, so Σ|x| ≤ E, and a beat has |y| ≤ 2^15.5, so |C| ≤ 2^15.5 · E and
|h| ≥ 2^−15.5. The larger of hr and hi is then at least 2^−16, X_h is at least
−17 after the truncations of the pass numbers, and sh never exceeds 34. The
limit at 47 is kept, and so is the zero that rnd_sh gives g for sh of 35 or
more, but neither can be met. A reference of a single LSB against full-scale
feedback gives sh = 33. The lower limit is reached only by a
block whose feedback is about 2^18 times weaker than its reference, whose h is
then too small by 2^(X_h − 17). Such a block passes the tests only with a QMIN
near zero. A restart sets h to zero (h_re = h_im = 0, sh = 0), so the errors of
a measuring block are −x, and no pass reads them.

Pass
----

The pass runs after an accepted block that is not a measuring block. It uses
the settings at the decision edge: the step exponent m, the exponents k_κ and
k_η of κ = 2^−k_κ and η = 2^−k_η, and the clamp limit L_c in phase LSB. It
reads a1 and a2 of the active copy. Once per pass it forms

* λ = E · 2^−(k_κ + 6), that is κ·E/64;
* D = ((a1² − a2²) ⊗ 15,625) · 2^−16, the value of |p1|² − |p2|² of one pair,
  since 8,000² / 2^28 = 15,625 · 2^−16;
* KR = (205,887, X = −23), the pass number nearest to π / 2^24, which turns
  c2 below into radians;
* KS = (166,886, X = 22), the pass number nearest to 2^24 / π, which turns a
  step in radians back into c2 units.

Then for each bin b from 0 to 63, with the bin's sums (zero for an untouched
bin) and the active copy's entries T1[b] and T2[b]:

=====  ================================================================
Step   Value
=====  ================================================================
1      c2 = T1[b] + T2[b],  d2 = T1[b] − T2[b]  (25 bits, 2c and 2d in
       entry units)
2      ρ = (SCC ⊕ SDD) · 2^−(k_η + 1)
3      SCD = N ⊗ D
4      A11 = (SCC ⊕ λ) ⊕ ρ,  A22 = (SDD ⊕ λ) ⊕ ρ
5      b1 = RC ⊕ (ρ ⊗ (C2 ⊗ KR)),  b2 = RD ⊕ (ρ ⊗ (D2 ⊗ KR))
6      det = (A11 ⊗ A22) ⊖ (SCD ⊗ SCD)
7      Δc = ((A22 ⊗ b1) ⊖ (SCD ⊗ b2)) ⊘ det,
       Δd = ((A11 ⊗ b2) ⊖ (SCD ⊗ b1)) ⊘ det,
       both zero when det is zero or negative
8      step_c = int((Δc ⊗ KS) · 2^−m),  step_d = int((Δd ⊗ KS) · 2^−m)
9      c2' = c2 − step_c,  d2' = d2 − step_d
10     each of c2' and d2' limited to [−512·L_c, 512·L_c]; the bin is
       clamped when either lay outside that range (a value equal to a
       limit is not clamped)
11     T1'[b] = floor((c2' + d2') / 2) mod 2^24,
       T2'[b] = floor((c2' − d2') / 2) mod 2^24, as signed 24-bit entries
=====  ================================================================

Step 5 is the regularized system [A11, SCD; SCD, A22]·[Δc; Δd] = [b1; b2] of
the method, with c and d in radians. λ damps the steps of bins with little
energy, and ρ pulls each bin toward zero in proportion to its own energy, so
that the common correction near the null cannot drift. The step is
c ← c − μ·Δc with μ = 2^−m, in c2 units (1/512 LSB). The clamp limits c and d
to ±L_c LSB and nothing else, so a correction may take the corrected
outphasing across a half turn. A bin that no pair reached has zero sums, so
ρ = 0, b1 = b2 = 0, and its entries are written back unchanged, unless c or d
lies beyond the limit, which then clamps it. Step 11 keeps the entries modulo
2^24, which is modulo one turn, so a limit above 16,383 LSB can wrap an entry
to the same phase with the other sign.

The pass writes T1'[b] and T2'[b] of every bin into the shadow copy. It
reports the number of bins clamped (0 to 64) and, when it is not zero, sets
LIMITED.

Accuracy
========

The correction path rounds once, so every corrected phase word is within
1/2 LSB of θk plus a double-precision interpolation of the same entries. The
Cartesian outputs carry the separator's rotator error, within 4 LSB and 1 LSB
RMS of a double-precision rotation of θk' at amplitude 8,000, with the
amplitude constant within 0.01 dB.

The pass numbers carry 18 significant bits. In the solve of a bin near the
null, where s_c and s_d are nearly parallel, det loses up to about six of
them, which leaves the steps accurate to better than 1 % of their size. The
steps are damped by μ, so this error is corrected by later blocks.
