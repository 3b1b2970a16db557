.. ============================================================================
.. dsp_sched.rst : DSP scheduler and bank reader
.. ============================================================================

=============================================
DSP scheduler and bank reader (bk_dsp_sched)
=============================================

1 Design
========

``bk_dsp_sched`` takes the periods that the shot sequencer reports as
finished, waits until their bank is released and reads the bank out as a
stream of job beats for the pile-up unit. Reading a word also clears it, so
the engines and the reference histogram clear behind the reader. A period
carries a coarse column, a zoom column or both, and its DSP work is the
reference job, the zoom jobs of its zoom column and the coarse jobs of its
coarse column (datapath specification, section 8.3).

The unit contains a two-entry period queue, the bank reader
(``bk_dsp_reader``), a four-entry output FIFO (``bk_dsp_fifo``) and the
reference statistics (``bk_dsp_ref``). The reference statistics find the
reference peak, keep the reference window start ``Z`` of both banks and form
the sums of the reference zoom window for the range estimator (datapath
specification, section 8.4).

1.1 Ports
---------

The ports are listed below. Types are those of ``bk_pkg``.

====================  =====  ===========================  ========================
Port                  Dir    Type                         Description
====================  =====  ===========================  ========================
``i_clk``             in     logic                        clock
``i_rst_n``           in     logic                        synchronous reset,
                                                          active low
``i_ctx``             in     dsp_ctx_t [NUM_CTX-1:0]      ``ref_min`` and
                                                          ``ref_enable`` of the
                                                          contexts
``i_abort``           in     logic                        abort pulse
``i_col_done``        in     logic                        period finished
``i_col_info``        in     col_info_t                   bank and columns of the
                                                          period
``i_released``        in     logic [1:0]                  bank released, per bank
``o_bank_done``       out    logic [1:0]                  last read of a bank done
``o_rd_valid``        out    logic [1:0]                  read request per engine
``o_rd_bank``         out    logic                        bank of the read
``o_rd_ch``           out    logic [3:0]                  local channel
``o_rd_pair``         out    logic [8:0]                  pair in the channel
``i_rd_valid``        in     logic [1:0]                  read data valid
``i_rd_hist``         in     count_t [1:0][1:0]           event counts per engine
``i_rd_trunc``        in     count_t [1:0][1:0]           truncation or entry
                                                          counts per engine
``o_ref_rd_valid``    out    logic                        reference read request
``o_ref_rd_bank``     out    logic                        bank of the read
``o_ref_rd_pair``     out    logic [5:0]                  reference pair
``i_ref_rd_valid``    in     logic                        reference data valid
``i_ref_rd_hist``     in     count_t [1:0]                reference counts
``o_ref_zs``          out    logic [1:0][9:0]             window start ``Z`` per
                                                          bank, LSB
``o_t0_valid``        out    logic                        t0 sums valid, one
                                                          cycle
``o_t0``              out    t0_stats_t                   t0 sums of a zoom column
``o_valid``           out    logic                        beat valid
``i_ready``           in     logic                        beat taken when high
``o_beat``            out    rd_beat_t                    job beat
``o_busy``            out    logic                        a period is queued, read
                                                          or still in the FIFO
====================  =====  ===========================  ========================

The parameter ``NUM_CH`` (32 or 8) sets the channel count. Engine 0 serves
channels 0 to ``NUM_CH / 2 - 1`` and engine 1 the rest.

2 Period queue and release
==========================

Every ``i_col_done`` pushes its period record into the queue. At most two
periods are outstanding, counting the one being read, which the sequencer
guarantees because a period starts only on a cleared bank. The oldest period
starts once ``RELEASE_WAIT`` cycles (4) have passed since its
``i_col_done`` and ``i_released`` of its bank is high, and the reader is idle.
The first read follows one cycle after the start. The entry leaves the queue
with the last read of the period, and ``o_bank_done`` of its bank pulses in
the next cycle.

3 Job order and read addresses
==============================

The reference job comes first and reads pairs 0 to 47 of the reference
histogram, the 32 coarse pairs and then the 16 zoom pairs. The zoom jobs
follow when the period has a zoom column, and the coarse jobs when it has a
coarse column. Both kinds run through channels 0 to ``NUM_CH - 1`` in order,
on the engine of the channel with its local channel number. The segments of
a job are listed below in read order.

