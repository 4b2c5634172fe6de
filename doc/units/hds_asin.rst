Arcsine CORDICs (hds_asin)
--------------------------

hds_asin turns the argument of each branch into the branch angle alpha_k.
It holds two identical double-rotation arcsine CORDICs, one per branch, which
run side by side on the same arithmetic. Each CORDIC takes an argument v in
[0, 1/sqrt(2)] and computes asin(v) in turns. The branch angle alpha_k is
formed from asin(v) with the mode and sign bits that hds_arg passes along,
replaced by a fixed angle when the slot sits at an envelope limit, and rounded
to 16-bit turns. Because the argument never exceeds 1/sqrt(2), the arcsine is
well conditioned and 20-bit paths hold the angle well inside one output LSB.

Phase theta and the sideband pass through unchanged, delayed by the latency of
the unit.

Ports
~~~~~

The ports of hds_asin are listed in the table below.

=========================  =====  ========================  =====================================
Port                       Dir    Type                      Function
=========================  =====  ========================  =====================================
clk                        in     logic                     Clock
rst_n                      in     logic                     Reset, active low, asynchronous
arg_asin_slot              in     hds_arg_asin_t            Slot from hds_arg
regs_asin_branch_bank      in     hds_branch_bank_t [1:0]   Branch bank copies, ``diff`` is used
asin_combine_slot          out    hds_asin_combine_t        Slot to hds_combine
=========================  =====  ========================  =====================================

Number formats
~~~~~~~~~~~~~~

The table below gives the internal words of one CORDIC. All of them are
integers, and the value is the integer times the stated weight.

==========  ===================  ==========  ============================================
Word        Format               Weight      Note
==========  ===================  ==========  ============================================
V           unsigned 20 bit      2^-20       argument v (UQ0.20), at most 741455
x, y        signed 20 bit        2^-17       vector, never beyond +-2.712
t           unsigned 20 bit      2^-19       rescaled target, never beyond 1.918
z           unsigned 22 bit      2^-22 turn  angle, taken modulo one turn (2^22)
alpha       unsigned 16 bit      2^-16 turn  branch angle at the output
==========  ===================  ==========  ============================================

The bound on V is floor(2^20 / sqrt(2)) = 741455. Arguments up to 773337
still leave every word in range, but they are outside the specification's
range, and the unit's bound checker reports them in every live slot that is
not at a limit.

Rounded shift
~~~~~~~~~~~~~

