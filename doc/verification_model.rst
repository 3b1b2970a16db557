.. ============================================================================
.. verification_model.rst : transaction-level reference model
.. ============================================================================

==========================================
Brisket-dToF reference model (bk_model)
==========================================

1 Model
=======

``bk_model`` is a bit-exact transaction-level Python model of the coarse and
zoom passes of the sensor-die block, written from the datapath specification, the
interface specification and the pile-up unit specification. It works on one
column at a time. Per-shot event lists of every channel and of the reference
lane go in, first for the coarse shots and then for the zoom shots, and the
expected histograms, counters, residual streams, zoom plans, echoes and
record beats come out. The crosstalk canceller is the only part
with state across columns, and it is kept in its own object. The model has
no notion of cycles except the arrival cycle of each event, which the order,
port-contract and attribution rules need. The one exception is
``admit_service``, a cycle model of one admission engine written from the
admission unit specification, which only the admission unit testbench uses.
A float64 NumPy model beside it sets the error limits of the logarithm, the
corrected rate and the NLMS canceller.

The modules are listed below.

=================  ===========================================================
Module             Content
=================  ===========================================================
``config``         register map, ``Context`` built from shadow values with the
                   commit clamps, ``PASS_MIN`` (``pass_min``) and the refusal
                   of a commit whose coarse or zoom pass is below it
                   (``commit_accepted``), reset context
``ingress``        channel and reference lanes of one shot, entry records,
                   shot attribution by arrival cycle, and the zoom lanes
                   (``zoom_shot`` and ``ref_zoom_shot``)
``admission``      prediction of the all-kept case, rule checks of an observed
                   outcome
``admit_service``  cycle model of one admission engine: queues, guaranteed
                   and pool service, budget drops, finalization, ``o_upd``
                   and ``o_tr`` in every cycle
``hist``           12-bit saturating event, truncation and entry counts, word
                   packing and addresses
``cordic``         the hyperbolic CORDIC logarithm, scalar and vectorized
``pileup``         ``T``, ``S``, ``E``, ``L``, ``H``, corrected rate, flags,
                   ambient sum and the expected output beats of a coarse job
``float_model``    float64 logarithm, corrected rate and NLMS canceller, error
                   limits
``stream``         ambient rate ``A`` and the residual stream of a coarse job
``xtalk``          ``Canceller``: regressor, step terms, prediction, freeze
                   detectors, calibration, hold-over and adaptation batch
``peak``           matched filter, count-domain threshold, suppression, four
                   strongest, echo values
``records``        header and echo beats, stream splitting and structure checks
``zoom``           zoom planner, zoom pile-up, canceller pass and filter,
                   zoom peaks, interpolation, reference time, selection and
                   range
``column``         ``ColumnModel`` tying the above together per column
``targets``        model-only study of the range and ambient targets
``echo_study``     model-only study of close echoes and of a second echo
                   under flood, with planner variants for comparison
``glass``          cover-glass scene drawn at histogram level
``false_echo``     vectorized ambient-only path for long false-echo counts
=================  ===========================================================

2 Detection interface
=====================

The residual stream and the detection functions work on NumPy arrays over the
704 range bins of one channel and one column. They are listed below.

==================================================  ==========================================
Call                                                Result
==================================================  ==========================================
``ambient(ctx, amb_sum)``                           ``A`` in Q4.11
``residual(ctx, pileup_out, amb_sum, ...)``         ``Residual`` with ``resid`` (``e_r``),
                                                    ``base`` (``b_r``), ``live``, ``nodata``,
                                                    ``sat`` and ``double_talk``. The keywords
                                                    ``prediction`` (``y_r`` of the first ``R``
                                                    bins) and ``double_talk`` are optional.
``correlate(resid, taps)``                          ``F`` array, zero padding outside the range
``template_energy(taps)``, ``tap_max(taps)``        ``S2`` and ``T``
``matched_filter(ctx, residual)``                   ``Filtered`` with ``mf``, ``base``,
                                                    ``live``, ``nodata``, ``sat``, ``energy``,
                                                    ``tap_max``, ``double_talk``
``passes_threshold(k, mf, base, live, ...)``        threshold of one bin in integers, with
                                                    ``energy`` and ``tap_mag`` last
``passes_array(...)``                               the same over arrays
``confidence(...)``, ``intensity(shots, mf)``       echo values of one bin
``detect_filtered(ctx, filtered)``                  up to four ``PeakEcho`` in order of bin
``detect(ctx, residual)``                           ``matched_filter`` then ``detect_filtered``
==================================================  ==========================================

