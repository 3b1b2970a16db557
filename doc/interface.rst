.. ============================================================================
.. interface.rst : ports, registers, records and ordering rules
.. ============================================================================

=====================================
Brisket-dToF interface specification
=====================================

1 Sensor-die variant
====================

``bk_dtof_sensor`` is the sensor-die top level. It runs on one clock with one
synchronous active-low reset, and contains the core ``bk_dtof_core``, an APB4
slave for configuration and a 64-bit AXI4-Stream output for point records.
The parameter ``NUM_CH`` sets the channel count (32, or 8 for the layout
configuration). Each of the two histogram engines serves ``NUM_CH / 2``
channels. The parameter ``MAC_LANES`` sets the lanes of the MAC array that
the canceller and the matched filter share. It defaults to 32 and must be a
power of two no greater than 32 and no less than ``NUM_CH``. Only simulation
checks the lower bound, so synthesis accepts a smaller value. The work ``W``
and ``PASS_MIN`` of section 7.1 assume 32 lanes. With fewer lanes the DSP
work of a period can exceed ``W``, and a pass of ``PASS_MIN`` shots is then
not known to cover it.

1.1 Ports
---------

The ports of ``bk_dtof_sensor`` are listed below.

=====================  =====  ===============  =================================
Port                   Dir    Width            Description
=====================  =====  ===============  =================================
``i_clk``              in     1                64 MHz clock
``i_rst_n``            in     1                synchronous reset, active low
``i_tdc_valid``        in     NUM_CH           event strobe per channel
``i_tdc_time``         in     16 x NUM_CH      timestamp per channel, 125 ps LSB,
                                               channel ``c`` in bits
                                               ``16c+15:16c``
``i_ref_valid``        in     1                reference channel strobe
``i_ref_time``         in     16               reference timestamp
``o_laser_trig``       out    1                one-cycle trigger pulse
``o_column``           out    6                emitter column, valid with the
                                               trigger and held until the next
``i_psel``             in     1                APB4 select
``i_penable``          in     1                APB4 enable
``i_pwrite``           in     1                APB4 write
``i_paddr``            in     12               APB4 byte address
``i_pwdata``           in     32               APB4 write data
``i_pstrb``            in     4                APB4 write strobes
``i_pprot``            in     3                APB4 protection, ignored
``o_prdata``           out    32               APB4 read data
``o_pready``           out    1                APB4 ready
``o_pslverr``          out    1                APB4 error
``o_axis_tvalid``      out    1                record stream valid
``i_axis_tready``      in     1                record stream ready
``o_axis_tdata``       out    64               record beat
``o_axis_tlast``       out    1                last beat of a column
``o_irq``              out    1                level interrupt
=====================  =====  ===============  =================================

Every input but ``i_clk`` arrives at most 4.688 ns (30 % of the period) after
the rising edge of ``i_clk`` and is held 0 ns after it. Every output is valid
at most 10.937 ns after the edge, which leaves the receiver 30 % of the
period, and changes no earlier than the edge.

1.2 Reset
---------

While ``i_rst_n`` is low every control register returns to its reset value,
``o_pready`` and ``o_axis_tvalid`` are low, ``o_laser_trig`` is low and TDC
events are ignored. In the first cycle after ``i_rst_n`` rises, an APB
access completes normally and a TDC event is accepted (and ignored, because
no shot is running). The one exception is a read whose setup phase, or part
of whose access phase, fell in reset. Its access phase gets one wait state in
the first cycle after reset and completes in the second with the value that
the register held in the first. After reset the engines clear every histogram word, which takes
8,192 cycles at 32 channels and 2,048 at 8. Counting the first cycle with
``i_rst_n`` high as cycle 0, ``STATUS`` reads the init-clear state up to cycle
``256 NUM_CH`` and the idle state from cycle ``256 NUM_CH + 1`` (8,193 at 32
channels), unless a kept enable has started a run.

Registers can be written during the clear. ``CTRL.ENABLE`` is kept and the
run starts when the clear ends. ``CTRL.COMMIT`` stays pending and reads 1
until the first idle cycle, in which the commit is taken with the shadow set
as it stands at the start of that cycle (section 7). Shadow writes made after
the commit write but before the end of the clear are therefore part of the
committed set. When an enable was kept, the run starts in the cycle after
the clear with no idle cycle, and the commit is taken at the first boundary
strobe of the run, before its first column is bound, with the shadow set as
it stands at the start of that cycle. ``CTRL.COMMIT`` reads 1 and the
``COMMIT`` interrupt stays low until then, so shadow writes made up to that
strobe are part of the committed set.

2 TDC ports
===========

A channel may present at most one event every four cycles. An event of a
running shot that passes the enable and order checks, and arrives fewer than
four cycles after the previous such event of its channel, is processed and
counted as a port-contract error (datapath specification, section 3.1). An
event belongs to the shot whose trigger came before its arrival cycle (see
the datapath specification, section 2.1). An event in the trigger cycle
belongs to the ending shot. Every event of a shot must arrive before the
next trigger, which limits ``HIST_START`` plus the TDC latency to 1,712 LSB.
There is no backpressure toward the TDC.

3 Laser trigger and column
==========================

``o_laser_trig`` is a one-cycle pulse. Successive triggers are at least 112
cycles apart, plus the dither ``0..7`` drawn from a 16-bit LFSR when dither is
enabled, and further apart when a boundary waits for a cleared bank or the
per-column rate limit holds. ``o_column`` changes only in a trigger cycle.
From idle, the first trigger of a run comes in the fifth cycle after the
cycle in which the ``CTRL.ENABLE`` write takes effect (the APB access phase,
or the cycle in which an AXI4-Lite write is performed), later only when the
rate limit holds its column.

4 APB4 slave
============

The slave has no wait states outside reset: ``o_pready`` is high in every
access phase while the block is out of reset, except after a reset as given
in section 1.2. A read returns the value that the register holds in its
setup phase, which is the value at the clock edge that ends the setup phase,
and its data are driven in the access phase. The six counter registers are
the exception and are sampled in the access phase (section 6.1). A write takes effect at the end
of its access phase, so a read whose setup phase directly follows that access
phase returns the written value. ``o_prdata`` is 0 outside the access phase of
a read and during its wait state.

``o_pslverr`` is raised in the access phase for an address that is not in the
register map, including one whose bits 1:0 are not zero, in the cycle in which
``o_pready`` is high, and is low in the wait state of section 1.2. The error
is that of the address held since the setup phase, so it is given for a write
whose setup phase fell in reset as well. A read of such an address returns 0,
and a write to it has no effect. Writes to read-only registers are ignored
without an error. Byte strobes apply to read-write registers.

The following table gives a write followed at once by a read of the same
register, with the first setup phase in cycle 0.

=====  ==============  ==============================================
Cycle  Phase           Register and outputs
=====  ==============  ==============================================
0      write setup     register holds the old value
1      write access    ``o_pready`` high, new value stored at the end
2      read setup      register holds the new value
3      read access     ``o_prdata`` is the new value, ``o_pready`` high
=====  ==============  ==============================================

5 Record stream
===============

