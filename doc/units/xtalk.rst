.. ============================================================================
.. xtalk.rst : crosstalk canceller unit
.. ============================================================================

========================================
Crosstalk canceller (bk_xtalk)
========================================

1 Design
========

``bk_xtalk`` sits between the pile-up unit and the matched filter. It keeps
the corrected reference histogram of each column as the regressor, predicts
the cover-glass return of every channel in the first ``R`` range bins,
subtracts it from the stream together with the ambient rate, and after the
last channel of a column runs the NLMS adaptation batch on the folded MAC
array. The arithmetic is that of the datapath specification, sections 6.3,
6.4 and 7.1 to 7.5, and the registers are those of the interface
specification, section 6.

The unit is split into the modules below. ``bk_xtalk_pkg`` holds their
local widths, the weight word type and the MAC tag layout.

======================  ======================================================
Module                  Contents
======================  ======================================================
``bk_xtalk``            instances of the modules below and of the ``d``
                        store, and their wiring
``bk_xtalk_control``    regressor capture, column control, calibration and
                        hold-over state, weight read register, port select
                        of the ``d`` store
``bk_xtalk_stream``     residual stream pipeline and both freeze detectors
``bk_xtalk_issue``      MAC beats of the energies, the prediction and the
                        batch, energy and prediction results
``bk_xtalk_batch``      batch order, error and step pipeline, rounded weight
                        updates
``bk_xtalk_norm``       ``z_i``, ``dn_i`` and the restoring divider for
                        ``q_i``
``bk_xtalk_wstore``     weight store, one channel word per read, update
                        register and saturating update sum
======================  ======================================================

The weights are held in flops (``NUM_CH`` words of 256 bits) rather than in
a macro. The batch reads one channel word for the filter of a pair and, in
the same cycle, reads and rewrites the word of an earlier pair in its update,
which a macro with one read and one write port cannot do. The values
``d_{c,i}`` sit in a ``bk_ram_2p`` of ``32 NUM_CH`` words of 24 bits, written
by the stream on both ports and read by the batch on both ports.

1.1 Parameters
--------------

The parameters are listed below.

===========  =======  ========================================================
Parameter    Default  Description
===========  =======  ========================================================
``NUM_CH``   32       channels, 32 or 8
``LANES``    32       lanes of the MAC array, a power of two from 2 to 32
``MAC_LAT``  8        cycles from an accepted MAC beat to its result, used
                      only to size the batch queues, so the unit works with
                      any latency up to ``MAC_LAT + 4``
===========  =======  ========================================================

1.2 Ports
---------

The ports are listed below. Types are those of ``bk_pkg``, and ``BEATS`` is
``32 / LANES``.

=====================  =====  ===================================  ===========================================
Port                   Dir    Type                                 Description
=====================  =====  ===================================  ===========================================
``i_clk``              in     logic                                clock
``i_rst_n``            in     logic                                synchronous reset, active low
``i_ctx``              in     xtalk_ctx_t [NUM_CTX-1:0]            ``pre_len_log2``, ``k`` and the
                                                                   canceller fields of the contexts
``i_ctx_chan_en``      in     logic [NUM_CTX-1:0][NUM_CH-1:0]      channel enables of the contexts
                                                                   (``CHAN_EN``)