``Residual.pair(n)`` and ``Filtered.pair(n)`` return the fields of range pair
``n`` in the order of ``xt_beat_t`` and ``mf_beat_t``, so a testbench compares
beats directly. A ``PeakEcho`` holds the bin, ``F``, ``L``, ``b``, the coarse
range, intensity, confidence and the saturated, coarse-only and double-talk
flags. ``ColumnModel.channel_stream(ch)`` returns the pile-up output,
``A_sum`` and the residual of a channel, and ``ColumnModel.channel_dsp(ch)``
the pile-up output, ``A_sum`` and the echoes.

``passes_array`` compares both sides of the threshold in float64 and decides
every bin whose sides lie within a relative ``1e-9`` again in integers,
because the products reach ``2^75``.

3 Canceller interface
=====================

``Canceller(num_ch)`` holds the weights ``weights[channel, tap]``, the
hold-over counts, the calibration state and a latched calibration command.
One column is run by the calls below, in this order, or by ``column()``
which makes them all.

==================================================  ==========================================
Call                                                Effect and result
==================================================  ==========================================
``calibrate(columns)``                              ``CTRL.CAL`` with ``XT_CAL = columns``
                                                    (0 counts as 1, 16 when omitted as at
                                                    reset), latched in ``cal_pending``
``reference(ctx, ref_lambda, ref_nodata, ...)``     reference job, with the keywords ``drop``
                                                    (the flag of its first beat) and
                                                    ``no_ref``. A job without ``drop``
                                                    takes a pending command and clears
                                                    every weight. Returns the
                                                    ``ColumnResult`` being filled.
``coarse(ch, pileup_out, amb_sum, drop=None)``      coarse job of one channel, returns its
                                                    ``Residual`` with the prediction
                                                    subtracted and ``double_talk`` set.
                                                    ``drop`` defaults to the reference
                                                    job's.
``batch(drop=None)``                                adaptation batch, hold-over update and
                                                    calibration count, returns the
                                                    ``ColumnResult``. ``drop``, the flag
                                                    of the column's last coarse beat,
                                                    defaults to the reference job's, and
                                                    with it the column changes no state.
``column(ctx, ref_lambda, ref_nodata, channels)``   all of the above, ``channels`` mapping
                                                    channel to ``(PileupOut, A_sum)``, with
                                                    the keywords ``drop``, ``no_ref`` and
                                                    ``marks``
``weight(ch, tap)``                                 the 16-bit value ``XT_WDATA`` returns
==================================================  ==========================================

A ``ColumnResult`` holds the ``Regressor`` (``x[-15..31]``, ``x_max``,
``p_i``, ``den_i``, ``z_i``, ``dn_i``, ``q_i``), the residual of every
channel, the detector results ``fired[ch] = (double_talk, residual)``, the
adapting channels, the ambient-removed rates ``d_{c,i}`` of the batch, the
flags ``calibrating``, ``cal_start`` and ``cal_done``, and the weights after
the batch. Its flag ``dropped`` is set when the column ended with ``drop``.
The attributes ``calibrated``, ``calibrating`` and ``cal_pending``
give the ``STATUS`` bits 17 and 18 and the ``CTRL.CAL`` read value.

``DropMarks(reference, channels, end)`` gives the drop flags of a column's
beats as an abort left them: the flag of the reference job's first beat,
the set of coarse jobs with a marked beat, and the flag of the last beat of
the last channel's coarse job. An abort marks every beat from some point
on, so ``column()`` raises ``ValueError`` for marks that do not run to the
column end. Without ``marks``, ``drop`` marks every beat or none. An abort
during the coarse jobs therefore leaves a command taken by the clean
reference job, with the weights cleared and the calibration running, while
the column adapts nothing, keeps the hold-over counts and is not counted. A
coarse job marked part-way is taken as dropped whole. Its first residuals
then differ from the unit's, but the column ends dropped and has no
records, so they are never used.
``corrected_ref(ctx, ref_counts)`` and ``ref_beats(ctx, ref_counts)`` give
the corrected reference bins and the ``JOB_REF`` beats of the pile-up unit.
``ColumnModel.cancel(canceller, drop=False, marks=None)`` runs a modelled
column through a canceller, and its echoes then carry the residuals and
double-talk flags. ``drop`` alone makes the column's plans and records empty,
and ``marks`` is passed to the canceller.

``FloatNLMS(num_ch).follow(ctx, result)`` repeats the prediction and the
batch of a ``ColumnResult`` in float64 with the same inputs, the same
adapting channels and the same order, and returns the residuals
``d - y`` of the first ``R`` bins. ``GlassScene`` draws columns of
cover-glass crosstalk through a per-channel impulse response, with a laser
energy that varies per column, flat ambient light and optional targets, and
gives the shot-noise floor of the residual at the true weights.

4 Zoom and ranging interface
============================

A column runs through ``ColumnModel`` in the order of the hardware:
``add_shot`` for every coarse shot, ``cancel``, then ``add_zoom_shot`` for
every zoom shot, then ``beats`` or ``echoes``. The plan is fixed by the first
call of ``zoom_plan`` or ``add_zoom_shot``, and a coarse shot after that
raises ``ValueError``. The calls are listed below.

