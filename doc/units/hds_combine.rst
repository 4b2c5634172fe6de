Phase combiner and rotators (hds_combine)
-----------------------------------------

hds_combine forms the two branch phase words from theta, the two branch
angles and the phase offsets of the branch bank. In the default build
(CARTESIAN = 1) a rotation-mode CORDIC per branch also turns each phase word
into a constant-amplitude I/Q pair, and the phase words are delayed to leave
with it. The output register drives the block's branch outputs and shows the
fixed idle pair while the slot is not live.

Ports
~~~~~

The parameter and ports of hds_combine are listed in the table below.

========================  =====  ========================  ======================================
Port                      Dir    Type                      Function
========================  =====  ========================  ======================================
CARTESIAN                 param  bit                       1 keeps the rotators
clk                       in     logic                     Clock
rst_n                     in     logic                     Reset, active low, asynchronous
asin_combine_slot         in     hds_asin_combine_t        Slot from hds_asin
regs_combine_branch_bank  in     hds_branch_bank_t [1:0]   Branch bank copies, offsets are used
combine_out_branch        out    hds_branch_out_t          Output register
========================  =====  ========================  ======================================

Phase words
~~~~~~~~~~~

theta arrives in 18-bit turns and is rounded to 16-bit turns, to nearest with
ties toward plus infinity, with a wrap at one turn:

::

   theta16 = (floor(theta / 4) + theta[1]) mod 2^16

offset1 and offset2 are the fields of the branch bank copy that the slot's
``branch_tag`` names. With alpha1 and alpha2 from hds_asin, the phase words
are formed in two stages. The first stage forms the two partial sums and
theta16, and the second adds them. Every sum is taken modulo 2^16.

::

   s1     = (alpha1 + offset1)  mod 2^16
   s2     = (offset2 - alpha2)  mod 2^16
   phase1 = (theta16 + s1)      mod 2^16
   phase2 = (theta16 + s2)      mod 2^16

theta and the angles are rounded before the sums, so with alpha1 = alpha2 and
zero offsets phase1 + phase2 = 2 theta16 modulo 2^16, bit for bit.

Rotators
~~~~~~~~

In the default build each phase word P drives a rotation-mode CORDIC with 20-bit
paths. The vector words x and y are signed 20 bit with weight 2^-6, and the
residual angle z is signed 20 bit with weight 2^-20 turn. The arithmetic uses
the rounded shift of the arcsine CORDICs, R(a, s) = floor(a / 2^s) + a[s-1],
with R(a, 0) = a.

The quadrant stage splits P into a quadrant q and a residual r in
[-1/8, 1/8) turn, and turns the start vector by q quarter turns:

::

   q  = (P[15:14] + P[13]) mod 4
   r  = P[13:0] taken as a signed 14-bit number
   z  = r * 16

   q = 0:  x =  X0, y =   0
   q = 1:  x =   0, y =  X0
   q = 2:  x = -X0, y =   0
   q = 3:  x =   0, y = -X0

The start amplitude X0 = 310914 is 8000 * 2^6 divided by the CORDIC gain
K = 1.6467603 of the 17 iterations, rounded to nearest, so the vector ends at
an amplitude of 8000 (CartAmp). The iterations i = 0 to 16 each compute:

::

   d  = +1 if z >= 0, else -1

   x' = x - d * R(y, i)
   y' = y + d * R(x, i)
   z' = z - d * AtanTurns20[i]

where AtanTurns20[i] = floor(atan(2^-i) / (2 pi) * 2^20 + 0.5) is the 20-bit
table of the CORDIC angle package. x and y never exceed 512000 in magnitude,
so no word wraps. The rounding stage then gives the Cartesian words:

::

   I = R(x, 6)
   Q = R(y, 6)

Both lie within +-8000, so they fit the signed 14-bit outputs without
saturation. Over all 65,536 phase words the amplitude sqrt(I^2 + Q^2) lies
between 7999.33 and 8000.72, within 0.001 dB of 8000. Phase word 0x4000 gives
(0, 8000) and 0xC000 gives (0, -8000).

In the phase-only build (CARTESIAN = 0) there is no rotator, and the I and Q
outputs are zero in every cycle.

Output register
~~~~~~~~~~~~~~~

The output register loads the slot that reaches it. Its valid bit is the
slot's valid bit. While the slot's live bit is clear the register loads the
fixed idle pair of the table below instead of the computed words.

==========  =================  =================
Field       Live slot          Slot not live
==========  =================  =================
valid       slot valid         0
phase1      phase1             0x4000
phase2      phase2             0xC000
i1, q1      I, Q of branch 1   0, 8000
i2, q2      I, Q of branch 2   0, -8000
==========  =================  =================

In the phase-only build the I and Q fields are zero in both columns.

Pipeline
~~~~~~~~

The stages of the default build are listed in the table below. The phase
words travel beside the rotators and enter the output register with the I/Q
words of the same slot.

==========  ======================================================
Stage       Content
==========  ======================================================
1           theta16, s1 and s2
2           phase1 and phase2
3           quadrant and start vector
4 to 20     rotator iterations 0 to 16
21          rounding of I and Q
22          output register
==========  ======================================================

The phase-only build keeps stages 1 and 2, and its stage 3 is the output
register. The latency is 22 cycles in the default build
(CombineCartesianLatency) and 3 cycles in the phase-only build
(CombinePhaseLatency). A slot presented on ``asin_combine_slot`` at rising
edge n appears on ``combine_out_branch`` at edge n + 22, or n + 3. The live
and valid bits of every stage are reset, and the output register is reset to
the idle pair. The other data registers are not reset.