Records leave on a 64-bit AXI4-Stream in whole columns. A column is a header
beat followed by one echo beat per echo, ordered by channel and then by
decreasing filter output,
with ``o_axis_tlast`` on the final beat (the header when the column has no
echoes). ``o_axis_tdata`` and ``o_axis_tlast`` are stable while
``o_axis_tvalid`` is high and ``i_axis_tready`` is low. The record buffer
holds two whole columns. A column is released to the stream only when all its
records are in the buffer. When a column's records start and no column slot is
free, the column is dropped whole, ``COL_DROPS`` counts it and the
``COL_DROP`` interrupt is raised. A column that has started to leave is always
completed. The DSP path never waits for the stream.

Inside the block the DSP path hands each column to the buffer as a start
record, its echo records and an end record. A start record inside an open
column, an echo or end record outside any column, and the 129th echo record
of a column are protocol errors. ``REC_ERRS`` counts each such record and the
``REC_ERR`` interrupt is raised. A start record inside an open column drops
that column whole (counted in ``COL_DROPS`` unless it was already dropped at
its own start or by its 129th echo, so that every column counts at most
once), and the new column is then taken like any other start, so it
is kept when a slot is free. The slot of the dropped column counts as free for
it. The 129th echo drops its column whole in the same way, and later echoes of
that column are ignored without a further count. A column can only reach it
when an end record and the next start record are both lost. An echo or end
record outside a column is ignored. Queued columns and the column leaving the
stream are not affected.

An abort ends every started column that has not been delivered. Each such
column counts once in ``COL_DROPS`` and raises ``COL_DROP``, whether it
reaches the buffer as a dropped column or has no records at all because its
zoom pass never ran. A column whose zoom jobs have all been read when the
abort takes effect can still be in the DSP path. It is then either delivered
whole, with the records it would have had without the abort, or dropped
whole, as the progress of its last zoom job decides (datapath specification,
section 8.3). Both outcomes are correct, and a column is never delivered in
part. A stop lets every started column fire its zoom pass.

5.1 Header beat
---------------

The header beat is laid out as follows.

=========  ===========  =====================================================
Bits       Field        Description
=========  ===========  =====================================================
63:62      kind         ``2'b10``
61:56      column       emitter column address
55:48      count        number of echo beats that follow, 0 to 128
47:32      sequence     column sequence number, counted from 0 after reset,
                        one per started column, dropped columns included,
                        modulo 2\ :sup:`16`
31:2       reserved     zero
1          overrun      a boundary of this column's coarse or zoom pass
                        was held
0          no_ref       reference window below ``ref_min`` or disabled
=========  ===========  =====================================================

5.2 Echo beat
-------------

The echo beat is laid out as follows.

=========  ============  ====================================================
Bits       Field         Description
=========  ============  ====================================================
63:62      kind          ``2'b01``
61:57      channel       channel 0 to 31
56:55      index         echo index within the channel, in order of
                         decreasing filter output (datapath 8.8)
54         double_talk   a freeze detector of the canceller fired for the
                         channel in this column
53         no_ref        reference window below ``ref_min`` or disabled,
                         range measured from the trigger
52         saturated     peak bin saturated
51         coarse_only   range taken from the coarse histogram
50:32      range         signed time of flight in 1/16 TDC LSB, from the
                         reference time, less the channel offset and the
                         walk correction (datapath section 8.8)
31:16      intensity     ambient-removed corrected count
15:8       confidence    bounded signal-to-noise figure
7:0        reserved      zero
=========  ============  ====================================================

6 Registers
===========

The registers are 32 bits wide at word-aligned byte addresses. Live registers
act at once. Shadow registers (0x100 and above) are written into a shadow set
and become part of a column context only through a commit. Reads of a shadow
register return the shadow value. Out-of-range values are clamped when the
shadow set is committed, and reads return the value as written.
``hist_start`` is clamped to at least the dead time, because the lane does
not carry the last event of one shot into the next, and an event just before
the trigger leaves the detector dead for up to the dead time after it.
A shot count below ``PASS_MIN`` is not clamped. The commit that would apply
it is refused instead (section 7).

6.1 Live registers
------------------

The live registers are listed below.

=======  ===============  ====  ==========  ============================================
Offset   Name             Type  Reset       Description
=======  ===============  ====  ==========  ============================================
0x000    ID               RO    0x424B0100  block identifier
0x004    CTRL             RW    0           bit 0 ENABLE (W1, start from idle), bit 1
                                            STOP (W1), bit 2 ABORT (W1), bit 3 COMMIT
                                            (W1, reads 1 while the commit is pending),
                                            bit 4 CAL (W1, calibration command, reads 1
                                            until the canceller takes it)
0x008    STATUS           RO    --          bits 2:0 sequencer state, bits 5:4 banks
                                            cleared, bits 11:8 contexts in use, bits
                                            13:12 current context, bit 16 init clear
                                            done, bit 17 XT_CALIBRATED, bit 18
                                            calibration running
0x00C    IRQ_RAW          W1C   0           raw interrupt events
0x010    IRQ_EN           RW    0           interrupt enables
0x014    IRQ_STATUS       RO    0           ``IRQ_RAW & IRQ_EN``
0x018    DITHER           RW    0x00010000  bit 0 enable, bits 31:16 LFSR seed (zero
                                            loads as one), sampled at ENABLE
0x020    LASER_IDLE       RO    0           laser idle cycles, saturating
0x024    OVERRUNS         RO    0           held boundaries, saturating
0x028    COL_DROPS        RO    0           columns dropped whole, saturating
0x02C    COL_DONE         RO    0           columns delivered whole, saturating
0x030    CNT_SEL          RW    0           bits 5:0 channel for the counters below, 32
                                            selects the reference lane, and any other
                                            value that names no lane of the build
                                            reads 0 in all six counters
0x034    CNT_OFFERED      RO    0           offered events of the channel
0x038    CNT_ACCEPTED     RO    0           accepted events of the channel
0x03C    CNT_TRUNC        RO    0           truncated shots of the channel
0x040    CNT_NOTKEPT      RO    0           events not kept of the channel
0x044    CNT_ORDER        RO    0           order errors of the channel
0x048    CNT_PORT         RO    0           port-contract errors of the channel
0x04C    CNT_CLEAR        W1    0           bit 0 clears every event counter
0x050    XT_CAL           RW    16          bits 7:0 calibration columns (0 counts as 1)
0x054    XT_WSEL          RW    0           bits 4:0 channel, bits 11:8 tap of the
                                            weight to read, a write starts the fetch
0x058    XT_WDATA         RO    0           bits 15:0 the selected weight (Q1.14), a
                                            channel at or above ``NUM_CH`` reads 0.
                                            Bit 31 reads 0 from the cycle after an
                                            XT_WSEL write until the fetch is done,
                                            and 1 from then on
0x05C    REC_ERRS         RO    0           record-stream protocol errors, saturating
0x060    PASS_MIN         RO    84          bits 11:0 the least shot count of a pass
                                            that a commit accepts, fixed by the build
                                            (29 at 8 channels, section 7.1)
=======  ===============  ====  ==========  ============================================

The sequencer states in ``STATUS`` are 0 init clear, 1 idle, 2 running,
3 stopping and 4 aborting. The per-channel counters are 32-bit saturating. A
read samples the register in the cycle in which it is taken (the setup phase of an
APB read, the cycle in which an AXI4-Lite read is performed, section 9.3), except
that the six counter registers are sampled in the cycle after it. The counters
of a newly selected channel are ready two cycles after the cycle in which the
``CNT_SEL`` write is taken, and no read can be taken in that same cycle on
either bus, so a counter read always returns the channel of the last
``CNT_SEL`` write taken before it. The reference lane has no admission, so
with ``CNT_SEL`` at 32 only ``CNT_ORDER`` and ``CNT_PORT`` count, and the
other four read 0.

