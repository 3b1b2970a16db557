.. ============================================================================
.. peak.rst : coarse peak detector
.. ============================================================================

=================================
Coarse peak detector (bk_peak)
=================================

1 Design
========

``bk_peak`` receives the matched-filter output of each coarse job, two range
bins per beat, and emits the point records of the column: a start record,
the echo records of every channel and an end record. It finds local maxima
of the filtered residual ``F`` with non-maximum suppression, tests them
against the count-domain threshold, keeps the four strongest and computes
their echo values. The arithmetic follows the datapath specification,
sections 6.6 and 6.7, and the record layouts follow the interface
specification, section 5.

The unit is split into five modules. ``bk_peak`` holds the input stages, the
job table and the start record. ``bk_peak_nms`` is the suppression window,
``bk_peak_keep`` the threshold pipeline and the list of the four strongest,
and ``bk_peak_echo`` computes the echo values and writes the echo and end
records. ``bk_peak_mul`` is the two-stage multiplier used three times in the
threshold pipeline. ``bk_peak_pkg`` holds their widths and types.

1.1 Ports
---------

The ports are listed below. Types are those of ``bk_pkg``.

=================  =====  ===================  =================================
Port               Dir    Type                 Description
=================  =====  ===================  =================================
``i_clk``          in     logic                clock
``i_rst_n``        in     logic                synchronous reset, active low
``i_ctx``          in     ctx_t [NUM_CTX-1:0]  column contexts
``i_valid``        in     logic                input beat valid
``o_ready``        out    logic                input beat taken when high
``i_beat``         in     mf_beat_t            filtered pair of a coarse job
``o_rec_valid``    out    logic                record valid, never stalled
``o_rec_kind``     out    rec_kind_e           start, echo, end or end-drop
``o_rec_data``     out    logic [63:0]         record beat
=================  =====  ===================  =================================

The unit reads ``k``, ``radius`` and ``shots_coarse`` from the context. It
has no channel-count parameter.

2 Operation
===========

2.1 Input
---------

A job is 352 beats, range pairs 0 to 351 in order, with ``last`` on pair 351.
Pair ``p`` carries range bins ``2p`` and ``2p + 1``. The context is
``i_ctx[job.ctx]`` of the first beat. A radius of 0 is taken as 1, which is
the commit clamp. The fields taken from the beats are listed below.

===================  ========================================================
Field                Use
===================  ========================================================
``mf``               ``F_r``, per bin
``base``             ``b_r``, per bin
``live``             ``L_r``, per bin
``nodata``, ``sat``  per bin
``energy``           ``S2``, taken from the first beat of the job
``tap_max``          ``T``, taken from the first beat, values above 32767
                     taken as 32767
``double_talk``      taken from the last beat of the job
===================  ========================================================

A bin takes part in the detection when it has no ``nodata`` flag and its job
is a coarse job without ``drop``. The ambient reaches the unit only through
``base``.

``o_ready`` is low in reset and in the three cases below. Inside a column the
detector takes one beat per cycle, and jobs may follow each other without a
gap.

* The first beat of a job waits while the job table entry it needs is still in
  use by the job before the previous one.
* The first beat of a job with ``col_first`` waits until every record of
  earlier jobs has been written, so the start record cannot overtake them.
  This cost about 55 cycles per column start in ``back_to_back_columns``.
* The end of a job may not leave the window while the echo unit still works
  on the previous job. With 352 beats per job this does not happen.

``o_ready`` depends on ``i_beat.job.col_first`` when no job is open, which
upstream must tolerate (a valid beat may not depend on ``o_ready``).

2.2 Suppression
---------------

A bin ``i`` is a local maximum when its ``F`` is greater than ``F`` of every
taking-part bin in ``i - radius .. i - 1`` and not less than ``F`` of every
taking-part bin in ``i + 1 .. i + radius``. The window holds 9 pairs. Each new
pair is compared with the 15 bins before each of its bins (30 comparisons),
and every comparison serves both bins: it decides the new bin's left test and
updates the older bin's right test. A bin is decided when its pair reaches
age 8, because it has then been compared with 15 later bins, the largest
radius. Two neighbours with data cannot both be maxima, so at most one
candidate leaves per pair. A maximum with ``F <= 0`` is not passed on,
because it cannot have ``M > 0``.

