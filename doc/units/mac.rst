.. ============================================================================
.. mac.rst : folded MAC array, arbiter and matched filter
.. ============================================================================

=====================================================
MAC array and matched filter (bk_mac_array, bk_mfilt)
=====================================================

1 Design
========

The folded MAC array is the one multiplier resource of the DSP path. It has
``LANES`` lanes (32 in the full build, a power of two from 2 to 32), each a
16 x 16 signed multiplier feeding a 36-bit accumulator. The lanes form two
halves, lanes 0 to ``LANES/2 - 1`` and ``LANES/2`` to ``LANES - 1``, and each
half has its own accumulate control and an adder tree that sums its lane
accumulators. Every product and sum is exact.

Two clients share the array through ``bk_mac_arb``. Client 1 is the
crosstalk canceller and has priority, client 0 is the matched filter
``bk_mfilt``. The matched filter takes the residual stream of the canceller,
correlates it with the job's 16-tap template as in the datapath
specification, section 6.5, and passes the filtered stream to the peak
detector.

The three modules and their package are listed below.

====================  ========================================================
File                  Content
====================  ========================================================
``bk_mac_pkg.sv``     ``MAC_LAT``, ``MAC_SUM_W`` and the half and client counts
``bk_mac_array.sv``   lanes, accumulators and adder trees
``bk_mac_arb.sv``     grant between the two clients, result routing, and the
                      array instance
``bk_mfilt.sv``       residual window, array beats, output buffer
====================  ========================================================

The package constants are listed below.

===============  =====  =====================================================
Constant         Value  Meaning
===============  =====  =====================================================
``MAC_LAT``      5      cycles from a beat being taken to its result
``MAC_SUM_W``    40     width of a half sum
``MAC_ACC_W``    36     width of a lane accumulator (``bk_pkg``)
===============  =====  =====================================================

1.1 Array ports
---------------

The ports of ``bk_mac_array`` are listed below. Types are those of
``bk_pkg``, and lane ``l`` of a packed lane vector sits in bits
``16l + 15 : 16l`` (``36l + 35 : 36l`` for ``o_lane``).

=============  =====  ===============================  ==========================
Port           Dir    Type                             Description
=============  =====  ===============================  ==========================
``i_clk``      in     logic                            clock
``i_rst_n``    in     logic                            synchronous reset, active
                                                       low
``i_valid``    in     logic                            beat taken in this cycle
``i_ctl``      in     mac_ctl_t                        first and last per half,
                                                       tag
``i_a``        in     logic signed [LANES-1:0][15:0]   operand a per lane
``i_b``        in     logic signed [LANES-1:0][15:0]   operand b per lane
``o_valid``    out    logic [1:0]                      result of half ``h``
                                                       leaves
``o_tag``      out    logic [15:0]                     tag of the beat
``o_lane``     out    logic signed [LANES-1:0][35:0]   lane accumulators
``o_sum``      out    logic signed [1:0][39:0]         sum of each half's
                                                       accumulators
=============  =====  ===============================  ==========================

1.2 Arbiter ports
-----------------

``bk_mac_arb`` contains the array and has the same parameter. Its ports are
listed below, with the client as the outer index.

=============  =====  ======================================  ===================
Port           Dir    Type                                    Description
=============  =====  ======================================  ===================
``i_clk``      in     logic                                   clock
``i_rst_n``    in     logic                                   synchronous reset,
                                                              active low
``i_valid``    in     logic [1:0]                             beat offered
``o_ready``    out    logic [1:0]                             beat taken when
                                                              ``i_valid`` is high
``i_ctl``      in     mac_ctl_t [1:0]                         beat control
``i_a``        in     logic signed [1:0][LANES-1:0][15:0]     operand a
``i_b``        in     logic signed [1:0][LANES-1:0][15:0]     operand b
``o_valid``    out    logic [1:0][1:0]                        ``o_valid[c][h]``,
                                                              result of client
                                                              ``c``, half ``h``