==================================================  ==========================================
Call                                                Result
==================================================  ==========================================
``zoom_plan()``                                     ``ZoomPlan`` with ``windows[ch]``, three
                                                    ``(valid, start)`` pairs in plan order
                                                    (an invalid window reads ``(False, 0)``,
                                                    ``None`` for a channel whose coarse
                                                    outcome is unknown), and ``ref_start``,
                                                    ``Z`` in LSB
``echo_list(ch)``                                   coarse-only echoes as ``Candidate``
``ambient_sum(ch)``                                 ``A_sum`` of the coarse job
``add_zoom_shot(events, ref_events, observed)``     one zoom shot, arguments and admission as
                                                    for ``add_shot``
``hist.zoom_events``, ``zoom_trunc``,               96 bins per channel in layout order (entry
``zoom_entries``, ``hist.ref_zoom``                 slots 32 per window), 32 reference bins
``zoom_stream(ch)``, ``zoom_lam_beats(ch)``         pile-up output of the zoom job (96 bins),
                                                    and its 48 beats with ``A_sum`` on each
``zoom_residual(ch)``, ``zoom_filtered(ch)``        canceller pass and matched filter of the
                                                    zoom job
``zoom_candidates(ch)``                             the four strongest zoom peaks, before
                                                    the duplicate rule
``ref_stats()``, ``zoom_no_ref()``, ``t0()``        ``S0``, ``S1``, ``Z``, the flag and ``t0``
``selected(ch)``                                    the reported candidates in record order,
                                                    duplicates dropped and ranked on ``F``
``echoes()``                                        decoded ``Echo`` records per channel
``beats()``, ``known_beats()``                      record beats of the column, header first,
                                                    or the echo beats of the known channels
``coarse_echoes()``, ``coarse_beats()``             the coarse echoes and their records with
                                                    ranges from range bin 0, as before the
                                                    zoom pass existed
==================================================  ==========================================

A ``Candidate`` mirrors ``cand_t``: the zoom flag, the position (``s_w + d``
or ``r``), ``F`` (field ``f``, also readable as ``mf``), ``p``, ``q``,
``u``, intensity, confidence and the saturated flag, with
``centre(hist_start)`` and ``time(hist_start)`` giving ``te - u`` and
``te``. A zoom peak is flagged saturated when bin ``d - 1``, ``d`` or
``d + 1`` of its window is saturated (``zoom_saturated``), while a coarse
candidate keeps the flag of its own bin. The walk index of a range is taken
from ``f``. ``select`` drops every zoom peak whose bin centre time is within
256 of a coarse-only echo's (``repeats``), then orders the rest on
decreasing ``F``, equal values to the smaller bin centre time and then to
the zoom peak. The planner
takes the coarse echoes as coarse ``Candidate`` values, because the window
start needs the sub-bin offset ``u`` of each group's first and last echo,
interpolated on the coarse filter output before the plan is made. Any object
with ``bin``, ``mf`` and ``u`` will do in a unit test. The module
functions ``plan_channel``, ``interpolate``, ``reference_window``,
``reference_time``, ``walk_index``, ``sat19``, ``repeats`` and ``select``
take plain values, so a unit testbench of the planner or the range
estimator can use them alone. ``zoom_shot`` and ``ref_zoom_shot`` of the
``ingress`` module are the zoom lanes of ingress.

5 Exact predictions
===================

The model predicts the values below exactly, so a testbench compares them for
equality.

=====================================  =======================================
Quantity                               Condition
=====================================  =======================================
Offered bins and entry records         always
Order and port-contract errors         always, with the previous arrival cycle
                                       of the lane carried across shots and
                                       columns
Kept events and truncation bins        for a channel that offers at most
                                       ``G`` events in the shot, whatever the
                                       other channels offer (every event is
                                       then kept)
Event, truncation and entry counts     from the predicted or the observed
                                       admission outcome of every channel and
                                       shot
Per-channel event counters             as above
Reference counts and no-reference      always
``lambda``, ``live`` and flags         from the column counts
``A_sum``                              from the column counts
Regressor, step terms, prediction,     from the corrected reference bins and
residual stream, detector results      the canceller state
Weights after every batch              from the sequence of columns since
                                       reset, with the calibration commands
Zoom plans, ``Z``, echo lists          from the coarse counts and the
                                       canceller state
Zoom offered bins and entry records    always, from the plan
Zoom and reference zoom counts         as for the coarse counts
``t0``, zoom peaks, interpolation      from the column counts
Echoes and record beats                from the column counts and the
                                       canceller state, with the column
                                       address, sequence number and overrun
                                       flag supplied by the testbench
=====================================  =======================================

6 Rule checks
=============