6.2 Shadow registers
--------------------

The shadow registers are listed below with their reset values, which form the
context in use after reset.

=======  ===========  ================  =============  ==========================
Offset   Name         Field             Reset          Range and clamp
=======  ===========  ================  =============  ==========================
0x100    SHOTS        11:0 coarse       128            ``PASS_MIN`` to 4095, a
                                                       commit below is refused
                      27:16 zoom        128            ``PASS_MIN`` to 4095, a
                                                       commit below is refused
0x104    COLUMNS      6:0 columns       1              1 to 64
0x108    ADMIT        2:0 G             4              0 to 4
                      11:8 quantum      1              1 to 15
0x10C    TIMING       9:0 hist_start    512            dead to 1023 LSB
                      25:16 dead        512            0 to 512 LSB
0x110    REF          13:0 ref_start    768            LSB
                      27:16 ref_min     4              counts
                      31 ref_enable     1
0x114    AMBIENT      2:0 pre_len       6              0 to 6, bins ``2^n``
                      13:8 guard        0              0 to ``64 - 2^n``
                      27:16 floor       8              shots
0x118    PEAK         7:0 k             0x50           unsigned Q4.4
                      11:8 radius       2              1 to 15
                      15:12 zradius     4              1 to 15, zoom bins
0x11C    CHAN_EN      31:0              0xFFFFFFFF     channel enables
0x120    XT_CTRL      5:0 range R       32             0 to 32
                      8 adapt           1
                      19:16 hold        4              columns
                      31:24 dt_gain     0x08           unsigned Q4.4, 0 is off
0x124    XT_STEP      15:0 mu           0x2000         Q1.15, 0 clamps to 1, above
                                                       0xFFF0 to 0xFFF0
                      31:16 eps         0x0100         ``2^-14`` lambda^2, 0 clamps
                                                       to 1
0x128    XT_ALIGN     5:0 align         32             reference bin under range
                                                       bin 0
0x140    TMPL_C n     15:0 tap 2n       see below      coarse template, Q2.14,
                      31:16 tap 2n+1                   ``0x140 + 4n``, n 0 to 7
0x160    TMPL_Z n     15:0 tap 2n       see below      zoom template, Q2.14,
                      31:16 tap 2n+1                   ``0x160 + 4n``, n 0 to 7
0x180    WALK n       15:0 entry 2n     0              signed, 1/16 LSB,
                      31:16 entry 2n+1                 ``0x180 + 4n``, n 0 to 7
0x200    CHn_SKEW     9:0 skew          0              LSB, channel n at
                                                       ``0x200 + 8n``
                      31:16 offset      0              signed, 1/16 LSB
0x204    CHn_GATE     9:0 start         0              range bin 0 to 703
                      25:16 end         703            range bin 0 to 703
=======  ===========  ================  =============  ==========================

The coarse template resets to ``0x2000`` at taps 6 and 8, ``0x4000`` at tap 7
and zero elsewhere. The zoom template resets to ``0x2000`` at taps 5 and 9, ``0x4000`` at taps 6
to 8 and zero elsewhere. Walk entry ``i`` is subtracted from the range of an
echo whose filter output ``F`` (Q12.11 per shot) has its highest set bit at
position ``i`` (0 for 0 and 1, 15 for 32768 and above).

6.3 Interrupts
--------------

``o_irq`` is high while ``IRQ_RAW & IRQ_EN`` is not zero. The interrupt bits
are listed below.

====  ===========  ===================================================
Bit   Name         Set when
====  ===========  ===================================================
0     COL_READY    a column's records are complete in the buffer
1     COL_DROP     a column is dropped whole
2     OVERRUN      a boundary is held for an uncleared bank
3     STOPPED      the sequencer reaches idle after a stop or an abort
4     PORT_ERR     an order or port-contract error is counted
5     COMMIT       a commit is applied
6     REC_ERR      a record-stream protocol error is counted in ``REC_ERRS``
7     CAL_DONE     the last calibration column is processed
8     COMMIT_ERR   a commit is refused for a shot count below
                   ``PASS_MIN``
====  ===========  ===================================================

``IRQ_EN`` and the W1C clear of ``IRQ_RAW`` apply to bits 8:0. Bit 8 sits in
byte 1, so its clear and its enable act only with byte strobe 1 set.

7 Commits and contexts
======================

Writing 1 to ``CTRL.COMMIT`` marks the shadow set pending from the next
cycle, and ``CTRL.COMMIT`` reads 1 while the commit is pending. A pending
commit is taken at the first column boundary strobe at which a context slot
is free, or in the first cycle in which the sequencer is idle. The host then
copies the shadow set into the lowest free slot and makes it current, and
``CTRL.COMMIT`` reads 0 again from the next cycle. While the sequencer is
idle a commit is therefore taken in the cycle after its write. A slot is free
when it is not current and no live column uses it. A column lives from its
bind until the last unit that reads its context has passed it, which is when
its zoom period has left the range estimator and the canceller has finished
the adaptation batch of its coarse pass (datapath section 8.1). Up to four
contexts are alive.

A commit that finds no free slot at a strobe stays pending, without an
interrupt, until a later strobe finds a free slot or the sequencer reaches
idle. In operation a strobe always finds one. A boundary is strobed only once
the bank of the new period is cleared and its last period has left the range
estimator, which frees the columns of that bank, so the running coarse
column, the running zoom column, the queued column and the current slot hold
at most three slots at a strobe. The canceller's column at a strobe is the
queued column or the running zoom column, so it holds no further slot. With a
commit at every boundary, each strobe from the fifth of a run on finds
exactly one free slot, the slot of the column whose zoom pass used the bank
of the new period.

A commit that is pending when no further strobe follows is taken in the first
idle cycle. This is the case during the initial clear after reset (section
1.2), after the last strobe of a stop and during an abort. The copy uses the
shadow set as it stands at the start of that cycle.

A commit is taken when it would be applied, at a boundary strobe with a free
slot or at once while idle. If the shadow ``SHOTS.coarse`` or
``SHOTS.zoom``, after the clamp of 0 to 1, is then below ``PASS_MIN``, the
commit is refused. No context slot is written and the current context stays
current. ``CTRL.COMMIT`` reads 0 again from the next cycle, exactly as after
an applied commit, the ``COMMIT`` interrupt is not raised and
``COMMIT_ERR`` is raised instead. Software corrects ``SHOTS`` and writes
``CTRL.COMMIT`` again. A commit that stays pending for want of a free slot is
not checked until it is taken.

7.1 Minimum pass length
-----------------------

The DSP work of a period runs while the next period fires, and the boundary
after that next period waits until the work is done and its bank cleared
(datapath specification, section 5.3). The laser therefore never waits for
the DSP path when every period lasts at least the worst-case work ``W`` of
one period. ``W`` counts the cycles from ``i_col_done`` of a period with both
columns, four echoes on every channel and a canceller range of 32 until the
boundary that reuses its bank may be strobed. It is derived in the
description of the DSP scheduler, section 7.1, as

``W(NUM_CH) = 512 NUM_CH + 32 max(NUM_CH, 26) + 1365``

