.. ============================================================================
.. peak.rst : coarse peak detector
.. ============================================================================

=================================
Coarse peak detector (bk_peak)
=================================

1 Design
========

``bk_peak`` receives the corrected stream of each coarse job from the pile-up
unit, two bins per beat, and emits the point records of the column: a start
record, the echo records of every channel and an end record. It finds local
maxima of the ambient-removed value ``v`` with non-maximum suppression,
tests them against the threshold, keeps the four strongest and computes
their echo values. The arithmetic follows the datapath specification,
sections 6.4 and 6.5, and the record layouts follow the interface
specification, section 5.

The unit is split into four modules. ``bk_peak`` holds the input stages, the
job table and the start record. ``bk_peak_nms`` is the suppression window,
``bk_peak_keep`` the threshold pipeline and the list of the four strongest,
and ``bk_peak_echo`` computes the echo values and writes the echo and end
records. ``bk_peak_pkg`` holds their widths and types.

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
``i_beat``         in     lam_beat_t           corrected pair of a coarse job
``o_rec_valid``    out    logic                record valid, never stalled
``o_rec_kind``     out    rec_kind_e           start, echo, end or end-drop
``o_rec_data``     out    logic [63:0]         record beat
=================  =====  ===================  =================================

2 Operation
===========

2.1 Input
---------

A job is 384 beats, pairs 0 to 383 in order, with ``last`` on pair 383. The
context is ``i_ctx[job.ctx]`` of the beat. ``pre_len_log2`` above 6 is taken
as 6 and a radius of 0 as 1, which are the commit clamps. ``amb_sum`` is
captured from pair 32. A bin takes part in the detection when it is a range
bin (pair 32 or later), has no ``nodata`` flag, and its job is a coarse job
without ``drop``.

``o_ready`` is low in reset and in the three cases below. Inside a column the
detector takes one beat per cycle.

* The first beat of a job waits while the job table entry it needs is still in
  use by the job before the previous one.
* The first beat of a job with ``col_first`` waits until every record of
  earlier jobs has been written, so the start record cannot overtake them.
  This costs up to about 60 cycles at a column start.
* The end of a job may not leave the window while the echo unit still works
  on the previous job. With 384 beats per job this does not happen.

``o_ready`` depends on ``i_beat.job.col_first`` when no job is open, which
upstream must tolerate (a valid beat may not depend on ``o_ready``).

2.2 Ambient-removed value
-------------------------

For each bin ``v = (lambda << pre_len_log2) - amb_sum`` as a 24-bit signed
value, computed in the stage after the input register.

2.3 Suppression
---------------

A bin ``i`` is a local maximum when its ``v`` is greater than ``v`` of every
taking-part bin in ``i - radius .. i - 1`` and not less than ``v`` of every
taking-part bin in ``i + 1 .. i + radius``. The window holds 9 pairs. Each new
pair is compared with the 15 bins before each of its bins (30 comparisons),
and every comparison serves both bins: it decides the new bin's left test and
updates the older bin's right test. A bin is decided when its pair reaches
age 8, because it has then been compared with 15 later bins, the largest
radius. Two neighbours with data cannot both be maxima, so at most one
candidate leaves per pair.

The window moves only with input beats, so bin distances are position
distances. Between jobs, when no job is open, it is pushed on with empty
steps until the last pair of the finished job has been decided. The 32
pre-pulse pairs of the next job take no part and separate the jobs in the
window.

2.4 Threshold
-------------

A candidate passes when ``v > 0`` and ``L * v^2 > k^2 * A_sum * P * 8``. The
test runs in a four-stage pipeline: register, then ``v^2`` and
``k^2 * A_sum``, then ``L * v^2`` and the shift by ``pre_len_log2 + 3``, then
the comparison. ``k^2`` is computed once per job. Each multiplier output is
registered.

2.5 Four strongest
------------------

Passing peaks enter a list kept in decreasing ``v``. A new peak goes behind
entries of equal ``v``, because it has the higher bin and ties go to the
lower bin, and the fifth entry falls off. When the end of the job leaves the
pipeline the list is handed to the echo unit and cleared.

2.6 Echo values
---------------

The echo unit first ranks the entries by bin, then handles them in increasing
bin order in 10 cycles each: one cycle selects the entry and forms ``N * v``,
eight cycles find the confidence, and one cycle writes the record.

The confidence is the largest ``c`` in 0..255 with
``c^2 Q <= L v^2``, where ``Q = A_sum P 2^11``. It is found one bit per cycle
from bit 7 down. With ``S = c^2 Q``, ``U = c Q 2^(i+1)`` and
``A = Q 2^(2i)`` for bit ``i``, the trial value is ``S + U + A``. When the bit
is kept ``S`` takes the trial value and ``U`` becomes ``U / 2 + A``, otherwise
``U`` becomes ``U / 2``, and ``A`` becomes ``A / 4``. No multiplier is needed,
and ``A_sum = 0`` gives 255.

The record fields are listed below.

=================  ===========================================================
Field              Value
=================  ===========================================================
``channel``        ``job.ch``
``index``          position in increasing bin order, 0 to 3
``double_talk``    0
``no_ref``         ``job.no_ref``
``saturated``      ``sat`` flag of the peak bin
``coarse_only``    1
``range``          ``r * 256 + 128``
``intensity``      ``min(65535, (N * v) >> (pre_len_log2 + 11))``
``confidence``     as above
=================  ===========================================================

With ``N`` at most 4095 and ``lambda`` at most 32767 the intensity stays at or
below 65518, so its clamp cannot be reached.

2.7 Records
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

3 Verification
==============

The unit tests are in ``dv/unit/peak`` and run with ``pytest dv/unit/peak``.
Expected records come from the reference model (``bk_model.peak`` and
``bk_model.records``), and the whole record stream is compared beat by beat.
The tests are listed below.

===============================  ============================================
Test                             Content
===============================  ============================================
``single_peak``                  one echo, with intensity and confidence
                                 worked out by hand (confidence on the
                                 equality boundary)
``echoes_one_bin_apart``         neighbouring and equal echoes at radius 1
                                 and 3
``ties_and_plateaus``            plateaus, six equal peaks of which four are
                                 kept, a no-data bin between two peaks,
                                 radius 1, 2 and 15
``no_ambient_and_saturation``    ``A_sum = 0``, ``N = 4095``, largest
                                 ``lambda``, ``P = 1``, saturated flags
``dropped_column``               a dropped column followed by a normal one
``back_to_back_columns``         three columns without a gap, no stall inside
                                 a column
``random_jobs``                  random contexts, data, no-data and saturated
                                 flags, input gaps, fixed seed
``random_dense``                 5 to 25 bumps per job so that most jobs
                                 keep four of many peaks, radius 1, 5, 9 and
                                 15, no input gaps, no stall inside a column
``reset_midstream``              reset in mid-job, then a column from the
                                 first cycle after reset
``other_job_kinds``              a job of another kind inside a column is
                                 taken and writes nothing
===============================  ============================================

All ten pass. Lint with ``verilator --lint-only -Wall`` and
``slang -Weverything`` is clean apart from unused package parameters. The
clamps of ``pre_len_log2`` and radius are not exercised, because the
reference model takes the context as committed.