``o_tag``      out    logic [15:0]                            as the array
``o_lane``     out    logic signed [LANES-1:0][35:0]          as the array
``o_sum``      out    logic signed [1:0][39:0]                as the array
=============  =====  ======================================  ===================

1.3 Matched filter ports
------------------------

The ports of ``bk_mfilt`` are listed below. The MAC port connects to client 0
of ``bk_mac_arb`` with the same ``LANES``.

=================  =====  ==================================  ===================
Port               Dir    Type                                Description
=================  =====  ==================================  ===================
``i_clk``          in     logic                               clock
``i_rst_n``        in     logic                               synchronous reset,
                                                              active low
``i_ctx``          in     mfilt_ctx_t [NUM_CTX-1:0]           templates of the
                                                              contexts
``i_valid``        in     logic                               residual pair valid
``o_ready``        out    logic                               pair taken when
                                                              high
``i_beat``         in     xt_beat_t                           residual pair
``o_valid``        out    logic                               filtered pair valid
``i_ready``        in     logic                               pair taken when
                                                              high
``o_beat``         out    mf_beat_t                           filtered pair
``o_mac_valid``    out    logic                               MAC beat offered
``i_mac_ready``    in     logic                               MAC beat taken
``o_mac_ctl``      out    mac_ctl_t                           MAC beat control
``o_mac_a``        out    logic signed [LANES-1:0][15:0]      operand a
``o_mac_b``        out    logic signed [LANES-1:0][15:0]      operand b
``i_mac_valid``    in     logic [1:0]                         result per half
``i_mac_tag``      in     logic [15:0]                        result tag
``i_mac_sum``      in     logic signed [1:0][39:0]            half sums
=================  =====  ==================================  ===================

2 MAC array
===========

2.1 Beats and results
---------------------

A beat is taken in every cycle with ``i_valid`` high, and the array never
stalls. For each half ``h`` and each of its lanes ``l``, a beat with
``first[h]`` loads the lane accumulator with ``a[l] * b[l]``, and a beat
without it adds ``a[l] * b[l]``. A cycle with ``i_valid`` low changes no
accumulator. The first beat of a half after reset must carry ``first``.

When a beat carries ``last[h]``, ``o_valid[h]`` is high exactly ``MAC_LAT``
cycles after the cycle in which the beat was taken. In that cycle ``o_tag``
is the tag of the beat, ``o_lane`` holds the lane accumulators as of the
beat, and ``o_sum[h]`` is the sum of the half's ``o_lane`` values. Both
halves can end on one beat, and a beat may carry ``first[h]`` and
``last[h]`` together, which returns single products on ``o_lane``. The
outputs come straight from registers. Their value in a cycle without
``o_valid`` is not defined.

Products are 32-bit and exact, including ``-32768 * -32768 = 2^30``. A lane
accumulator has 4 guard bits and holds 16 such products, and a half sum of
40 bits holds 16 lanes of full accumulators, so no result is rounded or
saturated. A half may accumulate at most 16 beats from its ``first``. An
assertion checks this count and another checks every lane addition for
overflow.

A synchronous reset empties the pipeline, so no ``o_valid`` follows a beat
taken before the reset.

2.2 Pipeline
------------

The stages are listed below, with the cycle in which a beat taken in cycle
0 occupies them.

=======  =====  ==============================================================
Stage    Cycle  Registers
=======  =====  ==============================================================
1        1      operands, control
2        2      32-bit products
3        3      first two adder-tree levels over the products, product copy
4        4      remaining tree levels, product copy
5        5      lane accumulators and half sums, ``o_valid``, ``o_tag``
=======  =====  ==============================================================

The adder tree sums the products of a beat, and the half sum accumulates the
tree output, which is the same as summing the lane accumulators. The lane
accumulators take the products two stages later, so lanes and sums leave in
the same cycle without a delay line on the wider accumulators. The tree of a
32-lane build has four levels of 33 to 36 bits, two per stage. Builds with
fewer lanes keep the same stages and latency.

