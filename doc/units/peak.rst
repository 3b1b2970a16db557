.. ============================================================================
.. peak.rst : peak detector, zoom planner and zoom detection
.. ============================================================================

===========================================
Peak detector and zoom planner (bk_peak)
===========================================

1 Design
========

``bk_peak`` receives the matched-filter output of every coarse and zoom job,
two bins per beat, and finds the echoes of each job. It applies the
count-domain threshold and the non-maximum suppression of the datapath
specification (sections 6.6 and 8.6), keeps the four strongest peaks of the
job and computes their intensity, confidence and interpolation terms
(sections 6.7 and 8.7). After each coarse job the zoom planner of section 8.5
writes the channel's zoom plan. The echoes leave as items to the range
estimator, which builds every record.

The unit has seven modules and a package, listed below. ``bk_peak`` only
connects its submodules. ``bk_peak_intake``, ``bk_peak_nms``,
``bk_peak_keep`` and ``bk_peak_echo`` are each laid out as a block of their
own (synthesis document, section 5.1).

===================  ========================================================
Module               Content
===================  ========================================================
``bk_peak``          instances and their connections
``bk_peak_intake``   input handshake, job table, plan read of zoom jobs and
                     the two input stages of the window
``bk_peak_nms``      suppression window and interpolation neighbours
``bk_peak_keep``     threshold pipeline, ``p`` and ``q``, the four strongest
``bk_peak_echo``     order by bin, sub-bin offsets on two ``bk_div``
                     dividers, confidence, intensity and the item output
``bk_peak_plan``     zoom planner and plan store, inside ``bk_peak_echo``
``bk_peak_mul``      two-stage multiplier, used three times in
                     ``bk_peak_keep``
``bk_peak_pkg``      widths and types
===================  ========================================================

1.1 Ports
---------

The ports are listed below. Types are those of ``bk_pkg``.

==================  =====  =========================  ==========================
Port                Dir    Type                       Description
==================  =====  =========================  ==========================
``i_clk``           in     logic                      clock
``i_rst_n``         in     logic                      synchronous reset, active
                                                      low
``i_ctx``           in     peak_ctx_t [NUM_CTX-1:0]   shot counts, ``k``, radii
                                                      and ``xt_range`` of the
                                                      contexts
``i_ctx_chan_en``   in     logic [NUM_CTX-1:0]        channel enables of the
                           [NUM_CH-1:0]               contexts (``CHAN_EN``)
``i_valid``         in     logic                      input beat valid
``o_ready``         out    logic                      input beat taken when high
``i_beat``          in     mf_beat_t                  filtered pair of a job
``o_plan``          out    zplan_t [1:0][NUM_CH-1:0]  zoom plans per bank and
                                                      channel, flops, all
                                                      invalid after reset
``o_item_valid``    out    logic                      item valid
``i_item_ready``    in     logic                      item taken when high
``o_item``          out    pk_item_t                  candidate or job end
==================  =====  =========================  ==========================

The parameter ``NUM_CH`` (default 32) sizes the plan store. The unit reads
``k``, ``radius``, ``zradius``, ``shots_coarse``, ``shots_zoom``,
``xt_range`` and the enable of the job's channel from the context of the
job.

2 Operation
===========

2.1 Jobs
--------

A coarse job is 352 beats, range pairs 0 to 351, and a zoom job is 48 beats,
pairs 0 to 47, both with ``last`` on the final pair. Pair ``p`` of a coarse
job carries range bins ``2p`` and ``2p + 1``. Pair ``p`` of a zoom job
carries bins ``d = 2 (p % 16)`` and ``d + 1`` of window ``w = p / 16``, so
its two bins have the layout index ``32 w + d``. The fields taken from the
beats are listed below.

===================  ========================================================
Field                Use
===================  ========================================================
``job``              descriptor, stored at the first beat and returned in
                     every item of the job
``mf``               ``F``, per bin
``base``             ``b``, per bin
``live``             ``L``, per bin
``nodata``, ``sat``  per bin
``energy``           ``S2``, taken from the first beat
``tap_max``          ``T``, taken from the first beat, values above 32767
                     taken as 32767
``double_talk``      taken from the last beat of a coarse job
===================  ========================================================

The radius is ``radius`` for coarse jobs and ``zradius`` for zoom jobs, and
0 is taken as 1, which is the commit clamp. ``R`` of the planner is
``min(xt_range, 32)``.

A bin takes part in the suppression when it carries data and its job is a
coarse or zoom job without ``drop`` whose channel is enabled in the job's
context. A disabled channel's coarse job therefore writes an empty plan and
sends its job end item only, as a dropped job does. In a zoom job the bin's window must also
be valid in ``o_plan[job.bank][job.ch]``, which is read with every beat, and
its start is stored with the job at the first beat. Zoom bins 0 and 31 take
part but are never peaks. Beats of a ``JOB_REF`` job are taken and produce
nothing.