``i_valid``            in     logic                                input beat valid
``o_ready``            out    logic                                input beat taken when high
``i_beat``             in     lam_beat_t                           beat from the pile-up unit
``o_valid``            out    logic                                output beat valid
``i_ready``            in     logic                                output beat taken when high
``o_beat``             out    xt_beat_t                            range or zoom pair to the matched filter
``o_mac_valid``        out    logic                                MAC beat valid
``i_mac_ready``        in     logic                                MAC beat taken when high
``o_mac_ctl``          out    mac_ctl_t                            first, last and tag of the beat
``o_mac_a``            out    logic signed [LANES-1:0][15:0]       first operand per lane
``o_mac_b``            out    logic signed [LANES-1:0][15:0]       second operand per lane
``i_mac_valid``        in     logic [1:0]                          result of half 0 and half 1
``i_mac_tag``          in     logic [MAC_TAG_W-1:0]                tag of the result
``i_mac_lane``         in     logic signed [LANES-1:0][35:0]       lane accumulators
``i_mac_sum``          in     logic signed [1:0][39:0]             sum of each half
``i_cal``              in     logic                                pulse, ``CTRL.CAL`` written 1
``i_cal_cols``         in     logic [CAL_W-1:0]                    ``XT_CAL``, 0 counts as 1
``o_cal_pending``      out    logic                                ``CTRL.CAL`` read value
``o_calibrated``       out    logic                                ``STATUS`` bit 17
``o_cal_busy``         out    logic                                ``STATUS`` bit 18
``o_cal_done``         out    logic                                one-cycle pulse, interrupt ``CAL_DONE``
``i_wsel_write``       in     logic                                pulse, ``XT_WSEL`` written
``i_wsel_ch``          in     logic [CH_W-1:0]                     channel of the weight to read
``i_wsel_tap``         in     logic [3:0]                          tap of the weight to read
``o_wdata``            out    logic signed [W_W-1:0]               selected weight, Q1.14
``o_wdata_valid``      out    logic                                ``XT_WDATA`` bit 31
``o_busy``             out    logic                                energy, normalization or batch running
=====================  =====  ===================================  ===========================================

2 Operation
===========

2.1 Input
---------

A column is one ``JOB_REF`` job of 32 beats (pair ``p`` carries reference
bins ``2p`` and ``2p + 1``) followed by ``NUM_CH`` ``JOB_COARSE`` jobs in
channel order, each of 384 beats: the pre-pulse pairs 0 to 31, then the
range pairs 32 to 383 (range bins ``2(p - 32)`` and ``2(p - 32) + 1``), with
``last`` on the final beat of every job and ``job.col_last`` on the beats of
channel ``NUM_CH - 1``. Every column starts with its reference job, and its
coarse jobs carry the same ``job.ctx``. The ``JOB_ZOOM`` jobs of another
column (48 beats each, ``last`` on pair 47) may come between the reference
job and the first coarse job, or without any reference or coarse job in a
zoom-only period (section 2.7). Beats must be held unchanged while
``o_ready`` is low. ``o_ready`` may depend on ``i_beat``.

Every context field is read from ``i_ctx[job.ctx]`` of the reference job,
and the slot must not change until the column's batch is done. The unit
clamps the fields below again, as the commit does.

==================  ============================================================
Field               Value used
==================  ============================================================
``R``               ``min(xt_range, 32)``
``P``               ``2^min(pre_len_log2, 6)``
``xt_mu``           ``xt_mu`` limited to 1 to ``0xFFF0``
``xt_eps``          ``max(xt_eps, 1)``
==================  ============================================================

``o_ready`` is low while ``i_rst_n`` is low, and otherwise low in the cases
below. With none of them the unit takes one beat per cycle.

* The output skid buffer is full.
* The beat belongs to a reference job and the previous column has not
  finished, which is the case until its last coarse beat has left the
  stream pipeline and its batch, its energies and its normalization are
  done.
* The beat is a range pair (``pair >= 32``) of a coarse job without
  ``drop`` and the prediction of the job is not complete.

2.2 Reference job
-----------------

The beats of a reference job without ``drop`` build the regressor ``x[m]``,
``m = -15..31``, and ``x_max`` (datapath section 7.1). Bins outside the window and
no-data bins give zero. The first beat takes a pending calibration command
(section 2.6). After the last beat the energies ``p_i`` run on the MAC array
and then the normalization computes ``z_i`` and ``q_i`` for ``i < R`` in the
background. A reference job with ``drop`` changes nothing and produces no
output.

2.3 Stream
----------

Every coarse job produces exactly 352 output beats, the range pairs in order,
with ``pair`` counting 0 to 351 and ``last`` on pair 351. Pre-pulse pairs and
reference jobs produce no output. The output fields of range bin ``r`` are
listed below, with ``A`` from ``amb_sum`` of the beat (datapath section 6.3)
and ``y_r`` the prediction (zero for ``r >= R``).

