The register unit (hds_cfr_regs) is the engine's APB4 slave. It holds the
control and status registers, the event counters, the interrupt and the
coefficient bank. The bank has two copies, each holding the threshold and
enable of every stage and the pulse p(0) to p(M). One copy is active, and the
other is the shadow, which software edits. A swap on a frame strobe exchanges
their roles.

Register map
------------

Registers are 32 bits wide at word-aligned byte addresses. The table below
lists them. Access types are RO (read only), RW (read and write), W1C (write
one to clear) and W1S (write one to set). Stages are numbered 1 to S, and
pulse taps k = 0 to M.

==============  ==================  ======  ============  ==========================================
Address         Name                Access  Reset         Content
==============  ==================  ======  ============  ==========================================
0x000           ID                  RO      0x4844_4346   Block identifier, "HDCF" in ASCII
0x004           VERSION             RO      0x0001_0000   Major version in 31:16, minor in 15:0 (1.0)
0x008           BUILD               RO      see below     Build parameters and latency
0x010           CTRL                RW      0x0000_0000   Enable, arm, disarm
0x014           STATUS              W1C     0x0000_0000   Sticky status
0x018           INT_EN              RW      0x0000_0000   Interrupt enable, one bit per status bit
0x01C           BANK_STATUS         RO      0x0000_0000   Pointer, closure and armed state
0x020           OVERFLOW_COUNT      RO      0x0000_0000   Slots dropped at the output
0x030 + 4(s-1)  STAGEs_COUNT        RO      0x0000_0000   Peaks and skipped peaks of stage s
0x040 + 4(s-1)  STAGEs_SHADOW       RW      0x0000_FFFF   Threshold and enable of stage s, shadow
0x050 + 4(s-1)  STAGEs_ACTIVE       RO      0x0000_FFFF   Threshold and enable of stage s, active
0x100 + 4k      PULSEk_SHADOW       RW      see below     Pulse tap p(k), shadow copy
0x200 + 4k      PULSEk_ACTIVE       RO      see below     Pulse tap p(k), active copy
==============  ==================  ======  ============  ==========================================

The stage registers exist for s = 1 to S and the pulse registers for k = 0 to
M. PULSE0 resets to 0x0000_4000 (1.0) and every other pulse register to zero.
Every other address from 0x000 to 0xFFF is unmapped, and so is every address
whose bits 1:0 are not zero. Bits that the field tables do not list are
reserved. They read as zero and writes to them are ignored.

Identification and build
~~~~~~~~~~~~~~~~~~~~~~~~

The build register holds the parameters of the build, as the table below
shows. It reads 0x00B4_2082 in the default build and 0x005B_2041 in the
single-stage build.

=====  ============  ======  ====================================================
Bits   Field         Access  Function
=====  ============  ======  ====================================================
1:0    STAGES        RO      Number of stages S
7:4    CPGS          RO      CPGs per stage
13:8   HALF_LENGTH   RO      Pulse half-length M
31:16  LATENCY       RO      Latency L from input port to output port, cycles
=====  ============  ======  ====================================================

Control
~~~~~~~

The control register's fields are listed in the table below. ARM and DISARM
are commands and read as zero, so a read-modify-write of CTRL that sets ARM
keeps ENABLE as it is. A write of ARM alone clears ENABLE. A write with both
ARM and DISARM set arms.

=====  ========  ======  ======================================================
Bits   Field     Access  Function
=====  ========  ======  ======================================================
0      ENABLE    RW      Enables the input port (``s_axis_tready``)
2      ARM       W1S     Arms the next frame strobe swap, reads as zero
3      DISARM    W1S     Clears the armed state, reads as zero
=====  ========  ======  ======================================================

Status and interrupt enable
~~~~~~~~~~~~~~~~~~~~~~~~~~~

STATUS holds the sticky flags in the table below. A flag is set at the edge
at which its event happens (arithmetic section, event edges) and is cleared by
writing one to it. When an event and a write that clears its flag meet at one
edge, the flag stays set. INT_EN has the same layout, and bit i of INT_EN
enables bit i of STATUS onto the interrupt.

=====  ============  ============================================================
Bits   Field         Set by
=====  ============  ============================================================
0      UNDERFLOW     an input underflow cycle
1      SATURATED     a rail of a valid slot limited at a stage's subtract
2      SKIPPED       a peak that found no free CPG, in any stage
3      OVERFLOW      a valid slot dropped at the output register
4      SWAP_DONE     a frame strobe swap, at the edge at which the pointer changes
5      MISSED        an armed frame strobe that found the bank closed
=====  ============  ============================================================

Bank status
~~~~~~~~~~~

BANK_STATUS shows the state of the bank, as the table below gives.

=====  ========  ================================================
Bits   Field     Meaning
=====  ========  ================================================
0      PTR       Index of the active copy
1      CLOSED    The bank is closed after a swap
2      ARMED     A frame strobe swap is armed
=====  ========  ================================================

Counters
~~~~~~~~

The counters in the table below are 16 bits wide, reset to zero and wrap
modulo 2^16. Each moves by exactly one for each event, at the event's edge.

================  ======  ======  ===============================================
Register          Bits    Field   Counts
================  ======  ======  ===============================================
OVERFLOW_COUNT    15:0    COUNT   valid slots dropped at the output register
STAGEs_COUNT      15:0    PEAKS   peaks of stage s, taken or skipped
STAGEs_COUNT      31:16   SKIPS   peaks of stage s skipped for want of a CPG
================  ======  ======  ===============================================

Coefficient registers
~~~~~~~~~~~~~~~~~~~~~

