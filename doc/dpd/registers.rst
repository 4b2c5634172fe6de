================================================
Honeydew-SCS adaptive predistorter registers
================================================

.. sectnum::

Design
======

The register unit (hds_dpd_regs) is the predistorter's APB4 slave. It holds
the control and status registers, the adaptation settings, the event
counters, the interrupt and the bank. The bank has two copies, each holding
the tables T1 and T2 (64 entries each), the reference amplitudes a1 and a2
and the reference offsets o1 and o2. One copy is active, and the other is the
shadow, which software or the adaptation pass edits. A swap exchanges their
roles.

Register map
============

Registers are 32 bits wide at word-aligned byte addresses. The table below
lists them. Access types are RO (read only), RW (read and write), W1C (write
one to clear) and W1S (write one to set).

==============  ==================  ======  ============  ==========================================
Address         Name                Access  Reset         Content
==============  ==================  ======  ============  ==========================================
0x000           ID                  RO      0x4844_4450   Block identifier, "HDDP" in ASCII
0x004           VERSION             RO      0x0001_0000   Major version in 31:16, minor in 15:0 (1.0)
0x008           BUILD               RO      see below     Build parameters and latency
0x010           CTRL                RW      0x0000_0000   Enables, swap mode, arm, disarm
0x014           STATUS              W1C     0x0000_0000   Sticky status
0x018           INT_EN              RW      0x0000_0000   Interrupt enable, one bit per status bit
0x01C           BANK_STATUS         RO      0x0000_0000   Pointer, closure, armed and adaptation state
0x020           DELAY               RW      0x0000_0000   Feedback delay d
0x024           BLOCK               RW      0x0602_010C   Block length, step and regularization
0x028           LIMIT               RW      0x0000_2000   Clamp limit of c and d
0x02C           QMIN                RW      0x0000_E666   Quality threshold
0x030           REFUSE_COUNT        RO      0x0000_0000   Refused blocks
0x034           UPDATE_COUNT        RO      0x0000_0000   Published updates
0x038           CLAMP_COUNT         RO      0x0000_0000   Passes that clamped a bin
0x03C           LAST_QUALITY        RO      0x0000_0000   Quality of the last tested block
0x040           LAST_PASS           RO      0x0000_0000   Bins clamped, reason of the last refusal
0x080           A1_SHADOW           RW      0x0000_4000   a1, shadow copy
0x084           A2_SHADOW           RW      0x0000_4000   a2, shadow copy
0x088           O1_SHADOW           RW      0x0000_0000   o1, shadow copy
0x08C           O2_SHADOW           RW      0x0000_0000   o2, shadow copy
0x0C0           A1_ACTIVE           RO      0x0000_4000   a1, active copy
0x0C4           A2_ACTIVE           RO      0x0000_4000   a2, active copy
0x0C8           O1_ACTIVE           RO      0x0000_0000   o1, active copy
0x0CC           O2_ACTIVE           RO      0x0000_0000   o2, active copy
0x100 + 4b      T1b_SHADOW          RW      0x0000_0000   T1[b], shadow copy, b = 0 to 63
0x200 + 4b      T2b_SHADOW          RW      0x0000_0000   T2[b], shadow copy
0x300 + 4b      T1b_ACTIVE          RO      0x0000_0000   T1[b], active copy
0x400 + 4b      T2b_ACTIVE          RO      0x0000_0000   T2[b], active copy
==============  ==================  ======  ============  ==========================================

Every other address from 0x000 to 0xFFF is unmapped, and so is every address
whose bits 1:0 are not zero. Bits that the field tables do not list are
reserved. They read as zero and writes to them are ignored.

Identification and build
------------------------

The build register holds the parameters of the build, as the table below
shows. It reads 0x001F_0003 in the default build and 0x000C_0000 in the phase
build.

=====  ============  ======  ====================================================
Bits   Field         Access  Function
=====  ============  ======  ====================================================
0      CARTESIAN     RO      Rotators present
1      ADAPT         RO      Estimator present
31:16  LATENCY       RO      Latency N from input port to output port, cycles
=====  ============  ======  ====================================================

