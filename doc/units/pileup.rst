.. ============================================================================
.. pileup.rst : pile-up and ambient unit
.. ============================================================================

=====================================
Pile-up and ambient unit (bk_pileup)
=====================================

1 Design
========

``bk_pileup`` turns the bank reader's stream of a coarse job into the
corrected rate ``lambda`` of every coarse bin, together with the live-shot
count, the no-data and saturated flags and the ambient sum. The reference job
of a column passes the same arithmetic and leaves as the corrected rates of
the 64 reference bins, and a zoom job leaves as the corrected rates of its
96 zoom bins with the ambient sum stored from its column's coarse job. The
bin arithmetic (``T``, ``S``, ``E``, ``L``, ``H``) follows the datapath
specification, sections 6.2, 6.3 and 8.3. The logarithm ``ln(L / M)`` with
``M = L - H`` runs on two ``bk_cordic_ln`` lanes, one for the even and one
for the odd bin of each pair, and each lane accepts one operand pair per
cycle.

The unit has four modules and a package, listed below. ``bk_pileup`` only
connects its submodules and checks its input beats by assertions. Each
submodule is laid out as a block of its own, the odd log lane as a copy of
the even one (synthesis document, section 5.1).

=====================  ======================================================
Module                 Content
=====================  ======================================================
``bk_pileup``          instances and their connections, input assertions
``bk_pileup_live``     stages 1 to 4 of section 4, from the context lookup
                       to the lane operands
``bk_cordic_ln``       one log lane, stages 5 to 24, instantiated twice
``bk_pileup_ambient``  common pipeline enable, ambient sum, stored ambient
                       sums, output beat and the ``bk_skid`` buffer
                       (stage 25)
``bk_pileup_pkg``      widths, types and the CORDIC constants
=====================  ======================================================

1.1 Ports
---------

The ports are listed below. Types are those of ``bk_pkg``.

================  =====  ====================================  ==========================
Port              Dir    Type                                  Description
================  =====  ====================================  ==========================
``i_clk``         in     logic                                 clock
``i_rst_n``       in     logic                                 synchronous reset, active
                                                               low
``i_ctx``         in     pileup_ctx_t [NUM_CTX-1:0]            shot counts, dead time and
                                                               ambient fields of the
                                                               contexts
``i_chan_ctx``    in     pileup_chan_t                         range gate of each channel
                         [NUM_CTX-1:0][NUM_CH-1:0]             of the contexts
``i_valid``       in     logic                                 input beat valid
``o_ready``       out    logic                                 input beat accepted when
                                                               high
``i_beat``        in     rd_beat_t                             bank reader beat
``o_valid``       out    logic                                 output beat valid
``i_ready``       in     logic                                 output beat taken when
                                                               high
``o_beat``        out    lam_beat_t                            corrected pair
================  =====  ====================================  ==========================

The parameter ``NUM_CH`` (32 or 8) sets the channel count of the build. A
coarse beat reads its gate from ``i_chan_ctx[job.ctx][job.ch]``.

1.2 Input and output beats
--------------------------

A coarse job arrives as 16 beats of span entry counts, 16 beats of gate entry
counts and 384 beats of bins, in that order. An entry beat of pair ``k``
carries slots ``2k`` and ``2k + 1`` in ``trunc[0]`` and ``trunc[1]``. A
reference job arrives as 32 beats of kind ``JOB_REF`` in segment
``SEG_BINS``, pairs 0 to 31 with ``last`` on pair 31, and ``hist`` holding
reference bins ``2p`` and ``2p + 1``. A zoom job arrives as 48 beats of
zoom entry counts (segment ``SEG_ZENTRY``) and 48 beats of zoom bins, where
pair ``p`` belongs to window ``p >> 4`` and carries its slots or bins
``2 (p mod 16)`` and ``2 (p mod 16) + 1``. A beat must be held unchanged
while ``o_ready`` is low. Entry beats produce no output. Every bin beat (pair ``p``, bins ``2p`` and
``2p + 1``) produces exactly one output beat, in order, with the job
descriptor, the pair index and ``last`` copied from it, so a reference job
leaves as 32 beats of kind ``JOB_REF`` and a zoom job as 48 beats, pairs 0 to
47 with ``last`` on pair 47.

The output fields are listed below, per bin.