Admission under contention depends on cycle timing that ``ColumnModel``
does not reproduce. For a channel that offers more than ``G`` events the testbench
observes the outcome (kept bins, truncation bin, entry records written) and
the model checks the rules below, then uses the observed outcome for the
histograms. A channel whose outcome is not observed is marked unknown, and
its echoes are left out of the prediction, which is how the isolation test
predicts the records of the channels that stay within ``G``.

=========================  ===================================================
Rule                       Check
=========================  ===================================================
Prefix                     the kept bins are the first offered bins, in order
Guarantee                  at least ``min(G, offered)`` events are kept
Cap                        at most 16 events are kept
Truncation                 the truncation bin is the first offered bin not
                           kept, and none is written when all are kept
Entry records              a record is written exactly when its region start
                           bin is not after the truncation bin
Pool                       non-guaranteed kept events of one engine and shot
                           number at most ``112 - ENG_CH * G``
=========================  ===================================================

Record streams are also checked for structure: a header first, a count equal
to the number of echo beats, ``tlast`` on the final beat only, reserved bits
zero, echoes ordered by channel and index, and the echo ``no_ref`` equal to
the header's.

7 Bounds
========

7.1 Logarithm and threshold
---------------------------

The logarithm is the only inexact step from the counts to the threshold,
because ``L``, ``H`` and ``M`` are exact integers. The limits below come from
the float64 model.

=======================  =============  ======================================
Quantity                 Limit          Basis
=======================  =============  ======================================
``lambda``               0.70 LSB       against ``2^11 ln(L / M)`` over every
                                        pair ``1 <= M <= L <= 4095``, largest
                                        error 0.667 LSB at ``L = 3692``,
                                        ``M = 2327``, RMS 0.30 LSB
``A_sum``                ``P`` x 0.70   sum of ``P`` bins
                         LSB
Threshold, confidence    exact          the integer forms agree with the float
                                        Poisson form ``H - mu > k sqrt(mu) +
                                        k^2 / 4`` for a single tap, except on
                                        the boundary itself
=======================  =============  ======================================

The bit-exact model and the float model were compared over all 8,386,560
operand pairs with the vectorized lane, in a run outside the make targets.
``make test`` makes the same comparison for the RTL lane
(``test_cordic_sweep``). The self-tests repeat the comparison
on 200,000 random pairs and every ``L`` with ``M = 1`` and ``M = L - 1``, and
they check that ``x``, ``y`` and ``z`` stay inside 20, 21 and 20 bits.

7.2 NLMS canceller
------------------

The bit-exact canceller departs from float64 NLMS in four places. The
prediction is rounded to 1 LSB of Q4.11 (0.29 LSB RMS), the step
``q_i 2^(z_i - 31)`` carries a 16-bit mantissa (relative error below
``2^-14``), every weight update is rounded to 1 LSB of Q1.14, and ``g`` is
saturated at 16 bits. The last limits a weight step to about ``x / 2^14``
when ``|e| > p_i / (mu 2^14)``, which on the cover-glass scene is a noise
excursion of 4 to 6 standard deviations in the first bins. After such a
clip the two weight sets stay apart for a few columns until the NLMS
contraction closes the gap. Rounding alone gives well under 1 LSB, so the
bounds are set on the clips. The float64 model itself sits above the
shot-noise floor by the NLMS misadjustment, ``mu / (2 - mu)`` in variance,
which is 7 % in RMS at the reset step of 0.25.

The bounds below hold from 20 columns after the last calibration column,
over the first six range bins of every channel, with the floor the RMS of
the residual that the true weights would leave
(``GlassScene.noise_floor``).

===============================================  ========  ==================
Quantity                                         Bound     Measured
===============================================  ========  ==================
RMS of bit-exact minus float64 residual          0.10 x    0.021 to 0.050
                                                 floor     (model, 8 seeds),
                                                           0.026 (RTL)
``|RMS bit-exact / RMS float64 - 1|``            0.01      0.0011 to 0.0041,
                                                           0.0020 (RTL)
RMS float64 residual                             1.25 x    1.025 to 1.128,
                                                           1.018 (RTL)
                                                 floor
===============================================  ========  ==================

The model figures come from runs of ``GlassScene`` on eight seeds outside
the make targets, and the RTL figures from ``glass_scene`` of the canceller
unit testbench (``make test``, section 13). The scene has eight channels
with glass taps of 0.25 to 0.35, 0 to 0.12 and 0 to 0.05, a reference pulse
of 0.05, 0.45, 0.30 and 0.08 per shot, a laser energy within 10 % per
column, 0.004 ambient per bin and shot, 128 shots, no dead time, ``dt_gain``
of 1.0 and 20 calibration columns. The floor is about 50 LSB.
``nlms_within_bounds`` applies the table.

8 Detection statistics
======================

