The register unit (hds_regs) is the block's APB4 slave. It holds the control
and status registers, the interrupt, the calibration settings, and the two
coefficient banks that the sample path reads. The gain bank holds the input
gain and the branch bank holds a1, a2, offset1 and offset2 with the constants
derived from a1 and a2. Each bank has two copies. One copy is active and is
read by the sample path, and the other is the shadow, which software or the
calibration unit edits. A swap exchanges the roles of the two copies.

Timing terms
------------

Every rule below is stated at rising edges of ``clk``. An input is sampled at
edge n when it is high in the clock cycle that ends at edge n. A register
written at edge n shows its new value in the cycle after edge n. An APB
transfer completes at edge n when ``psel``, ``penable`` and ``pready`` are all
high in the cycle that ends at edge n. A write lands, and a read returns its
data, at the edge at which the transfer completes.

Register map
------------

Registers are 32 bits wide at word-aligned byte addresses. The table below
lists them. Access types are RO (read only), RW (read and write), W1C (write
one to clear) and W1S (write one to set). Reset values are given for the
default build, and the build register's value for the phase-only build is
given with its fields.

=======  ===============  ======  ============  ===============================================
Address  Name             Access  Reset         Content
=======  ===============  ======  ============  ===============================================
0x000    ID               RO      0x4844_5343   Block identifier, "HDSC" in ASCII
0x004    VERSION          RO      0x0001_0000   Major version in 31:16, minor in 15:0 (1.0)
0x008    BUILD            RO      0x0000_7703   Build parameters and latency
0x010    CTRL             RW      0x0000_0000   Enable, calibration enable, arm, disarm
0x014    STATUS           W1C     0x0000_0000   Sticky status
0x018    INT_EN           RW      0x0000_0000   Interrupt enable, one bit per status bit
0x01C    BANK_STATUS      RO      0x0000_0020   Pointers and state of both banks
0x020    GAIN_SHADOW      RW      0x0000_4000   Input gain, shadow copy
0x024    GAIN_ACTIVE      RO      0x0000_4000   Input gain, active copy
0x030    A1_SHADOW        RW      0x0000_4000   Branch amplitude a1, shadow copy
0x034    A2_SHADOW        RW      0x0000_4000   Branch amplitude a2, shadow copy
0x038    OFFSET1_SHADOW   RW      0x0000_0000   Phase offset of branch 1, shadow copy
0x03C    OFFSET2_SHADOW   RW      0x0000_0000   Phase offset of branch 2, shadow copy
0x040    A1_ACTIVE        RO      0x0000_4000   Branch amplitude a1, active copy
0x044    A2_ACTIVE        RO      0x0000_4000   Branch amplitude a2, active copy
0x048    OFFSET1_ACTIVE   RO      0x0000_0000   Phase offset of branch 1, active copy
0x04C    OFFSET2_ACTIVE   RO      0x0000_0000   Phase offset of branch 2, active copy
0x060    CAL_CFG          RW      0x0000_0100   Calibration delay d and step k
0x064    CAL_QMIN         RW      0x0000_FD71   Minimum fit quality Qmin
0x068    CAL_NOM          RW      0x0000_4000   Nominal mean branch amplitude NOM
0x070    CAL_QUALITY      RO      0x0000_0000   Fit quality and last refusal reason
0x074    CAL_GAIN1        RO      0x0000_0000   Magnitude and angle of G1
0x078    CAL_GAIN2        RO      0x0000_0000   Magnitude and angle of G2
0x07C    CAL_COUNT        RO      0x0000_0000   Accepted and refused block counters
0x080    SUM_R11_LO       RO      0x0000_0000   Block sum R11, bits 31:0
0x084    SUM_R11_HI       RO      0x0000_0000   Block sum R11, bits 47:32
0x088    SUM_R22_LO       RO      0x0000_0000   Block sum R22, bits 31:0
0x08C    SUM_R22_HI       RO      0x0000_0000   Block sum R22, bits 47:32
0x090    SUM_R12_RE_LO    RO      0x0000_0000   Block sum Re R12, bits 31:0
0x094    SUM_R12_RE_HI    RO      0x0000_0000   Block sum Re R12, bits 47:32
0x098    SUM_R12_IM_LO    RO      0x0000_0000   Block sum Im R12, bits 31:0
0x09C    SUM_R12_IM_HI    RO      0x0000_0000   Block sum Im R12, bits 47:32
0x0A0    SUM_P1_RE_LO     RO      0x0000_0000   Block sum Re P1, bits 31:0
0x0A4    SUM_P1_RE_HI     RO      0x0000_0000   Block sum Re P1, bits 47:32
0x0A8    SUM_P1_IM_LO     RO      0x0000_0000   Block sum Im P1, bits 31:0
0x0AC    SUM_P1_IM_HI     RO      0x0000_0000   Block sum Im P1, bits 47:32
0x0B0    SUM_P2_RE_LO     RO      0x0000_0000   Block sum Re P2, bits 31:0
0x0B4    SUM_P2_RE_HI     RO      0x0000_0000   Block sum Re P2, bits 47:32
0x0B8    SUM_P2_IM_LO     RO      0x0000_0000   Block sum Im P2, bits 31:0
0x0BC    SUM_P2_IM_HI     RO      0x0000_0000   Block sum Im P2, bits 47:32
0x0C0    SUM_EYY_LO       RO      0x0000_0000   Block sum Eyy, bits 31:0
0x0C4    SUM_EYY_HI       RO      0x0000_0000   Block sum Eyy, bits 47:32
=======  ===============  ======  ============  ===============================================