The window moves only with input beats, so bin distances are position
distances. Every window bin carries the tag of its job, and a bin of another
job takes no part in either test, so back-to-back jobs do not see each
other. Between jobs, when no job is open, the window is pushed on with empty
steps until the last pair of the finished job has been decided.

2.3 Threshold
-------------

A candidate passes when ``M > 0`` and ``M^2 * 2^11 > kq^2 * S2 * b * L``,
with ``M = F * L - Mg`` and ``Mg = (kq^2 * T) >> 13``. The test runs in a
six-stage pipeline, listed below. Each multiplier output is registered.

=======  ====================================================================
Stage    Work
=======  ====================================================================
1        candidate register
2        ``F * L`` (23 x 12 bits), ``b * L`` (16 x 12), ``kq^2 * T``
         shifted to ``Mg`` (16 x 15), ``kq^2 * S2`` (16 x 21)
3        ``M = F * L - Mg`` and ``M > 0``, ``M`` clamped to ``2^31 - 1``
4        partial products of ``M^2`` (31 x 31), ``kq^2 S2 * b L``
         (37 x 28) and ``Q = S2 * b L`` (21 x 28), each with the second
         operand split into three parts
5        sums of the partial products
6        comparison of ``M^2 * 2^11`` (73 bits) with ``kq^2 S2 b L``
         (65 bits)
=======  ====================================================================

``kq^2`` is computed once per job when its first beat is taken. Clamping
``M`` below ``2^31`` changes no result: for ``M`` of ``2^31`` or more the
clamped square times ``2^11`` is above ``2^73``, which exceeds every
right-hand side (below ``2^65``), so such a bin passes as the specification
requires, and its confidence search also ends at 255.

2.4 Four strongest
------------------

Passing peaks enter a list kept in decreasing ``F``. A new peak goes behind
entries of equal ``F``, because it has the higher bin and ties go to the
lower bin, and the fifth entry falls off. Each entry holds the bin, ``F``,
``R = M^2 * 2^11`` (clamped to ``2^66 - 1``), ``Q`` and the saturated flag.
When the end of the job leaves the pipeline the list is handed to the echo
unit and cleared.

2.5 Echo values
---------------

The echo unit first ranks the entries by bin, then handles them in increasing
bin order in 10 cycles each: one cycle selects the entry and forms ``N * F``,
eight cycles find the confidence, and one cycle writes the record.

The confidence is the largest ``c`` in 0..255 with ``c^2 Q <= R``. It is
found one bit per cycle from bit 7 down. With ``S = c^2 Q``,
``U = c Q 2^(i+1)`` and ``A = Q 2^(2i)`` for bit ``i``, the trial value is
``S + U + A``. When the bit is kept ``S`` takes the trial value and ``U``
becomes ``U / 2 + A``, otherwise ``U`` becomes ``U / 2``, and ``A`` becomes
``A / 4``. No multiplier is needed. ``b = 0`` gives ``Q = 0`` and so 255.
The largest trial is below ``2^65``, so clamping ``R`` at ``2^66 - 1`` keeps
every comparison exact, and the search runs on 67-bit values.

The record fields are listed below.

=================  ===========================================================
Field              Value
=================  ===========================================================
``channel``        ``job.ch``
``index``          position in increasing bin order, 0 to 3
``double_talk``    ``double_talk`` of the job's last beat
``no_ref``         ``job.no_ref``
``saturated``      ``sat`` flag of the peak bin
``coarse_only``    1
``range``          ``r * 256 + 128``
``intensity``      ``min(65535, (N * F) >> 11)``
``confidence``     as above
=================  ===========================================================

2.6 Records
-----------