Control
-------

The control register's fields are listed in the table below. ARM and DISARM
are commands and read as zero. A write with both set arms.

=====  =========  ======  ======================================================
Bits   Field      Access  Function
=====  =========  ======  ======================================================
0      ENABLE     RW      Applies the tables to the samples
1      ADAPT      RW      Enables adaptation, which runs while ENABLE is set too;
                          reads zero and ignores writes without the estimator
2      SWAP_MODE  RW      0: a pass swaps at its end, 1: a pass arms the swap
                          for the next frame strobe
4      ARM        W1S     Arms the next frame strobe swap, reads as zero
5      DISARM     W1S     Clears the armed state, reads as zero
=====  =========  ======  ======================================================

Adaptation is active while ENABLE and ADAPT are both set.

Settings
--------

The settings are listed in the table below. Writes outside a field's range
end with ``pslverr`` and change nothing in the register.

==========  ======  ========  =========  ======================================
Register    Bits    Field     Range      Function
==========  ======  ========  =========  ======================================
DELAY       7:0     D         0 to 255   Feedback delay d, in cycles
BLOCK       4:0     L         12 to 16   Block of 2^L pairs
BLOCK       10:8    M         0 to 7     Step μ = 2^−M
BLOCK       18:16   KAPPA     0 to 7     κ = 2^−KAPPA
BLOCK       27:24   ETA       0 to 15    η = 2^−ETA
LIMIT       14:0    LIMIT     any        Clamp limit of c and d, phase LSB
QMIN        15:0    QMIN      any        Quality threshold, UQ0.16
==========  ======  ========  =========  ======================================

Their reset values are d = 0, L = 12, μ = 1/2, κ = 1/4, η = 1/64, a limit of
8,192 LSB (45°) and QMIN = 58,982 (0.90). Their use in time is given in
*Honeydew-SCS adaptive predistorter*, Adaptation cycle, and in the pass
section of *Honeydew-SCS adaptive predistorter arithmetic*: L is read at a
block's first edge, which is edge X + 1 for a block that takes the pairs formed
after edge X, QMIN, M, KAPPA, ETA and LIMIT at the decision edge, and SWAP_MODE
at the end of the pass. A DELAY write that changes D while
adaptation is active is a restart.

Status and interrupt enable
---------------------------

STATUS holds the sticky flags in the table below. A flag is set at the edge
at which its event happens and is cleared by writing one to it. When an event
and a write that clears its flag meet at one edge, the flag stays set. INT_EN
has the same layout, and bit i of INT_EN enables bit i of STATUS onto the
interrupt.

=====  ========  ==================================================================
Bits   Field     Set by
=====  ========  ==================================================================
0      REFUSED   a refused block, at its decision edge
1      LIMITED   a pass that clamped a bin, at the edge of its last shadow write
2      SWAPPED   any swap, at the edge at which the pointer changes
3      MISSED    an armed frame strobe that found the shadow not open
=====  ========  ==================================================================

Bank status
-----------

BANK_STATUS shows the state of the bank and of the adaptation, as the table
below gives.

=====  ========  ================================================================
Bits   Field     Meaning
=====  ========  ================================================================
0      PTR       Index of the active copy
1      CLOSED    The shadow is closed after a swap, a restart or a stop
2      ARMED     Software or a pass in strobe mode has armed a frame strobe swap
3      BUSY      The pass owns the shadow tables and is writing them. It is set
                 at the decision edge of a block whose pass runs and cleared at
                 the edge at which the pass swaps or arms, or at edge r + 1 when
                 a restart or a stop at edge r drops the pass
6:4    STATE     0 off, 1 measuring block, 2 block for an update, 3 tests
                 pending, 4 pass, 5 update armed and waiting for the strobe
=====  ========  ================================================================

STATE is given for information. It follows the adaptation cycle within 8
edges of each event and can show any code in those 8 edges. Software must not
time anything by it.

Counters and results
--------------------

The counters in the table below are 16 bits wide, reset to zero and wrap
modulo 2^16. Each moves by exactly one for each event, at the event's edge.

