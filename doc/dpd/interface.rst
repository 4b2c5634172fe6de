================================================
Honeydew-SCS adaptive predistorter
================================================

.. sectnum::

Design
======

The adaptive predistorter (``hds_dpd_top``) sits after the separator and in
front of the RF DACs. The two saturated branch amplifiers of an outphasing
transmitter load each other through the combiner, so the phase and amplitude
that each branch delivers move with the outphasing angle. The predistorter
corrects each branch phase by an amount read from a table indexed by that
angle, and learns the tables from the observation receiver.

The outphasing angle of a sample is Δ = θ1 − θ2 modulo one turn, taken from
the two branch phase words. Two tables, T1 and T2, hold 64 signed entries each
over the whole turn. The top six bits of Δ select entry i, the low ten bits
give the fraction f, and each table is interpolated linearly between entry i
and entry i + 1, with entry 63 followed by entry 0. Branch k leaves with
θk' = θk + Tk(Δ) modulo one turn. In the default build each corrected phase
word also drives the separator's rotator, which gives 14-bit constant-amplitude
I/Q for a Cartesian DAC.

Adaptation works on blocks of pairs. A pair is a presented sample and the
feedback beat that the observation receiver returns for it. For each pair the
estimator forms the reference x, which is the separator's limited input
rebuilt from the uncorrected phase words, the branch amplitudes a1 and a2 and
the separator's offsets o1 and o2, the error e between the gain-corrected
feedback and x, and the sensitivities of the output to a common correction
c = (T1 + T2)/2 and a differential correction d = (T1 − T2)/2. It adds them
into the bin of the entry nearest to Δ. After each block a sequential pass
solves a regularized 2x2 system per bin, steps c and d, clamps them and
writes T1 = c + d and T2 = c − d into the shadow copy of the tables, which
then becomes active.

The block diagram below shows the units and their connections.

::

   in_valid ─► input    ─► hds_dpd_apply ─────────► rotators ──► output    ─► out_valid, out_phase1/2
   in_phase1   register    Δ, entry, fraction,      (default    registers    out_i1/q1/i2/q2
   in_phase2   slot, tag   interpolation, θ + T     build)          │
                               ▲ tables of the slot's copy          │ record of each presented sample
                               │                                    ▼
   APB ───► hds_dpd_regs (two-copy bank,        hds_dpd_capture ◄── fb_axis
            swaps, closure, settings,           alignment line, reference, error,
            status, counters, irq)              products, block sums
                ▲      │                              │ bin contributions
                │      ▼                              ▼
                └─ hds_dpd_update ◄──── bin sums ── hds_dpd_accum
                   tests, gain inverse,             bin RAM, read-modify-write,
                   per-bin solve, shadow writes     forwarding, touched mask

The arithmetic of every step is given bit for bit in *Honeydew-SCS adaptive
predistorter arithmetic*, and the registers and the bank in *Honeydew-SCS
adaptive predistorter registers*.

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
in_valid           in     1      Input sample valid, the separator's ``out_valid``
in_phase1          in     16     Branch 1 phase word, one turn, unsigned
in_phase2          in     16     Branch 2 phase word, one turn, unsigned
out_valid          out    1      Output sample valid
out_phase1         out    16     Corrected branch 1 phase word
out_phase2         out    16     Corrected branch 2 phase word
out_i1, out_q1     out    14     Branch 1 I and Q, signed, zero in the phase build
out_i2, out_q2     out    14     Branch 2 I and Q, signed, zero in the phase build
fb_axis_tdata      in     32     Feedback beat, I in bits 15:0 and Q in bits 31:16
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
irq                out    1      Interrupt, active high level
=================  =====  =====  ===================================================

The input bundle is the separator's output bundle, and the output bundle has
the separator's formats, so the predistorter can be placed between the
separator and the DACs without other changes.

Builds
======

Two parameters of ``hds_dpd_top`` set the build. CARTESIAN keeps the two
rotators, and ADAPT keeps the estimator (hds_dpd_capture, hds_dpd_accum and
hds_dpd_update). The ports are the same in every build. The table below lists
the two shipped builds.