===========  ==================  =====  ===========  ====================
Job          Segment             Beats  Read pair    Beat ``pair``
===========  ==================  =====  ===========  ====================
zoom         ``SEG_ZENTRY``      48     464 to 511   0 to 47
zoom         ``SEG_BINS``        48     384 to 431   0 to 47
coarse       ``SEG_SPAN_ENTRY``  16     432 to 447   0 to 15
coarse       ``SEG_GATE_ENTRY``  16     448 to 463   0 to 15
coarse       ``SEG_BINS``        384    0 to 383     0 to 383
===========  ==================  =====  ===========  ====================

Reads have a fixed latency of ``HIST_RD_LAT`` (2) cycles and cannot be
stalled. Every engine read produces one beat. A reference read produces a
``JOB_REF`` beat only for the 32 coarse pairs of a period with a coarse
column. The other reference reads only feed the reference statistics. A read
that produces a beat is issued only while the FIFO entries plus such reads in
flight are fewer than four, so a beat always finds room. A reference read
without a beat needs no room and is issued every cycle. With ``i_ready`` high
the reader sustains one read and one beat per cycle.

4 Beats
=======

Every beat carries the job descriptor, the segment, the pair index, the
counts and a last flag. A job takes its column fields from the zoom column
in a zoom job and from the coarse column otherwise. The fields of the three
kinds of beat are listed below.

=================  =============================  ===========================  =====================
Field              Zoom beat                      Coarse beat                  Reference beat
=================  =============================  ===========================  =====================
``job.kind``       ``JOB_ZOOM``                   ``JOB_COARSE``               ``JOB_REF``
``job.ch``         channel of the job             channel of the job           0
``job.ctx``        context slot of the column     as zoom                      as zoom
``job.drop``       column dropped, section 6      as zoom                      as zoom
``job.no_ref``     reference window flag,         reference peak flag,         0
                   section 5                      section 5
``job.overrun``    from the column record         as zoom                      as zoom
``job.col_first``  1 on every beat of channel 0   as zoom                      0
``job.col_last``   1 on every beat of channel     as zoom                      0
                   ``NUM_CH - 1``
``job.per_last``   as ``col_last`` when the       as ``col_last``              0
                   period has no coarse column,
                   else 0
``job.bank``       bank of the period             as zoom                      as zoom
``job.col_addr``   column address                 as zoom                      as zoom
``job.col_seq``    column sequence number         as zoom                      as zoom
``seg``            segment                        segment                      ``SEG_BINS``
``pair``           pair within the segment        pair within the segment      reference pair,
                                                                               0 to 31
``hist``           event counts of the pair, 0    event counts of the pair,    reference counts of
                   in ``SEG_ZENTRY``              0 in the entry segments      bins ``2 pair`` and
                                                                               ``2 pair + 1``
``trunc``          truncation counts, or zoom     truncation counts, or        0
                   entry counts in                entry counts in the entry
                   ``SEG_ZENTRY``                 segments
``last``           1 on ``SEG_BINS`` pair 47      1 on ``SEG_BINS`` pair 383   1 on pair 31
=================  =============================  ===========================  =====================

The entry segments return 0 for ``hist`` because pairs 432 and above exist
only in the truncation memory. The reference job is the only job of its kind,
and its beats carry ``col_first`` and ``col_last`` at 0.

5 Reference statistics
======================

The reference statistics take the reference reads as they return, two bins
per cycle, and hold no copy of the histogram. On the 32 coarse pairs they
keep the first bin ``m`` with the largest count and whether any count reaches
``ref_min`` of the coarse column's context. On the 16 zoom pairs they add up
``S0`` and ``S1`` of the datapath specification, section 8.4, where zoom bins
``2q`` and ``2q + 1`` of pair ``32 + q`` weigh ``4q + 1`` and ``4q + 3``, and
keep whether any count reaches ``ref_min`` of the zoom column's context. The
results are listed below.

=====================  ========================================  ====================
Result                 Value                                     Taken
=====================  ========================================  ====================
coarse ``no_ref``      no reference coarse count reaches         with the last
                       ``ref_min``, or ``ref_enable`` is 0, in   reference pair
                       the coarse column's context
zoom ``no_ref``        as coarse, on the reference zoom counts   with the last
                       and the zoom column's context             reference pair
``o_t0``               ``S0``, ``S1``, ``Z`` of the period's     ``o_t0_valid``,
                       bank before this period's update, zoom    ``HIST_RD_LAT + 2``
                       ``no_ref``                                cycles after the
                                                                 last reference read
``o_ref_zs[bank]``     ``min(960, max(0, 16 m - 24))``           same cycle as
                                                                 ``o_t0_valid``
=====================  ========================================  ====================