Every other address from 0x000 to 0xFFF is unmapped, and so is every address
whose bits 1:0 are not zero. Bits that the field tables below do not list are
reserved. They read as zero and writes to them are ignored.

Identification and build
~~~~~~~~~~~~~~~~~~~~~~~~

The build register holds the parameters of the build, as the table below
shows. It reads 0x0000_7703 in the default build and 0x0000_6400 in the
phase-only build.

=====  ==========  ======  ====================================================
Bits   Field       Access  Function
=====  ==========  ======  ====================================================
0      CARTESIAN   RO      1 when the Cartesian rotators are present
1      CAL         RO      1 when the calibration unit is present
15:8   LATENCY     RO      Latency L from input port to branch outputs, cycles
=====  ==========  ======  ====================================================

Control
~~~~~~~

The control register's fields are listed in the table below. ARM and DISARM
are commands and read as zero, so that a read-modify-write of CTRL never arms
by accident. The armed state is read in BANK_STATUS.

=====  ========  ======  ======================================================
Bits   Field     Access  Function
=====  ========  ======  ======================================================
0      ENABLE    RW      Enables the sample input port
1      CAL_EN    RW      Enables calibration (read only and zero without it)
2      ARM       W1S     Arms the next frame strobe swap, reads as zero
3      DISARM    W1S     Clears the armed state, reads as zero
=====  ========  ======  ======================================================

A write with both ARM and DISARM set arms.

Status and interrupt enable
~~~~~~~~~~~~~~~~~~~~~~~~~~~

STATUS holds the sticky flags in the table below. A flag is set at the edge
at which its event is sampled and is cleared by writing one to it. When an
event and a write that clears its flag meet at one edge, the flag stays set.
INT_EN has the same layout, and bit i of INT_EN enables bit i of STATUS onto
the interrupt.

=====  ============  ============================================================
Bits   Field         Set by
=====  ============  ============================================================
0      UNDERFLOW     an input underflow cycle, one edge after the edge that ends
                     the cycle
1      SATURATED     a valid slot whose gain stage saturated
2      UPPER         a valid slot clamped at the upper envelope limit
3      LOWER         a valid slot clamped at the lower envelope limit
4      SWAP_DONE     a frame strobe swap, at the edge at which the pointers change
5      MISSED        an armed frame strobe that could not swap
6      CAL_ACCEPT    a calibration block accepted by the solver
7      CAL_REFUSE    a calibration block refused by the solver
8      CAL_OVERRUN   a calibration block dropped because the solver was busy
=====  ============  ============================================================

A calibration commit does not set SWAP_DONE.

Bank status
~~~~~~~~~~~