A shadow register reads the copy that is not active, and an active register
reads the copy that is. The fields are listed in the table below.

==================  ======  ==========  ===================================
Registers           Bits    Field       Format
==================  ======  ==========  ===================================
STAGEs_*            15:0    THRESHOLD   unsigned, input LSB
STAGEs_*            16      ENABLE      1 enables the stage's peak test
PULSEk_*            15:0    TAP         signed Q2.14, bits 31:16 read zero
==================  ======  ==========  ===================================

APB transfers
-------------

The slave completes every read and every write without a wait state, except a
write to a shadow register while the bank is closed, which is held with
``pready`` low. While ``rst_n`` is low ``pready`` is low and no transfer
completes. The setup phase may fall in the first cycle after reset, and the
transfer then completes at the next edge. ``pprot`` is ignored.

A read returns the register contents as they were in the setup phase, that
is, after the edge that precedes the setup cycle.

Writes honour ``pstrb``, and a byte lane whose strobe is low writes nothing.
Its bits keep their old values, and a W1C or W1S bit in it is not written. A
write that strobes no lane is held like any other while the bank is closed.

The transfers in the table below end with ``pslverr`` high and change nothing.
``pslverr`` is low in every other cycle.

=======================================================  ==========================
Transfer                                                 Note
=======================================================  ==========================
Read or write of an unmapped address                     any ``pstrb``
Write to a read-only register                            any ``pstrb``, any data
=======================================================  ==========================

Coefficient bank
----------------

The two copies are numbered 0 and 1, and copy[PTR] is active. Both copies reset
to the reset set, and PTR resets to 0. Software writes only the shadow.

Every slot carries PTR as sampled at the edge at which it enters (its tag). A
pointer that changes at edge n therefore applies to the beat accepted at edge
n + 1 and to every later slot, and the beat accepted at edge n still uses the
old copy. A slot's tag names the copy whose thresholds and enables every stage
applies to it, and a CPG reads the pulse of the copy named by its peak's tag
until its last tap.

Frame strobe swaps
~~~~~~~~~~~~~~~~~~

Software arms a swap by writing CTRL.ARM. A frame strobe sampled at edge s
decides the swap as the table below gives. The pointer changes at edge s + 1,
and the armed state and MISSED change at edge s.

==============================  ===========================================
Condition at edge s             Outcome
==============================  ===========================================
armed, bank open                the bank swaps, armed cleared, SWAP_DONE
                                set at edge s + 1
armed, bank closed              nothing swaps, stays armed, MISSED set
not armed                       nothing
==============================  ===========================================

The strobe sees an APB write that completes at edge s as if the write came
first. An ARM written at edge s arms that strobe, a DISARM written at edge s
disarms it, and a shadow write that lands at edge s is published by the swap.
The bank is open for the strobe when CLOSED was low in the cycle that ends at
edge s.

Closure and reload
~~~~~~~~~~~~~~~~~~

After a swap decided at edge s, the old active copy is still read by the
slots that entered up to edge s + 1 and by the CPGs of their peaks. The last
of these reads happens before edge s + L + M. The bank is therefore closed from
edge s to edge s + C, with C = L + M + 2 (214 cycles in the default build and
125 in the single-stage build). At edge s + C the shadow is reloaded with a
copy of the new active set, every field included, and the bank opens.

While the bank is closed:

* CLOSED is high.
* No further swap takes place. An armed strobe sets MISSED and stays armed,
  including a strobe sampled at edge s + C.
* An APB write to a shadow register is held with ``pready`` low.

A write whose access phase falls in the cycle that ends at edge s + 1 or later
is held, and a held write completes and lands at edge s + C + 1 at the
earliest, on top of the reloaded copy. A write that completes at edge s lands
before the swap and is published by it. Reads never wait, and a shadow
register read while the bank is closed returns the copy that is not active,
which is the old active set until the reload. A read-modify-write of a shadow
register must therefore read it while CLOSED is low, or it writes back a value
of the old set. The first strobe that can swap again is sampled at edge
s + C + 1.

Requests that meet
~~~~~~~~~~~~~~~~~~

The table below gives the outcome where requests meet at one edge, or where a
request arrives while another is in progress.

==================================================  ==================================================
Requests                                            Outcome
==================================================  ==================================================
Strobe and ARM write at edge s                      the strobe is armed and swaps if the bank is open
Strobe and DISARM write at edge s                   the strobe is not armed, nothing swaps, no MISSED
Strobe and shadow write at edge s                   the write lands and the swap publishes it
Strobe while the bank is closed                     MISSED, stays armed
Shadow write whose access phase ends after edge s   held, lands on the reloaded copy
APB write held until the reload                     lands at edge s + C + 1
Swap at the edge of an underflow                    both happen, the gap slot's tag is not used
ENABLE cleared at the edge of a beat                the beat is accepted and leaves normally
ENABLE set at the edge of an offered beat           the beat is not accepted
Peak in the slot in which a CPG frees               the peak takes that CPG
``m_axis_tready`` low while the output is full      the beat is held, valid slots arriving meanwhile
                                                    are dropped and counted
Status event and W1C of its flag at one edge        flag stays set
==================================================  ==================================================

Interrupt
---------

``irq`` is high exactly when some STATUS bit and the matching INT_EN bit are
both set. It changes at the same edge as the STATUS or INT_EN bit that causes
the change.

Reset
-----

Reset returns every register to its reset value, both copies to the reset
set, the pointer to 0, the bank to open, and the armed state to clear. A held
write is abandoned, and ``irq`` is low during reset and after it.
