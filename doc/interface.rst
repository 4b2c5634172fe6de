==========================================
Honeydew-SCS signal component separator
==========================================

.. sectnum::

Design
======

Honeydew-SCS splits one complex baseband stream into the two constant-envelope
branch signals of an outphasing transmitter. It takes one 16-bit complex sample
per clock at 80 MHz and returns, for every sample, two branch phase words and,
in the default build, the two branches as constant-amplitude I/Q words for a
Cartesian RF DAC. Branch gain and phase mismatch are corrected per sample from a
coefficient bank, and a calibration unit estimates the mismatch from an
observation receiver and updates the bank.

For an input with envelope r and phase theta, and branch amplitudes a1 and a2,
the branch angles are alpha_k = arccos(x_k) with
x_k = (r^2 + a_k^2 - a_other^2) / (2 r a_k). Branch 1 leaves at
theta + alpha1 + offset1 and branch 2 at theta - alpha2 + offset2. The envelope
is first limited to the range the two branches can reach, from \|a1 - a2\| to
a1 + a2.

The sample path is one pipeline without stalls. Every unit is a fixed-depth
pipeline, and the latency from the input port to the branch outputs is a
constant of the build.

The block diagram below shows the units and their connections.

::

   s_axis ─► hds_in ─► hds_polar ─► hds_arg ─► hds_asin ─► hds_combine ─► out_*
             gain       theta, r     cos, sin   2 arcsine   theta ± alpha
             underflow  limits       of alpha   CORDICs     + offset, rotators
                ▲           ▲           ▲           ▲           ▲    │
                └───────────┴── banks by slot tag ──┴───────────┘    ▼
   APB ─────► hds_regs (banks, swaps, status, irq) ◄── hds_cal ◄── fb_axis

Ports
=====

All ports are synchronous to ``clk`` except ``rst_n``. The table below lists
them.

=================  =====  =====  ===================================================
Port               Dir    Width  Function
=================  =====  =====  ===================================================
clk                in     1      Clock, 80 MHz
rst_n              in     1      Reset, active low, asserted asynchronously and
                                 released synchronously to ``clk``
s_axis_tdata       in     32     Sample, I in bits 15:0 and Q in bits 31:16
s_axis_tvalid      in     1      Sample valid
s_axis_tready      out    1      Sample ready
fb_axis_tdata      in     32     Feedback sample, I in bits 15:0 and Q in bits 31:16
fb_axis_tvalid     in     1      Feedback valid
fb_axis_tready     out    1      Feedback ready
frame_strobe       in     1      Frame strobe, one event per cycle in which it is high
psel               in     1      APB select
penable            in     1      APB enable
pwrite             in     1      APB write
paddr              in     12     APB byte address
pwdata             in     32     APB write data
pstrb              in     4      APB write strobes
pprot              in     3      APB protection, ignored
pready             out    1      APB ready
prdata             out    32     APB read data
pslverr            out    1      APB error
out_valid          out    1      Branch sample valid
out_phase1         out    16     Branch 1 phase, turns
out_phase2         out    16     Branch 2 phase, turns
out_i1             out    14     Branch 1 in-phase, signed
out_q1             out    14     Branch 1 quadrature, signed
out_i2             out    14     Branch 2 in-phase, signed
out_q2             out    14     Branch 2 quadrature, signed
irq                out    1      Interrupt, active high level
=================  =====  =====  ===================================================

Every output is driven from a register.

Builds
======

Two parameters of ``hds_top`` select the build. The ports are the same in
every build, and outputs that a build lacks are driven to zero. The table below
lists the two shipped builds.

=============  =========  ===  =======  ===============================================
Build          CARTESIAN  CAL  Latency  Content
=============  =========  ===  =======  ===============================================
default        1          1    119      Everything
phase-only     0          0    100      No rotators, no calibration, out_i*/out_q* zero
=============  =========  ===  =======  ===============================================

CAL = 1 with CARTESIAN = 0 stops elaboration, because calibration observes the
Cartesian outputs. The build register reports both parameters and the latency.

Sample path timing
==================

Slots
-----

One slot enters the pipeline on every rising edge of ``clk`` after reset. The
slot is valid when a beat is accepted on that edge (``s_axis_tvalid`` and
``s_axis_tready`` both high), and idle otherwise. An idle slot carries I = Q = 0
and leaves as the idle state, which is zero envelope with the branches in
antiphase.

``s_axis_tready`` is high exactly when the block is enabled (control register)
and ``rst_n`` is high. It does not depend on ``s_axis_tvalid``.

Latency
-------