BANK_STATUS shows the state of both banks, as the table below gives. Its
reset value is 0x0000_0020.

=====  ==============  =============================================================
Bits   Field           Meaning
=====  ==============  =============================================================
0      GAIN_PTR        Index of the active gain copy
1      BRANCH_PTR      Index of the active branch copy
2      GAIN_CLOSED     The gain bank is closed after a swap
3      BRANCH_CLOSED   The branch bank is closed after a swap
4      PREPARING       The preparation sequencer is running on the branch shadow
5      BRANCH_READY    The branch shadow is ready (not closed and not preparing)
6      ARMED           A frame strobe swap is armed
7      CAL_PENDING     A calibration update is accepted and not yet swapped
=====  ==============  =============================================================

The gain shadow is ready whenever GAIN_CLOSED is zero.

Coefficient registers
~~~~~~~~~~~~~~~~~~~~~

Each coefficient register holds one 16-bit field in bits 15:0, in the formats
of the table below. A shadow register reads the copy that is not active, and
an active register reads the copy that is.

==============================  ============  ======================================
Registers                       Format        Note
==============================  ============  ======================================
GAIN_SHADOW, GAIN_ACTIVE        UQ2.14        0x4000 is unity
A1_*, A2_*                      UQ1.15        zero is refused
OFFSET1_*, OFFSET2_*            16-bit turns  two's complement wrap
==============================  ============  ======================================

The derived constants of the branch bank (S, T, D, n1, m1, n2, m2) are not
visible through APB.

Calibration settings
~~~~~~~~~~~~~~~~~~~~

The calibration settings go to the calibration unit unchanged. Their fields
are listed in the table below. DELAY can be written at any time, and the
calibration section gives what a change does to a block in progress. STEP,
QMIN and NOM are written only while calibration is disabled or between
solves.

==========  =====  ======  =========  ======================================
Register    Bits   Field   Reset      Format
==========  =====  ======  =========  ======================================
CAL_CFG     7:0    DELAY   0          feedback delay d, cycles
CAL_CFG     10:8   STEP    1          step exponent k, step 2^-k
CAL_QMIN    15:0   QMIN    0xFD71     UQ0.16, 0.99 at reset
CAL_NOM     15:0   NOM     0x4000     UQ1.15, 0.5 at reset
==========  =====  ======  =========  ======================================

Calibration results
~~~~~~~~~~~~~~~~~~~

The results of the last solved block are read from the registers in the table
below. The calibration unit defines the values.

============  =====  ===========  ==============================================
Register      Bits   Field        Content
============  =====  ===========  ==============================================
CAL_QUALITY   15:0   QUALITY      fit quality of the last solved block, UQ0.16
CAL_QUALITY   17:16  REASON       reason of the last refusal (0 none, 1 quality,
                                  2 singular, 3 energy)
CAL_GAIN1     15:0   MAG          magnitude of G1
CAL_GAIN1     31:16  ANGLE        angle of G1, turns
CAL_GAIN2     15:0   MAG          magnitude of G2
CAL_GAIN2     31:16  ANGLE        angle of G2, turns
CAL_COUNT     15:0   ACCEPTED     accepted blocks
CAL_COUNT     31:16  REFUSED      refused blocks
============  =====  ===========  ==============================================

ACCEPTED counts the blocks that the solver accepts, and REFUSED the blocks that
it refuses. Each counter moves by exactly one for each such block, at the
block's outcome edge, and both are zero after reset. They count modulo 2^16,
so a counter that reads 65,535 (0xFFFF) reads 0 after its next block and
counts on from there. The two counters are independent, and neither loses a
count when an accepted and a refused block end at the same edge.

The nine 48-bit block sums of the last completed block are read as two words
each. The LO word holds bits 31:0 and bits 15:0 of the HI word hold bits
47:32. Bits 31:16 of the HI word read as zero, and software sign-extends from
bit 47 for the signed sums.