================  ======  ======  ===============================================
Register          Bits    Field   Counts
================  ======  ======  ===============================================
REFUSE_COUNT      15:0    COUNT   refused blocks, at their decision edges
UPDATE_COUNT      15:0    COUNT   swaps that publish a pass, at the pointer edge
CLAMP_COUNT       15:0    COUNT   passes that clamped at least one bin
================  ======  ======  ===============================================

The results in the table below change at the decision edge of each tested
block and at the end of each pass.

================  ======  =========  ===========================================
Register          Bits    Field      Content
================  ======  =========  ===========================================
LAST_QUALITY      15:0    QUALITY    ρ² of the last tested block, UQ0.16
LAST_PASS         6:0     CLAMPED    bins clamped by the last pass, 0 to 64
LAST_PASS         9:8     REASON     last tested block: 0 accepted, 1 energy,
                                     2 quality
================  ======  =========  ===========================================

Bank registers
--------------

A shadow register reads the copy that is not active, and an active register
reads the copy that is. The fields are listed in the table below.

===============  ======  =======  ===============================================
Registers        Bits    Field    Format
===============  ======  =======  ===============================================
A1_*, A2_*       15:0    AMP      UQ1.15, the separator's branch amplitude
O1_*, O2_*       15:0    OFFSET   phase LSB, the separator's offset
T1b_*, T2b_*     23:0    ENTRY    signed, 8 fraction bits in phase LSB; bits
                                  31:24 read as the sign of bit 23
===============  ======  =======  ===============================================

APB transfers
=============

The slave completes every read and every write without a wait state, except a
write to a shadow register while the shadow is closed, which is held with
``pready`` low. While ``rst_n`` is low ``pready`` is low and no transfer
completes. The setup phase may fall in the first cycle after reset, and the
transfer then completes at the next edge. ``pprot`` is ignored.

A read returns the register contents as they were in the setup phase, that
is, after the edge that precedes the setup cycle.

Writes honour ``pstrb``, and a byte lane whose strobe is low writes nothing.
Its bits keep their old values, and a W1C or W1S bit in it is not written. A
write that strobes no lane is held like any other while the shadow is closed.
The range check of a setting applies to the field as it would be after the
write.

The transfers in the table below end with ``pslverr`` high and change nothing.
``pslverr`` is low in every other cycle.

=======================================================  ==========================
Transfer                                                 Note
=======================================================  ==========================
Read or write of an unmapped address                     any ``pstrb``
Write to a read-only register                            any ``pstrb``, any data
Write of a setting outside its range                     DELAY needs no check
Write to T1b_SHADOW or T2b_SHADOW while adaptation is    the pass owns the tables
active
=======================================================  ==========================

Bank
====

The two copies are numbered 0 and 1, and copy[PTR] is active. Both copies reset
to the reset set (tables zero, a1 = a2 = 0x4000, o1 = o2 = 0), and PTR resets
to 0. Software writes only the shadow, and the pass writes only the shadow
tables.

Every slot carries PTR as sampled at the edge at which it enters. A pointer
that changes at edge n therefore applies to the sample entering at edge n + 1
and to every later slot, and the sample entering at edge n still uses the old
copy. The adaptation reads a1, a2, o1 and o2, and the pass reads T1 and T2,
from the active copy.

Swaps
-----

A swap is decided at an edge s, the pointer changes at edge s + 1, and
SWAPPED is set at edge s + 1. There are two ways to decide a swap.

**Frame strobe.** Software arms a swap by writing CTRL.ARM, and a pass in
strobe mode arms it at its end. A frame strobe sampled at edge s decides as
the table below gives. The armed state and MISSED change at edge s.

==============================  ===========================================
Condition at edge s             Outcome
==============================  ===========================================
armed, shadow open              the bank swaps, armed cleared
armed, shadow not open          nothing swaps, stays armed, MISSED set
not armed                       nothing
==============================  ===========================================

The shadow is open when it is not closed and no pass is writing it (BUSY
low), both in the cycle that ends at edge s. The strobe sees an APB write that
completes at edge s as if the write came first. An ARM written at edge s arms
that strobe, a DISARM written at edge s disarms it, and a shadow write that
lands at edge s is published by the swap.

