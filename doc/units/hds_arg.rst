Argument solver (hds_arg)
-------------------------

hds_arg computes, for each branch, the cosine x_k and the sine u_k of the
branch angle alpha_k and hands the smaller of \|x_k\| and u_k to hds_asin as
the arcsine argument, with a mode bit and the sign of x_k. With r the
envelope, the two are

::

   x_1 = (r² + D) c_1 / r        x_2 = (r² - D) c_2 / r
   u_k = sqrt(P) c_k / r         P = (S - r²)(r² - T)

The sine comes from the exact distances of r² to both limits, so it stays
accurate where the cosine is close to 1 and the arccosine is steep. Since
x_k² + u_k² = 1, the smaller of the two never exceeds 1/sqrt(2), where the
arcsine is well conditioned.

Three paths run side by side and meet in the last stages. A non-restoring
divider forms the reciprocal of the normalized envelope mantissa, and one
Newton step on the exact squared envelope refines it. The distances S - r² and
r² - T are normalized and multiplied, and a non-restoring square root gives
sqrt(P). The numerators r² ± D are formed exactly. The unit is a fixed
pipeline of 32 register stages without stalls (ArgLatency). θ and the
sideband pass through unchanged.

Ports
~~~~~

The table below lists the ports of hds_arg.

=====================  =====  ========================  ==========================================
Port                   Dir    Type                      Function
=====================  =====  ========================  ==========================================
clk                    in     logic                     Clock
rst_n                  in     logic                     Reset, active low, asynchronous
polar_arg_slot         in     hds_polar_arg_t           θ, mag, shift, energy and the sideband
regs_arg_branch_bank   in     hds_branch_bank_t [1:0]   Both copies of the branch bank
arg_asin_slot          out    hds_arg_asin_t            θ, arguments, mode and sign bits, sideband
=====================  =====  ========================  ==========================================

A slot held on ``polar_arg_slot`` in one cycle is held on ``arg_asin_slot``
32 cycles later. The sideband registers are reset, the data registers are
not.

Notation
~~~~~~~~

Every quantity below is an integer. floor() rounds toward minus infinity, and
"mod 2^w" keeps the low w bits, so the result lies in [0, 2^w). wrap_w(a)
reduces a modulo 2^w into the signed range [-2^(w-1), 2^(w-1)). The inputs
are listed in the table below. The bank constants are read from
``regs_arg_branch_bank[branch_tag]`` with the slot's own branch tag, in the
stage that uses them or the one before, and are the derived constants of the
interface section on derived bank constants.

======  =========================================  ======  ==========================
Symbol  Source                                     Bits    Note
======  =========================================  ======  ==========================
M       ``mag``                                    18      r * 2^s, rounded
s       ``shift``                                  5
E       ``energy``                                 32      r², clamped to [T, S]
S       ``upper``                                  34
T       ``lower``                                  34
D       ``diff``                                   34      signed
m_k     ``recip1``, ``recip2``                     24
n_k     ``recip1_shift``, ``recip2_shift``         5       c_k = m_k 2^(n_k - 40)
======  =========================================  ======  ==========================

Reciprocal
~~~~~~~~~~

The divider forms R0 = 1/M with the dividend 2^15, which lies below every
mantissa, so each of its 20 stages retires one quotient bit. The partial
remainder W is 20 bits signed:

::

   W_0 = 2^15
   W_j = wrap_20(2 W_(j-1) - M)    when W_(j-1) >= 0          j = 1 to 20
       = wrap_20(2 W_(j-1) + M)    when W_(j-1) < 0
   b_j = 1 when W_j >= 0, else 0
   R0  = sum of b_j * 2^(20-j) over j = 1 to 20               20 bits

For 2^15 < M < 2^18 the remainder stays in [-M, M), nothing wraps, and
R0 = floor(2^35 / M) exactly. With the mantissas of hds_polar, R0 lies from
185,363 to 524,288.

The Newton step y = R0 (3 - r² R0²) / 2 is then taken on E scaled by 2^(2s),
the square of the mantissa scale, so that the product e of the scaled E and
R0² is close to 1 in every slot:

::

   Q2 = floor(R0² / 2^14)            mod 2^25
   E1 = floor(E * 2^(2s) / 2^11)     mod 2^24
   e1 = floor(E1 * Q2 / 2^25)        mod 2^22      e = e1 * 2^-20, close to 1
   f  = (3 * 2^20 - e1)              mod 2^22      (3 - e) * 2^20
   y  = floor(R0 * f / 2^16)         mod 2^25      about 2^(40-s) / r

Off the limits E * 2^(2s) lies in [2^32, 2^35), e1 lies within a few hundred
of 2^20, and y stays close to 2^24 at most, well inside its 25 bits. The seed
error of R0 comes mostly from the rounding and the CORDIC error of M, a few
units in 2^17, and the Newton step squares it away. The truncations leave y
with a relative error near 2^-21.

Distances and square root
~~~~~~~~~~~~~~~~~~~~~~~~~

The two distances are formed exactly and normalized by their leading-zero
counts to 21-bit mantissas. Their product is shifted right by one, two or
three bits so that the radicand lies in [2^38, 2^40) and the exponent left
over is even:

