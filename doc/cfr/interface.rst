================================================
Honeydew-SCS crest-factor reduction engine
================================================

.. sectnum::

Design
======

The crest-factor reduction engine (``hds_cfr_top``) lowers the peak-to-average
ratio of a 16-bit complex stream at 80 MS/s before it reaches the separator. It
takes one sample per clock at 80 MHz and returns one sample per clock at a
fixed latency, with the peaks above a programmed threshold cut by subtracting
band-limited cancellation pulses. Because the pulses are confined to the
channel, the cut adds little error outside it, unlike the separator's envelope
limit.

The engine is a cascade of S identical stages. Each stage forms the magnitude
and angle of every sample with a vectoring CORDIC, finds the local maxima above
its threshold, and turns each into a correction scalar c = (A - T) e^(j angle),
where A is the magnitude and T the threshold. A free cancellation pulse
generator (CPG) then plays c p(k) for k = -M to M around the peak, and the
stage subtracts the sum of all pulses from the delayed sample. The pulse p is
real and even with p(0) = 1, so an isolated peak leaves with magnitude T. A
later stage removes the peaks that regrow where pulses of an earlier one
overlap.

The block diagram below shows the units and their connections.

::

   s_axis ─► input register ─► hds_cfr_stage 1 ─► … ─► hds_cfr_stage S ─► output register ─► m_axis
             slot, tag,        hds_cfr_detect  (magnitude, angle,          hold, overflow
             epoch, underflow    peak test, correction scalar)
                               hds_cfr_cancel  (CPG pool, pulse
                                 reads, products, sum tree)
                               delay line, subtract, saturate
                ▲                    ▲                     ▲
                └──── bank copy named by each slot ────────┘
   APB ─────► hds_cfr_regs (bank of two copies, swap, closure, status, counters, irq)

In the transmit chain the engine's output port drives the separator's sample
input.

Ports
=====

All ports are synchronous to ``clk`` except ``rst_n``. The table below lists
them. Every output is driven from a register.

=================  =====  =====  ===================================================
Port               Dir    Width  Function
=================  =====  =====  ===================================================
clk                in     1      Clock, 80 MHz
rst_n              in     1      Reset, active low, asserted asynchronously and
                                 released synchronously to ``clk``
s_axis_tdata       in     32     Input sample, I in bits 15:0 and Q in bits 31:16
s_axis_tvalid      in     1      Input valid
s_axis_tready      out    1      Input ready
m_axis_tdata       out    32     Output sample, I in bits 15:0 and Q in bits 31:16
m_axis_tvalid      out    1      Output valid
m_axis_tready      in     1      Output ready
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
irq                out    1      Interrupt, active high level
=================  =====  =====  ===================================================

Builds
======

Three parameters of ``hds_cfr_top`` set the build. STAGES is the number of
stages (1 to 3), CPGS the number of CPGs in each stage (1 to 8) and
HALF_LENGTH the pulse half-length M (2 to 32), so a pulse has 2M + 1 taps. The
ports are the same in every build. The table below lists the two shipped
builds and their latency L, which the BUILD register reports.

=============  ======  ====  ===========  =======
Build          STAGES  CPGS  HALF_LENGTH  Latency
=============  ======  ====  ===========  =======
default        2       8     32           180
single-stage   1       4     32           91
=============  ======  ====  ===========  =======

The latency of one stage is L_S = 57 + M cycles, at most 100, and the
latency of the engine is L = 2 + S L_S (an input register, the stages and an
output register).

Timing terms
============

Every rule is stated at rising edges of ``clk``. An input is sampled at edge n
when it has its value in the clock cycle that ends at edge n. A register
written at edge n shows its new value in the cycle after edge n. A beat is
accepted at edge n when ``tvalid`` and ``tready`` are both high in the cycle
that ends at edge n. An APB transfer completes at edge n when ``psel``,
``penable`` and ``pready`` are all high in the cycle that ends at edge n.

Sample path
===========

Slots
-----

One slot enters the engine at every edge after reset. The slot is valid when
a beat is accepted at that edge and is a gap slot otherwise. A gap slot carries
I = Q = 0. Every slot also carries the active pointer of the bank, sampled at
the edge at which it enters (its tag), and the epoch number (section on
enable and epochs). The slots move through the stages in order, one per
cycle, and none is ever dropped or reordered inside the engine.

``s_axis_tready`` is the ENABLE bit of CTRL. It is low in reset, and it does
not depend on ``s_axis_tvalid``.

Latency
-------

A beat accepted at edge n is loaded into the output register at edge
n + L - 1, so a receiver that samples the output at edge n + L sees it there,
as the engine sampled the input beat at edge n. When ``m_axis_tready`` is high
throughout, ``m_axis_tvalid`` is sampled high at edge n + L exactly when a beat
was accepted at edge n, and gap slots leave as cycles with ``m_axis_tvalid``
low at the positions at which they entered. The engine never stalls its input.