**End of pass.** With SWAP_MODE clear, a pass decides its own swap at the
edge at which its last entry is written into the shadow, or later. The
armed state is cleared by that swap as well.

A swap that publishes a pass's update counts in UPDATE_COUNT. A swap while
adaptation is active that does not publish a pass restarts adaptation, and so
does a swap that publishes a pass and changes a1, a2, o1 or o2 (each compared
between the old and the new active copy). A DISARM while a pass's update waits
for its strobe drops that update: the shadow is closed and reloaded as after
a restart, and the next block starts after that edge without a restart.

Closure and reload
------------------

After a swap decided at edge s, the old active copy is still read by the
samples that entered up to edge s + 1, which read their table entries before
edge s + 4. The shadow is therefore closed from edge s to edge s + 4. At edge
s + 4 the shadow is reloaded with a copy of the new active set, every field
included, and it opens. A restart or a stop at edge r closes the shadow in the
same way, with r in place of s, and reloads it at r + 4 without a swap. The
reload follows the last event that closed the shadow, so a swap that restarts
adaptation, whose restart edge is s + 1, reloads at s + 5.

While the shadow is closed:

* CLOSED is high.
* No further swap takes place. An armed strobe sets MISSED and stays armed,
  including a strobe sampled at edge s + 4.
* An APB write to a shadow register is held with ``pready`` low.

A write whose access phase falls in the cycle that ends at edge s + 1 or later
is held, and a held write completes and lands at edge s + 5 at the earliest,
on top of the reloaded copy. A write that completes at edge s lands before the
swap and is published by it. Reads never wait, and a shadow register read
while the shadow is closed returns the copy that is not active, which is the
old active set until the reload.

Requests that meet
==================

The table below gives the outcome where requests meet at one edge, or where a
request arrives while another is in progress.

==================================================  ==================================================
Requests                                            Outcome
==================================================  ==================================================
Strobe and ARM write at edge s                      the strobe is armed and swaps if the shadow is open
Strobe and DISARM write at edge s                   the strobe is not armed, nothing swaps, no MISSED
Strobe and shadow write at edge s                   the write lands and the swap publishes it
Strobe while the shadow is closed                   MISSED, stays armed
Strobe while the pass writes the shadow             MISSED, stays armed
Strobe in strobe mode while no update waits         the swap publishes the shadow and, if adaptation
                                                    is active, restarts it
End-of-pass swap and a strobe at one edge           one swap, the pass's, armed cleared
Strobe at the edge at which a pass arms             the strobe does not see that arm
Shadow table write while adaptation is active       ``pslverr``, no effect; held first while the
                                                    shadow is closed
Pass's swap or arm at the edge of a restart, a      dropped with the pass
stop or a discard
Shadow write of a1, a2, o1 or o2 while the pass     the write lands; the pass's swap publishes it and
runs                                                then restarts adaptation
Shadow write whose access phase ends after edge s   held, lands on the reloaded copy
APB write held until the reload                     lands at edge s + 5, or s + 6 after a swap that
                                                    restarts adaptation
DISARM while the pass's update waits                the update is dropped, the shadow reloads, the
                                                    next block starts after that edge
DISARM at the edge at which a pass arms             clears only an earlier arm, the pass's arm stands
DELAY write that changes D in mid-block             restart at that edge
DELAY write of the same D                           nothing
CTRL write that stops adaptation in mid-pass        the pass is dropped, the shadow reloads
Reset in mid-block or in mid-pass                   both dropped, both copies return to the reset set
Swap at the edge of an input gap                    both happen, the gap's pointer is not used
Status event and W1C of its flag at one edge        flag stays set
==================================================  ==================================================

Interrupt
=========

``irq`` is high exactly when some STATUS bit and the matching INT_EN bit are
both set. It changes at the same edge as the STATUS or INT_EN bit that causes
the change.

Reset
=====

Reset returns every register to its reset value, both copies to the reset
set, the pointer to 0, the shadow to open, and the armed state to clear. A
held write is abandoned, and ``irq`` is low during reset and after it.