Reading the LO word first latches the two words of a sum together. A read of
a LO word also copies bits 47:32 of the same sum, as they were in that read's
setup phase, into a holding register, and records which sum they belong to.
A read of a HI word returns the holding register when the most recent LO read
since reset was of the same sum. Otherwise it returns bits 47:32 of the sum as
they are in its own setup phase. Reads of other registers, reads of HI words
and writes leave the holding register unchanged, and reset empties it. A LO
read followed by a HI read of the same sum therefore returns the 48 bits of
one block, even if a block ends or other registers are read between the two
reads, as long as no LO word of another sum is read between them. The one
exception is a LO read whose setup phase follows edge f + 6 or f + 7 of a
block end, while the calibration unit is still copying the block's segments
(calibration section, copy timing). Such a read can return bits of two
blocks, so software reads the sums after CAL_ACCEPT or CAL_REFUSE is set.

APB transfers
-------------

The slave completes every read and every write without a wait state, except a
write to a closed bank, which is held with ``pready`` low. The setup phase
may fall in the first cycle after reset, and the transfer then completes in
the next cycle. While ``rst_n`` is low ``pready`` is low and no transfer
completes. ``pprot`` is ignored.

A read returns the register contents as they were in the setup phase, that is,
after the edge that precedes the setup cycle.

Writes honour ``pstrb``, and a byte lane whose strobe is low writes nothing.
Its bits keep their old values, a W1C or W1S bit in it is not written, and its
data takes no part in the error checks below. A write that strobes no lane
holding a writable bit therefore changes nothing, and it ends without error
unless it meets an error that the table below gives for any ``pstrb``. Three
cases follow from this rule.

* In a build without calibration, a write to CTRL whose lane 0 is not strobed
  does not write a one to CAL_EN, so it ends without error and changes
  nothing.
* With CAL_EN clear, a write to A1_SHADOW or A2_SHADOW that strobes only lanes
  2 and 3 ends without error, changes nothing and starts no preparation.
* With CAL_EN clear, a write to A1_SHADOW or A2_SHADOW with ``pstrb`` zero
  ends without error, changes nothing and starts no preparation.

In the last two cases the write leaves PREPARING and BRANCH_READY as they
were, so it cannot cause a frame strobe to be missed. A shadow write that
strobes neither lane 0 nor lane 1 is still held like any other write while its
bank is closed. While CAL_EN is set, such a write to a branch shadow register
still ends in error, as the table below gives.

Errors
~~~~~~

The transfers in the table below end with ``pslverr`` high and change nothing
(no field, no status bit, no preparation, no arming).

=======================================================  ==========================
Transfer                                                 Note
=======================================================  ==========================
Read or write of an unmapped address                     any ``pstrb``
Write to a read-only register                            any ``pstrb``, any data
Write to A1_SHADOW or A2_SHADOW that would leave zero    value after merging lanes
Write to A1, A2, OFFSET1 or OFFSET2 shadow with CAL_EN   any ``pstrb``, any data
Write of one to CTRL.CAL_EN in a build without it        only with lane 0 strobed
Write to CAL_CFG, CAL_QMIN, CAL_NOM without calibration  any ``pstrb``, any data
=======================================================  ==========================

A write that ends in error is never held. The zero check is the one exception
to this order. A write to A1_SHADOW or A2_SHADOW that targets a closed bank is
held first, and the zero check is made on the reloaded contents when it is
released.

Coefficient banks
-----------------

Each bank has two copies, 0 and 1, and an active pointer. Copy[pointer] is
active and the other copy is the shadow. Both copies of both banks reset to
the reset set (gain 0x4000, a1 = a2 = 0x4000, zero offsets and the matching
derived constants), and both pointers reset to 0. Software writes only the
shadows.

Every slot that enters the sample path carries the pointers sampled at the
edge at which it enters, and every unit reads the copy that its slot names.
A pointer that changes at edge n therefore applies to the beat accepted at
edge n + 1 and to every later slot, and the beat accepted at edge n still uses
the old copy.

Preparation
~~~~~~~~~~~

A write that lands in a1 or a2 of the branch shadow, from APB or from a
calibration update, starts the preparation sequencer at the edge at which it
lands (edge w). The sequencer computes the derived constants exactly as the
section on derived bank constants defines them, and stores all of them in the
shadow together at edge w + 50. PREPARING is high from edge w to edge w + 50,
and the branch shadow is not ready in that time. A write to a1 or a2 at edge
w' during preparation restarts the sequencer, which then stores at edge
w' + 50. A write to offset1 or offset2 does not start preparation. The gain
shadow needs no preparation.