=================  ==============================================================
Field              Value
=================  ==============================================================
``job``            copied from the input beat
``resid``          ``sat16(lambda_r - A - y_r)``, 0 for a no-data bin
``base``           ``min(65535, A + max(0, y_r))``
``live``           copied
``nodata``         copied
``sat``            copied
``double_talk``    1 when either detector of datapath section 7.3 has fired on
                   a bin of this job up to and including the bins of this
                   beat, final from pair ``R / 2`` on
``last``           copied
=================  ==============================================================

The prediction ``y_r`` of channel ``c`` uses the weights as they stand at
the first beat of the job, and is computed on the MAC array while the
pre-pulse pairs pass. The detectors fire whatever the calibration and
adaptation state, so ``double_talk`` reports them in every column. A beat
with ``drop`` uses ``y_r = 0``, sets no detector and carries
``double_talk = 0``.

For every coarse job without ``drop`` the stream stores
``d_{c,i} = lambda_i - A`` (0 for a no-data bin) for ``i < R`` for the
batch, exact in 24 bits.

2.4 Column end and adaptation batch
-----------------------------------

The column ends when the last beat of the ``col_last`` job leaves the
stream pipeline. If that beat has ``drop``, the column changes no state:
no batch, no hold-over update and no calibration count. Otherwise, for
every channel at once, the adapt bit and the hold-over count are set as in
datapath section 7.4, with ``no_ref`` taken from that beat and the channel
enables from the column's context slot, and the batch of datapath section
7.5 starts once the normalization is done. A column with ``no_ref`` set
adapts no channel, also during a calibration, and is not counted as a
calibration column. Its hold-over counts change as outside a
calibration. This cannot be observed, because the calibration columns that
follow adapt every channel and clear the counts.

The batch runs the pairs ``(c, i)`` in the order ``i = 0..R-1``,
``c = 0..NUM_CH-1``, skipping channels that do not adapt. Pair ``(c, i)``
starts only when the weight write of ``(c, i - 1)`` is done, which inserts
the idle slots of datapath section 7.5 where ``NUM_CH`` is below the loop latency.
The order of the arithmetic is fixed by the specification, so the timing
does not change any result.

2.5 Weight store and weight read
--------------------------------

Each channel holds 16 weights, cleared at reset and at a calibration start.
A channel that has never been written since the last clear reads as zero.

``o_wdata`` and ``o_wdata_valid`` form a weight register that the host
shows as ``XT_WDATA``. The pulse ``i_wsel_write`` clears ``o_wdata_valid``
at the next edge and starts a fetch of ``w[i_wsel_ch][i_wsel_tap]``. The
fetch is made in the first cycle after the pulse in which no batch is
running and the prediction does not read the store, and ``o_wdata`` and
``o_wdata_valid`` are set at the second edge after it. A further pulse
before that restarts the fetch with the new selection, and a pulse in the
cycle the fetch completes wins. A channel at or above ``NUM_CH`` reads as
zero. ``o_wdata`` holds its value until the next fetch completes, and
``o_wdata_valid`` stays high until the next pulse.

2.6 Calibration
---------------

``i_cal`` latches the command with ``i_cal_cols`` (0 counts as 1) and sets
``o_cal_pending``. The first beat of the next reference job without
``drop`` takes it: ``o_cal_pending`` falls, every weight is cleared,
``o_cal_busy`` rises and that column and the following ``XT_CAL - 1``
columns that end without ``drop`` and without ``no_ref`` are calibration
columns. The column that takes the command clears the weights even when it
has ``no_ref`` set, and is then not counted. A command
written in the cycle it is taken stays pending with its new count. When the
batch of the last calibration column is done, ``o_calibrated`` is set,
``o_cal_busy`` falls and ``o_cal_done`` pulses for one cycle.
``o_calibrated`` is cleared only by reset.

2.7 Zoom jobs
-------------

A zoom job is forwarded beat for beat, 48 output beats with ``pair`` 0 to 47
and ``last`` on pair 47, through the same pipeline as the range pairs. Its
output fields are listed below, with ``A`` formed from ``amb_sum`` of the
beat and ``pre_len_log2`` of the zoom job's own context
(``i_ctx[job.ctx]``), as in datapath section 6.3.