=============  ==============================================================
Field          Value
=============  ==============================================================
``lambda``     section 2 for a data bin, 0 for a no-data bin
``live``       ``L_i`` clamped to 0..4095, also for a no-data bin
``nodata``     range bin outside the gate, or ``L_i < max(live_floor, 1)``
``sat``        ``h_i = 4095``, or a data bin with ``H_i >= L_i``
``amb_sum``    coarse job: section 3 on beats with ``p >= 32``, zero on
               earlier beats. Zoom job: the stored sum of section 3.1 on
               every beat. Reference job: zero
=============  ==============================================================

The context is ``i_ctx[job.ctx]`` of each beat, with ``N = shots_coarse``
and the dead-time sum ``S_i`` runs over ``W = max(0, min(dead_time >> 4, 32) - 1)``
bins. The gate region of the entry counts
starts at coarse bin ``64 + gate_start`` and is used only when
``gate_start > 0`` and ``gate_end >= gate_start``. The span region starts at
bin 0. The truncation sum ``T_i`` saturates at 8191, which cannot change an
output because such a bin already has ``L_i < 0``.

A reference bin uses the same rules with ``T_j = 0`` and ``E_j = 0``, so
``L_j = N - S_j`` with ``S_j`` summed over the reference counts. The
``trunc`` fields of a reference beat are ignored, and no reference bin is out
of a gate or in the pre-pulse gate, so ``amb_sum`` is zero on every
reference beat. The running sums and the dead-time history restart at the
first entry beat of a coarse job and after the last beat of every job, so
nothing carries from one job into the next.

A zoom bin ``d`` of window ``w`` uses ``N = shots_zoom`` and has no range
gate and no pre-pulse gate. ``T`` runs over all zoom bins before it in layout
order, so a truncation in an earlier window lowers every later window. ``S``
runs over the bins of the same window only, within
``Wz = max(0, min(dead_time >> 1, 32) - 1)`` bins, because the dead time of
an event in an earlier window reaches the next window through its entry
counts. The clamp to 32 changes nothing, since ``d`` is below 32. ``E`` is
the sum of the window's entry counts of slots ``d`` to 31. The event prefix
sum and the dead-time history restart after pair 15 and pair 31 of the bins,
while ``T`` runs on.

2 Logarithm
===========

2.1 Operands
------------

For a data bin with ``H_i > 0`` the lane computes ``ln(L / M)`` for the
integers below. A data bin with ``H_i = 0`` bypasses the lane and gives
``lambda = 0``.

=========  ===================================================================
Operand    Value
=========  ===================================================================
``L``      ``L_i``, in 1..4095
``M``      ``L_i - H_i`` when ``H_i < L_i``, otherwise 1, so ``1 <= M <= L``
=========  ===================================================================

2.2 Normalization
-----------------

Each operand is normalized by leading-one detection. With ``a`` the bit
position of the leading one of ``L`` (0..11) and ``b`` that of ``M``, the
12-bit mantissas are

``mL = L << (11 - a)`` and ``mM = M << (11 - b)``,

both with bit 11 set, so ``mL / 2^11`` and ``mM / 2^11`` lie in [1, 2).
Because ``M <= L``, ``a - b`` lies in 0..11. The identity used is

``ln(L / M) = (a - b) ln 2 + 2 atanh((mL - mM) / (mL + mM))``,

and the atanh argument lies in (-1/3, 1/3).

2.3 Hyperbolic vectoring
------------------------

The atanh comes from hyperbolic CORDIC in vectoring mode, from the unified
iteration of the Hyperbolic CORDIC processor report, section 1.0 (equations
1 to 3 with ``m = -1``), with the angles ``atanh(2^-i)`` of the hyperbolic
table in its Appendix B. Shift 0 is not used, because ``atanh(1)`` is infinite. Shifts 4
and 13 are each performed twice, which is the repetition rule of Walther's
unified algorithm (reference 2 of that report) that the hyperbolic mode needs
to converge. The report itself does not state the repetition.

All three variables are integers in units of ``2^-18``. Their start values
and widths are listed below.

=======  ==========================  =========================  ============
Name     Start value                 Range during iteration     Width
=======  ==========================  =========================  ============
``x``    ``(mL + mM) << 7``          [1.65, 4), never negative  20, unsigned
``y``    ``(mL - mM) << 7``          (-2, 2)                    21, signed
``z``    0                           (-0.55, 0.55)              20, signed
=======  ==========================  =========================  ============