A calibration update always writes a1 and a2, so it always starts
preparation.

Frame strobe swaps
~~~~~~~~~~~~~~~~~~

Software arms a swap by writing CTRL.ARM. A frame strobe sampled at edge s
decides the swap as the table below gives. The pointers of the banks that swap
change at edge s + 1, and the armed state and MISSED change at edge s.

==================  ===============================  ===========================
CAL_EN              Condition at edge s              Outcome
==================  ===============================  ===========================
0                   armed, gain and branch shadows   both banks swap, armed
                    ready                            cleared, SWAP_DONE set
0                   armed, either shadow not ready   nothing swaps, stays armed,
                                                     MISSED set
1                   armed, gain shadow ready         gain bank swaps, armed
                                                     cleared, SWAP_DONE set
1                   armed, gain shadow not ready     nothing swaps, stays armed,
                                                     MISSED set
any                 not armed                        nothing
==================  ===============================  ===========================

With calibration enabled the branch shadow's state does not matter to a frame
strobe, and only a frame strobe clears the armed state. A calibration commit
leaves it set, so a gain edit armed while calibration runs takes effect at the
next frame strobe.

The strobe sees every APB write that completes at edge s, as if the write came
first:

* The armed state, CAL_EN and the shadows are taken after that write.
* A write that lands in the gain shadow, offset1 or offset2 at edge s is
  published by the swap.
* A write that lands in a1 or a2 at edge s starts preparation, and the branch
  shadow is not ready for that strobe.
* A write that changes CAL_EN at edge s reloads the branch shadow, which is
  then not ready for that strobe either.

The branch shadow is otherwise ready for the strobe when BRANCH_READY was
high in the cycle that ends at edge s. After an APB write to a1 or a2 at edge
w, the first strobe that finds the branch shadow ready is sampled at edge
w + 51.

Calibration updates
~~~~~~~~~~~~~~~~~~~

The calibration unit hands an update (``cal_regs_update``, an
``hds_cal_update_t`` holding a1, a2, offset1 and offset2) to the register unit
with a valid and ready handshake. ``regs_cal_update_ready`` is high in a cycle
exactly when CAL_EN is set, the branch bank is not closed and no update is
pending. An update is accepted at an edge at which valid and ready are both
high (edge h). At edge h all four fields land in the branch shadow,
preparation starts and CAL_PENDING is set.

When the preparation stores its results at edge h + 50, the update is
committed. The branch bank closes at edge h + 50, CAL_PENDING clears, and the
branch pointer changes at edge h + 51. The commit does not depend on the armed
state and does not change it.

Closure and reload
~~~~~~~~~~~~~~~~~~

A swap decided at edge s (by a frame strobe or a commit) changes the pointer
at edge s + 1. The old active copy, now the shadow, is still read by the slots
that entered up to edge s + 1, and the last of them reaches the outputs no
later than edge s + 1 + L. The bank is therefore closed from edge s to edge
s + L + 2. At edge s + L + 2 the shadow is reloaded with a copy of the new
active set (every field, derived constants included) and the bank opens. For
the default build (L = 119) the reload is at edge s + 121, and for the
phase-only build (L = 100) at edge s + 102.

While a bank is closed:

* Its shadow is not ready, and GAIN_CLOSED or BRANCH_CLOSED is high.
* No further swap of it takes place. An armed strobe that needs it sets MISSED.
* An APB write to its shadow registers is held with ``pready`` low.
* For the branch bank, ``regs_cal_update_ready`` is low.

A held write completes and lands at edge s + L + 3 at the earliest, on top of
the reloaded copy. A write whose access phase falls in the cycle that ends at
edge s + 1 (the swap cycle) or later is held. A write that completes at edge
s lands before the swap and is published by it. Reads never wait, and a shadow
register read while the bank is closed returns the copy that is not active,
which is the old active set until the reload.