The false-echo rate of section 6.6 of the datapath specification was counted
on ambient light alone with the reset context (128 shots, default template,
``k`` of 5.0 and 3.0, ``live_floor`` 8, dead time 512 LSB). ``false_echo``
draws the port stamps with the law of the photon Monte Carlo, a Poisson
process with a non-paralysable dead time from the integer stamp. It then
applies the lane rules for a channel with zero skew and the full gate, and
an admission that keeps the first ``G + pool / ENG_CH`` (7) offered events
of a shot, which is an even share of the budget when every channel sees the
same light. From the counts on, it is the model's own pile-up, ambient,
residual, filter and threshold arithmetic, vectorized, without the
canceller. The self-tests check the shortcut against the photon Monte Carlo
and ``ColumnModel`` channel by channel.
``python -m bk_model.false_echo --columns 60000`` in ``dv/model``
reproduces the table below in about 15 minutes. ``make stats`` runs the
same count at its default of 20,000 columns.

=======  =====  =========  ==========  =========  ==========  =========
Mcps     k      Data bins  Crossings   Per bin    Echoes per  Gaussian
                                                  bin         tail
=======  =====  =========  ==========  =========  ==========  =========
2        5.0    4.22e7     0           below      0           2.9e-7
                                       7.1e-8
2        3.0    4.22e7     5,741       1.4e-4     1.2e-4      1.3e-3
20       5.0    2.83e7     1           3.5e-8     3.5e-8      2.9e-7
20       3.0    2.83e7     11,111      3.9e-4     3.5e-4      1.3e-3
=======  =====  =========  ==========  =========  ==========  =========

Every figure is below the bound of the specification, and well below it
where the expected count is small. A crossing is a data bin that passes the
threshold and an echo is a reported peak. The bound for no crossing is the
95 % limit ``3 / bins``. At 20 Mcps a third of the range bins carry no data,
because the truncations leave fewer than 8 live shots late in the range.

9 Range targets
===============

9.1 Single targets
------------------

``python -m bk_model.targets`` in ``dv/model``, the second step of
``make stats``, runs the range and ambient targets of the requirements on
the model alone, in about 15 seconds. Each trial is one channel of a column
drawn by the photon Monte Carlo with the reset context, 128 coarse and 128
zoom shots, a 1 ns pulse with a mean of one signal photon per shot, and the
reference pulse of the stimulus. The channel offset is set to 4,096 (the 256
LSB from the emission to the reference pulse at the reset ``REF_START`` and
``HIST_START``), so the range field reads the round-trip time. The first
echo of the channel (largest ``F``) is the trial's result.
Channels that offer more than ``G`` events keep the ideal max-min share of
their engine's pool, which the design reaches only approximately, and the
dither of the trigger does not change a timestamp. The results of 100 trials
per condition are listed below (bias and spread in cm, ambient as the mean
error and the per-trial spread of ``A_sum`` against 0.04 per bin and shot).

================  ========  ===========  ========  ========  ==========  ========
Condition         Echoes    Coarse-only  Bias      Std       Ambient     Spread
================  ========  ===========  ========  ========  ==========  ========
20 m, 2 Mcps      100       0            0.13      1.18      2.10 %      18.5 %
100 m, 2 Mcps     100       0            0.22      1.10      2.26 %      17.5 %
180 m, 2 Mcps     100       0            -0.52     1.10      -0.35 %     20.2 %
100 m, 20 Mcps    100       0            -0.07     1.60      1.67 %      7.8 %
================  ========  ===========  ========  ========  ==========  ========

The walk table is zero in the reset context, so ranking and indexing on
``F`` leave these figures unchanged. Every target is met on the model: bias
within 2 cm and spread within 3 cm at 2 Mcps, bias within 5 cm and a mean
ambient within 5 % at 20 Mcps. The
per-trial ambient spread at 20 Mcps is near the 8 % that the design review
expected from the 64-bin gate. The figures measure the specification, not the
design, and the top-level environment measures the design.

The window start follows the interpolated coarse positions (section 8.5 of
the datapath specification). For a single target this moves a window by one
zoom bin at most (in 10 of 64 channels at 100 m and 2 Mcps, 53 of 64 at
180 m, 23 of 64 at 100 m and 20 Mcps, none at 20 m), and every figure above
is the same with windows centred on the bin centres alone. This is expected,
because zoom bins are placed in absolute time and the echo stays well inside
its window either way.

9.2 Close echoes
----------------

``python -m bk_model.echo_study --part close``, which no make target runs,
draws two echoes of 1.5 signal photons per shot each, the first at 60 m
moved to the centre of its coarse bin and the second one, two or three
coarse bins behind it, with 2 Mcps of ambient in every channel of three
columns (96 trials per separation, seeds of the top-level close-echo test).
An echo is found when a zoom record lies within 15 cm of it. The window rule
holds when both echoes are found and share a window at a separation of one
or two bins, or lie in separate windows at three bins. The results with the
specified planner at both suppression radii, and at radius 2 with windows
centred on the bin centres alone, are listed below (bias and spread in cm).