=================  ==============================================================
Field              Value
=================  ==============================================================
``job``            copied from the input beat
``resid``          ``sat16(lambda - Az)`` with ``Az = (A + 4) >> 3``, 0 for a
                   no-data bin
``base``           ``min(65535, Az)``
``live``           copied
``nodata``         copied
``sat``            copied
``double_talk``    0
``last``           copied
=================  ==============================================================

A zoom beat is never held for a prediction or for the batch, and it has no
prediction, stores no ``d`` value and reaches neither detector. A zoom job
never ends a column, even when it carries ``col_last``, so the regressor,
the energies, the batch, the hold-over counts and the calibration count are
those of the coarse columns alone. A zoom-only period can therefore follow
a column while its batch runs. The pre-pulse length of the beat is taken
with the beat and travels beside it into stage 1, because the reference
job's context is that of the coarse column.

3 Timing
========

3.1 Stream
----------

A range or zoom beat accepted at clock edge ``t`` can be taken at the output at
edge ``t + 7`` at the earliest. The stream has six register stages and a
two-entry skid buffer, all moved by a common enable that is high while the
skid buffer is not full, so there is no combinational path from ``i_ready``
to ``o_ready``. The column ends when the last beat of the ``col_last`` job
enters the skid buffer, and the batch can start in the cycle after.

3.2 MAC array
-------------

The unit is client 1 of the MAC arbiter. A beat is held unchanged while
``i_mac_ready`` is low. Results are routed by the tag, whose layout is
listed below.

=======  =======  ===========================================================
Bits     Field    Value
=======  =======  ===========================================================
15:14    kind     1 energy, 2 prediction, 3 batch
13:9     ch       channel of the batch filter
8:4      sample   sample ``i`` of the batch filter, or ``j`` of an energy or
                  prediction beat
3        filter   half 0 of a batch beat holds a filter
2        update   half 1 of a batch beat holds an update
1:0      spare    zero
=======  =======  ===========================================================

The halves and lanes are used as listed below. Lane ``l`` of a half covers
tap ``k = b LANES / 2 + l`` on beat ``b`` of a sequence of ``BEATS`` beats.

==========  ==========================================  =====================
Use         Half 0 and half 1                           Beats
==========  ==========================================  =====================
energy      ``a = b = x[i - k]``, ``i = 2j`` in half 0  ``ceil(R / 2) BEATS``
            and ``2j + 1`` in half 1
prediction  ``a = w_c[k]``, ``b = x[r - k]``, with       ``ceil(R / 2) BEATS``
            ``r = 2j`` and ``2j + 1``