cycles, which includes a margin of 1,024 cycles. Both passes of a period
together fire ``Nc + Nz`` shots at 112 cycles at the least, and a period with
one pass only (the first periods of a run and the zoom-only periods of a
stop) fires at the column rate limit of 224 cycles per shot. The coarse pass
of a period and its zoom pass come from the contexts of two different
columns, so the rule applies to each pass on its own:

``PASS_MIN = ceil(W(NUM_CH) / 224)``,

and every committed context must have ``SHOTS.coarse`` and ``SHOTS.zoom`` at
or above ``PASS_MIN``. A period with both passes then lasts at least
``224 PASS_MIN`` cycles, which covers ``W``. In a period with one pass the
first shot can follow the previous period's last shot of another column
after 112 cycles, so such a period lasts at least ``224 (PASS_MIN - 1) + 112``
cycles (18,704 at 32 channels and 6,384 at 8). After a start-up period this
covers the coarse-only work it follows. In the zoom-only periods of a stop it
is 69 cycles short of ``W`` at 32 channels, which the margin of ``W`` absorbs.
The values of both builds are listed below. The reset context (128 and 128
shots) meets the rule in both.

==========  ==========  ============  ==================================
Channels    ``W``       ``PASS_MIN``  Shortest period at ``PASS_MIN``
==========  ==========  ============  ==================================
32          18,773      84            18,816 cycles
8           6,293       29            6,496 cycles
==========  ==========  ============  ==================================

``PASS_MIN`` is fixed by the build and reads from the register of the same
name.

8 Requests that meet
====================

The outcome of every case in which two requests meet on one cycle, address or
resource is listed below.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Outcome
   * - Shadow write in the cycle a commit is taken (a boundary strobe or the first idle cycle)
     - The copy holds the value before the write, so the write goes to the next commit.
   * - ``CTRL.COMMIT`` written in the strobe cycle
     - Pending from the next cycle, so it applies at the next boundary.
   * - ``CTRL.COMMIT`` written before the strobe
     - Applied at the strobe. The column that starts two cycles later uses it.
   * - Commit taken at the strobe, or while idle, with ``SHOTS.coarse`` or ``SHOTS.zoom`` below ``PASS_MIN``
     - Refused. No slot is written, the current context stays, ``CTRL.COMMIT`` reads 0 from the next cycle and ``COMMIT_ERR`` is raised in place of ``COMMIT``. The column that starts two cycles later uses the current context.
   * - ``CTRL.COMMIT`` written in the strobe cycle of a refused commit
     - The refused commit ends, the new one is pending from the next cycle and is checked at the next boundary.
   * - ``SHOTS`` written in the strobe cycle of a pending commit
     - The check, like the copy, uses the value before the write.
   * - Commit pending with no free slot and a shot count below ``PASS_MIN``
     - Stays pending without an interrupt until a slot is free, then refused.
   * - Commit pending at a boundary strobe with no free context slot
     - Stays pending without an interrupt and is taken at the first later strobe with a free slot, or in the first idle cycle. A strobe in operation always finds a free slot (section 7).
   * - ``CTRL.COMMIT`` written during the initial clear after reset
     - Pending and reads 1 until the first idle cycle, then taken with the shadow set of that cycle, including shadow writes made after the commit write.
   * - ``CTRL.COMMIT`` and ``CTRL.ENABLE`` both written during the initial clear
     - The run starts when the clear ends. The commit is taken at the first boundary strobe of the run, and its first column uses the committed set.
   * - ``CTRL.COMMIT`` written after the last strobe of a stop, or during an abort
     - Pending until the first idle cycle, then taken.
   * - TDC event in the trigger cycle
     - Belongs to the ending shot.
   * - Update to a histogram word in flight
     - Forwarded, no update is lost, counts saturate at 4095.
   * - Same-bin updates across a bank swap
     - Each lands in its own shot's bank, no forwarding across banks.
   * - Stop in a boundary-strobe cycle
     - The column of that boundary starts and is the last one.
   * - Abort in a trigger cycle
     - The trigger fires, its shot is the last one, and every column in flight is dropped whole.
   * - Stop and abort in one cycle
     - Abort wins.
   * - ENABLE while not idle
     - Ignored.
   * - IRQ event and W1C of the same bit in one cycle
     - The event wins, the bit stays set.
   * - Counter increment near a ``CNT_CLEAR`` write
     - The clear drops every increment that a counter read would show first in the cycle after the write takes effect (sections 4 and 9.3) or earlier, and keeps every later one.
   * - Column start while no record slot is free
     - Column dropped whole.
   * - Column start in the cycle the last beat of a full buffer is accepted
     - The freed slot is reused and the column kept.
   * - Abort of a column already dropped at its start
     - Counted once.
   * - Column start inside an open column
     - The open column is dropped whole, and the new column is kept in the slot it freed.
   * - Echo or end record outside a column
     - Ignored, counted in ``REC_ERRS``.
   * - 129th echo record of a column
     - The column is dropped whole like at a start inside it, and later echoes are ignored uncounted.
   * - ``XT_WDATA`` read in the cycle after an ``XT_WSEL`` write
     - Bit 31 reads 0, and the weight can still be that of the previous fetch.
   * - ``XT_WSEL`` written while an earlier fetch is not done
     - The fetch restarts with the new selection, and bit 31 stays 0 until it is done.
   * - ``CTRL.CAL`` read in the cycles after the write
     - Reads 1 until the canceller takes the command.

9 Host-attached variant
=======================

``bk_dtof_host`` is the host-attached top level. It contains the same core as
``bk_dtof_sensor`` and replaces the APB4 slave and the record stream with an
AXI4-Lite slave for the registers and a 64-bit AXI4 manager. The manager runs
two descriptor rings in host memory: the record ring takes every column of
point records, and the export ring takes the raw coarse and truncation
histograms of the channels selected in ``EXP_MASK``. The TDC, laser and
interrupt ports, the clock, the reset and the ``NUM_CH`` parameter are those
of section 1. ``bk_dtof_host`` has no ``MAC_LANES`` parameter, and its MAC
array always has 32 lanes. ``o_irq`` is high while the core interrupt of
section 6.3 or the DMA interrupt of section 9.7 is high.

9.1 Ports
---------

The ports of ``bk_dtof_host`` that differ from ``bk_dtof_sensor`` are listed
below. The AXI4 manager uses the ID ``0`` for the record ring and ``1`` for
the export ring, on reads and writes.

======================  =====  =====  ==========================================
Port                    Dir    Width  Description
======================  =====  =====  ==========================================
``i_axil_awvalid``      in     1      AXI4-Lite write address valid
``o_axil_awready``      out    1      write address ready
``i_axil_awaddr``       in     12     write byte address
``i_axil_awprot``       in     3      ignored
``i_axil_wvalid``       in     1      write data valid
``o_axil_wready``       out    1      write data ready
``i_axil_wdata``        in     32     write data
``i_axil_wstrb``        in     4      write strobes
``o_axil_bvalid``       out    1      write response valid
``i_axil_bready``       in     1      write response ready
``o_axil_bresp``        out    2      ``OKAY`` or ``SLVERR``
``i_axil_arvalid``      in     1      read address valid
``o_axil_arready``      out    1      read address ready
``i_axil_araddr``       in     12     read byte address
``i_axil_arprot``       in     3      ignored
``o_axil_rvalid``       out    1      read data valid
``i_axil_rready``       in     1      read data ready
``o_axil_rdata``        out    32     read data, zero with ``SLVERR``
``o_axil_rresp``        out    2      ``OKAY`` or ``SLVERR``
``o_axi_awid``          out    1      write ID, ring of the write
``o_axi_awaddr``        out    32     write byte address
``o_axi_awlen``         out    8      beats minus one, 0 to 15
``o_axi_awsize``        out    3      ``3'b011`` (8 bytes)
``o_axi_awburst``       out    2      ``2'b01`` (INCR)
``o_axi_awlock``        out    1      ``0``
``o_axi_awcache``       out    4      ``4'b0011`` (normal, non-cacheable,
                                      bufferable)