2.3 Uses
--------

The three uses of the array at 32 lanes are listed below. With fewer lanes a
result takes ``32 / LANES`` beats, beat ``b`` covering taps
``b * LANES/2`` to ``(b + 1) * LANES/2 - 1`` of each half, with ``first`` on
beat 0 and ``last`` on the final beat.

======================  =====================  =====================  ==============
Use                     Half 0, lane k         Half 1, lane k         Result
======================  =====================  =====================  ==============
Matched filter, pair j  ``t[k] * e[2j+k-7]``   ``t[k] * e[2j+k-6]``   ``o_sum``
Canceller block FIR     ``w[k] * x[i-k]``      ``w[k] * x[i+1-k]``    ``o_sum``
Canceller adaptation    ``w[k] * x[i-k]``      ``g * x[i'-k]``        ``o_sum[0]``,
                                                                      ``o_lane`` of
                                                                      half 1
======================  =====================  =====================  ==============

The matched filter's ``o_sum`` gives the two outputs of pair ``j`` before the
rounding shift. In the adaptation, half 0 is the filter of one (channel,
sample) pair and half 1 returns the 16 single products of an earlier pair,
with ``first`` and ``last`` set on every beat of half 1.

3 Arbiter
=========

A client keeps the array from a taken beat with any ``first`` bit until a
taken beat whose ``last`` bits close every half it opened. The arbiter
tracks the open halves of the owner (a taken beat sets the halves in
``first`` and then clears those in ``last``) and changes the grant only
while no half is open.

While no half is open, ``o_ready[1]`` is high and ``o_ready[0]`` is the
inverse of ``i_valid[1]`` in the same cycle. While a half is open, only the
owner's ready is high. Exactly one ready is high in every cycle, and
``o_ready[0]`` depends combinationally on ``i_valid[1]``, so client 1's
valid may not depend on client 0's ready. A client whose sequence is open
should offer its remaining beats without gaps, because the other client
waits.

The arbiter carries the client of every taken beat through the array's
latency. ``o_valid[c][h]`` is the array's ``o_valid[h]`` for a beat of
client ``c``, ``MAC_LAT`` cycles after the beat was taken, and ``o_tag``,
``o_lane`` and ``o_sum`` are shared. Assertions check that neither client
takes a beat while the other has a half open and that a locked beat closes
only halves that are open.

4 Matched filter
================

4.1 Stream
----------

A coarse job is 352 residual pairs, pair 0 first and ``last`` on pair 351. A
zoom job is 48 pairs, ``last`` on pair 47, where pairs ``16w`` to
``16w + 15`` hold zoom window ``w``. Jobs follow each other in any spacing.
Every pair produces exactly one output pair with the same index, in order.
The output fields are listed below.

==============================================  =============================
Field                                           Value
==============================================  =============================
``mf[e]``                                       coarse job: ``F_r`` of
                                                section 6.5 for range bin
                                                ``r = 2j + e``, with
                                                residuals of other jobs and
                                                outside bins 0 to 703 taken
                                                as zero. Zoom job:
                                                ``F_{w,d}`` of section 8.3
                                                for ``w = j >> 4`` and
                                                ``d = 2 (j mod 16) + e``, with
                                                residuals outside the
                                                window's 32 bins taken as
                                                zero
``energy``                                      ``S2`` of the job's template
``tap_max``                                     ``T`` of the job's template
``base``, ``live``, ``nodata``, ``sat``         copied from input pair ``j``
``job``, ``pair``, ``double_talk``, ``last``    copied from input pair ``j``
==============================================  =============================

The template is ``tmpl_zoom`` of ``i_ctx[job.ctx]`` for a ``JOB_ZOOM`` job and
``tmpl_coarse`` otherwise. It is sampled in the cycle the first pair of a
segment enters the window, and the context must not change while a job is in
the unit. A coarse job is one segment. Each zoom window is a segment of its
own, so a zoom job samples the same template three times. ``o_ready`` comes from a register and depends on no input of the same
cycle. A beat must be held unchanged while ``o_ready`` is low, and
``o_beat`` is held while ``i_ready`` is low.

4.2 Window
----------

The filter keeps the residuals of nine pairs, ``j - 4`` to ``j + 4``, around
the centre pair ``j``, with the per-bin fields of the centre. A pair enters
from a two-entry input buffer and the window moves by one pair. Output pair
``j`` is computed once pair ``j + 4`` has entered. After the last pair of a
job the window is pushed on with empty slots, so the last four pairs leave
without waiting for the next job. When pairs of the next job have already
entered, only the finished job's slots move and a gap opens below the new
ones. Slots of a different segment read as zero. Segments alternate a parity
bit, and a segment is at least 16 pairs long while the window holds nine, so
two parities tell every pair apart. This is what keeps each zoom window to
its own 32 bins, while pair 16 of a zoom job follows pair 15 with no bubble.

4.3 Array beats
---------------

A pair takes ``32 / LANES`` beats (``BEATS``), with ``first = 2'b11`` on its
first beat and ``last = 2'b11`` on its final beat. Lane ``l`` of half ``h``
on beat ``b`` carries ``a = t[k]`` and ``b = e[2j + h + k - 7]`` for tap
``k = b * LANES/2 + l``. The result is rounded as
``(o_sum[h] + 2^13) >>> 14``.

Each segment first issues one energy sequence of ``BEATS`` beats, in which half
0 carries ``a = b = t[k]`` and half 1 carries zeros, and
``S2 = (o_sum[0] + 2^13) >> 14``. It is issued before pair 0 and returns
before it. ``T`` is found from the sampled template in the following cycle
by a comparison tree. The tag layout is listed below.

==========  ==================================================================
Tag bits    Content
==========  ==================================================================
2:0         output buffer entry of the pair
3           energy sequence
4           segment parity of the energy sequence
15:5        zero
==========  ==================================================================

4.4 Credit
----------

The output buffer has eight entries. An entry is taken when the first beat
of a pair is issued and released when its result leaves on ``o_beat``, so a
pair starts only when an entry is free for it beside every result still in
the array. The energy sequence needs no entry. When the buffer is full the
window stops, the input buffer fills and ``o_ready`` falls. An assertion
checks that the entry count never exceeds eight and that every result
returns to an entry waiting for it.

4.5 Timing
----------

With the array free and the output ready, the filter issues one pair every
``BEATS`` cycles and one energy sequence per segment, so a coarse job takes
``353 * BEATS`` cycles (353 at 32 lanes and 1,412 at 8 lanes) and a zoom job
``51 * BEATS`` cycles (51 at 32 lanes and 204 at 8 lanes). The latencies
are listed below for the array free of client 1, ``i_ready`` high and pairs
offered no faster than one every ``BEATS`` cycles.

================================================  ============================
Path                                              Cycles
================================================  ============================
pair ``j + 4`` taken to pair ``j`` on ``o_beat``  ``7 + BEATS``
pair 351 taken to pair 351 on ``o_beat``          ``7 + 5 * BEATS``
================================================  ============================

A beat of client 1 delays the filter by one cycle. A client 1 request waits
at most ``BEATS - 1`` cycles for the rest of a pair.

4.6 Reset
---------

A synchronous reset drops every buffered pair and every pending beat. After
it, input pairs are taken and discarded until a pair 0 arrives, and no
output leaves before the first output of that job. The array and the
arbiter share the reset, so no result of an earlier beat returns.

Assertions check that pairs of a job arrive in order with ``last`` on pair
351 of a coarse job and pair 47 of a zoom job, that a segment's energy
sequence has been issued before the next segment asks for its own, that the
input, output and MAC beats are held while stalled, and that every rounded
output fits its 24 bits.

5 Time sharing
==============

5.1 Fully serial and parallel-serial MAC
----------------------------------------

The thesis on the FPGA implementation of LMS and QRD-RLS adaptive filters,
section 2.3 (The Fully Serial LMS Filter), runs an ``N``-tap LMS filter on one
processor core, a single pipelined MAC shared through a multiplexer between
the filter and the weight update. A sample then takes ``2N + PIPELINE``
cycles, where ``PIPELINE`` is the delay added by the pipelined multipliers.
Section 2.4 (The Parallel-Serial LMS Filter) spreads the taps over ``P``
cores that each compute ``ceil(N/P)`` taps in turn, sums their partial
results in an adder tree followed by an accumulator, and needs

``2 ceil(N/P) + ceil(log2 P) + PIPELINE``

cycles per sample. The fully serial core for ``N = 16`` needs
``32 + PIPELINE`` cycles per output, far from the two outputs per cycle that
the matched filter needs.

The array is a parallel-serial arrangement with ``P`` equal to the lanes of
one half. It departs from the thesis in two ways. The filter and the update
of the adaptation run on separate halves in the same beats, so the factor 2
costs lanes instead of cycles. The adder tree and the accumulators are
pipelined, so the beats of the next sample start before the previous result
leaves. The rate is therefore ``ceil(N/P)`` beats per sample, and the tree
and pipeline terms set only the latency of one result. The figures for
``N = 16`` are listed below.

===============  ====  ==========================  =========  ===============
Build            P     ``2 ceil(N/P) +``           Beats per  Result latency
                       ``ceil(log2 P)``            sample     from first beat
===============  ====  ==========================  =========  ===============
``LANES = 32``   16    2 + 4 = 6                   1          5
``LANES = 8``    4     8 + 2 = 10                  4          3 + 5 = 8
===============  ====  ==========================  =========  ===============

The ``ceil(log2 P)`` tree levels take two register stages at both sizes,
inside ``MAC_LAT = 5``. The matched filter has no recursion, because its
taps are fixed for the job, so its latency shows only at the start and end
of a job and the array delivers 32 products (two outputs) per ``BEATS``
cycles.

5.2 Adaptation interleave
-------------------------

In the adaptation batch the filter beats of sample ``i`` of a channel produce
``y``, the canceller forms the error ``e`` and the step ``g``, the update
beats of half 1 produce the 16 products ``g * x[i-k]``, and the weights must
be written before the filter beats of sample ``i + 1`` of the same channel.
The batch orders the pairs sample-major and channel-minor, so two samples of
one channel are ``NUM_CH`` pairs apart. That is 32 cycles in the 32-channel
build at 32 lanes, and also 32 cycles (8 pairs of 4 beats) in the 8-channel
build at 8 lanes. The array's share of the recursion is listed below.

=========================================  ==============  ==============
Step                                       ``LANES = 32``  ``LANES = 8``
=========================================  ==============  ==============
first filter beat to ``o_sum[0]``          5               8
first update beat to the last ``o_lane``   5               8
array share of the recursion               10              16
=========================================  ==============  ==============

The remaining 22 cycles at 32 lanes and 16 cycles at 8 lanes are available
to the canceller for its error and step stages and the weight write, and
within them the interleave hides the recursion completely. With 8 channels
at 32 lanes the samples would be only 8 cycles apart, so the canceller
inserts idle slots as the datapath specification, section 7.5, requires.

5.3 DSP time
------------

The array time of one coarse job and of one column at 32 channels is listed
below. The column figures are for a stream without gaps, from the first
pair taken to the last pair out.

=============================  ======================  =====================
Item                           32 channels, 32 lanes   8 channels, 8 lanes
=============================  ======================  =====================
Matched filter, one job        353 cycles              1,412 cycles
Matched filter, one column     32 x 353 + 11 = 11,307  8 x 1,412 + 8 = 11,304
Canceller energy ``p``         16 beats                64 beats
Canceller prediction, column   32 x 16 beats = 512     8 x 64 beats = 512
Adaptation batch, column       1,024 beats             1,024 beats
=============================  ======================  =====================

The canceller rows assume ``R = 32`` and two outputs per result for the
energy and the prediction. They add to the array's occupancy but do not
lengthen the filter's own pipeline. At 32 channels the array is busy for
12,848 of the 28,672 cycles of a column period. A coarse job reaches the
filter at the bank reader's pace of 416 beats per job, so the filter is not
the limit of the 32-channel build.

6 Checks
========

Verilator ``--lint-only -Wall`` and ``slang -Wextra`` are clean for the
three modules with ``bk_pkg`` and ``bk_mac_pkg`` at ``LANES`` of 32, 8 and
2, apart from ``MAC_LAT`` and ``MAC_CLIENTS`` being unused when
``bk_mfilt`` or ``bk_mac_array`` is linted without the arbiter. A Yosys
``read_slang`` elaboration of ``bk_mfilt`` on client 0 of ``bk_mac_arb`` at
32 and 8 lanes passes ``check -assert`` with no latch, and ``wreduce``
leaves every multiplier at 16 x 16 signed. The top-level tests run the
three modules inside the core.

The unit testbench in ``dv/unit/mac`` runs the array alone at 32, 8 and 2
lanes (``test_mac_array``), the array behind the arbiter at 32 and 8 lanes
(``test_mac_arb``), and the matched filter on client 0 of the arbiter at 32
and 8 lanes (``test_mfilt``). Every result of the array is compared with a
beat-level model of the array in ``dv/unit/mac/mac_model.py``, and the
shapes also with direct sums of the filter and the block FIR. Every filter
output is compared with the model's correlation, applied to each window
alone for a zoom job. The tests are listed below.

=============================  ================================================
Test                           Stimulus and checks
=============================  ================================================
``matched_filter_shape``       pairs of matched-filter outputs on random
                               residuals
``block_fir_shape``            the canceller's prediction and energy as block
                               FIRs over a regressor from -15
``adaptation_shape``           half 0 filters one pair while half 1 forms 16
                               separate products every beat
``extreme_operands``           -32768 x -32768 summed 16 times in every lane,
                               and the negative extremes
``guard_bits``                 accumulators swinging from the largest
                               positive to the largest negative sum
``random_traffic``             random sequences per half, random tags, idle
                               cycles between and inside sequences
``back_to_back``               sequences of one beat on both halves in every
                               cycle
``array_reset``                reset with sequences open and results in
                               flight, then a beat in the first cycle after
``arb_random``                 two clients with random sequences, no
                               interleaving, results back to their issuer
``arb_priority``               client 1 asking without pause keeps client 0
                               waiting until it stops
``arb_idle_inside_sequence``   a client that pauses inside its sequence keeps
                               the array
``arb_reset_while_held``       reset while client 0 holds the array, then
                               client 1 in the first cycle after
``mfilt_jobs``                 random jobs in every context slot, a zoom job,
                               gaps and output backpressure
``mfilt_back_to_back``         jobs without gaps and the output always ready,
                               one pair every ``32 / LANES`` cycles
``mfilt_shared_array``         the canceller's client takes the array between
                               pairs, both streams exact
``mfilt_dense_sharing``        client 1 holds the array nearly always, so a
                               job's energy sequence waits for its grant and
                               the filter runs in the gaps
``mfilt_reset_mid_job``        reset in mid-job, nothing of the old job
                               leaves, pairs before a pair 0 are dropped
``mfilt_zoom_windows``         zoom jobs with full-scale residuals at every
                               window edge between coarse jobs, with the
                               second client on the array and output stalls
``mfilt_zoom_rate``            zoom jobs back to back at full rate, 51 cycles
                               per zoom job at 32 lanes and 204 at 8 lanes
=============================  ================================================