The plan that a zoom job reads must not change while the job is in the unit.
This holds in the period order of section 8.3, because the coarse jobs of a
bank run after its zoom jobs and the plan is read again only two periods
later. An assertion checks it.

2.2 Suppression and neighbours
------------------------------

A bin is a local maximum when its ``F`` is greater than ``F`` of every
taking-part bin among the radius bins before it and not less than ``F`` of
every taking-part bin among the radius bins after it, where only bins of the
same job and, in a zoom job, the same window count. The window holds 9
pairs. Each new pair is compared with the 15 bins before each of its bins
(30 comparisons), and every comparison serves both bins. A bin is decided
when its pair reaches age 8, after 15 later bins. Two neighbours with data
cannot both be maxima, so at most one candidate leaves per pair, and a
maximum with ``F <= 0`` is not passed on, because it cannot have ``M > 0``.

The candidate takes ``F`` of its two neighbours along. The even bin of the
oldest pair finds its left neighbour in a register that keeps the odd bin
of the pair that left the window last. A neighbour counts only when it
carries data and belongs to the same job and window, otherwise the terms
are ``p = 0`` and ``q = 1``. This covers range bins 0 and 703 and the window
edges.

The saturated flag of a coarse candidate is the flag of its bin. A zoom
candidate is flagged saturated when its bin or either neighbour is
saturated (section 8.6). The neighbours' flags are taken with or without
data, but only from the same job and window. The bins of a zoom peak are 1 to
30, so both neighbours always lie in its window, and an assertion checks
this.

Every window pair carries the tag of its job and its window index. Between
jobs, when no job is open, the window is pushed on with empty steps until
the last pair of the finished job has been decided.

2.3 Threshold and list
----------------------

A candidate passes when ``M > 0`` and ``M^2 * 2^11 > kq^2 * S2 * b * L``,
with ``M = F * L - Mg`` and ``Mg = (kq^2 * T) >> 13``. The test runs in the
six stages listed below, and each multiplier output is registered.

=======  ====================================================================
Stage    Work
=======  ====================================================================
1        candidate register
2        ``F * L`` (23 x 12 bits), ``b * L`` (16 x 12), ``kq^2 * T``
         shifted to ``Mg`` (16 x 15), ``kq^2 * S2`` (16 x 21),
         ``p = Fr - Fl`` and ``q = 2 F - Fl - Fr``
3        ``M = F * L - Mg`` and ``M > 0``, ``M`` clamped to ``2^31 - 1``
4        partial products of ``M^2`` (31 x 31), ``kq^2 S2 * b L``
         (37 x 28) and ``S2 * b L`` (21 x 28), each with the second
         operand split into three parts
5        sums of the partial products
6        comparison of ``M^2 * 2^11`` (73 bits) with ``kq^2 S2 b L``
         (65 bits)
=======  ====================================================================

Clamping ``M`` below ``2^31`` changes no result, because the clamped square
times ``2^11`` exceeds every right-hand side (below ``2^65``), so such a bin
passes and its confidence search ends at 255.

Each ``bk_peak_mul`` asserts that its output equals the exact product of the
operands it took two cycles earlier.

Passing peaks enter a list kept in decreasing ``F``. A new peak goes behind
entries of equal ``F``, because it arrives later in the stream, which is the
higher bin of a coarse job and the later window or higher bin of a zoom
job. The fifth entry falls off. When the end of the job leaves the pipeline
the list is handed to the echo unit and cleared.

2.4 Zoom planner
----------------

After a coarse job the echo unit sorts the list by bin and finds the
sub-bin offset ``u = floor((256 |p| + q) / (2 q))`` of every echo, negated
for ``p < 0``, from the ``p`` and ``q`` of the list (section 8.7 with
``G = 128``). Two restoring dividers (``bk_div``, 8 quotient bits) take
echoes 0 and 1 and then, when there is a third echo, echoes 2 and 3. A
round takes 10 cycles, and an unused slot divides 0 by 2. The planner then
runs the rules of section 8.5 in the five registered steps listed below.

=========  ==================================================================
Step       Work
=========  ==================================================================
Group      echoes at ``r >= R`` are grouped in one pass in bin order, each
           group with its first and last bin, their offsets ``ua`` and
           ``ub`` and its largest ``F``
Choose     with four groups the weakest loses (the higher one of equal
           strengths), the wanted start
           ``d = min(5600, max(8 R, 4 (ra + rb) - 12 + ((ua + ub) >>> 6)))``
           is formed for each group on signed 16-bit values and the three
           windows are packed in range order
Split 1    window 1 against window 0, with ``L = 8 R``
Split 2    window 2 against window 1, with ``L = s_0 + 32``
Write      windows up to 5600 are valid, the plan of ``(job.bank, job.ch)``
           is written and the zoomed echoes are marked