``o_t0_valid`` pulses once for every period with a zoom column and
``o_ref_zs`` of the period's bank is written for every period with a coarse
column. Both happen whether or not the column is dropped, so the range
estimator sees one set of sums for every zoom column whose jobs it receives.
The ``Z`` placed in ``o_t0`` is the one that the zoom column's pass used,
because the coarse column of the same bank overwrites it in the same cycle.
Both entries of ``o_ref_zs`` are 0 after reset. The unit has no run start
input, so a new run keeps the values of the previous one until its first
coarse columns overwrite them, which happens before the first zoom pass of
each bank.

The flags are ready when the first zoom or coarse beat of the period reaches
the FIFO, because those reads are issued after the last reference read.

6 Abort
=======

An abort sets the drop flag of both columns of every period in the queue, of
the period being read and of the reads in flight. Beats already in the FIFO
are marked as well, except the one presented on ``o_beat``, which stays
stable as the handshake requires. A period whose ``i_col_done`` arrives in
the cycle of the abort is dropped too. Dropped periods are still read and
cleared in full, in the same order, and ``o_bank_done`` pulses as usual.
Beats that have already left the unit keep ``drop = 0``. The core drops them
further on, at the peak detector and at the range estimator (datapath
specification, section 8.3), so a zoom column of which part has left the
unit is still delivered whole or dropped whole.

7 Budget
========

A period takes ``RELEASE_WAIT + 1 + 48 + 96 Nz + 416 Nc`` cycles from
``i_col_done`` to its ``o_bank_done`` with ``i_ready`` high and the bank
released in time, where ``Nz`` and ``Nc`` are ``NUM_CH`` or 0 as the period
has a zoom or a coarse column. The zoom jobs add ``96 NUM_CH`` read cycles
and the reference zoom pairs 16. The worst case is a period with both
columns. The read times are listed below.

==========  ======================  ===========  ==========  =================
Channels    Columns of the period   Cycles to    Beats       Share of the
                                    bank done                28,672-cycle
                                                             period
==========  ======================  ===========  ==========  =================
32          coarse and zoom         16,437       16,416      57%
32          coarse only             13,365       13,344      47%
32          zoom only               3,125        3,072       11%
8           coarse and zoom         4,149        4,128       14%
8           coarse only             3,381        3,360       12%
8           zoom only               821          768         3%
==========  ======================  ===========  ==========  =================

The reference beats pass under the same credit as the job beats, so with
``i_ready`` high they cost no cycle beyond the 48 reference reads. The last
beat leaves two cycles after ``o_bank_done``. A stalled ``i_ready`` adds its
stall cycles one for one.

7.1 Minimum pass length
-----------------------

The DSP work of period ``k`` runs while period ``k + 1`` fires, and the
boundary that ends period ``k + 1`` starts period ``k + 2`` on the same bank.
That boundary is strobed only when the bank is cleared and period ``k`` has
left the range estimator. The work ``W`` of a period is counted from its
``i_col_done`` to the cycle in which the sequencer may take that strobe
decision, for a period with both columns, four echoes on every channel and
``R = 32``. Its parts are listed below for the builds, which all have 32 MAC
lanes.

==================================  ============================  ======  =====
Part                                Cycles                        32 ch   8 ch
==================================  ============================  ======  =====
release wait, start, reference job  ``RELEASE_WAIT + 1 + 48``     53      53
zoom and coarse jobs                ``512 NUM_CH``                16,384  4,096
canceller adaptation batch          ``32 max(NUM_CH, 26) + 26``   1,050   858
last beat after ``o_bank_done``     2                             2       2
pipeline tail to the period close   256                           256     256
col_done and strobe decision        4                             4       4
margin                              1,024                         1,024   1,024
total ``W``                                                       18,773  6,293
==================================  ============================  ======  =====