``o_axi_awprot``        out    3      ``3'b010`` (unprivileged, non-secure,
                                      data)
``o_axi_awvalid``       out    1      write address valid
``i_axi_awready``       in     1      write address ready
``o_axi_wdata``         out    64     write data
``o_axi_wstrb``         out    8      ``8'hFF`` on every beat
``o_axi_wlast``         out    1      last beat of a burst
``o_axi_wvalid``        out    1      write data valid
``i_axi_wready``        in     1      write data ready
``i_axi_bid``           in     1      response ID
``i_axi_bresp``         in     2      write response
``i_axi_bvalid``        in     1      write response valid
``o_axi_bready``        out    1      write response ready
``o_axi_arid``          out    1      read ID, ring of the read
``o_axi_araddr``        out    32     read byte address
``o_axi_arlen``         out    8      ``1`` (two beats)
``o_axi_arsize``        out    3      ``3'b011``
``o_axi_arburst``       out    2      ``2'b01``
``o_axi_arlock``        out    1      ``0``
``o_axi_arcache``       out    4      ``4'b0011``
``o_axi_arprot``        out    3      ``3'b010``
``o_axi_arvalid``       out    1      read address valid
``i_axi_arready``       in     1      read address ready
``i_axi_rid``           in     1      read ID
``i_axi_rdata``         in     64     read data
``i_axi_rresp``         in     2      read response
``i_axi_rlast``         in     1      last read beat
``i_axi_rvalid``        in     1      read data valid
``o_axi_rready``        out    1      read data ready
======================  =====  =====  ==========================================

Writes are always whole 8-byte beats at 8-byte aligned addresses. A burst
has at most 16 beats and never crosses a 4 KB boundary. The manager accepts
every response: ``o_axi_bready`` and ``o_axi_rready`` are high in every cycle
out of reset. Any response other than ``OKAY`` is a bus error (section 9.8).
Every port of the table has the timing of section 1.1. These ports have not
yet been timed (synthesis document, section 7).

9.2 Reset
---------

While ``i_rst_n`` is low, ``o_axil_awready``, ``o_axil_wready``,
``o_axil_arready``, ``o_axil_bvalid``, ``o_axil_rvalid``, ``o_axi_awvalid``,
``o_axi_wvalid``, ``o_axi_arvalid``, ``o_axi_bready`` and ``o_axi_rready``
are low, and every register of sections 6 and 9.4 returns to its reset value.
The three AXI4-Lite ready outputs are high again in the first cycle after
``i_rst_n`` rises, so an access presented in that cycle is taken. The
manager's ``bready`` and ``rready`` rise one cycle later.

A reset in the middle of a DMA transfer abandons it. Bursts whose address was
sent may have sent part or none of their data, no write-back follows, and the
memory holds whatever was written before the reset. The subordinate must be
reset together with the block, as AXI4 requires. After reset both rings are
stopped with ``HEAD`` and ``TAIL`` at 0, the export buffer is empty, and the
core's record buffer is empty (section 1.2).

9.3 AXI4-Lite slave
-------------------

The slave carries the register map of section 6 at 0x000 to 0x2FF and the DMA
registers of section 9.4 at 0x300 to 0x3FF. Each register is 32 bits at a
word-aligned byte address. An address that is not in either map, including
one whose bits 1:0 are not zero, gets ``SLVERR``, and a write to it has no
effect. Writes to read-only registers are ignored with ``OKAY``. Byte strobes
apply as in section 4, and a W1 or W1C bit acts only when its byte strobe is
set.

A write is performed once both its address and its data have been taken,
which may happen in either order or in one cycle. A read is performed once
its address has been taken. The slave holds one write address, one write
datum and one read address until they are performed, and each ready output
is low while its request is held. A request is in flight in the cycle after
it is performed, and ``o_axil_rvalid`` or ``o_axil_bvalid`` rises in the
cycle after that. A read is performed only while no read is in flight and no
read response waits, and a write only while no write is in flight and no
write response waits. At most one request is performed in a cycle. While a
read is in flight or ``o_axil_rvalid`` waits for ``i_axil_rready``, the slave
therefore takes exactly one further read address, and while a write is in
flight or ``o_axil_bvalid`` waits it takes one further write address and one
further write datum. These are performed at the earliest in the cycle after
the waiting response has been accepted. A read in flight does not hold a
write back, and a write in flight does not hold a read back.

The following table gives a write with ``i_axil_awvalid`` and
``i_axil_wvalid`` high in cycle 0 and ``i_axil_bready`` high throughout.

=====  =====================================================================
Cycle  Slave
=====  =====================================================================
0      address and data taken, ``o_axil_awready`` and ``o_axil_wready`` high
1      write performed and stored at the end of the cycle, both ready
       outputs low
2      write in flight, both ready outputs high
3      ``o_axil_bvalid`` high with the response, accepted
4      ``o_axil_bvalid`` low, the earliest cycle in which a second write
       is performed
=====  =====================================================================

The following table gives two reads with ``i_axil_arvalid`` high from
cycle 0 and ``i_axil_rready`` low until cycle 10.

=====  =====================================================================
Cycle  Slave
=====  =====================================================================
0      first read address taken, ``o_axil_arready`` high
1      first read performed, ``o_axil_arready`` low
2      first read in flight, ``o_axil_arready`` high, second address taken
3      ``o_axil_rvalid`` high with the first response, ``o_axil_arready``
       low from here
10     first response accepted (``i_axil_rready`` high)
11     second read performed, ``o_axil_rvalid`` low
12     second read in flight, ``o_axil_arready`` high
13     ``o_axil_rvalid`` high with the second response
=====  =====================================================================

A write takes effect at the end of the cycle in which it is performed. A
read returns the value that the register holds in the cycle in which it is
performed. When a read and a write can both be
performed in one cycle, the read is performed first and the write in the
next cycle (section 9.9). For example, a read address, a write address and
write data all taken in cycle 0 give a read performed in cycle 1, the write
performed in cycle 2, ``o_axil_rvalid`` in cycle 3 and ``o_axil_bvalid`` in
cycle 4. The read returns the value before the write.

9.4 DMA registers
-----------------

The DMA registers are live registers. They are listed below.

=======  ===============  ====  ==========  ============================================
Offset   Name             Type  Reset       Description
=======  ===============  ====  ==========  ============================================
0x300    DMA_CTRL         RW    0           bit 0 REC_RUN, bit 1 EXP_RUN, bit 8
                                            REC_RESTART (W1), bit 9 EXP_RESTART (W1),
                                            bits 8 and 9 read 0