=========  ==================================================================

A split applies when ``d_j < s_{j-1} + 32``. It sets
``s_{j-1} = max(M - 32, L)`` with ``M = (s_{j-1} + d_j + 32) >> 1`` and
``s_j = s_{j-1} + 32``. An echo at ``r >= R`` is zoomed when a valid window
has ``s < 8 r < s + 24``. Unused windows are written with start 0. A
dropped job and a job without echoes write an empty plan.

2.5 Items
---------

The echo unit handles one job at a time. It orders the list by bin, runs the
planner for a coarse job, and then handles the echoes in increasing bin in
10 cycles each: one cycle selects the echo and forms ``N * F``, eight find
the confidence and one writes the item. The zoomed echoes of a coarse job
are left out of the echoes to be written when the planner is done. The job
end item follows the last echo.

The confidence is the largest ``c`` in 0..255 with ``c^2 Q <= R`` for
``Q = S2 b L`` and ``R = M^2 2^11``. It is found one bit per cycle from bit
7 down. With ``S = c^2 Q``, ``U = c Q 2^(i+1)`` and ``A = Q 2^(2i)`` for bit
``i``, the trial value is ``S + U + A``. When the bit is kept ``S`` takes the
trial value and ``U`` becomes ``U / 2 + A``, otherwise ``U`` becomes
``U / 2``, and ``A`` becomes ``A / 4``. ``b = 0`` gives ``Q = 0`` and so
255. The search runs on 67-bit values, which keeps every comparison exact.

The items of a job are listed below, in the order in which they leave.

=========================  ==================================================
Item                       Content
=========================  ==================================================
``ITEM_CAND``, coarse job  one per coarse-only echo in increasing ``r``:
                           ``zoom = 0``, ``pos = r``, ``p``, ``q``,
                           intensity ``min(65535, (shots_coarse F) >> 11)``,
                           confidence, the ``sat`` flag of the bin
``ITEM_CAND``, zoom job    one per kept zoom peak in increasing ``32 w + d``:
                           ``zoom = 1``, ``pos = s_w + d``, ``p``, ``q``,
                           intensity ``min(65535, (shots_zoom F) >> 11)``,
                           confidence, ``sat`` of bins ``d - 1`` to
                           ``d + 1``
``ITEM_JOB_END``           last item of every coarse and zoom job
=========================  ==================================================

Every item carries the job descriptor. The ``double_talk`` field of every
item of a coarse job is the flag of its last beat, and it is 0 for zoom jobs
and dropped jobs. A dropped job sends only its job end item. The plan of a
coarse job is written before its first item.

``o_item`` is a register and holds its value while ``o_item_valid`` is high
and ``i_item_ready`` is low. The echo unit waits for the output, so a backed
up output stalls the input as described below, and no item is dropped.

2.6 Flow control and latency
----------------------------

``o_ready`` is low in reset and in the two cases below.

* The first beat of a job waits while the job table entry it needs is still
  held by the job before the previous one, which frees it when the echo unit
  takes its list.
* The end of a job may not leave the window while the echo unit still works
  on the previous job.

The last pair of a job leaves the window 11 steps after it is taken, and its
end flag reaches the echo unit 6 cycles later. The echo unit then needs 2
cycles to order the list, 10 or 20 cycles for the offsets and 6 cycles for
the planner of a coarse job, 10 cycles per item and one cycle for the job
end, so with the output always ready a job's items are out at most 86
cycles after its last beat. A coarse job of four coarse-only echoes keeps
the echo unit busy for 69 cycles against its 352 beats, so coarse jobs
never stall. A zoom job of four peaks keeps it busy for 43 cycles against
its 48 beats, but its list arrives 17 cycles after its last beat, so the
end of the next such job waits for about 2 cycles. In ``zoom_throughput`` 32 zoom jobs of four peaks each took 1,596
cycles for 1,536 beats. A slow item output adds its own wait.

3 Verification
==============

The unit tests are in ``dv/unit/peak`` and run with
``pytest dv/unit/peak``. Expected coarse echoes come from the bit-exact
reference model (``bk_model.peak``). The planner, the interpolation terms,
the sub-bin offsets and the zoom peaks are computed by independent Python
functions in ``dv/unit/peak/plan_spec.py``, written from the text of
sections 8.5 to 8.7, with the threshold and confidence of the model.
``bk_peak_plan`` is also run alone (``plan_tb.py``). Every item is compared
bit for bit, in order for coarse jobs and as a sorted set for zoom jobs, and
the plan of every coarse job is compared when its job end item is taken. The
tests are listed below.

===========================  ================================================
Test                         Content
===========================  ================================================
``worked_example``           single-tap template with values worked out by
                             hand: confidence 100 on its equality boundary,
                             a bin exactly at the threshold, one just above
                             it (confidence 81) and ``M = 0``