batch       half 0 the filter ``a = w_c[k]``,           ``BEATS`` per pair
            ``b = x[i - k]`` of one pair, half 1 the
            update ``a = g``, ``b = x[i' - k]`` of an
            earlier pair with ``first = last = 1``
==========  ==========================================  =====================

The prediction of a job goes ahead of the energies at the next sequence
boundary. In the batch a beat carries the next filter beat and the next
update beat, so the update of one pair runs beside the filter of a later
one. A half with nothing to do in a batch beat gets zero operands and both
``first`` and ``last``, and its result is ignored through the tag bits
above. Every sequence therefore opens with ``first``, spans at most
``BEATS`` beats and has no gaps.

3.3 Cycle counts
----------------

The cycle counts below were measured in a simulation of the unit's first
build, outside the make targets, with ``R = 32``, ``MAC_LAT = 8``, no stalls
on either stream and a MAC port that is always ready. They have not been
measured again since the weight update moved into the store (section 3.4).

=================================  ===============  ==============  =============
Step                               32 ch, 32 lanes  8 ch, 32 lanes  8 ch, 8 lanes
=================================  ===============  ==============  =============
reference job                      32               32              32
energies, after the reference job  41               41              137
normalization, after the energies  608              608             608
prediction, pair 0 to the last y   27               27              77
batch, from the column end         1,050            840             1,053
=================================  ===============  ==============  =============

Each normalization takes ``19`` cycles (leading-one detection, alignment
and 17 divider steps), so the whole takes ``19 R`` cycles and runs while
the coarse jobs stream. At 32 lanes the prediction ends before range pair
0 arrives, so the stream is never held for it. At 8 lanes range pair 0 of
every channel is held for about 45 cycles, which is below the cost of the
matched filter at that lane count.

The loop of one batch pair (filter read, filter, error and step, update,
weight write) takes 26 cycles at 32 lanes (``2 MAC_LAT + 10``). With
``NUM_CH BEATS`` at or above it the batch takes ``R NUM_CH BEATS`` cycles
plus the loop (1,050 at 32 channels and 32 lanes, 4,125 at 32 channels and
8 lanes). With fewer channels every sample waits for the loop, which gives
840 cycles at 8 channels and 32 lanes. The reference job of the next column
is held for the batch.

The unit test ``reset_batch`` (``make test``) times the batch of the present
RTL with ``R = 32`` from the column's last input beat to the fall of
``o_busy``: 1,052 cycles at 32 channels and 32 lanes, 656 at 8 channels and
32 lanes and 1,055 at 8 channels and 8 lanes. The figure at 8 channels and
32 lanes is below the 840 of the table, and the difference has not been
traced.

3.4 Weight update
-----------------

Neither ``bk_xtalk_batch`` nor ``bk_xtalk_wstore`` has a combinational path
from an input port to an output port, and every write input of the store
drives exactly one flop. The weight update is therefore split between the two
modules as listed below, with ``t`` the cycle in which the result of an update
beat arrives from half 1 of the MAC array.

=====  ==================================================================
Cycle  Step
=====  ==================================================================
t      the batch registers each lane result as ``(g x) >>> 15`` and its
       bit 14
t + 1  the batch drives ``o_wr_en``, the channel and the tap group from
       flops, and the rounded values ``(g x + 2^14) >>> 15`` as the
       registered part plus its bit, and the store takes them into its
       update register. After the last group of a pair the pending bit of
       its channel clears at the end of the cycle.
t + 2  the store reads the word of the channel in its update register, adds
       the values to the taps of the group, clamps them to Q1.14 and writes
       the word at the end of the cycle
=====  ==================================================================

The filter read of pair ``(c, i)`` must see every update of ``(c, i - 1)``.
It is issued at the earliest in cycle ``t + 2`` of the last update of that
pair, which is the cycle in which the store applies it, so the store forwards
the new word to its read register when the read channel is the one being
updated. At fewer than 32 lanes the update groups of one pair follow each
other at most one per cycle and touch different taps. Each reads the word in
the cycle it is applied, after the group before it has been written, so they
need no forwarding. With the forwarding the loop of section 3.3 keeps its 26
cycles.

The pending bit of a channel is set by the filter read of a pair and cleared
by the last group of its update in the write register, and it is the only
logic that keeps a pair of the channel out of the earlier stages of the
batch. The assertions of the batch and the store that state the rule are
listed below.

=================================  ===========================================
Assertion                          No filter read while a pair of the channel
                                   read is
=================================  ===========================================
``no_read_of_channel_in_flight``   in the filter slot, among the filter beats
(batch)                            in the MAC array, in the error, step,
                                   product or rounding stage, in the step
                                   queue, among the update beats in the MAC
                                   array or in the write register
``channel_read_after_write``       in the write register
(batch)
``no_read_of_arriving_write``      arriving at the store's input register
(store)
=================================  ===========================================

The store's input register is the one stage that may hold a pair of the
channel read, because the store forwards it. Copies of the batch whose
pending bit clears one stage early, or as the last update beat enters the
MAC array, fail ``no_read_of_channel_in_flight`` in the unit test
(verification document, section 4.7).

The batch asks for a filter read with ``o_rd_req`` and ``bk_xtalk_control``
issues it when the filter slot is empty or taken in the same cycle. The pairs
whose filter beats are in the array wait in a queue in order. Both ports of the
``d`` store read the values of the two oldest pairs in every cycle, and a
filter result takes port 1 when a result arrived in the cycle before it and
port 0 otherwise, so the ``d`` value is ready in the cycle of its result.

The absence of paths from input to output was checked by a Yosys run on each
module alone at ``NUM_CH = 8`` and ``LANES = 32``, outside the make targets,
which removed the flops after synthesis and traced the output cones back to
the inputs.

3.5 Reset
---------

While ``i_rst_n`` is low ``o_ready`` is low, and from the first clock edge
of the reset on ``o_valid``, ``o_mac_valid``, ``o_busy``, ``o_cal_pending``,
``o_calibrated``, ``o_cal_busy``, ``o_cal_done`` and ``o_wdata_valid`` are
low and ``o_wdata`` is zero. A calibration command or a weight read offered
during reset is ignored. Reset clears the column state, the calibration
state, the hold-over counts and the weights, which then read as zero. A beat,
a calibration command or a weight read offered in the first cycle after
reset is taken.

4 Implementation
================

``bk_xtalk`` contains only instances and the nets between them, so every
module of the unit can be laid out as a block of its own. Its hierarchy is
listed below.

=================================  ==========================================
Instance                           Module
=================================  ==========================================
``u_control``                      ``bk_xtalk_control``
``u_stream``                       ``bk_xtalk_stream``
``u_issue``                        ``bk_xtalk_issue``
``u_norm``                         ``bk_xtalk_norm``
``u_batch``                        ``bk_xtalk_batch``
``u_d_ram``                        ``bk_ram_2p`` (``d`` store)
``u_wstore``                       ``bk_xtalk_wstore``
=================================  ==========================================

The move was checked by an eqy run outside the make targets, at
``NUM_CH = 8`` and ``LANES = 32``, with the other modules of the unit and
the ``d`` store read as black boxes. ``bk_xtalk`` with ``bk_xtalk_control``
flattened into it was proved equivalent to the ``bk_xtalk`` that held the
logic itself, in all 159 partitions (SAT induction of depth 3). The run was made while
``bk_xtalk_control`` still had two outputs for the column register, which
only an assertion of the core read. They were removed afterwards, and that
assertion now reads the register inside ``u_control``.

``bk_xtalk_control`` has 1,888 port bits at 8 channels and 2,044 at 32, as
counted by Yosys (``read_slang`` of the module with the packages, then
``stat``) on the RTL of revision ``177056b``. The regressor (752), the
weight word read from the store (256) and the four canceller contexts (272)
make up most of them.
Its layout block is ``xtalk_control`` in ``syn/blocks.txt``.

The unit was synthesized alone at 32 channels and 32 lanes with the flow of
the synthesis document, and its timing was checked before placement. The
figures below were taken before zoom jobs passed the stream and have not
been measured again since. The cells per module are listed below, with areas
from the typical Liberty files. The row of ``bk_xtalk_control`` is the own
logic that ``bk_xtalk`` held at that time and that has since moved unchanged
into ``bk_xtalk_control``.

======================  =======  ======  ===============
Module                  Cells    Flops   Cell area (um2)
======================  =======  ======  ===============
``bk_xtalk_wstore``     84,382   8,480   1,255,898
``bk_xtalk_stream``     36,669   1,705   438,613
``bk_xtalk_issue``      24,440   2,733   414,700
``bk_xtalk_batch``      10,339   1,099   158,099
``bk_xtalk_control``    8,103    1,032   119,464
``bk_xtalk_norm``       4,486    839     85,573
Total                   168,419  15,888  2,472,347
======================  =======  ======  ===============

The ``d`` store adds one ``RM_IHPSG13_2P_1024x32`` macro. The worst setup
slack is 2.31 ns at the slow corner, on the path from the ``d`` macro
through the error of the batch, and 5.58 ns at the fast corner. The hold
slack before the clock tree is negative, as for the whole block.

The weight update sum has since moved from ``bk_xtalk_batch`` into
``bk_xtalk_wstore`` (section 3.4), which adds an update register of about
300 flops to the store and a queue of 16 filter pairs to the batch. The
32-channel synthesis above was not repeated for that change or for the move
into ``bk_xtalk_control``.