0x304    DMA_STATUS       RO    0           bit 0 REC_BUSY, bit 1 REC_HALTED, bits 4:2
                                            REC_ERR_SRC, bits 6:5 REC_ERR_RESP, bit 8
                                            EXP_BUSY, bit 9 EXP_HALTED, bits 12:10
                                            EXP_ERR_SRC, bits 14:13 EXP_ERR_RESP
0x308    DMA_IRQ_RAW      W1C   0           raw DMA interrupt events (section 9.7)
0x30C    DMA_IRQ_EN       RW    0           DMA interrupt enables
0x310    DMA_IRQ_STATUS   RO    0           ``DMA_IRQ_RAW & DMA_IRQ_EN``
0x314    REC_DROPS        RO    0           columns not written whole to the record
                                            ring, saturating
0x318    EXP_DROPS        RO    0           channel histograms not exported whole,
                                            saturating
0x31C    EXP_MASK         RW    0           channels to export, bits ``NUM_CH-1:0``,
                                            higher bits read 0
0x320    REC_BASE         RW    0           bits 31:4 record ring base address, bits
                                            3:0 read 0
0x324    REC_SIZE         RW    0           bits 15:0 descriptors in the record ring
0x328    REC_HEAD         RO    0           bits 15:0 next record descriptor to use
0x32C    REC_TAIL         RW    0           bits 15:0 first record descriptor not
                                            given to the DMA
0x330    EXP_BASE         RW    0           export ring base address, as REC_BASE
0x334    EXP_SIZE         RW    0           export ring size, as REC_SIZE
0x338    EXP_HEAD         RO    0           export ring head, as REC_HEAD
0x33C    EXP_TAIL         RW    0           export ring tail, as REC_TAIL
0x340    REC_DESCS        RO    0           record descriptors whose write-back
                                            was answered ``OKAY``, saturating
0x344    EXP_DESCS        RO    0           export descriptors whose write-back
                                            was answered ``OKAY``, saturating
=======  ===============  ====  ==========  ============================================

A ring's busy bit is set while a column or export that the ring has taken
is in progress, from its first beat until it is written back or drained, and
while one of the ring's descriptor reads is on the bus. In the export ring it
is also set while a taken export waits in the export buffer for the ring to
start it (section 9.6). A column or export refused at its first beat does not
set the busy bit while it is drained, because it holds no descriptor and
makes no bus transfer. No column or export is taken while ``RUN`` is 0 or the
ring is halted, so once the busy bit reads 0 in that state it stays 0 until
``RUN`` is set or the ring is restarted.

``ERR_SRC`` names the cause that halted the ring (0 none, 1 descriptor read,
2 data write, 3 status write-back, 4 descriptor still marked done, 5 buffer
past the top of the address space), and ``ERR_RESP`` holds the response of
that transfer (2 ``SLVERR``, 3 ``DECERR``, 1 ``EXOKAY``, 0 for causes 4 and
5). For a descriptor read it holds the response of the first beat that is
not ``OKAY``. Both describe the first error and are kept until the ring is
restarted, even when a later error concerns an older column or export
(section 9.8).

A write to a ring's ``BASE`` or ``SIZE`` is performed only while that ring's
``RUN`` bit is 0 and its busy bit is clear, and it sets the ring's ``HEAD``
and ``TAIL`` to 0. At other times it is ignored. The value of a ``TAIL``
write is the whole 32-bit word, with the bytes whose strobe is clear taken
from the current ``TAIL``. The write is ignored when that value is not below
``SIZE``, which includes every write that sets one of bits 31:16, and also
when it would take back a descriptor held by a column or export in progress
(section 9.5). Every ignored write is answered with ``OKAY``.

9.5 Descriptor rings
--------------------

A ring is an array of ``SIZE`` descriptors of 16 bytes at ``BASE``. The DMA
owns the descriptors from ``HEAD`` up to but not including ``TAIL``, counted
modulo ``SIZE``, so it owns none when ``HEAD`` equals ``TAIL`` and at most
``SIZE - 1``. Software hands descriptors to the DMA by writing ``TAIL``, and
the DMA returns each one by writing back its status word and then advancing
``HEAD`` by one, modulo ``SIZE``. Descriptor ``n`` is at ``BASE + 16 n``,
formed modulo 2\ :sup:`32`. The ring must end at or below 2\ :sup:`32`
(``BASE + 16 SIZE`` at most 2\ :sup:`32`). Otherwise the descriptors past
the top are read and written back at the bottom of the address space, and no
error is raised.

Software hands a descriptor back by moving ``TAIL`` over it, and it must do
so only after ``HEAD`` has passed that descriptor, so ``TAIL`` is never moved
onto ``HEAD``. A done bit seen in memory is not enough, because a status word
can land a few cycles before its write response advances ``HEAD``. Software
must read ``HEAD`` instead.

Software can also take descriptors back by moving ``TAIL`` backwards, but
not those held by columns and exports in progress. A column or export is in
progress from its first beat, once it has been taken, until its write-back
response, or until it is dropped at its descriptor check or retired as a
drop. With ``n`` of them in progress, a ``TAIL`` write whose value lies
among the ``n`` descriptors from ``HEAD`` on (``HEAD`` to ``HEAD + n - 1``,
modulo ``SIZE``) is ignored, so ``HEAD`` never passes ``TAIL``. While
nothing is in progress every ``TAIL`` below ``SIZE`` is accepted, and a
``TAIL`` equal to ``HEAD`` leaves the ring owning none. Columns and exports that start while the ring owns no further
descriptor are dropped and counted (section 9.6).

A descriptor read ahead for a column or export that has not started is
dropped when it is no longer owned. An export whose beats wait in the buffer
for that descriptor has not started, so a ``TAIL`` write that takes the
descriptor back is accepted, and the export is drained and counted as in
section 9.6. A ``TAIL`` write in the cycle in which a
column or export is taken is checked against the columns and exports in
progress before it. If that write takes back the descriptor the new one was
to use, the new one is drained and dropped in the next cycle, and no
descriptor is used for it.

The descriptor as prepared by software is laid out as follows, in
little-endian 64-bit words.

=======  =======  ===========  ===============================================
Word     Bits     Field        Description
=======  =======  ===========  ===============================================
0        31:0     address      buffer byte address, bits 2:0 ignored
0        63:32    reserved     ignored
1        31:0     length       buffer length in bytes, bits 2:0 ignored
1        63:32    status       zero
=======  =======  ===========  ===============================================

The buffer is the byte range from ``address & ~7`` up to but not including
``(address & ~7) + (length & ~7)``. Its end may be exactly 2\ :sup:`32`
but not above.

The DMA reads both words with one two-beat burst, writes the buffer from its
start, and then replaces word 1 with the status word below in one beat.
Software must therefore write word 1 again (length, status zero) before it
hands a used descriptor back. The read may take place while the ring is
still writing earlier columns or exports (section 9.6). The descriptor is
checked when a column or export takes it into use, in this order.

1. A descriptor whose word 1 has bit 63 set still holds a status word, so its
   length is not trusted. The ring writes nothing and halts with
   ``ERR_SRC`` 4.
2. A buffer whose end is above 2\ :sup:`32` is not written either. The ring
   writes nothing, neither data nor a status word, and halts with
   ``ERR_SRC`` 5.
3. A buffer shorter than the column or export is written back with
   ``short`` set, as described below.