================  ==========  ======  ======  ==========  ==========  ==========  ==========
Planner, radius   Separation  Both    Rule    Near bias   Near std    Far bias    Far std
================  ==========  ======  ======  ==========  ==========  ==========  ==========
Specified, 2      1           94      94      0.25        1.02        -0.86       2.01
Specified, 2      2           96      94      2.38        2.74        -1.04       2.01
Specified, 2      3           94      94      -0.28       1.18        -1.44       2.12
Specified, 1      1           94      94      0.25        1.02        -0.86       2.01
Specified, 1      2           96      94      2.38        2.74        -1.04       2.01
Specified, 1      3           96      96      -0.30       1.18        -1.43       2.12
Bin centres, 2    2           96      56      2.80        2.72        -2.64       2.61
================  ==========  ======  ======  ==========  ==========  ==========  ==========

Two bins apart, the filter output is flat over three bins and suppression
often keeps one echo. Its offset now moves the window towards the other, so
the rule holds in 94 of 96 trials against 56, and the far echo's bias falls
from -2.64 cm to -1.04 cm. The near echo's bias of 2.38 cm at this
separation comes from the tail of the far pulse and is not a single-target
figure. At one and three bins the two planners give the same results.

10 Decisions
============

Where the specification leaves a choice open, the model takes the reading
below. A difference from the design on one of these points is settled in the
specification, not in the model. The sections named in the table are those
of the datapath specification unless another document is named.

=========================================  ===================================
Question                                   Reading taken
=========================================  ===================================
Does an event dropped for order take part  No. It neither counts as a
in the four-cycle rule?                    port-contract error nor moves the
                                           previous arrival cycle, because
                                           the rule lists the order drop
                                           first and speaks of the previous
                                           accepted timestamp.
Can one event count both errors?           No, by the reading above.
Is a disabled reference lane counted?      No. It drops every event without
                                           counting, as a disabled channel
                                           lane does.
Reference-lane counters (``CNT_SEL`` 32)   Settled by section 6.1 of the
                                           interface specification: only
                                           ``CNT_ORDER`` and ``CNT_PORT``
                                           count, and the model keeps the
                                           other four of lane 32 at zero.
Not-kept counter                           Every offered event not kept,
                                           including those discarded after
                                           the channel's shot ended, so
                                           offered = accepted + not kept.
Truncated-shot counter                     One per channel and shot with a
                                           truncation bin.
Stamp below the skew (negative ``t``)      A port event for the dead-time
                                           tracking, never offered.
Stamp after the span end                   A port event that passes every
                                           region start, never offered.
Events of a disabled lane                  Not counted, and they do not move
                                           the previous arrival cycle of the
                                           four-cycle rule.
Entry record whose region starts at the    Written, because the region start
truncation bin                             is not after it.
Value of ``lambda`` in a no-data bin       Zero (as the pile-up unit states).
Coarse job of a disabled channel           Run like any other, so an empty
                                           histogram yields no echo.
Echo index of ``coarse_beats``             Position in the channel's list in
                                           order of range, 0 to 3. The records
                                           of ``beats`` follow section 8.8.
Sequence number of a dropped column        Supplied by the testbench, so the
                                           model takes no position. The
                                           column information type carries
                                           it per column, which suggests that
                                           a dropped column consumes its
                                           number.
Ambient rate                               ``A = (A_sum + P / 2) >>``
                                           ``pre_len_log2``, the one formula
                                           that section 6.3 now gives.
Detectors outside calibration state        They run in every column that is
                                           not dropped. In calibration they
                                           do not freeze, but the stream and
                                           the record still report them.
No-reference column during calibration     Not a calibration column, so its
                                           detectors set the hold-over as in
                                           any processed column. The next
                                           calibration column clears it.
Command taken by a no-reference column     The weights are cleared and the
                                           column is not counted.
Hold-over, no reference or calibration     Updated as in any processed
                                           column.
Dropped column in the canceller            Predicts zero, sets no detector,
                                           takes no command and changes no
                                           state.
Abort after the reference job              The canceller takes the drop
                                           flags of the beats. A clean
                                           reference job takes a pending
                                           command, and a marked last coarse
                                           beat ends the column without
                                           batch, hold-over update or count.
``STATUS.XT_CALIBRATED``                   Cleared by reset only, not by a
                                           new command.
Second command before the first is taken   It replaces the count.
``y`` in the batch                         Not saturated, as written, while
                                           the prediction of the stream is.
``d_{c,i}``                                Not saturated (18 bits at most).
Zoom peak in a bin without data            Never a peak, as in section 6.6,
                                           which tests only data bins.