==========  =========  =====  =======  ==========================================
Build       CARTESIAN  ADAPT  Latency  Use
==========  =========  =====  =======  ==========================================
default     1          1      31       Cartesian and phase outputs, adaptation
phase       0          0      12       phase outputs, tables written by software
==========  =========  =====  =======  ==========================================

Without CARTESIAN the I/Q outputs are zero. Without ADAPT ``fb_axis_tready`` is
low, CTRL.ADAPT reads zero and ignores writes, and no adaptation takes place.
The other adaptation registers keep their reset values and can be written.
The BUILD register reports both parameters and the latency.

Timing and edges
================

Edges are counted at the ports. A sample enters at edge k when ``in_valid``
and the phase words are sampled at edge k. It is presented at edge k + N,
when the output registers take its value, and N is the latency of the build
(31 in the default build and 12 in the phase build, reported in BUILD). A
feedback beat is accepted at edge n when ``fb_axis_tvalid`` and
``fb_axis_tready`` are both high at edge n. A register written over APB takes
its new value at the edge that completes the write. A value "at edge n" is
the value held just before edge n.

Correction path
===============

The block takes the phase words at every edge, whether ``in_valid`` is high
or not, and never stalls. Every cycle one slot enters, and it leaves N edges
later with ``out_valid`` equal to the ``in_valid`` with which it entered. A
cycle with ``in_valid`` low is a gap. Its phase words are corrected like any
other, because the separator's idle state (two phase words a half turn apart)
is what the DACs then send, and it leaves with ``out_valid`` low at its own
position. Both branches, their I/Q and ``out_valid`` leave in the same cycle.

Each slot takes, at the edge at which it enters, the CTRL.ENABLE bit and the
bank pointer. With ENABLE clear the slot's corrections are zero, so the phase
words leave unchanged, N edges later, bit for bit. With ENABLE set both
corrections come from the tables of the copy that the slot's pointer names.
Tables that are zero everywhere also pass the phase words bit for bit.

After reset the output registers hold the idle pair until the first slot that
entered after reset is presented, N edges after reset is released:
``out_valid`` low, ``out_phase1`` = 0x4000, ``out_phase2`` = 0xC000, and in
the default build I/Q of (0, 8000) and (0, −8000). From then on every cycle
presents a slot.

Feedback port
=============

``fb_axis_tready`` is low in reset, rises at the first edge after reset and
stays high until the next reset, whether adaptation is enabled or not. Beats
are accepted and discarded while adaptation is off, so enabling it never
changes the delay of the feedback path. I is in bits 15:0 and Q in bits
31:16 of ``fb_axis_tdata``, both signed. In a build without ADAPT
``fb_axis_tready`` is always low.

Pairing
=======

The sample presented at edge m pairs with the feedback beat accepted at edge
m + d, where d is DELAY.D (0 to 255) at edge m + d. Both ends of the range are
exact. A plant that returns the output presented at edge m as a beat accepted
at edge m + 1 therefore needs d = 1.

Each presented sample leaves a record in the alignment line: its ``out_valid``
bit, the pointer of the copy that corrected it, its two phase words as they
entered and its two corrected phase words. A pair formed at edge n counts
toward the block in progress when all of the following hold:

* adaptation is active (CTRL.ENABLE and CTRL.ADAPT both set) and a block is
  collecting pairs at edge n (see Adaptation cycle);
* a beat is accepted at edge n;
* if the block began with a restart at edge r, the record was presented after
  edge r (m > r);
* the record's ``out_valid`` bit is set;
* the record's pointer equals the active pointer at edge n;
* the block has fewer than 2^L counted pairs.

A pair with a gap record or without a beat adds nothing and does not count.
The line holds 256 records in a two-port RAM that reset leaves alone, so a
record is used only when the restart rule above guarantees that it was
written since the last restart. No valid or pointer bit from before a reset
reaches a block.

Adaptation cycle
================

A block holds exactly 2^L counted pairs, where L is BLOCK.L (12 to 16) at the
block's first edge, the first edge at which one of its pairs can be formed. Its last pair is formed at edge n_L. The block is
complete at that edge, and no later pair counts toward it.

