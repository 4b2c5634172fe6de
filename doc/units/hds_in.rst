Input unit (hds_in)
-------------------

hds_in turns every clock cycle into one slot. It registers the beat on the
sample port, applies the input gain of the slot's gain bank copy, rounds and
saturates the result to 16 bits, and hands the slot to hds_polar with its
sideband. A cycle without a beat becomes an idle slot. The unit is a fixed
pipeline of four register stages without stalls.

Ports
~~~~~

The table below lists the ports of hds_in.

=====================  =====  ===============  ============================================
Port                   Dir    Type             Function
=====================  =====  ===============  ============================================
clk                    in     1                Clock
rst_n                  in     1                Reset, active low, asynchronous
s_axis_tdata           in     32               Sample, I in bits 15:0, Q in bits 31:16
s_axis_tvalid          in     1                Sample valid
s_axis_tready          out    1                Sample ready, equal to ``regs_in_enable``
regs_in_enable         in     1                Block enable (control register)
regs_in_gain_ptr       in     1                Active copy of the gain bank
regs_in_branch_ptr     in     1                Active copy of the branch bank
regs_in_gain_bank      in     2 x gain bank    Both copies of the gain bank
in_regs_underflow      out    1                One pulse per underflow cycle
in_regs_saturated      out    1                Valid slot saturated in the gain stage
in_polar_slot          out    hds_in_polar_t   Post-gain I and Q with the sideband
=====================  =====  ===============  ============================================

``s_axis_tready`` is driven by the enable register of hds_regs, which is
cleared by reset, so it is low while ``rst_n`` is low and never depends on
``s_axis_tvalid``.

Pipeline
~~~~~~~~

A beat is accepted on a rising edge of ``clk`` when ``s_axis_tvalid`` and
``s_axis_tready`` are both high. The input register loads on every edge, with
the beat when one is accepted and with I = Q = 0 otherwise. The slot then
passes one register per cycle, so it is held on ``in_polar_slot`` after the
third edge following the edge that loaded the input register. The table below
gives the content of each stage.

=====  =========================================================================
Stage  Content
=====  =========================================================================
1      Input register: I and Q, gain of the copy named by the gain tag, sideband
       with live, valid, idle and bank tags
2      Gain partial products
3      Gain products with the rounding constant 2^13 added, shifted right by 14
4      Saturated I and Q, saturation flag (``in_polar_slot``)
=====  =========================================================================

Gain arithmetic
~~~~~~~~~~~~~~~

The gain is ``regs_in_gain_bank[gain_tag].gain``, read with the slot's own
gain tag as the slot enters. hds_regs never writes a copy that a slot in
flight names, so the gain cannot change under the slot. Each of I and Q is
multiplied and rounded exactly as the section on the input gain stage gives,
so a post-gain component y lies in -32767 to +32767 and the value -32768
never leaves hds_in. The product is
formed from two partial products over the low and high bytes of the gain,
which changes nothing in the result. The saturation flag of the slot is set
when the slot is valid and at least one of its two components was limited. An
idle slot carries zero, which the gain leaves at zero, so it never saturates.

Sideband
~~~~~~~~

Stage 1 forms the sideband of every slot, and the later stages carry it
unchanged except for the saturation flag. The table below gives the fields as
they leave hds_in.

==========  ===================================================================
Field       Value on ``in_polar_slot``
==========  ===================================================================
live        1 in every slot that entered after reset, 0 in slots left from reset
valid       1 when a beat was accepted into the slot
idle        Complement of valid, the slot carries I = Q = 0
gain_tag    ``regs_in_gain_ptr`` as it was before the edge on which the slot
            entered
branch_tag  ``regs_in_branch_ptr`` as it was before that edge
saturated   Valid slot in which the gain stage limited I or Q
upper       0, set by hds_polar
lower       0, set by hds_polar
zero        0, set by hds_polar
==========  ===================================================================

The live bit is a register that reset clears and that loads 1 on every edge
after reset, so the first slot after reset is live. The control registers of
the later stages (live, valid, tags and flags) are cleared by reset too, so
the slots in flight during reset leave hds_in with live and valid low. Their
I and Q are not defined.

Underflow
~~~~~~~~~

An underflow cycle is the one defined in the section on underflow. hds_in
keeps a started flag that records whether a beat has been accepted since the
enable was last set. The flag is cleared by reset and on every edge at which
``regs_in_enable`` is low, and it is set on every edge that accepts a beat. A
cycle is an underflow cycle when ``regs_in_enable`` and the started flag are
high and ``s_axis_tvalid`` is low.

``in_regs_underflow`` is a register that is high for one cycle after each
underflow cycle, so a gap of n cycles gives n consecutive pulses. The slot of
an underflow cycle is an idle slot like any other slot without a beat.

Status outputs
~~~~~~~~~~~~~~

``in_regs_saturated`` is high in the cycle in which ``in_polar_slot`` holds a
valid slot with the saturation flag set. Idle slots and slots left from reset
never raise it. hds_regs makes both outputs sticky.