In the first two cases the column or export counts as dropped, as after any
other error (section 9.8).

=======  ===========  =======================================================
Bits     Field        Description
=======  ===========  =======================================================
63       done         1
62       short        the buffer was too short, nothing was written
61       kind         0 record ring, 1 export ring
60:45    reserved     zero
44:40    channel      exported channel, zero in the record ring
39:38    reserved     zero
37:32    column       emitter column address
31:16    sequence     16-bit column sequence number (section 5.1)
15:0     beats        64-bit beats written, or needed when ``short`` is set
=======  ===========  =======================================================

A column needs ``count + 1`` beats (1 to 129, at most 1,032 bytes) and an
export needs 416 beats (3,328 bytes). When the length holds fewer beats, the
descriptor is written back with ``short`` set, ``HEAD`` advances, the column
or export is dropped and counted, and both ``DONE`` and ``DROP`` events of
the ring are raised.

9.6 Record ring and export ring
-------------------------------

Every column leaves the core as in section 5 and is offered to the record
ring. When the ring sees a column's header beat it decides at once. If
``REC_RUN`` is 1, the ring is not halted and it owns more descriptors than
the columns it has started and not yet written back, it takes the next
descriptor, writes the header and echo beats in stream order to the buffer,
waits for the responses of every data burst, writes back the status word,
advances ``HEAD`` and raises ``REC_DONE``. Otherwise the column is drained
from the stream, dropped whole, counted in ``REC_DROPS``, and ``REC_DROP`` is
raised. Accumulation never waits for the DMA. ``COL_DONE`` (section 6.1)
counts every column offered to the record ring, whether the ring writes it,
drains it or drops it after an error. Once the sequencer is idle and every
column has left the core's record buffer, ``COL_DONE`` therefore equals
``REC_DESCS`` plus ``REC_DROPS`` less the columns written back with
``short`` set.

A ring works on several columns or exports at once. It takes the descriptor
after those it is writing, which is ``HEAD`` when it is writing none. The
next descriptor is read as soon as the next column or export is known to
wait, while the data, responses and write-back of earlier ones are still in
progress. The data of a column or export start once those of the previous
one have been sent, without waiting for any response, and up to four are
in progress from their descriptor check to their write-back response. The
status words are written, and ``HEAD`` advances, in the order of the
columns or exports, each only after every data burst of its own column or
export has an ``OKAY`` response. The record stream is held only while the
ring waits for a descriptor, sends data, or has four columns in progress,
and a column that starts while the core's record buffer is full is dropped
by the core (``COL_DROPS``, section 5).

The export ring takes the bank-read stream of coarse jobs (datapath
specification, section 6.1). For every channel a coarse job delivers 416
beats: 16 pairs of span entry counts, 16 pairs of gate entry counts and 384
pairs of coarse bins, in that order. At the first beat of a coarse job whose
channel is set in ``EXP_MASK``, the channel's histogram is taken into the
export buffer when ``EXP_RUN`` is 1, the ring is not halted, the buffer has
room for 416 beats and the ring owns more descriptors than there are exports
taken and not yet written back or dropped. Otherwise it is dropped whole for
that channel and column, counted in ``EXP_DROPS``, and ``EXP_DROP`` is
raised. The buffer holds 1,024 beats. Channels not in the mask are not
exported and not counted. The bank-read stream is never stalled. A taken
export waits in the buffer until the ring has sent the export before it and
starts it. At its start it is written to the next export descriptor like a
column, and ``EXP_DONE`` is raised. If
``EXP_RUN`` is 0 or the ring is halted when it starts, or the ring then owns
no descriptor beyond those in progress, it is drained from the buffer
instead, counted in ``EXP_DROPS``, and ``EXP_DROP`` is raised. Whether every
selected channel is taken depends on the mask and on the latency of the
subordinate, as given in the description of the DMA and export unit,
section 5.

An abort reaches the export ring through the drop flag of the bank-read
stream, and only the flag of a job's first beat counts. Take cycle 0 as the
cycle in which the ``CTRL.ABORT`` write is performed. Every beat of a column
started before the abort that the stream first offers in cycle 2 or later
carries the flag, and a beat first offered earlier keeps its clear flag
while it waits to be taken. The coarse job of a channel set in ``EXP_MASK``
is then treated as follows.

* Its first beat was offered before cycle 2. The job is taken or refused at
  that beat by the rules above, as if there were no abort. A taken job is
  exported whole with the counts read from its bank, although its later
  beats carry the flag, and it is written back, counted in ``EXP_DESCS``
  and raises ``EXP_DONE`` like any other. A refused job is counted in
  ``EXP_DROPS`` and raises ``EXP_DROP``.
* Its first beat was offered in cycle 2 or later. The job is not exported
  and not counted. It takes no descriptor, and neither ``EXP_DONE`` nor
  ``EXP_DROP`` is raised for it.

An export beat is laid out as follows. In the two entry segments the
histogram fields are zero.

=========  ============  ===================================================
Bits       Field         Description
=========  ============  ===================================================
63:59      channel       channel 0 to 31
58:57      segment       0 span entries, 1 gate entries, 2 coarse bins
56:48      pair          pair index within the segment
47:36      trunc_odd     truncation or entry count of the odd bin
35:24      trunc_even    truncation or entry count of the even bin
23:12      hist_odd      event count of the odd bin
11:0       hist_even     event count of the even bin
=========  ============  ===================================================

9.7 DMA interrupts
------------------

The DMA interrupt is high while ``DMA_IRQ_RAW & DMA_IRQ_EN`` is not zero. The
bits are listed below.

====  ===========  ===================================================
Bit   Name         Set when
====  ===========  ===================================================
0     REC_DONE     a record write-back is answered ``OKAY``
1     REC_DROP     a column is not written whole to the record ring
2     REC_ERR      a bus error or a failed descriptor check halts the record
                   ring
4     EXP_DONE     an export write-back is answered ``OKAY``
5     EXP_DROP     a channel histogram is not exported whole
6     EXP_ERR      a bus error or a failed descriptor check halts the export
                   ring
====  ===========  ===================================================

9.8 Bus errors and descriptor errors
------------------------------------

A response other than ``OKAY`` halts the ring that issued the transfer and
raises its ``ERR`` event. A descriptor whose done bit (word 1, bit 63) is set
(``ERR_SRC`` 4) or whose buffer ends above 2\ :sup:`32` (``ERR_SRC`` 5)
halts the ring in the same way, with ``ERR_RESP`` 0. The checks of a
descriptor, and a failed read of it (``ERR_SRC`` 1), take effect when a
column or export takes the descriptor into use, so a read ahead that fails
halts the ring only when the next column or export comes to it. A read ahead
whose descriptor is given up before any column or export takes it, because
``RUN`` is cleared or ``TAIL`` takes the descriptor back, belongs to no
column or export. Its error is discarded with it, whether the response has
arrived or is still on the bus. The ring does not halt, ``ERR_SRC``,
``ERR_RESP`` and the ``ERR`` event are left as they are, and the descriptor
is read again for the next column or export.

An error halts only the ring that issued the transfer. The other ring is not
halted, its ``ERR_SRC``, ``ERR_RESP``, ``ERR`` and ``DROP`` events are left
as they are, and it goes on taking, writing, writing back and counting its
columns or exports by the rules of sections 9.5 and 9.6, as if no error had
occurred.