``Z`` used by a zoom column's ``t0``       The ``Z`` that its own coarse
                                           reference job set and its zoom
                                           pass used, not the value that the
                                           reference job of the period of its
                                           zoom jobs writes for the next
                                           column of the bank.
Zoom peaks that the duplicate rule tests   The four that zoom detection
                                           keeps (section 8.6), because the
                                           rule works on the job's echoes. A
                                           duplicate can therefore take the
                                           place of a weaker peak that would
                                           otherwise be reported.
Gap of exactly 256 in the duplicate rule   Dropped (at most 256). A zoom and
                                           a coarse bin centre differ by an
                                           odd multiple of 16, so the
                                           reachable edges are 240 (dropped)
                                           and 272 (kept).
Zoom peak and coarse-only echo with equal  Cannot occur, because the zoom
``F`` and equal bin centre time            peak is then a duplicate. The
                                           tie-break to the zoom peak is kept
                                           in ``select`` as written.
Window beyond 5600 after a split           Only the last windows can pass
                                           5600, because a split never lowers
                                           a start below the previous window's
                                           end, so they are dropped after the
                                           whole plan is placed.
Channel whose echoes all lie below ``R``   Empty plan, its echoes in the
                                           echo list.
``>>>`` in the window start                An arithmetic shift of the signed
                                           sum, so it rounds towards minus
                                           infinity (-1 gives -1, -65 gives
                                           -2).
Offsets of a group of one echo             The echo is both ends, so the
                                           sum is ``2 u``.
Offset of an echo inside a group           Not used. Only the first and last
                                           echo count.
``u`` of a planned echo                    The coarse interpolation of
                                           section 8.7, with the same
                                           neighbour rules as a coarse-only
                                           echo, taken for every echo before
                                           the plan.
Double-talk flag of a zoom peak record     The channel's flag stored with
                                           its echo list.
Dropped zoom column                        No beats at all, because the
                                           dropped end record drops the
                                           column whole.
Zoom pass of a channel whose coarse        The channel stays unknown. Its
outcome was unknown                        zoom events are counted at the
                                           port only.
=========================================  ===================================

11 Limits
=========

The model leaves out the DMA variant. It does not model the cycle timing
of admission inside a column (``admit_service`` serves only the admission
unit testbench), the shot sequencer, bank release and clear, the record
buffer drop decision, register read timing, or the cycle in which the
canceller takes a calibration command.
It does not model the interleave of a column's zoom pass with another
column's coarse pass, which changes no count because each pass lands in
its own bins. The testbench supplies the trigger cycles, the column address, sequence
number and overrun flag, the admission outcome of every heavily loaded
channel, and the column whose reference job takes each command.

12 Self-tests
=============

``python3 -m pytest dv/model -q`` runs the self-tests in about 25 seconds
without a simulator. They cover ``PASS_MIN`` at 8 and 32 channels and the
refusal of a commit with a pass one shot below it or of zero shots, the bin
formula and gate, entry offsets at their boundaries, order and port-contract errors, the admission rule checks,
the admission cycle model (offer latency, guaranteed round robin, the pool
turn after reset and the quantum, a drop at the cap with its truncation
item, an offer in the marker cycle, removal of the ending shot's tail, a
refusal for space, entry records after a truncation, and the flood shares
against the rules), saturation at 4095, the live-shot terms, the saturated and no-data rules, the
ambient gate with its guard clamp, the logarithm against float64, the
residual stream, the matched filter against a direct sum, the threshold and
confidence against their Poisson and float forms, suppression ties, the
canceller's regressor, step terms, rounding, a hand-worked update, freezes,
hold-over, the Geigel test on the residual, calibration with no-reference
columns, an abort after the reference job with a command pending and with
the canceller calibrated, the step clamp against the normalized step bound, saturation at a
step near 2, convergence against float64 with the same decisions, the
glass-scene bounds, the counting shortcut and its detection generator
against the photon Monte Carlo with a short false-echo count, shot
attribution by arrival cycle, record encoding and column assembly, with
histogram sums equal to the accepted counts and channels of unknown
outcome. For the zoom pass they cover the zoom registers, the
planner (one echo, echoes one and two bins apart in one window, three bins
apart split at the midpoint, a second split held by the first window, four
echoes for three windows, echoes in the crosstalk region and near bin 703),
the window offset (a single echo at ``u`` of +128 and -128, the floor of
negative and odd sums, a middle echo that does not count, the clamps at
``8 R`` and 5600 reached through the offset, offsets ahead of a split and a
column whose flat filter top gives ``u = +128``),
the zoom lanes and entry offsets at their boundaries, the zoom live-shot
terms, interpolation rounding and signs against exact fractions, the
interpolation of a sampled Gaussian against float64, the saturated flag of
a zoom peak (set by bin ``d - 1``, ``d`` or ``d + 1`` at the window edges
too, not by ``d - 2``, ``d + 2`` or another window, and the own-bin flag of a
coarse peak), ``t0`` (with an empty
window at ``ref_min`` 0 setting the no-reference flag), the walk index at its
edges on ``F`` (up to 23 bits) and its independence from the intensity,
``sat19``, selection order on ``F`` against the intensity order of unequal
shot counts, the duplicate rule at 256 and 257 and at the reachable gaps of
240 and 272 on either side, a duplicate at a window edge in a column, a
column through both passes with its records, a zoom pass without shots,
dropped and disabled channels, zoom admission, channels of unknown outcome
in the zoom pass, the ideal max-min share of the target study and a short
run of that study.