Timing summary
~~~~~~~~~~~~~~

The table below collects the edges of one swap, counted from the edge s at
which it is decided (a frame strobe sampled at s, or the commit of an update
accepted at h, with s = h + 50).

=============================================  ======================
Event                                          Edge
=============================================  ======================
Pointer changes, SWAP_DONE set (strobe only)   s + 1
First beat that uses the new copy              s + 2
Shadow reloaded, bank opens                    s + L + 2
Earliest completion of a held write            s + L + 3
``regs_cal_update_ready`` high again           from the cycle after
                                               s + L + 2
Earliest next update accepted                  s + L + 3
=============================================  ======================

Changing the calibration enable
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A write that changes CAL_EN (either way) at edge e does the following at
edge e:

* The branch shadow is reloaded from the active copy. If the branch bank is
  closed, the closure's own reload does this instead.
* A preparation in progress is abandoned and PREPARING clears.
* A pending update is discarded, CAL_PENDING clears and no branch swap
  follows.
* An update accepted at edge e is discarded.

An update whose commit was decided at edge e - 1 or earlier still swaps. After
CAL_EN is cleared, APB owns the four fields again, and its first write to them
can complete at edge e + 2, after the reload. The calibration unit discards
its own solve, as its section describes.

Requests that meet
~~~~~~~~~~~~~~~~~~

The table below gives the outcome where requests meet at one edge, or where
a request arrives while another is in progress.

==================================================  ==================================================
Requests                                            Outcome
==================================================  ==================================================
Strobe and commit at edge s                         gain bank swaps if armed and ready, branch bank
                                                    swaps for the commit, both pointers change at
                                                    edge s + 1, one swap each
Strobe and ARM write at edge s                      the strobe is armed
Strobe and DISARM write at edge s                   the strobe is not armed, nothing swaps, no MISSED
Strobe and gain or offset write at edge s           the write lands and the swap publishes it
Strobe and a1 or a2 write at edge s                 with CAL_EN clear the strobe sets MISSED and
                                                    stays armed, and with CAL_EN set the write ends
                                                    in error and the gain bank swaps
Strobe and CAL_EN set at edge s                     the calibration-enabled rule applies, and only
                                                    the gain bank swaps
Strobe and CAL_EN cleared at edge s                 the calibration-disabled rule applies with the
                                                    branch shadow not ready, so the strobe sets
                                                    MISSED and stays armed
Strobe while the shadow prepares                    with CAL_EN clear the strobe sets MISSED and
                                                    stays armed, and the first strobe after
                                                    preparation swaps
Strobe while a bank that it needs is closed         MISSED, stays armed
APB write to a shadow in the swap cycle             held, lands on the reloaded copy
APB write held until the reload cycle               lands one edge after the reload
APB write to a1 or a2 during preparation            restarts preparation from that edge
Update offered while the branch bank is closed      waits (ready low), accepted after the reload
CAL_EN cleared with an update pending               update discarded, shadow reloaded, no swap
CAL_EN cleared at the edge of an update handshake   update discarded
Status event and W1C of its flag at one edge        flag stays set
==================================================  ==================================================

Interrupt
---------

``irq`` is high exactly when some STATUS bit and the matching INT_EN bit are
both set. It changes at the same edge as the STATUS or INT_EN bit that
causes the change.

Builds without calibration
--------------------------

In a build with CAL = 0 the calibration registers CAL_CFG, CAL_QMIN, CAL_NOM,
the results and the block sums read as zero. Writes to CAL_CFG, CAL_QMIN and
CAL_NOM end with ``pslverr``, as do writes of one to CTRL.CAL_EN. CAL_EN reads
as zero, and a write of zero to it is accepted. CAL_ACCEPT, CAL_REFUSE and
CAL_OVERRUN are never set but can be written like the other status bits.
``regs_cal_update_ready`` is low and the calibration settings output is zero.

Reset
-----

Reset returns every register to its reset value, both copies of both banks to
the reset set, both pointers to zero, the banks to open, the preparation
sequencer to idle, and the armed and pending states to clear. A held write is
abandoned. ``irq`` is low during reset and after it.