L is the number of register stages from the input pins to the output pins,
given in the table of the builds section. A beat accepted at rising edge n is
loaded into the output register at edge n + L - 1, so a receiver that samples
the outputs at edge n + L sees it there, just as the block sampled the beat at
edge n. ``out_valid`` is sampled high at edge n + L exactly when a beat was
accepted at edge n. Both branches and ``out_valid`` always leave together.

Outputs in idle slots
---------------------

While ``out_valid`` is low, the outputs carry the idle state of the slot's
bank, which the datapath computes from a zero sample (section on zero input
and the limits). Before the first slot that entered after reset reaches the
outputs, and for L cycles after every reset, the outputs carry the fixed idle
pair instead. The table below gives it.

==========  ===========  ===========
Output      Branch 1     Branch 2
==========  ===========  ===========
phase       0x4000       0xC000
I           0            0
Q           8000         -8000
==========  ===========  ===========

In the phase-only build I and Q are zero.

Underflow
---------

An underflow is a cycle in which the block is enabled, at least one beat has
been accepted since the block was last enabled, and ``s_axis_tvalid`` is low.
Every underflow cycle sets the sticky underflow status bit. The slot of that
cycle is idle like any other slot without a beat.

Status events from slots
------------------------

Saturation, upper-limit and lower-limit status bits are set by valid slots
only. Idle slots never set them.

Feedback port
-------------

In builds with calibration, ``fb_axis_tready`` is low in reset, rises at the
first edge after reset and stays high until the next reset, whether or not
calibration is enabled. Beats are therefore accepted from the second edge
after reset on. Beats that arrive while calibration is disabled are accepted
and discarded, so enabling calibration never changes the delay of the
feedback path. The feedback source must start
with an empty queue after reset. In builds without calibration
``fb_axis_tready`` is always low.

Number formats
==============

The table below gives the formats seen at the ports and registers.

================================  ==========================  =======================================
Quantity                          Format                      Note
================================  ==========================  =======================================
Input I, Q                        signed 16 bit, Q1.15        full scale 1.0
Input gain                        unsigned 16 bit, UQ2.14     0x4000 is unity
Branch amplitudes a1, a2          unsigned 16 bit, UQ1.15     input full-scale units, zero refused
Phase offsets, phase words        16-bit turns                two's complement wrap
Cartesian I/Q                     signed 14 bit               amplitude 8000
Feedback I, Q                     signed 16 bit, Q1.15
================================  ==========================  =======================================

Input gain stage
----------------

For each of I and Q, the product p = x * gain is formed exactly (x signed,
gain unsigned). The result is y = floor((p + 2^13) / 2^14), rounded to
nearest with ties toward plus infinity, and then limited to the range
-32767 to +32767. A slot in which either component was limited is saturated.
Note that an input of -32768 at unity gain is limited to -32767 and saturates.

Derived bank constants
----------------------

The branch bank holds constants derived from a1 and a2 (the integers A1 and A2
of their UQ1.15 codes). The datapath uses them exactly as below, with r^2 the
integer I^2 + Q^2 of the post-gain sample.

=================  ======================================================
Constant           Definition
=================  ======================================================
S                  (A1 + A2)^2, unsigned 34 bit
T                  (A1 - A2)^2, unsigned 34 bit
D                  A1^2 - A2^2, signed 34 bit
n_k                shift such that (2 A_k) * 2^n_k lies in [2^16, 2^17)
m_k                floor((2^40 - 1) / ((2 A_k) * 2^n_k)), 24 bit
c_k                m_k * 2^n_k * 2^-40, approximately 1 / (2 A_k)
=================  ======================================================

Datapath arithmetic
===================

The arithmetic of every unit is specified bit for bit in the datapath
arithmetic document, from the post-gain sample to the branch outputs. A
bit-exact model of the block follows it.

.. include:: datapath.rst

Registers
=========

.. include:: registers.rst

Calibration
===========

.. include:: calibration.rst

Reset
=====

``rst_n`` resets every unit together. Control state, the live and valid bits
of every slot, bank tags, counters and accumulators are cleared, and both banks
return to their reset sets (unity gain, a1 = a2 = 0.5, zero offsets). Slots in
flight are dropped. While ``rst_n`` is low, ``s_axis_tready`` and
``fb_axis_tready`` are low and the APB port completes no transfer
(``pready`` is low). In the first cycle after ``rst_n`` rises, an APB access is
accepted. The outputs show the fixed idle pair from the first edge after reset
until the first slot that entered after reset reaches them.

The block is disabled after reset, so ``s_axis_tready`` stays low until the
enable bit is written.
