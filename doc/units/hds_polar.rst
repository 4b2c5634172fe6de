Polar unit (hds_polar)
----------------------

hds_polar converts the post-gain sample to polar form. A vectoring CORDIC of
18 iterations gives the phase θ in 18-bit turns and a normalized envelope
with its shift count. Beside the CORDIC, the exact squared envelope
r² = I² + Q² is formed and limited to the range [T, S] of the slot's branch
bank copy. The unit is a fixed pipeline of 24 register stages without stalls.

Ports
~~~~~

The table below lists the ports of hds_polar.

=======================  =====  =================  ==========================================
Port                     Dir    Type               Function
=======================  =====  =================  ==========================================
clk                      in     1                  Clock
rst_n                    in     1                  Reset, active low, asynchronous
in_polar_slot            in     hds_in_polar_t     Post-gain I and Q with the sideband
regs_polar_branch_bank   in     2 x branch bank    Both copies of the branch bank
polar_regs_upper         out    1                  Valid slot clamped at the upper limit
polar_regs_lower         out    1                  Valid slot clamped at the lower limit
polar_arg_slot           out    hds_polar_arg_t    θ, mag, shift, energy and the sideband
=======================  =====  =================  ==========================================

Pipeline
~~~~~~~~

A slot held on ``in_polar_slot`` in one cycle is held on ``polar_arg_slot``
24 cycles later. The table below gives the content of each stage. The squared
envelope runs in stages 1 to 5 beside the normalization and is delayed to
meet the CORDIC.

=======  ======================================================================
Stage    Content
=======  ======================================================================
1        Magnitudes \|I\| and \|Q\|, half-turn flag, sign of the mapped y, zero flag
2        Leading-zero count, partial products of I² and Q²
3        Normalizing shift, I² and Q²
4        CORDIC iteration 0, low 16 bits of r² with their carry
5        CORDIC iteration 1, high bits of r²
6 to 21  CORDIC iterations 2 to 17
22       Low half of the angle sum, gain-compensation partial products, low
         halves of the two limit compares
23       High half of the angle sum, envelope product rounded, high halves of
         the limit compares and the limit flags
24       Output register: θ with the half turn and the zero input applied,
         mag held at 2^16, energy clamp (``polar_arg_slot``)
=======  ======================================================================

Normalization and quadrant
~~~~~~~~~~~~~~~~~~~~~~~~~~

All quantities below are integers. I and Q are the post-gain components of
the slot. The magnitudes are ax = \|I\| and ay = \|Q\|, and m is their bitwise
OR, whose highest set bit is that of max(ax, ay). When m = 0 the slot is a
zero input (section on the zero input). Otherwise the shift count and the
normalized magnitudes are the following:

::

   shift = 16 - floor(log2(m))          2 to 16 for post-gain samples
   x0    = ax * 2^shift                 larger of x0 and u0 in [2^16, 2^17)
   u0    = ay * 2^shift

The quadrant stage maps the vector into the right half plane. The half-turn
flag h is 1 when I < 0, and the mapped vector is (I, Q) when h = 0 and
(-I, -Q) when h = 1. Its x component is x0. Its y component y0 has the
magnitude u0 and is negative when h = 0 and Q < 0, or when h = 1 and Q > 0.
A zero y0 counts as not negative.

CORDIC iterations
~~~~~~~~~~~~~~~~~

The x path X holds integers in the units of x0. The y path Y holds y with two
fraction bits, so Y = 4y. Both are 20-bit signed. The angle Z is in units of
2^-22 turn. The iterations start from X0 = x0, Y0 = 4 y0 and Z0 = 0, and for
i = 0 to 17 they are the following:

::

   sigma_i = +1 when Y_i >= 0, -1 when Y_i < 0
   ty_i    = (Y_i + 2^(i+1)) >> (i + 2)
   tx_i    = X_i * 2^(2-i)                       for i <= 2
           = (X_i + 2^(i-3)) >> (i - 2)          for i >= 3
   X_i+1   = X_i + sigma_i * ty_i
   Y_i+1   = Y_i - sigma_i * tx_i
   Z_i+1   = Z_i + sigma_i * A_i

Here >> is an arithmetic right shift, so every shift is rounded to nearest
with ties toward plus infinity, and A_i is the table AtanTurns22 of the CORDIC
angle package, atan(2^-i) / (2 pi) rounded to nearest with 22 fraction bits of
a turn. Only the 18 entries below are used.