Iteration ``k`` (``k = 0..16``) uses shift ``s_k`` from the schedule

``1, 2, 3, 4, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 13, 14, 15``

(17 iterations) and computes, with ``>>`` an arithmetic shift right (floor
division by ``2^s``, no rounding) and ``y = 0`` counted as non-negative:

=============  ===========================  ===========================  ======================
Condition      ``x`` next                   ``y`` next                   ``z`` next
=============  ===========================  ===========================  ======================
``y >= 0``     ``x - (y >> s_k)``           ``y - (x >> s_k)``           ``z + A[s_k]``
``y < 0``      ``x + (y >> s_k)``           ``y + (x >> s_k)``           ``z - A[s_k]``
=============  ===========================  ===========================  ======================

Both shifts use the values of ``x`` and ``y`` before the iteration. The
angle constants are ``A[s] = round(atanh(2^-s) * 2^18)``, listed below.

=====  =========  =====  =========  =====  =========
``s``  ``A[s]``   ``s``  ``A[s]``   ``s``  ``A[s]``
=====  =========  =====  =========  =====  =========
1      143997     6      4096       11     128
2      66955      7      2048       12     64
3      32940      8      1024       13     32
4      16405      9      512        14     16
5      8195       10     256        15     8
=====  =========  =====  =========  =====  =========

After the 17 iterations ``z`` approximates ``atanh((mL - mM) / (mL + mM))``
in units of ``2^-18``, which is ``2 atanh(...)`` in units of ``2^-17``.

2.4 Output
----------

With ``LN2 = 90852`` (``round(ln 2 * 2^17)``), the lane forms the sum

``sum = (a - b) * LN2 + z``

in units of ``2^-17`` (22 bits signed) and rounds it half up to Q4.11:

``lambda = (sum + 32) >> 6``.

Over every pair ``1 <= M <= L <= 4095`` the sum is never negative and
``lambda`` lies in 0..17034, so no clamp is applied.

2.5 Error bound
---------------

The error of ``lambda`` against ``2048 * ln(L / M)`` in float64 over every
operand pair ``1 <= M <= L <= 4095`` (8,386,560 pairs) is at most 0.667 LSB
(at ``L = 3692``, ``M = 2327``), with an RMS error of 0.298 LSB. This was
measured both on the definition above and on the lane RTL. The testbench
limit is 0.70 LSB per bin and ``P * 0.70`` LSB on ``amb_sum``. Because ``L``,
``H`` and ``M`` are exact integers, the logarithm is the only source of error
in a data bin.

3 Ambient
=========

With ``P = 2^min(pre_len_log2, 6)`` and ``g = min(guard, 64 - P)``, the
pre-pulse gate is coarse bins ``64 - g - P`` to ``64 - g - 1``. ``amb_sum``
is the sum of the output ``lambda`` values over the gate, a no-data bin
counting as zero. All its bins arrive before pair 32, so the sum is complete
on every beat with ``p >= 32``.

3.1 Stored ambient
------------------

The unit keeps one ``A_sum`` per bank and channel in flops
(``2 x NUM_CH x 22`` bits, cleared by reset). The output beat of pair 32 of
every coarse job, dropped jobs included, writes the entry of ``job.bank`` and
``job.ch``. Every output beat of a zoom job carries the entry of its own
``job.bank`` and ``job.ch``. The zoom jobs of a column run two periods after
its coarse jobs, in the same bank, and always ahead of the coarse jobs of
their period, so they read their own column's sum before the next coarse job
of that bank replaces it. A zoom job that finds no coarse job of its bank
and channel since reset carries zero.

4 Pipeline
==========

The unit is one pipeline of fixed length in which every register advances
on a common enable. The stages are listed below.

=========  =================  ================================================
Stage      Registers          Work
=========  =================  ================================================
1          count              context lookup, ``T`` for both bins, event prefix
                              sums, dead-time window select, entry slot, gate
                              and pre-pulse flags
2          sum                ``S`` as a prefix difference, ``E`` as entry
                              total minus entry prefix, ``H = h + t``
3          live               ``L = N - T - S - E``
4          operand            no-data and saturated flags, ``M``, bypass
5          lane normalize     leading-one detection, mantissas, ``a - b``
6          lane seed          ``x0``, ``y0``
7 to 23    lane iterations    one vectoring iteration per stage
24         lane output        exponent term and rounding
25         skid buffer        ambient sum, two entries
=========  =================  ================================================