``threshold_boundary``       96 isolated peaks at, one step below and above
                             the threshold and confidence edges, inside the
                             crosstalk region so that each is an item
``echoes_one_bin_apart``     neighbouring and equal echoes at radius 1 and 3
``ties_and_plateaus``        plateaus, six equal peaks of which four are
                             kept, a no-data bin between two peaks, range
                             bins 0 and 703, radius 1, 2 and 15
``wide_values``              largest ``F``, ``N``, ``kq``, ``S2``, ``T`` and
                             ``b``, ``b = 0``, the intensity clamp, ``M``
                             above ``2^31``, a tap of -32768
``double_talk_flag``         the flag of the last beat, in every item
``dropped_column``           a dropped column clears plans written before
                             and sends job end items only
``disabled_channel``         three channels disabled in one context: their
                             coarse jobs with coarse-only and zoomed echoes
                             clear plans written before and send job end
                             items only, and their zoom jobs send no
                             candidate, also one that reads a valid plan
``back_to_back_jobs``        three columns without a gap, no input stall
``random_jobs``              random contexts, templates and data, input gaps
                             and an item output ready 70% of the time
``random_dense``             5 to 25 bumps per job, radius 1, 5, 9 and 15,
                             random ``R``, no input stall
``reset_midstream``          reset in mid-job clears the plans, a column
                             starts in the first cycle after reset
``ref_jobs_ignored``         a reference job between coarse jobs
``plan_single_echo``         one echo, clamps to ``8 R`` and 5600, the
                             zoomed test on its strict edges
``plan_shared_window``       echoes two bins apart in one window
``plan_split_midpoint``      echoes three and four bins apart, split at the
                             midpoint and against ``8 R``
``plan_four_echoes``         four groups, the weakest dropped, equal
                             strengths
``plan_crosstalk_region``    echoes below ``R`` at ``R`` of 0, 10 and 32
``plan_near_ends``           windows pushed past 5600 and dropped, windows
                             near ``8 R``
``plan_offsets``             offsets of +128 and -128 on flat tops and
                             steep flanks, a group with ``ua + ub = -1``,
                             the clamps to ``8 R`` and 5600 with offsets,
                             each with hand-worked starts and offsets
``plan_random``              64 random sets of one to four echoes, ``R`` of
                             0, 7, 32 and 50 (clamped to 32)
``zoom_two_peaks``           two peaks in one window, interpolation terms
``zoom_window_edges``        bins 0 and 31 suppress but are never peaks,
                             windows do not see each other
``zoom_invalid_windows``     one, none and two valid windows, a channel
                             without a plan
``zoom_radius``              ``zradius`` of 1, 3, 8 and 15 with a no-data
                             bin, giving 4, 3, 2 and 1 peaks
``zoom_saturated_flag``      saturated bins at ``d - 1``, ``d`` and
                             ``d + 1`` on both sides of a pair, a saturated no-data
                             neighbour, bins at ``d - 2`` and ``d + 2``, also
                             across a window boundary, which are not
                             flagged, and coarse-only echoes beside and on
                             saturated bins
``zoom_random``              random zoom jobs on random plans of both
                             banks, a dropped zoom column, input gaps and an
                             item output ready 60% of the time
``zoom_throughput``          32 zoom jobs of four peaks back to back, at
                             most 4 stall cycles per job
``plan_sets``                ``bk_peak_plan`` alone at 4 channels: 3,000
                             random sets of up to four echoes, also one bin
                             apart, with random offsets (often 0, +128 and
                             -128), ``R``, banks and unused entries
``plan_limits``              ``bk_peak_plan`` alone: 23 hand-worked sets
                             with offsets of 127 and 128 of either sign,
                             sums of -65 and -1 (floored to -2 and -1), a
                             group whose middle offset is ignored, the
                             clamps to ``8 R`` and 5600, a split after the
                             offsets
===========================  ================================================

All 30 tests pass on Verilator 5.052 with assertions on. The assertions
check the input and item handshakes, that a zoom peak has both
neighbours in its window, the item order (candidates of one job,
at most four, then its job end item), that no candidate belongs to a
channel disabled in its job's context, ``q > 0`` and ``|p| <= q``, offsets
of at most 128, and that every plan holds its valid windows first, ordered,
at least 32 apart and not above 5600. The unit alone is clean under
``verilator --lint-only -Wall`` and ``slang -Wextra`` at 32 and 8 channels,
and a Yosys elaboration through ``read_slang`` finds no latch.

Two echoes one bin apart cannot both leave the detection, because the radius
is at least 1, so only ``plan_sets`` and ``plan_limits`` drive such sets
into the planner. The radius clamp is not exercised, because the tests take
the context as committed. The unit has not been synthesized since the zoom
path was added.