13 Canceller unit testbench
===========================

``dv/unit/xtalk`` runs ``bk_xtalk`` on client 1 of ``bk_mac_arb`` in the
wrapper ``bk_xtalk_tb``. Client 0 of the arbiter is a stand-in that offers
sequences of zero operands while ``i_load`` is high, to take array time from
the canceller. The harness drives ``lam_beat_t`` beats, compares every
``xt_beat_t`` beat field by field with ``Canceller`` (``double_talk``
against the first bin where a detector fired), reads every weight through
the weight read port after each batch, checks the calibration status bits
and ``CAL_DONE`` pulses, and checks the canceller's MAC beats against the
array's limit of 16 beats from a ``first``. The tests are listed below.

=====================  ============  ===============================================
Test                   Builds        Content
=====================  ============  ===============================================
``random_columns``     32, 8w, 8     15 columns with random contexts as written
                                     (``R`` 0 to 63, ``mu`` and ``eps`` 0 to
                                     65535, ``pre_len`` 7), random reference and
                                     stream values, calibration commands, dropped
                                     and no-reference columns, among them a
                                     no-reference column inside a calibration and
                                     one that takes a command
``glass_scene``        8w, 8         70 cover-glass columns after 20 calibration
                                     columns, every beat against the model and the
                                     residual against ``FloatNLMS`` with the bounds
                                     of section 7.2
``large_step``         32            ``mu`` written as ``0xFFFF`` and used as
                                     ``0xFFF0``, ``eps = 1``, a large regressor and
                                     then a small one that drives weights to +32767
``freezes``            8w            both detectors together, each alone, weights
                                     kept, a glass return above ``dt_gain * x_max``
                                     that is predicted and fires neither, hold-over
                                     of two columns
``backpressure``       32, 8         random output stalls, input gaps and a busy
                                     array
``reset_midcolumn``    8w            reset inside a coarse job, then a column
                                     offered in the first cycle after reset and a
                                     new calibration
``reset_batch``        32, 8w, 8     reset during the adaptation batch at cycles 0
                                     and 300 and at the last cycle of ``o_busy``
                                     (counted from its rise), and for one cycle at
                                     the last weight write and at one in the second
                                     half of the batch. A beat, a calibration
                                     command and a weight read are offered
                                     throughout the reset. Every control output must
                                     hold its reset value, no port may take a
                                     transfer, the store's write strobe (probed by
                                     the testbench) must stay low, every weight must
                                     read zero, and the next column and a new
                                     calibration must match a model started from
                                     reset. The first cycle after reset carries the
                                     next column's first beat or a weight read with
                                     a calibration command.
``one_channel``        32, 8w, 8     one adapting channel per column (channel 0,
                                     the last, a middle one with a busy array, then
                                     channel 1) while every other channel fires
                                     both detectors, so the filter read of each pair
                                     follows the weight write of the pair before,
                                     weights checked after every column
``zoom_passthrough``   32, 8         zoom jobs of four contexts between the
                                     reference and coarse jobs of a column and in
                                     zoom-only periods, a dropped zoom column and
                                     output stalls. Zoom beats carry the zoom
                                     ambient of their own context, and the weights,
                                     detectors and calibration count follow the
                                     coarse columns alone
``disabled_channel``   32, 8w, 8     three channels disabled in one context with
                                     empty histograms after a calibration. Outside
                                     calibration they keep their weights while the
                                     others adapt, during a new calibration they
                                     adapt, weights checked after every column. The
                                     testbench also counts the disabled channels
                                     that would have adapted if enabled, so the
                                     stimulus is shown to make the case
=====================  ============  ===============================================

The builds are 32 channels at 32 lanes (32), 8 channels at 32 lanes (8w) and
8 channels at 8 lanes (8). ``python3 -m pytest dv/unit/xtalk -n 2`` runs the
21 cases. All 21 passed at revision ``177056b``. At revision ``4fb4f93``,
which changed the testbench and includes the model's channel enable, the
cases of ``freezes`` and ``disabled_channel`` passed on every build that runs
them, and the other cases have not been run there.