The job reads are those of section 7 with ``i_ready`` high. The adaptation
batch of a column starts when its last coarse beat enters the canceller and
takes ``R NUM_CH + 26`` cycles at 32 lanes when ``NUM_CH`` is at least the
26-cycle loop, and at most ``26 R + 26`` below it (840 cycles at 8
channels). The batch is client 1 of the MAC array and has priority over the
matched filter, so it holds the filter's last pairs of the same period, and
with them the period close, for up to its whole length. The batch of the
previous period has then long ended, because it ended before that period's
close. The reference job of a column also waits for the previous batch
(``ref_ok`` in the canceller), which this row covers as well. The tail
allowance covers the pile-up pipeline (25 cycles), the canceller stream (7),
the matched filter (12), the peak detector's window and echo unit (at most
103 after the last beat), the range estimator's period close (1) and the
flight register that feeds ``bank_clear`` (1), 149 cycles in all. The
stall of about 2 cycles per zoom job in the peak detector does not arise
here, because a zoom job reaches it at half rate behind its entry beats.
``i_col_done`` comes one cycle after the first trigger of the next period,
and the strobe decision for the period after that is taken three cycles
before its first trigger. The release row counts only ``RELEASE_WAIT``. The
non-guaranteed entries of the ending shot can stay queued until the next
shot marker (at most 119 cycles), finalization waits 8 more, and up to 64
truncation and entry items per engine then leave one per cycle, so the bank
can be released about 190 cycles after ``i_col_done``. This delay is taken
from the margin.

A period with both passes fires at least every 112 cycles, and a period
with one pass fires each shot at the column rate limit of 224 cycles. With
every pass at least ``PASS_MIN = ceil(W / 224)`` shots long, a period with
both passes lasts at least ``224 PASS_MIN`` cycles, which covers ``W`` however
the coarse and zoom contexts of a period differ. A period with one pass lasts
at least ``224 (PASS_MIN - 1) + 112`` cycles, because its first shot can come
112 cycles after the previous period's last shot of another column. That
covers the coarse-only work of a start-up period, and in the zoom-only
periods of a stop it is 69 cycles short of ``W`` at 32 channels, inside the
margin. The package function ``pass_min`` returns it,
and the host refuses a commit below it (interface specification, section
7.1).

==========  ==========  ============  ================================
Channels    ``W``       ``PASS_MIN``  Shortest period at ``PASS_MIN``
==========  ==========  ============  ================================
32          18,773      84            18,816
8           6,293       29            6,496
==========  ==========  ============  ================================

The margin was checked against ``test_dsp_worst_column`` (``make test``),
which measured 16,495 cycles at 32 channels and 128 + 128 shots from the
first reference beat of a period to the later of its last coarse beat and
the last record of its zoom column. The same span in the table, without the batch and the
margin, is 16,699 cycles. At ``PASS_MIN``, ``test_min_period`` (``make
test``) ran seven columns at 84 + 84 shots, 32 channels and dither off, so
every shot interval was the shortest, with four echoes on every channel.
No trigger of the 840 interleaved ones was late,
``LASER_IDLE`` and ``OVERRUNS`` stayed unchanged, and the longest span was
again 16,495 cycles.

8 Verification
==============

The cocotb testbench models the two engines and the reference histogram in
Python. Each returns known data per bank, engine, channel and pair, with the
fixed read latency, and the data of a bank changes once its bank-done strobe
has been seen, as after a clear. The expected reads and beats come from that
model and from the job order above. The window start, the t0 sums and both
no-reference flags come from a separate Python function written from the
datapath specification, section 8.4, which is applied to the whole reference
histogram of each period.

The tests are listed below. All of them passed on Verilator 5.052 with
assertions on, at 8 channels, and ``order_and_contents`` also at 32.

=====================  =======================================================
Test                   Checks
=====================  =======================================================
order_and_contents     a run of coarse-only, full and zoom-only periods: every
                       read, reference read and beat, ``o_t0`` and
                       ``o_ref_zs``, one beat per cycle within a job, read
                       times of every kind of period, last beat two cycles
                       after ``o_bank_done``
backpressure           ``i_ready`` high 55% of cycles over queued periods,
                       every beat in order, ``no_ref`` for ``ref_min`` 0 and
                       for a disabled reference
release_wait           no read before the bank is released
abort_mid_column       abort during zoom jobs, drop from the abort on, queued
                       periods dropped, a period reported in the abort cycle
                       dropped, reads, t0 pulses and bank-done strobes
                       unchanged
reset_mid_column       reset in mid-period silences every output and clears
                       ``o_ref_zs``, a period reported in the first cycle
                       after reset is read whole
reference_window       a run of twelve periods: peak bins 0, 1, 2, 61, 62 and
                       63, ties within and across pairs, zoom sums at full
                       scale, a zoom count equal to ``ref_min`` and one
                       below, ``ref_enable`` 0, ``o_t0`` pulse timing
=====================  =======================================================

The concurrent assertions check that read data returns exactly when the
reader expects it, that the FIFO never overflows and holds its output while
stalled, that the queue never takes a third period, that a period starts
only on a released bank, that the segments match the job kind, that ``Z``
stays within 960 and that ``o_t0_valid`` is a single-cycle pulse.