The record kinds are listed below, in the order in which they leave.

=================  ==========================================================
Kind               Written
=================  ==========================================================
``REC_START``      one cycle after the first beat of a coarse job with
                   ``col_first`` is taken, data a header beat with count 0,
                   the column address, sequence, overrun and ``no_ref`` of
                   the job
``REC_ECHO``       after each job ends, in job order, so in channel order
``REC_END``        after the echo records of the job with ``col_last``,
                   data zero
``REC_END_DROP``   instead of ``REC_END`` when that job has ``drop``
=================  ==========================================================

A job with ``drop`` has no bins taking part and writes no echo record. Beats
of a job that is not a coarse job are taken and ignored.

2.7 Latency
-----------

The last pair of a job leaves the window 11 steps after it is taken (input
register, part stage and 9 window positions). Its end flag then passes the
six threshold stages, after which the echo unit needs one cycle to rank, 10
cycles per echo and one cycle for the end, and the record register adds one.
The records of a job therefore follow its last beat by about ``20 + 10 n``
cycles for ``n`` echoes, while the next job streams in.

3 Verification
==============

The unit tests are in ``dv/unit/peak`` and run with ``pytest dv/unit/peak``.
Expected records come from the bit-exact reference model (the detection
functions of ``bk_model.peak`` over the ``F``, ``b``, ``L`` and flag arrays
of each job, and ``bk_model.records``), and the whole record stream is
compared beat by beat. The tests are listed below.

===============================  ============================================
Test                             Content
===============================  ============================================
``worked_example``               single-tap template with values worked out
                                 by hand: confidence 100 on its equality
                                 boundary, a bin exactly at the threshold
                                 that must fail, one just above it
                                 (confidence 81) and ``M = 0``
``threshold_boundary``           96 isolated peaks whose ``F`` puts
                                 ``M^2 * 2^11`` one step below, at or above
                                 ``c^2 S2 b L`` for ``c = kq`` or a random
                                 ``c``, random templates and contexts
``echoes_one_bin_apart``         neighbouring and equal echoes at radius 1
                                 and 3
``ties_and_plateaus``            plateaus, six equal peaks of which four are
                                 kept, a no-data bin between two peaks, peaks
                                 on range bins 0 and 703, radius 1, 2 and 15
``wide_values``                  largest ``F``, ``N``, ``kq``, ``S2``, ``T``
                                 and ``b``, ``b = 0``, the intensity clamp,
                                 ``M`` above ``2^31``, a tap of -32768
``double_talk_flag``             the flag is taken from the last beat only
``dropped_column``               a dropped column followed by a normal one
``back_to_back_columns``         three columns without a gap, no stall inside
                                 a column
``random_jobs``                  random contexts, templates, data, no-data
                                 and saturated flags, input gaps, fixed seed
``random_dense``                 5 to 25 bumps per job so that most jobs
                                 keep four of many peaks, radius 1, 5, 9 and
                                 15, no input gaps, no stall inside a column
``reset_midstream``              reset in mid-job, then a column from the
                                 first cycle after reset
``other_job_kinds``              a job of another kind inside a column is
                                 taken and writes nothing
===============================  ============================================

All twelve pass on Verilator 5.052 with assertions on. In
``threshold_boundary`` the model passes 31 of the 96 boundary peaks, so both
outcomes are exercised. Lint with ``verilator --lint-only -Wall`` and
``slang -Wextra`` is clean, and a Yosys elaboration through ``read_slang``
finds no latch. The radius clamp is not exercised, because the reference
model takes the context as committed.

The unit alone was taken through the synthesis step of the layout flow
(hierarchical, Yosys and the flow's ABC script) and timed with OpenSTA at
the slow corner without wires. The worst register-to-register setup slack
at 64 MHz is 7.5 ns, on the intensity product of the echo unit, and the
threshold multipliers keep at least 8 ns. The cell area is about
692,000 um2, against 392,700 um2 for the detector on the former ambient
rule, most of the growth being the three multipliers.