Each block is tested at edge n_L + 256, the decision edge. A block is
refused, and changes no table, when its energy or its quality fails (see
*Honeydew-SCS adaptive predistorter arithmetic*, Block tests). A block that
passes the tests is accepted, and its gain inverse h is kept for the errors
of the following blocks.

The cycle runs as follows:

1. After a restart the first block is a measuring block. If it is accepted,
   it sets h and updates nothing. If it is refused, the next block is a
   measuring block again.
2. Every later block uses the h of the last accepted block. If it is refused,
   nothing else happens. If it is accepted, the pass runs over the 64 bins
   and writes every entry of the shadow tables.
3. At the end of the pass, with CTRL.SWAP_MODE clear, the shadow is swapped
   in at once. With SWAP_MODE set the pass arms the swap, which takes place
   at the next frame strobe that finds the shadow open.
4. After a block that ends without a swap (measuring or refused) the next
   block takes the pairs formed after the decision edge. After a swap that
   publishes an update, the next block takes the pairs formed after the edge
   at which the pointer changes, and the pointer rule leaves out every pair
   whose sample the old tables corrected.

While a block is being tested, while the pass runs and while an armed update
waits for its strobe, no pair counts. The bin sums therefore have one reader
and one writer at any time. The pass swaps, or arms, at most 11,776 edges
after n_L, so with continuous traffic, d = 255 and 4,096-pair blocks one swap
follows another within 16,384 cycles.

Restarts
========

A restart discards the block in progress (also a complete one whose decision
edge has not come), the pass in progress and any update that is armed and not
yet swapped, clears h, and starts a measuring block. A swap that software
armed stays armed, even when a pass had also armed its update.
The following events restart adaptation at the edge given:

===================================================  ==========================================
Event                                                Restart edge r
===================================================  ==========================================
CTRL write that sets adaptation active               the edge that completes the write
DELAY write that changes D while active              the edge that completes the write
A swap while active that does not publish a pass     the edge at which the pointer changes
A swap that publishes a pass and changes a1, a2,     the edge at which the pointer changes
o1 or o2
Reset                                                the first edge after reset
===================================================  ==========================================

The new measuring block takes pairs formed after edge r whose records were
presented after edge r. A CTRL write that clears ENABLE or ADAPT stops
adaptation at the edge that completes it, with the same discards, and no
pair counts until adaptation is active again.

Every restart and every stop also closes the shadow and reloads it from the
active copy, as after a swap, so that a pass's partly written tables can
never be swapped in later. Shadow edits by software that were not yet swapped
are lost with them.

Status and errors
=================

The table below lists every status event and its outcome. The flags are
sticky and are cleared by writing one.

=================================  ==================================================
Event                              Outcome
=================================  ==================================================
Block refused for energy           REFUSED set, REFUSE_COUNT + 1, reason ENERGY,
                                   LAST_QUALITY = 0, tables unchanged
Block refused for quality          REFUSED set, REFUSE_COUNT + 1, reason QUALITY,
                                   LAST_QUALITY updated, tables unchanged
Pass clamps one or more bins       LIMITED set, CLAMP_COUNT + 1, LAST_PASS.CLAMPED
                                   = bins clamped
Any swap                           SWAPPED set
Swap that publishes a pass         UPDATE_COUNT + 1
Armed strobe, shadow not open      MISSED set, stays armed, nothing swaps
APB write to a shadow table        PSLVERR, no effect
while adaptation is active
=================================  ==================================================

Counters are 16 bits and wrap. The interrupt ``irq`` is the OR of the sticky
flags whose INT_EN bits are set.

Reset
=====

In reset ``out_valid`` and ``fb_axis_tready`` are low, ``pready`` is low and
no APB transfer completes. Reset clears both copies of the bank to the reset
set (every table entry zero, a1 = a2 = 0.5, o1 = o2 = 0), returns every
setting and flag to its reset value, clears h and the adaptation state, and
drops the slots in flight. The first cycle after reset accepts an APB access
and a sample. ``fb_axis_tready`` rises at the first edge after reset, so the
first beat is accepted at the second edge. The line and the bin RAM are not
reset, and the rules above keep their old contents out of every block.

The slots that entered before reset never reach the outputs, and
``out_valid`` stays low for N edges after reset unless a valid sample entered
in that time.