Every error belongs to one column or export. Those before it are finished
and written back as usual, unless one of their own transfers fails too (see
below). It and every later
one already started count as dropped (``DROPS`` and the ``DROP`` event, one
count each), and nothing is written for a descriptor that failed its checks.
Bursts already addressed still send all their data and their responses are
awaited, no further data burst is started, and the rest of the column or
export being sent is drained. ``HEAD`` stays at the descriptor of the failing
column or export. A later one that was already being sent may have written
part of its buffer, and its descriptor, which is not written back, can be
used again as it is.

The transfers that a ring can still make after an error are bounded as
follows. Cycle 0 is the cycle in which the error response of a data or
status write is taken (``bvalid`` and ``bready`` high).

* A data write address or a descriptor read address can still be presented
  up to cycle 4, and none is presented later until the ring is restarted.
* Every data burst addressed before then lies in the buffer of a column or
  export in progress and sends all its beats.
* After cycle 4 the only new addresses that the ring presents are the
  status write-backs of the columns or exports before the failing one. An
  address presented earlier is held until it is taken, as AXI4 requires.
* After a failed descriptor read the ring presents no further descriptor
  read while it holds the failed copy and, once a column or export has taken
  that copy, until it is restarted. The columns or exports before the
  failing one still send their data and write back.

A column or export whose status write fails is not counted in ``DESCS`` and
raises no ``DONE`` event, even when its status word has landed, because
``HEAD`` does not pass it. It is counted in ``DROPS`` once, like every other
column or export that an error drops.

An older column or export can still fail after the error. After a data
error its data responses have all come first, because responses return in
order, but its status write may still be outstanding. Causes 1, 4 and 5 take
effect at a descriptor check, while older data and status writes may still
be outstanding. If one of those fails, the older one is dropped and counted
as well, ``HEAD`` stays at its descriptor, and after a failed status write
its status word may have landed. ``ERR_SRC`` and ``ERR_RESP`` keep the first
error and the ``ERR`` event is not raised again, so the descriptor that
caused them can lie after ``HEAD``. Before ``RESTART`` software must
therefore read word 1 of the descriptor at ``HEAD`` and write it again
(length, status zero) when its done bit is set, whatever ``ERR_SRC`` reads.
For causes 4 and 5 it repairs the first descriptor from ``HEAD`` on that
still holds a done bit or a buffer past the top.

While a ring is halted every later column or export is dropped whole and
counted, and these drops do not set the busy bit. Writing its ``RESTART``
bit once the ring is no longer busy clears ``HALTED``, ``ERR_SRC`` and
``ERR_RESP``, and the next column or export starts again with the descriptor
at ``HEAD``. What the ring holds after each kind of
error, and what software must do before ``RESTART``, is listed below.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - ``ERR_SRC``
     - Ring and memory afterwards
   * - 1, descriptor read
     - Nothing written. ``HEAD`` points to the descriptor whose read failed, and the descriptor can be used again as it is.
   * - 2, data write
     - Part of the buffer may be written, the descriptor is not written back and ``HEAD`` points to it. It can be used again as it is.
   * - 3, status write-back
     - The buffer holds the whole column or export. The status word may or may not be in memory, and ``HEAD`` points to the descriptor. Software must write word 1 of the descriptor at ``HEAD`` again (length, status zero) before ``RESTART``.
   * - 4, descriptor still marked done
     - Nothing written. ``HEAD`` points to the descriptor, whose word 1 must be written again (length, status zero) before ``RESTART``.
   * - 5, buffer past the top of the address space
     - Nothing written, neither data nor a status word. ``HEAD`` points to the descriptor, which software must rewrite with a buffer that ends at or below 2\ :sup:`32` before ``RESTART``.

The table assumes that the descriptor named by the error is at ``HEAD``.

Because the status word is written only after every data burst of the
descriptor has an ``OKAY`` response, software that sees ``done`` set can read
the buffer. The one exception is the descriptor at ``HEAD`` of a ring halted
by a status write-back error. Its column or export counts as dropped even if
its status word landed, so software that consumes by done bit must discard
that descriptor. Delivered columns and ``REC_DROPS`` then add up to the
columns offered to the ring.

9.9 Requests that meet
----------------------

The outcome of every case of the host-attached variant in which two requests
meet on one cycle, address or resource is listed below. Section 8 applies to
the core.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Outcome
   * - AXI4-Lite read and write ready to be performed in one cycle, any addresses
     - The read is performed first and returns the value before the write. The write is performed in the next cycle.
   * - AXI4-Lite write address taken without write data, or data without address
     - Held until the other arrives, no register access meanwhile.
   * - DMA event and W1C of the same ``DMA_IRQ_RAW`` bit in one cycle
     - The event wins, the bit stays set.
   * - ``TAIL`` written in the cycle the ring checks for a descriptor
     - The check uses the old ``TAIL``. A column or export taken in that cycle whose descriptor the write takes back is drained and dropped (section 9.5).
   * - ``TAIL`` moved back onto or over a descriptor held by a column or export in progress
     - Ignored, answered with ``OKAY``.
   * - ``RUN`` cleared while columns or exports are in progress
     - They are finished and written back, including one that has started and waits for its descriptor, whose read is issued whatever ``RUN`` does. In the export ring, a taken export that has not started is drained at its start and counted in ``EXP_DROPS``, and a descriptor read ahead for it is dropped. Later ones are dropped and counted.
   * - Ring halted while a started column or export waits for its descriptor
     - Its read is not issued, or its data are discarded. It is drained and counted as dropped.
   * - ``RUN`` cleared, or ``TAIL`` moved back, while a failed read ahead is held or still on the bus
     - The copy and its error are discarded. The ring does not halt, and the descriptor is read again for the next column or export (section 9.8).
   * - Error response on one ring while the other ring is writing
     - Only the ring that issued the transfer halts. The other ring's bursts follow the bursts already addressed, in address order, and its columns or exports are written and counted as usual (section 9.8).
   * - ``RESTART`` while the ring is not halted, or halted and still busy
     - Ignored.
   * - ``BASE`` or ``SIZE`` written while ``RUN`` is 1 or the ring is busy
     - Ignored.
   * - ``BASE``, ``SIZE`` or ``RESTART`` written while a column or export refused at its first beat is drained
     - Performed as if the ring were idle, because the drain does not set the busy bit.
   * - ``EXP_MASK`` written during a channel's export
     - The mask is sampled at the first beat of each channel's job.
   * - Record and export bursts ready in one cycle
     - Write addresses alternate between the rings burst by burst, and write data follow the order of the addresses.
   * - A column's header arrives while the previous column is being written back
     - The column is taken at once and its data follow. The status words are written, and ``HEAD`` advances, in column order.
   * - A column or export takes a descriptor while an earlier one is still being written
     - The descriptor after those in progress is used. A failed read of it, or a failed check, halts the ring only for this column or export, and the earlier ones are written back as usual unless a transfer of their own fails (section 9.8).
   * - Data response error of one column or export while an earlier one waits for its write-back
     - The earlier one is written back and ``HEAD`` advances past it. The failing one and every later one are dropped, and ``HEAD`` stays at the failing one. If the earlier one's status write fails as well, it is dropped too and ``HEAD`` stays at it, with ``ERR_SRC`` 2 kept (section 9.8).
   * - Reset during a burst
     - The burst is abandoned (section 9.2).
