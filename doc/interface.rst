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
channels.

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

1.2 Reset
---------

While ``i_rst_n`` is low every control register returns to its reset value,
``o_pready`` and ``o_axis_tvalid`` are low, ``o_laser_trig`` is low and TDC
events are ignored. In the first cycle after ``i_rst_n`` rises, an APB access
completes normally and a TDC event is accepted (and ignored, because no shot
is running). After reset the engines clear every histogram word, which takes
8,192 cycles at 32 channels. ``CTRL.ENABLE`` is accepted during this time and
the first trigger waits for the clear to finish.

2 TDC ports
===========

A channel may present at most one event every four cycles. Events closer than
that are processed and counted as port-contract errors. An event belongs to
the shot whose trigger came before its arrival cycle (see the datapath
specification, section 2.1). An event in the trigger cycle belongs to the
ending shot. Every event of a shot must arrive before the next trigger,
which limits ``HIST_START`` plus the TDC latency to 1,712 LSB. There is no
backpressure toward the TDC.

3 Laser trigger and column
==========================

``o_laser_trig`` is a one-cycle pulse. Successive triggers are at least 112
cycles apart, plus the dither ``0..7`` drawn from a 16-bit LFSR when dither is
enabled, and further apart when a boundary waits for a cleared bank or the
per-column rate limit holds. ``o_column`` changes only in a trigger cycle.

4 APB4 slave
============

The slave has no wait states: ``o_pready`` is high in every access phase
while the block is out of reset. ``o_pslverr`` is raised in the access phase
for an address that is not in the register map, and a write to it has no
effect. Writes to read-only registers are ignored without an error. Byte
strobes apply to read-write registers. A write takes effect at the end of its
access phase.

5 Record stream
===============

Records leave on a 64-bit AXI4-Stream in whole columns. A column is a header
beat followed by one echo beat per echo, ordered by channel and then by range,
with ``o_axis_tlast`` on the final beat (the header when the column has no
echoes). ``o_axis_tdata`` and ``o_axis_tlast`` are stable while
``o_axis_tvalid`` is high and ``i_axis_tready`` is low. The record buffer
holds two whole columns. A column is released to the stream only when all its
records are in the buffer. When a column's records start and no column slot is
free, the column is dropped whole, ``COL_DROPS`` counts it and the
``COL_DROP`` interrupt is raised. A column that has started to leave is always
completed. The DSP path never waits for the stream.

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
                        one per started column, dropped columns included
31:2       reserved     zero
1          overrun      a boundary of this column's pass was held
0          no_ref       reference below ``ref_min`` or disabled
=========  ===========  =====================================================

5.2 Echo beat
-------------

The echo beat is laid out as follows.

=========  ============  ====================================================
Bits       Field         Description
=========  ============  ====================================================
63:62      kind          ``2'b01``
61:57      channel       channel 0 to 31
56:55      index         echo index within the channel, in order of range
54         double_talk   canceller frozen for the channel (zero until the
                         canceller exists)
53         no_ref        column flagged no-reference
52         saturated     peak bin saturated
51         coarse_only   range taken from the coarse histogram
50:32      range         signed, 1/16 TDC LSB, from the start of range bin 0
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
                                            selects the reference lane
0x034    CNT_OFFERED      RO    0           offered events of the channel
0x038    CNT_ACCEPTED     RO    0           accepted events of the channel
0x03C    CNT_TRUNC        RO    0           truncated shots of the channel
0x040    CNT_NOTKEPT      RO    0           events not kept of the channel
0x044    CNT_ORDER        RO    0           order errors of the channel
0x048    CNT_PORT         RO    0           port-contract errors of the channel
0x04C    CNT_CLEAR        W1    0           bit 0 clears every event counter
0x050    XT_CAL           RW    1           bits 7:0 calibration columns (0 counts as 1)
0x054    XT_WSEL          RW    0           bits 4:0 channel, bits 11:8 tap of the
                                            weight to read, a write starts the fetch
0x058    XT_WDATA         RO    0           bits 15:0 the selected weight (Q1.14), bit
                                            31 set once the fetch after the last
                                            XT_WSEL write is done
0x05C    REC_ERRS         RO    0           record-stream protocol errors, saturating
=======  ===============  ====  ==========  ============================================