Every right shift in the unit rounds to nearest with ties toward plus
infinity. For an integer a (two's complement when signed) and a shift s of at
least one, the rounded shift is

::

   R(a, s) = floor(a / 2^s) + a[s-1]

where a[s-1] is bit s-1 of a. Shifts of the signed words x and y never
exceed 17, and bits of the unsigned target at or above bit 20 are 0. The
hardware adds the bit as the carry into the adder that consumes the
shifted word, so a rounded shift costs no adder of its own.

Angle table
~~~~~~~~~~~

Iteration i rotates the vector twice by atan(2^-i). Its angle step E_i, in
units of 2^-22 turn, is twice the entry of the 22-bit table of the CORDIC
angle package, E_i = 2 * AtanTurns22[i], where
AtanTurns22[i] = floor(atan(2^-i) / (2 pi) * 2^22 + 0.5). The steps are
listed in the table below.

===  ========  ===  ========  ===  ========
i    E_i       i    E_i       i    E_i
===  ========  ===  ========  ===  ========
1    619010    7    10430     13   162
2    327068    8    5216      14   82
3    166024    9    2608      15   40
4    83334     10   1304      16   20
5    41708     11   652       17   10
6    20860     12   326
===  ========  ===  ========  ===  ========

Iterations
~~~~~~~~~~

The CORDIC runs 18 iterations, numbered 0 to 17. Iteration 0 turns the start
vector (1, 0) by a quarter turn in two steps of atan(1). Its direction is +1
for every argument, so it is a constant and takes no stage. The state after it
is the following:

::

   x = 0
   y = 262144                 (2.0)
   t = V                      (2 v, the target times the gain 2 of iteration 0)
   z = 1048576                (a quarter turn)

Each of the iterations i = 1 to 17 then computes, in this order:

::

   d   = +1 if (4 y < t) and (x >= 0), else -1

   x1  = x  - d * R(y, i)
   y1  = y  + d * R(x, i)
   x'  = x1 - d * R(y1, i)
   y'  = y1 + d * R(x1, i)

   t'  = t + R(t, 2 i)
   z'  = (z + d * E_i) mod 2^22

The compare 4 y < t is exact, as both sides are taken at weight 2^-19 (y is
extended by two zero bits). The direction is +1 only when y lies strictly
below the target and x is not negative, so the vector never settles on the
mirror root pi - asin(v). d multiplies the rounded shift after rounding, so
x - d * R(y, i) subtracts R(y, i) when d is +1 and adds it when d is -1. No
result ever leaves its word, so there is no wrap or saturation in x, y and t.

After iteration 17, z holds asin(v) in units of 2^-22 turn. Over every
argument code from 0 to 741455 it lies within 0.40 of an output LSB
(2^-16 turn) of the exact arcsine. For V = 0 it is 6, and for V = 741455 it is
524286.

Branch angle
~~~~~~~~~~~~

The branch angle is formed from z with the branch's bits ``sine_mode[k-1]``
and ``negative[k-1]`` of the slot, as the table below gives. ``negative`` is
set when cos(alpha_k) < 0, so a branch with cos(alpha_k) = 0 exactly follows
the rows for a clear ``negative``. The arithmetic is modulo 2^22.

=========  ========  ============================  ===========================
sine_mode  negative  Angle (22-bit turns)          Meaning
=========  ========  ============================  ===========================
0          0         A = 1048576 - z               pi/2 - asin(v)
0          1         A = 1048576 + z               pi/2 + asin(v)
1          0         A = z                         asin(v)
1          1         A = 2097152 - z               pi - asin(v)
=========  ========  ============================  ===========================

The 16-bit angle is then rounded as

::

   alpha = R(A, 6) mod 2^16

with A taken as unsigned, so an angle just below a whole turn rounds to 0.
Together with the rounding, the angle is within 0.83 LSB of the exact branch
angle for every argument code, and within 0.31 LSB RMS over all codes.

Angles at the limits
~~~~~~~~~~~~~~~~~~~~

In a slot whose sideband carries the upper or the lower limit flag, both
angles are forced, and the arguments of that slot are ignored. D is the
``diff`` field of the branch bank copy that the slot's ``branch_tag`` names.
The forced angles are listed in the table below. The upper flag takes
precedence, although no valid bank sets both.

===============  ==========  =======  =======
Flag             D           alpha1   alpha2
===============  ==========  =======  =======
upper            any         0x0000   0x0000
lower            D > 0       0x0000   0x8000
lower            D < 0       0x8000   0x0000
lower            D = 0       0x4000   0x4000
===============  ==========  =======  =======

A zero input always carries the lower flag, so idle slots leave with these
angles.

Pipeline
~~~~~~~~

Each iteration from 1 to 17 takes two stages. The first stage compares y with
the target and forms x1 and y1 for both directions at once, and it forms t'.
The second stage selects x1 and y1 by the direction, applies the second
rotation and updates the angle. Three output stages follow, as the table below
shows. No stage holds more than one carry chain, and none is longer than
20 bits.

==========  ==========================================================
Stage       Content
==========  ==========================================================
2i - 1      compare, first rotation for both directions and target
            rescaling of iteration i
2i          selection, second rotation and angle update of iteration i
35          carry left by the angle update of iteration 17
36          rounding to 16-bit turns
37          forced angles at the limits, output register
==========  ==========================================================

The compare is made on 19 bits. A negative y is always below the target, and
a y of zero or more satisfies 4 y < t exactly when y < floor(t / 4) + c, where
c is 1 when t mod 4 is not 0 and 0 otherwise.

The hardware does not keep z. It carries the branch angle A of the branch
angle table from the start, because A is a constant plus s * z, with the sign
s given in the table below. A starts at its value for z = 1048576, and
iteration i adds s * d * E_i to it, so the branch angle needs no adder after
the last iteration. The start values are listed in the table below.

=========  ========  ============  ====
sine_mode  negative  Start of A    s
=========  ========  ============  ====
0          0         0             -1
0          1         2097152       +1
1          0         1048576       +1
1          1         1048576       -1
=========  ========  ============  ====

Every E_i is even, so bit 0 of A is always 0 and is not stored. The other
21 bits are held as a low segment of 10 bits and a high segment of 11 bits.
The carry out of the low segment is added into the high segment by the next
update, and the carry of the last update is added in stage 35. These
arrangements leave every result exactly as the sections above define it.

The latency is 37 cycles (AsinLatency). A slot presented on
``arg_asin_slot`` at rising edge n appears on ``asin_combine_slot`` at edge
n + 37. The sideband registers are reset, and the data registers are not.