::

   dS = (S - E) mod 2^34
   dT = (E - T) mod 2^34
   zS = leading zeros of dS as a 34-bit word (34 when dS = 0)
   zT = leading zeros of dT as a 34-bit word (34 when dT = 0)
   aS = floor(dS * 2^zS / 2^13)                                    21 bits
   aT = floor(dT * 2^zT / 2^13)                                    21 bits
   P' = aS * aT                                                    42 bits
   z  = zS + zT
   j  = 2   when z is even
      = 1   when z is odd and P' < 2^41
      = 3   when z is odd and P' >= 2^41
   R  = floor(P' / 2^j)                                            40 bits
   h  = (j + 26 - z) / 2                                           -20 to 14

j + 26 - z is always even, so h is exact, and sqrt(dS * dT) is close to
sqrt(R) * 2^h. The square root retires one bit per stage in 20 stages. Its
remainder V is 22 bits signed, and p_i is the pair of radicand bits
41 - 2i and 40 - 2i:

::

   q_0 = 0, V_0 = 0
   p_i = floor(R / 2^(40-2i)) mod 4                          i = 1 to 20
   V_i = wrap_22(4 V_(i-1) + p_i - (4 q_(i-1) + 1))    when V_(i-1) >= 0
       = wrap_22(4 V_(i-1) + p_i + (4 q_(i-1) + 3))    when V_(i-1) < 0
   q_i = 2 q_(i-1) + 1    when V_i >= 0
       = 2 q_(i-1)        when V_i < 0
   root = q_20                                                     20 bits

The remainder never wraps, and root = floor(sqrt(R)) for every R below 2^40.
Off the limits R lies in [2^38, 2^40), so the root has 20 significant bits.

Numerators and scale factors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The numerators are exact signed integers, N_1 = E + D and N_2 = E - D, of at
most 35 bits. Each branch then gets a scale factor G_k, which stands for
c_k / r, and both of its operands are brought to one scale with the shift
count and n_k:

::

   G_k  = floor(m_k * y / 2^23)                              26 bits
   Xn_k = floor(|N_k| * 2^(s + n_k) / 2^10)          mod 2^25
   Un_k = floor(root * 2^(h + s + n_k + 20) / 2^30)  mod 2^25

h + s + n_k + 20 is never negative. Off the limits G_k stays close to 2^25 at
most, and Xn_k and Un_k are below 2^24.5, because \|x_k\| and u_k are at most
1, so none of the three wraps.

Selection
~~~~~~~~~

The cosine and the sine of each branch are the following, both in units of
2^-20:

::

   X_k = floor(Xn_k * G_k / 2^27)    mod 2^21        |x_k|
   U_k = floor(Un_k * G_k / 2^27)    mod 2^21        u_k

The branch fields of ``arg_asin_slot`` are formed from them as the table
below gives. A tie X_k = U_k goes to the cosine. The selected value is then
limited to 741,455, which is floor(2^20 / sqrt(2)), so an argument never
exceeds 1/sqrt(2) even where both X_k and U_k are slightly high.

==========================  ================  ========================  ==================
Condition                   sine_mode[k-1]    arg[k-1]                  negative[k-1]
==========================  ================  ========================  ==================
X_k <= U_k                  0                 min(X_k, 741455)          1 when N_k < 0
X_k > U_k                   1                 min(U_k, 741455)          1 when N_k < 0
==========================  ================  ========================  ==================

With matched branches (D = 0, m_1 = m_2, n_1 = n_2) both branches take the
same operands at every step, so their fields are equal bit for bit.

Limit slots
~~~~~~~~~~~

A slot whose sideband carries the upper, the lower or the zero flag is at a
limit, and its arguments are not computed from the arithmetic above. Both
arguments are 0, and the mode and sign bits are those of the exact limit
angles, as the table below gives. D is the ``diff`` field of the slot's bank
copy. The upper flag takes precedence.

===================  ==========  ===============  ==============  ===================
Flags                D           sine_mode[1:0]   negative[1:0]   alpha1, alpha2
===================  ==========  ===============  ==============  ===================
upper                any         11               00              0, 0
lower or zero        D > 0       11               10              0, pi
lower or zero        D < 0       11               01              pi, 0
lower or zero        D = 0       00               00              pi/2, pi/2
===================  ==========  ===============  ==============  ===================

Pipeline
~~~~~~~~

Every multiply takes two stages. The first cuts each operand into two or
three pieces of at most 13 bits and forms the product of every pair of
pieces, and the second adds these products. E1, m_k, Xn_k and Un_k are cut
into three pieces, all other operands into two. The wide sums are formed in
two segments of at most 18 bits with a registered carry. Divider bit j is
formed in stage j and root bit i in stage 7 + i.

Outside the second stage of a multiply, no carry chain spans more than 20
bits and the carry or sign at its end. The two low bits of a root remainder
V_i are (p_i + 3) mod 4 whatever the sign of V_(i-1), so each root stage
carries only across the upper 20 bits, the sign included. The low 20 bits of
f are the negative of those of e1, and the borrow into the top two bits is
set when those low bits are not all zero. The mantissas m_k are read from the
bank one stage before their multiply and registered. The table below gives
the content of each stage.

=======  =====================================================================
Stage    Content
=======  =====================================================================
1        low segments of dS and dT
2        high segments of dS and dT
3        leading-zero counts zS and zT
4        normalizing shifts, z
5        partial products of P'
6        P'
7        j, R and h
8-20     divider and root bits only
21       partial products of R0²
22       Q2 and E1
23       partial products of e1
24       e1
25       f, low segments of N_k
26       partial products of y, high segments of N_k, m_k
27       y, low segments of \|N_k\|
28       partial products of G_k, high segments of \|N_k\|, shift counts
29       G_k, Xn_k and Un_k
30       partial products of X_k and U_k
31       X_k and U_k
32       selection, clamp and limit slots, output register (``arg_asin_slot``)
=======  =====================================================================

Accuracy
~~~~~~~~

Most of the angle error that this unit adds comes from truncating the 20-bit
root. The end-to-end phase accuracy of the block is measured by the
phase-accuracy tests of the top-level regression (``make test``).