Underflow
---------

An underflow is a cycle in which ENABLE is set, at least one beat has been
accepted since ENABLE last rose (or since reset), and ``s_axis_tvalid`` is
low. Every underflow cycle sets the sticky UNDERFLOW flag at the edge that ends
it, and its slot is a gap slot.

Enable and epochs
-----------------

A write that clears ENABLE at edge e stops acceptance from the cycle after
edge e. A beat offered in the cycle that ends at edge e is still accepted,
because ``s_axis_tready`` was high in that cycle. The slots in flight leave
with their pulses complete, and gap slots follow them.

A write that sets ENABLE while it is clear (a rise) at edge e starts a new
epoch. The epoch is a 4-bit count of the rises since reset, which wraps, and
every slot that enters after edge e carries the new number. A beat offered in
the cycle that ends at edge e is not accepted, because ``s_axis_tready`` was
low in that cycle.

Epochs keep the bursts apart. The peak test counts a neighbour of another
epoch as zero, and a CPG's taps land only on slots of its peak's epoch.
Because an APB write takes at least two cycles, ENABLE rises at most once in
four cycles, so two bursts with equal epoch numbers are at least 64 slots
apart, more than the M slots that a pulse reaches past its peak.

Output port and hold register
-----------------------------

The output register presents one beat at a time. At every edge the register
either keeps its beat or loads the slot that arrives from the last stage:

==========================================================  ==========================================
Output register in the cycle that ends at the edge          At the edge
==========================================================  ==========================================
empty (``m_axis_tvalid`` low)                               loads the arriving slot
full and ``m_axis_tready`` high (the beat is accepted)      loads the arriving slot
full and ``m_axis_tready`` low                              keeps its beat, the arriving slot is lost
==========================================================  ==========================================

Loading a gap slot leaves the register empty, so gap slots are never
presented. A beat presented with ``m_axis_tready`` low therefore stays
presented, with ``m_axis_tvalid`` high and ``m_axis_tdata`` stable, until it is
accepted. A valid slot that arrives while the register keeps its beat is
dropped. Each dropped slot sets the sticky OVERFLOW flag and counts in
OVERFLOW_COUNT at that edge. A gap slot that arrives then is lost without an
event.

The separator's ``s_axis_tready`` is its enable, so in the transmit chain
``m_axis_tready`` is high while the engine sends, and the hold register comes
into play only when the receiver is disabled or in reset.

Stages
------

A stage detects peaks on its input slots, allocates CPGs, and subtracts the
pulses. Detection uses the threshold and enable of the stage in the bank copy
named by the slot's tag, and a CPG reads the pulse of the copy named by its
peak's tag. A disabled stage detects no peak and keeps its latency. A slot
that receives no tap leaves the stage exactly as it entered, so an engine with
every stage disabled passes its input delayed by L, bit for bit, including the
code -32768. The arithmetic section gives every step bit for bit.

Number formats
==============

The table below gives the formats seen at the ports and in the registers.

================================  ==========================  =======================================
Quantity                          Format                      Note
================================  ==========================  =======================================
Input and output I, Q             signed 16 bit               input LSB, I in bits 15:0
Threshold T                       unsigned 16 bit             input LSB, 46,341 or more never detects
Pulse tap p(k)                    signed 16 bit, Q2.14        0x4000 is 1.0
Magnitude A                       unsigned 19 bit             2 fraction bits
Correction scalar c               signed 20 bit per rail      3 fraction bits
================================  ==========================  =======================================

Arithmetic
==========

.. include:: arithmetic.rst

Registers
=========

.. include:: registers.rst

Reset
=====

``rst_n`` resets the whole engine, which has one clock domain. While it is
low, ``s_axis_tready``, ``m_axis_tvalid``, ``pready``, ``pslverr`` and ``irq``
are low, and no transfer completes on any port. Reset drops the slots in
flight, frees every CPG, clears the epoch count, the counters, the status and
the armed state, and returns both bank copies to the reset set (every stage
disabled, every threshold 0xFFFF, the pulse zero except p(0) = 1.0) with the
pointer at copy 0 and the bank open.

The valid, tag and epoch bits of the slots in the delay lines are cleared by
reset, so no beat from before a reset and no unknown value reaches
``m_axis_tvalid``. After reset, ``m_axis_tvalid`` stays low until the first
beat accepted after reset reaches the output register.

In the first cycle after ``rst_n`` rises, the APB port accepts a setup phase,
and the transfer completes at the next edge. ENABLE is clear after reset, so
the input port accepts beats only after it has been written. A write that sets
ENABLE and completes at edge e lets a beat be accepted at edge e + 1.