A bin beat accepted at clock edge ``t`` produces an output beat that can be
taken at edge ``t + 25`` at the earliest. The ambient accumulator registers
the term of each pair and adds it when the next pair is pushed, and
``amb_sum`` is taken from the accumulator plus that pending term, so the
beat of pair 32 already includes bins 62 and 63. Entry beats update the entry
prefix table, the running sums and the dead-time history at acceptance and
leave a bubble behind them. The entry prefix table has three regions: span
and gate for a coarse job, and one per window for a zoom job.

4.1 Stall scheme
----------------

The common enable is high while the two-entry skid buffer at the output is
not full, and ``o_ready`` equals the enable while ``i_rst_n`` is high. The
enable depends only on the skid occupancy, so there is no combinational path
from ``i_ready`` to ``o_ready``. When ``i_ready`` falls with one beat in the
skid buffer, the beat leaving stage 24 fills the second entry and the whole
pipeline then holds. With ``i_ready`` high the unit accepts one beat per
cycle.

The entry prefix table is written when an entry beat is accepted and read
between stages 1 and 2. Because all stages move together, the last bin beat
of a job has always read the table before the first entry beat of the next
job writes it, so no double buffer is needed.

4.2 Reset
---------

While ``i_rst_n`` is low, ``o_ready`` and ``o_valid`` are low (``o_valid``
from the first reset edge on). Every valid bit, running sum, history entry
and the skid buffer pointers are reset. A beat offered in the first cycle
after reset is accepted.

5 Verification
==============

The unit testbench drives the unit with random gaps on ``i_valid`` and
random stalls on ``i_ready`` and checks every output field. Expected values
come from a float64 NumPy model of the datapath equations, which covers the
reference bins of section 6.2 of the datapath specification, and from a
bit-exact model of section 2. The contexts are packed with the shared
record layouts of the testbenches. Assertions are on. The results below were
measured by ``make test`` (``test_pileup`` and ``test_cordic_sweep``) at
revision ``ffb7a27``. The later changes of the unit (context views and
renamed fields) were not measured again.

======================  ===================================================  ==========
Test                    Stimulus                                             Max error
======================  ===================================================  ==========
``exhaustive_sweep``    one lane, every ``1 <= M <= L <= 4095`` and the      0.667 LSB
                        bypass on ``M = L``, random enable stalls
``reference_jobs``      reference jobs with pulses of 0 to 80 counts per     0.620 LSB
                        shot and junk ``trunc`` fields, each followed by a
                        coarse job ending on large counts, all counts at
                        4095, at 32 and 8 channels
``log_grid``            40 shot counts, ``h`` over 0 to ``N + 3``            0.638 LSB
``log_random``          ``N = 4095``, random truncations and counts          0.629 LSB
``photon_histograms``   Poisson ambient and targets with dead time, keep     0.629 LSB
                        limits, entry counts, late and empty gates,
                        ``h = 4095``
``arithmetic_limits``   arbitrary counts and contexts, negative ``L``,       0.608 LSB
                        saturated ``T``, ``dead_time`` above 512
``full_throughput``     no gaps or stalls, 1,248 beats in 1,273 cycles       0.628 LSB
``reset_midstream``     reset inside a job, next job from the first cycle    0.618 LSB
``ambient_bias``        20 Mcps ambient, 64 ns dead time, 4,095 shots        0.618 LSB
``zoom_photon``         zoom jobs from a photon model between coarse jobs    0.620 LSB
                        of both banks: entry counts, a truncation in
                        window 0 that lowers window 1, a window dead
                        throughout, ``h = 4095`` at 4,095 shots, adjacent
                        windows, and the stored ``A_sum`` per bank replaced
                        by a later coarse job
``zoom_limits``         arbitrary zoom counts and contexts mixed with        0.617 LSB
                        coarse and reference jobs, ``dead_time`` of 0 to
                        1023, the store cleared by reset, at 32 and 8
                        channels
``zoom_throughput``     four zoom jobs with no gaps or stalls, 384 beats     0.620 LSB
                        in 409 cycles
======================  ===================================================  ==========

The photon stimulus applies the dead time in whole bins, as the live-shot
count assumes. In ``ambient_bias`` the corrected ambient came out 0.6% and
1.2% below the true rate for keep limits of 7 and 16 events, while the
uncorrected histogram was 57% below it.