The sequencer states in ``STATUS`` are 0 init clear, 1 idle, 2 running,
3 stopping and 4 aborting. The per-channel counters are 32-bit saturating and
the selected value appears one cycle after ``CNT_SEL`` is written.

6.2 Shadow registers
--------------------

The shadow registers are listed below with their reset values, which form the
context in use after reset.

=======  ===========  ==============  =============  ==========================
Offset   Name         Field           Reset          Range and clamp
=======  ===========  ==============  =============  ==========================
0x100    SHOTS        11:0 coarse     128            1 to 4095, 0 clamps to 1
                      27:16 zoom      128            1 to 4095, 0 clamps to 1
0x104    COLUMNS      6:0 columns     1              1 to 64
0x108    ADMIT        2:0 G           4              0 to 4
                      11:8 quantum    1              1 to 15
0x10C    TIMING       9:0 hist_start  512            dead to 1023 LSB
                      25:16 dead      512            0 to 512 LSB
0x110    REF          13:0 ref_start  768            LSB
                      27:16 ref_min   4              counts
                      31 ref_enable   1
0x114    AMBIENT      2:0 pre_len     6              0 to 6, bins ``2^n``
                      13:8 guard      0              0 to ``64 - 2^n``
                      27:16 floor     8              shots
0x118    PEAK         7:0 k           0x50           unsigned Q4.4
                      11:8 radius     2              1 to 15
0x11C    CHAN_EN      31:0            0xFFFFFFFF     channel enables
0x120    XT_CTRL      5:0 range R     32             0 to 32
                      8 adapt         1
                      19:16 hold      4              columns
                      31:24 dt_gain   0x08           unsigned Q4.4, 0 is off
0x124    XT_STEP      15:0 mu         0x2000         Q1.15, 0 clamps to 1
                      31:16 eps       0x0100         ``2^-14`` lambda^2, 0 clamps
                                                     to 1
0x128    XT_ALIGN     5:0 align       32             reference bin under range
                                                     bin 0
0x140    TMPL_C n     15:0 tap 2n     see below      coarse template, Q2.14,
                      31:16 tap 2n+1                 ``0x140 + 4n``, n 0 to 7
0x160    TMPL_Z n     15:0 tap 2n     see below      zoom template, Q2.14,
                      31:16 tap 2n+1                 ``0x160 + 4n``, n 0 to 7
0x200    CHn_SKEW     9:0 skew        0              LSB, channel n at
                                                     ``0x200 + 8n``
0x204    CHn_GATE     9:0 start       0              range bin 0 to 703
                      25:16 end       703            range bin 0 to 703
=======  ===========  ==============  =============  ==========================

The coarse template resets to ``0x2000`` at taps 6 and 8, ``0x4000`` at tap 7
and zero elsewhere. The zoom template resets to ``0x4000`` at taps 6 to 9 and
zero elsewhere.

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
6     REC_ERR      a record-stream protocol error dropped an open column
7     CAL_DONE     the last calibration column is processed
====  ===========  ===================================================

7 Commits and contexts
======================

Writing 1 to ``CTRL.COMMIT`` marks the shadow set pending. At the next column
boundary strobe the host copies the shadow set into a free context slot and
makes it current, and ``CTRL.COMMIT`` reads 0 again. A slot is free when it is
not current and no column in flight uses it. Up to four contexts are alive.
When none is free the commit stays pending until a later boundary. While the
sequencer is idle a pending commit is applied at once.

8 Requests that meet
====================

The outcome of every case in which two requests meet on one cycle, address or
resource is listed below.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Outcome
   * - Shadow write in the boundary-strobe cycle
     - The copy holds the value before the write, so the write goes to the next commit.
   * - ``CTRL.COMMIT`` written in the strobe cycle
     - Pending from the next cycle, so it applies at the next boundary.
   * - ``CTRL.COMMIT`` written before the strobe
     - Applied at the strobe. The column that starts two cycles later uses it.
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
   * - Counter increment and CNT_CLEAR in one cycle
     - The clear wins.
   * - Column start while no record slot is free
     - Column dropped whole.
   * - Column start in the cycle the last beat of a full buffer is accepted
     - The freed slot is reused and the column kept.
   * - Abort of a column already dropped at its start
     - Counted once.