=====  ========  =====  ========  =====  ========
i      A_i       i      A_i       i      A_i
=====  ========  =====  ========  =====  ========
0      524288    6      10430     12     163
1      309505    7      5215      13     81
2      163534    8      2608      14     41
3      83012     9      1304      15     20
4      41667     10     652       16     10
5      20854     11     326       17     5
=====  ========  =====  ========  =====  ========

Note that ty_0 = y0 and that the shifts of X are exact for i <= 2, so
iteration 0 gives X1 = x0 + u0. The hardware keeps the angles of iterations 0
and 1 as the two direction bits and accumulates only the rest on its 20-bit
angle path, then adds the two at the end. The sum Z18 is exact, so the split
does not show in the result.

The paths never overflow. X rises to at most 305,250 (a diagonal full-scale
vector), \|Y\| is at most 524,284, and the angle sum of iterations 2 to 17
stays within 329,922, all below 2^19.

Phase
~~~~~

θ is rounded from Z18 to 18 bits and the half turn is added back, modulo one
turn:

::

   theta = (((Z18 + 8) >> 4) + h * 2^17) mod 2^18

θ is in turns, 0 to 2^18 - 1, and is 0 for a zero input. Against the exact
angle of the post-gain sample, θ was within 0.30 LSB of a 16-bit phase word
(0.09 LSB RMS) over 12 million random, small (\|I\|, \|Q\| up to 16) and
full-scale diagonal inputs. The 18-bit rounding alone accounts for up to
0.125 LSB of it.

Envelope
~~~~~~~~

The CORDIC gain of the 18 iterations is K = 1.6467602581. It is removed by a
constant multiply split over two stages, and the result is held at 2^16 from
below:

::

   mag = max(2^16, (X18 * 159188 + 2^17) >> 18)

159188 is 2^18 / K rounded to nearest. mag is the envelope r = sqrt(I² + Q²)
scaled by 2^shift and has 18 bits. The lower bound matters only for vectors
just off an axis whose larger component is a power of two, such as (512, 1),
where the product comes out at 65,535. mag therefore lies from 65,536 to
185,359, and was within 3 LSB of r · 2^shift over the same inputs as the
phase. For a zero input mag and shift are both 0.

Squared envelope and limits
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The exact squared envelope r² = I² + Q² is formed from ax and ay, so it is an
unsigned integer of at most 31 bits for post-gain samples. It is compared
with S (``upper``) and T (``lower``) of ``regs_polar_branch_bank[branch_tag]``,
read with the slot's own branch tag, as unsigned 34-bit numbers. The limit
flags and the energy handed on are the following:

==========================  =====  =====  =========================
Condition                   lower  upper  energy
==========================  =====  =====  =========================
r² <= T                     1      0      T
r² >= S and r² > T          0      1      S
T < r² < S                  0      0      r²
==========================  =====  =====  =========================

The lower limit is tested first. Both conditions can hold only when T >= S,
which no pair of non-zero amplitudes gives, and then the slot is clamped to T
with only the lower flag. For 16-bit amplitudes T is below 2^32, and S is used
only when r² >= S, so energy always fits its 32 bits.

Zero input
~~~~~~~~~~

A post-gain sample with I = Q = 0 sets the zero flag. Its θ is forced to 0,
mag and shift are 0, and since r² = 0 <= T it is always at the lower limit
with energy T, whatever the branch amplitudes. Every idle slot is a zero
input, so it leaves with the lower and zero flags set and θ = 0.

Sideband
~~~~~~~~

The table below gives the sideband fields on ``polar_arg_slot``. Live, valid,
idle, the two tags and the saturation flag pass through unchanged.

==========  ===================================================================
Field       Value on ``polar_arg_slot``
==========  ===================================================================
zero        live and I = Q = 0
lower       live and r² <= T
upper       live and r² >= S and not lower
==========  ===================================================================

In slots left from reset (live low) the three flags are 0 and the data
fields are not defined.

Status outputs
~~~~~~~~~~~~~~

``polar_regs_upper`` and ``polar_regs_lower`` are high in the cycle in which
``polar_arg_slot`` holds a valid slot with the upper or the lower flag set.
Idle slots carry the lower flag but never raise ``polar_regs_lower``.
