.. ============================================================================
.. design_review.rst : faults found in the plan and how they are covered
.. ============================================================================

=====================
Design review record
=====================

1 First review
==============

The plan was reviewed before design from the requirements and the plan
alone. Each fault below was shown with a concrete case.
The table gives the case, its severity, the fix now in the specification and
the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Detections that are not offered (before the gate, in skipped bins)
       still leave the detector dead, but the live-shot count ignored them,
       so at 20 Mcps the pre-pulse ambient came out 11 to 18% low.
     - High
     - Ingress tracks the last port event of every shot and emits entry
       records at the span start, the gate start and each zoom window start.
       The pile-up unit subtracts the shots still dead at each bin.
     - ``test_pre_gate_ambient_wide``, ``test_target_flood``,
       ``test_flood_second_echo_strong``, ``test_ingress`` and
       ``test_pileup`` (unit, zoom cases)
   * - 2
     - Bins with only one to four live shots turn a single ambient count into
       a spike above a real echo.
     - High
     - The live-shot count travels with each bin. Bins under the live floor
       carry no data and the threshold's noise term grows as ``N / L``.
     - ``test_flood_echo_live_floor``
   * - 3
     - The truncation memory of the engine read last was never cleared, so
       the boundary check deadlocked.
     - High
     - The truncation histogram is a second two-port read-modify-write core,
       cleared behind the reader like the event memory.
     - ``test_clear_many_columns``, ``test_hist`` (unit)
   * - 4
     - A commit at a boundary changed the shot count, ``G`` or the gates of
       columns already in flight.
     - High
     - Every column carries its context, and a commit waits for a free one of
       four slots. The zoom pass fires the column address stored with its
       plan.
     - ``test_context_in_flight``, ``test_commit_in_flight``,
       ``test_column_count_change``
   * - 5
     - Disabling the sequencer in mid-period stranded a bank, and a disabled
       channel with queued events blocked release.
     - High
     - Stop drains at a column boundary, abort drops whole columns at a shot
       boundary, enable starts only from idle, and channel enable gates
       ingress. After ingress the enable only empties the channel's plan
       and echo list and stops its adaptation outside calibration, so
       every stage still drains the channel's queued work.
     - ``test_stop_abort_reenable``, ``test_stop_disable_channel``,
       ``test_stop_mid_run``, ``test_xt_disabled_no_echo``,
       ``test_xt_reenabled_no_glass``
   * - 6
     - Two echoes one coarse bin apart merge after the matched filter.
     - High
     - Zoom jobs run detection at zoom resolution over the whole window.
       Echoes up to two coarse bins apart share a window centred on their
       interpolated positions, further ones get disjoint windows split at the
       midpoint, and an echo within 1 ns of an edge is reported coarse-only.
     - ``test_close_echoes``, ``test_four_groups``, ``test_peak`` (unit,
       planner cases)
   * - 7
     - Discarding the ending shot's tail at the trigger lost pool slots in
       about 37% of shots.
     - High
     - Non-guaranteed events of the ending shot stay eligible against their
       own pool until the channel's first new event is written. The shares
       are measured, not assumed.
     - ``test_flood_all``, ``test_flood_eight``, ``test_flood_one``, ``test_admit`` (unit)
   * - 8
     - Corrected counts at 4,095 shots overflow a 16-bit operand.
     - High
     - Shots per pass are 1 to 4,095 and the stream carries lambda in Q4.11,
       independent of ``N``.
     - ``test_retro_saturation``
   * - 9
     - A single column's ambient estimate at 20 Mcps has a spread near 8%.
     - Medium
     - The 5% target is a bias over 100 trials, reported with the spread.
     - ``test_target_flood``

2 Second review
===============

A second reading of the plan produced the cases below. Each was checked
against the design as it stands.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A bright target that fires in every live shot gives ``L - H = 0``
       below saturation and was discarded as no data.
     - High
     - Where ``L`` is at least the live floor and ``H >= L``, the logarithm
       uses ``L - H = 1`` and the bin is flagged saturated and stays a peak
       candidate.
     - ``test_bright_saturated_echo``
   * - 2
     - The canceller learns a moderate near target as crosstalk over many
       columns and removes it.
     - High
     - Adaptation also freezes while the residual in the region exceeds the
       detection threshold, and initial weights are learned only under an
       explicit calibration command (datapath section 7).
     - ``test_xt_wide_object``, ``test_xt_near_target``
   * - 3
     - Shots whose budget ran out count as live, so an echo behind heavy
       ambient is suppressed.
     - High
     - The hits of a bin include its truncations, and only truncations
       before the bin leave the live-shot count.
     - ``test_flood_echo_live_floor``
   * - 4
     - A range gate that opens after the pulse removed the pre-pulse ambient,
       so every count passed the threshold.
     - High
     - Pre-pulse events are offered whatever the gate, and a second entry
       record marks the gate start.
     - ``test_late_gate``
   * - 5
     - The threshold ignores the shot noise of cancelled crosstalk, so
       phantom near targets appear.
     - High
     - In the first ``R`` bins the predicted crosstalk is added to the
       ambient under the square root (datapath section 7).
     - ``test_xt_long_glass``

3 Review of the first landed block
==================================

A reading of the landed sensor-die block (RTL, top-level tests, known
issues and synthesis figures) found the faults below.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - At 20 Mcps late in the range only a few shots are live, the expected
       ambient count is far below one, and one or two hits passed a threshold
       built on a Gaussian variance. Fifteen false echoes appeared over 32
       channel-columns, and each could take a record slot from a real echo.
     - High
     - The test is made in the count domain with a margin of ``k^2 / 4``
       counts (datapath section 6.6), which bounds the false-echo probability
       per bin by the Gaussian tail of ``k``.
     - ``test_false_echo_quiet``, ``test_false_echo_bright``,
       ``test_strongest_100m``, ``test_false_echo_rates_short``
       (model), the long counts of ``make stats``
   * - 2
     - The rate check at a column boundary also checked column 0, which held
       the trigger for up to 112 cycles once per sweep.
     - High
     - The check covers exactly the column that fires next in the
       interleaved order (datapath section 2.3), and an assertion checks the
       limit on every trigger.
     - ``test_laser_never_idles``, ``test_few_columns``,
       ``test_column_count_change``, ``test_shot_seq`` (unit)
   * - 3
     - The per-channel counters were never compared with the model at the
       top level, and the prefix rule was inferred from the update stream.
     - Medium
     - Every top-level test reads every counter at its end and compares it
       with the model. An assertion in the admission lane checks the prefix
       per channel and shot in every simulation.
     - every top-level test, ``test_counter_clear``
   * - 4
     - A column start inside an open column held a record-buffer slot until
       reset, and every later column was dropped.
     - Low
     - The open column is dropped whole and counted, ``REC_ERRS`` counts the
       error and ``REC_ERR`` is raised (interface section 5).
     - ``test_host`` (unit), ``protocol_fault`` and ``random_faults``
   * - 5
     - A wide object at 2.4 m in every column was learned as crosstalk, and
       the shot noise of a well-predicted glass return crossed the
       threshold in about 28% of columns.
     - High
     - Adaptation freezes while the residual passes the detection
       threshold, weights are learned only under calibration, and the
       predicted crosstalk joins the variance (datapath section 7).
     - ``test_xt_wide_object``, ``test_xt_long_glass``
   * - 6
     - The context held the configuration of 32 channels in every build, so
       the 8-channel build kept most of its size.
     - Low
     - The per-channel part of a context is a separate array sized by the
       channel count of the build.
     - ``make synth`` at 32 and 8 channels (synthesis section)

4 Review of the canceller, interleave and DMA specification
===========================================================

The specification of the canceller, the matched filter and detection, the
interleave and rate limit, the record-stream recovery and the host-attached
variant was reviewed from the requirements and the documents alone. The
faults found are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - One calibration column at the default step leaves about 75% of a
       0.4 lambda glass return, the residual detector then fires in every
       column and the channel never adapts again.
     - High
     - ``XT_CAL`` resets to 16 columns, after which about 1% is left. A
       later step change of the crosstalk above the threshold still holds the
       channel frozen until the host calibrates again (known issue).
     - ``test_xt_glass_calibrate``
   * - 2
     - After a failed status write-back the status word may have landed, and
       a restart read it back as a buffer length far beyond the buffer.
     - High
     - A descriptor with its done bit set is a descriptor error, and
       software rewrites the descriptor at HEAD before a restart.
     - ``test_host_variant``
   * - 3
     - The host counted one weight-fetch answer per write, while the
       canceller holds a level that a second write restarts.
     - Medium
     - The host passes the canceller's level through to ``XT_WDATA``.
     - ``test_host`` (unit), ``test_xtalk`` (unit)
   * - 4
     - The Geigel test on the raw rate fired on a strong cover-glass return
       that the weights predict well.
     - Medium
     - The Geigel test uses the residual.
     - ``test_xtalk`` (unit)
   * - 5
     - With the reset values the reference pulse seemed to sit where the
       causal filter cannot use it.
     - Medium
     - No change. ``XT_ALIGN`` is a calibration value and the specification
       now states the alignment the reset values assume.
     - ``test_xt_glass_calibrate``
   * - 6
     - In the two start-up periods every shot fires one column, so the rate
       limit idles the laser for about 27,600 cycles per run.
     - Medium
     - No change yet. The start-up periods are listed in the known issues,
       and the no-idle target is measured after them.
     - ``test_laser_never_idles``
   * - 7
     - ``p_i`` can exceed its stated format, ``mu = 0xFFFF`` can put the
       normalized step above 2 through the truncated divisor, and the
       false-echo figure ignored the pile-up variance.
     - Low
     - The format is stated as 33 bits, ``mu`` is clamped to ``0xFFF0`` and
       the figure is qualified.
     - ``test_model.py``, ``test_xtalk`` (unit)
   * - 8
     - A calibration column flagged no-reference counted toward ``XT_CAL``
       with nothing learned.
     - Low
     - Such a column neither adapts nor counts.
     - ``test_xtalk`` (unit)
   * - 9
     - A full export mask can drop the same channels in every column when
       the ring's per-export overhead exceeds the reader's slack.
     - Low
     - The supported export rate is stated in the DMA unit document.
     - ``test_host_variant``
   * - 10
     - A 129th echo after a lost end and a lost start failed an assertion
       instead of being recovered.
     - Low
     - It is a protocol error like the others.
     - ``test_host`` (unit)

5 Review of the zoom pass specification
========================================

The specification of the zoom pass, the zoom planner, the zoom jobs, the
reference time and the range estimator (datapath section 8) was reviewed from
the requirements and the documents alone. The faults found are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Commits at two successive boundaries: the slot of a column that had
       finished its coarse jobs but not yet fired its zoom pass counted as
       free, because a slot was free once no column "in flight" used it, and
       the second commit could overwrite the context of that zoom pass.
     - High
     - A column lives from its bind until its zoom period has left the DSP
       path, and its slot stays in use for that whole time (interface
       section 7, datapath section 8.1). The sequencer already kept the slot
       busy through the bank of the column.
     - ``test_commit_in_flight``, ``test_shot_seq`` (unit)
   * - 2
     - An echo at ``r = R``, or the third of three echoes three bins apart,
       lies 1 ns inside the edge of a window placed for another group. It is
       coarse-only by the planner's rule, yet the zoom job also finds it as a
       zoom peak, so one target gave two records and could push a real echo
       out of the four.
     - High
     - A zoom peak within 8 zoom bins of a coarse-only echo of the same
       channel is not reported (datapath section 8.8).
     - ``test_range`` (unit), model self-tests, ``test_four_groups``
   * - 3
     - After a stop the last shot of a run has no next trigger, so the text
       neither finalized it nor said when the acquisition bank may move, and
       a late event could land in a bank that was already read.
     - High
     - An end marker at the time of the next trigger ends the last shot, and
       the acquisition bank moves only after it (datapath section 5.3). The
       sequencer already did this, and the text now says so.
     - ``test_stop_mid_run``, ``test_stop_abort_reenable``
   * - 4
     - The DSP work of the first period (13,360 reads plus prediction and
       pipeline) must finish within the second period, which at 128 shots of
       112 cycles would be only 14,336 cycles long.
     - Medium
     - None needed with the stated parameters. Both start-up periods fire one
       column, so the per-column rate limit holds every shot to 224 cycles
       and the second period lasts at least 28,672 cycles (the start-up idle
       of the laser is a known issue of its own).
     - ``test_laser_never_idles``, ``test_target_latency``
   * - 5
     - The walk index and the echo ranking used the intensity ``N * F``, so
       a commit from 128 to 512 shots moved the walk entry of an unchanged
       target, and coarse-only echoes from a longer coarse pass outranked
       stronger zoomed echoes.
     - Medium
     - Echoes are ranked and the walk table is indexed on the filter output
       ``F`` per shot. The reported intensity keeps ``N * F``.
     - ``test_range`` (unit), model self-tests
   * - 6
     - Bank readiness ended at the peak detector in one section and at the
       range estimator in another.
     - Low
     - The period ends when its last job has left the range estimator
       (datapath sections 5.3 and 8.3).
     - ``test_target_latency``

The following were also recomputed from the documents, outside the tests
and make targets, and found to close: the double buffering of plans,
echo lists, stored ambients and reference window starts by bank, the stop and
abort sequences, commits of shot counts, column counts, ``R`` and templates
with columns in flight, the zoom entry offsets and the truncation rule across
windows, the widths of ``t0`` (quotient at most 1,008, below 2^19), of the
interpolation (``|u| <= G``, dividend below 2^31) and of ``sat19``, the
steady-state DSP budget (about 18,000 to 20,000 of 28,672 cycles) and the
record latency (about 3,700 to 4,500 cycles of 9,600, or about 8,700 with a
one-bit-per-cycle divider).

6 Review of the verified block
==============================

The block with every unit at the top level was reviewed against the
requirements' rules for verification and sign-off. The faults found are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - At 32 channels a period with both columns and four echoes on every
       channel needs about 16,500 DSP cycles (16,495 measured). At 64
       coarse and 64 zoom shots a period lasts 14,336 cycles, so every
       boundary held the laser about 1,800 cycles, and no register setting
       prevented it.
     - High
     - The worst DSP work of a period is derived as
       ``W = 512 NUM_CH + 32 max(NUM_CH, 26) + 1365`` cycles, and every pass
       must be at least ``PASS_MIN = ceil(W / 224)`` shots (84 at 32
       channels, 29 at 8). The host refuses a shorter commit, keeps the
       current context and raises ``COMMIT_ERR``. ``PASS_MIN`` reads at
       0x060 (interface section 7.1, DSP scheduler section 7.1).
     - ``test_min_period``, ``test_commit_below_min``,
       ``test_host_stall_drop`` (no trigger excluded),
       ``test_axil_register_map``, ``test_host`` (unit), model self-tests
   * - 2
     - ``test_commit_on_boundary`` ended with 128 shots in every column,
       because a later shadow write replaced the pending commit before it
       applied, so a shot-count change at a boundary commit was never
       checked. It also hid a testbench fault: a timed write was seen one
       cycle late, so a commit written in the cycle before the strobe was
       predicted one boundary late.
     - Medium
     - Each case (shadow write in the strobe, commit in the strobe, commit
       in the cycle before) commits its own coarse, zoom and column counts,
       and every column's counts and address are checked against the
       model. Timed writes are driven after the rising edge.
     - ``test_commit_on_boundary``
   * - 3
     - The rule that the DMA holds a presented AXI4 request with its
       attributes until it is accepted rested on a proof run outside the
       repository.
     - Medium
     - The proof is part of ``make formal`` for the write address, read
       address and write data channels under any subordinate behaviour. A
       second proof shows that each ring writes only descriptors it owns,
       read with the done flag clear, and only their buffers.
     - ``dma_port`` and ``dma_owner`` (``make formal``), ``a_awvalid_held``,
       ``a_arvalid_held``, ``a_wvalid_held``, ``a_data_in_buffer``
   * - 4
     - Admission progress had no proof, and the 64 cycles stated for it was
       the time to clear an ending shot's guaranteed entries. An entry can
       wait up to 128 cycles at 16 channels per engine.
     - Medium
     - The bounds are derived in the admission unit specification (head 16
       cycles, queue write to grant 128, offer to ``o_upd`` 130 at 16
       channels per engine). They are proved unbounded at four channels (4
       and 34 cycles) and asserted in every simulation.
     - ``admit.sby`` task ``progress``, ``a_g_head_served``,
       ``a_g_entry_served``

7 Review of the minimum pass length
===================================

The minimum pass length of section 6, finding 1, changes the architecture,
so its specification was reviewed from the requirements and the documents
alone. The faults found are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The test plan's default of 64 + 64 shots and twelve named tests
       committed passes below ``PASS_MIN``, and the harness did not model a
       refused commit, so those tests would have run at the reset context.
     - High
     - Every committed pass of the top-level and host-variant tests is at
       least ``PASS_MIN``, the harness models the refusal, and a test stops
       when its first commit is refused.
     - the top-level tests of ``make test``
   * - 2
     - A period with one pass lasts ``224 (PASS_MIN - 1) + 112`` cycles
       (18,704 at 32 channels), not ``224 PASS_MIN``, because its first shot
       can follow the previous period's last shot of another column after
       112 cycles.
     - Low
     - The text states the shorter figure. It covers the coarse-only work
       after a start-up period, and in the zoom-only periods of a stop it is
       69 cycles short of ``W``, inside the margin of 1,024.
     - ``test_stop_mid_run``
   * - 3
     - ``W`` counted only ``RELEASE_WAIT`` for the bank release, but the
       ending shot's queued entries and the truncation and entry items can
       delay the release by about 190 cycles.
     - Low
     - The delay is stated and taken from the margin.
     - ``test_min_period``
   * - 4
     - The batch row of ``W`` named the previous column's batch, which has
       ended by then. The period's own batch holds the matched filter's last
       pairs, because it has priority on the MAC array.
     - Low
     - The row is the period's own adaptation batch, and the text says why
       the previous one has ended.
     - ``test_min_period``
   * - 5
     - ``test_min_period`` was not in the test plan.
     - Low
     - It is listed in the test plan with its settings.
     - ``test_min_period``
   * - 6
     - The reset column of ``PASS_MIN`` read "7.1", and ``SHOTS`` still said
       that 0 clamps to 1.
     - Low
     - Corrected: 84 (29 at 8 channels), and a commit below ``PASS_MIN`` is
       refused.
     - ``test_axil_register_map``

The following were also recomputed from the documents, outside the tests
and make targets, and found to close: ``W`` and ``PASS_MIN`` at 32
and 8 channels, the read table of the scheduler, the canceller batch at 32
and 8 channels, periods whose passes come from contexts committed at
different times, dither at 0 and 7, one or two columns under the rate limit,
the start-up periods, an abort, a commit refused while idle or after waiting
for a free slot, ``COMMIT_ERR`` and its write-one-to-clear in one cycle, and
the host-attached variant, whose export reads no extra bank data.

8 Review of the closure landing
===============================

A code review of the block after the verification closure found the faults
below.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The ring engine finished one job (descriptor read, data, every data
       response, status write and its response) before it read the next
       descriptor, so an export held it for ``427 + Lr + 2 Lb`` cycles
       against the bank reader's 416. With the full export mask at 32
       channels it kept up only while ``Lr + 2 Lb`` was at most 9 cycles,
       and the same channels were dropped in every column at any ordinary
       memory latency.
     - High
     - Each ring reads the next descriptor while the current job's data go
       out, tracks up to four jobs to their write-back, and overlaps the
       status write-back and its response with the next job's data. A
       status word is still written only after every data response of its
       own job, and ``HEAD`` advances in order (DMA unit description,
       sections 3 and 5).
     - ``test_latency_full_mask``, ``test_export_no_drop``,
       ``test_export_latency_sweep``, ``dma_owner`` and ``dma_port``
       (``make formal``)
   * - 2
     - Nine units took every context as one port of about 4,000 bits. The
       flat netlist dropped the unread bits, but a layout block kept them as
       pins, and the ``dsp`` block (4,173 port bits for 5,652 cells) did not
       route. The ports also hid what each unit depends on.
     - Medium
     - Each unit takes a view of the context with only the fields it reads,
       filled in ``bk_dtof_core`` (architecture section 3). The ``dsp``
       block has 437 port bits.
     - ``make lint``, ``make elab``, ``make formal``, every unit and
       top-level test
   * - 3
     - After reset from an unknown state ``o_axis_tlast`` stayed unknown
       while ``o_axis_tvalid`` was low, because the last flags of the record
       buffer's output FIFO were not reset.
     - Medium
     - The last flags are reset with the FIFO pointers. Data storage stays
       unreset, because the count qualifies it.
     - ``make gls`` (``tb_gls_reset.sv``, tlast among the checked outputs)
   * - 4
     - The interface did not state the outcome of a descriptor whose buffer
       runs past the top of the 32-bit address space, nor of a commit
       written during the initial clear after reset, and the top-level
       environment worked around a commit that waits for a free context
       slot.
     - Low
     - A buffer whose end lies above 2^32 halts the ring with ``ERR_SRC`` 5
       and nothing written, and an end exactly at 2^32 is legal (interface
       sections 9.5 and 9.8). A commit written during the clear stays
       pending and is taken in the first idle cycle, and a commit that finds
       no free slot waits for one (interface sections 1.2, 7 and 8). The
       top-level environment models both, and the host-attached environment
       takes a commit from the cycle its ``CTRL`` write is performed.
     - ``test_top_of_space_record``, ``test_top_of_space_export``,
       ``test_commit_in_clear``, ``test_commit_every_boundary``, the
       ``dv/host`` tests

9 Review of the pipelined DMA ring engine
=========================================

The pipelined ring engine changes the architecture of the host-attached
variant, so the interface specification, section 9, the description of the
DMA and export unit and the datapath specification, section 6.1, were
reviewed from the requirements and the documents alone. The faults found
are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A column header is taken with ``REC_RUN`` at 1 in cycle 0, while the
       export ring's descriptor read holds the read address channel, and
       software clears ``REC_RUN`` in cycle 0. The unit description, section
       3.1, issues a descriptor read only while ``RUN`` is 1 and the ring owns
       the descriptor, and section 3.2 holds a taken job until its descriptor
       is read. The read is never issued, the record stream is held for
       ever, ``REC_BUSY`` stays set, so ``BASE``, ``SIZE`` and ``RESTART``
       writes are ignored, and only a reset recovers. The interface
       specification, section 9.9, says such a column is finished and
       written back. The same hang follows when ``TAIL`` is moved back over
       the descriptor before its read is issued, where section 9.5 says the
       descriptor is used.
     - High
     - The case was run on the RTL, which did not hang, because a started
       job's read is issued whatever ``RUN`` reads. A ``TAIL`` write that takes back the
       descriptor of a started job whose read is still on the bus let ``HEAD``
       pass ``TAIL``, so such a job is now drained and dropped. The unit
       description, sections 3.1 and 3.2, and the interface, section 9.9, state
       both outcomes. ``a_desc_read_issued`` and ``a_desc_used_at_once`` check
       them.
     - ``test_run_cleared_read_waiting``, ``test_tail_back_read_waiting``,
       ``test_tail_back_take_cycle``
   * - 2
     - Software moves the record ring. It clears ``REC_RUN``, reads
       ``REC_BUSY`` as 0, then writes ``REC_BASE``, ``REC_SIZE`` and
       ``REC_TAIL`` and sets ``REC_RUN``. Columns keep arriving, because
       accumulation never stops, and a column refused at its header is
       drained from the stream by the ring. Section 9.4 sets the busy bit
       "while it works on a column ... until the last column or export it
       has started is written back or drained", which can be read to
       include that drain. If a header arrives between the status read and
       the ``REC_BASE`` write, the write is ignored with ``OKAY``, a later
       ``REC_SIZE`` write is performed and clears ``HEAD`` and ``TAIL``, and
       the ring then reads descriptors at the old base, in memory the driver
       may have released, and writes columns into whatever buffers they
       name. The same race silently discards a ``RESTART`` written while a
       halted ring drains a refused column.
     - High
     - Fixed. A column or export refused at its first beat drains without
       setting the busy bit, and a waiting export sets it. With ``RUN`` 0 or
       the ring halted, busy stays 0 once read 0 until ``RUN`` is set or the
       ring restarted, so the race cannot arise (section 9.4).
       ``a_busy_only_running`` checks it.
     - ``test_ring_moved_during_drain``
   * - 3
     - Full export mask, ``Lr`` 300. Channel 7 is being sent, channel 8 has
       been taken into the export buffer and its descriptor has been read
       ahead. Software clears ``EXP_RUN``. Section 9.6 says every taken
       export is written to the next descriptor, and section 9.9 finishes
       "one that waits for its descriptor". The unit description, sections
       3.1 and 3.2, drops the read-ahead copy because no started job waits
       for it and refuses channel 8 at its start because ``RUN`` is 0, so
       channel 8 is drained and counted in ``EXP_DROPS``. The two readings
       differ in memory, in ``EXP_HEAD`` and in ``EXP_DROPS``. After a halt
       the same export sits in the buffer while the job before it is
       drained, and the busy definition of section 9.4 does not say whether
       it keeps the ring busy, so a ``RESTART`` in the intake gap of section
       5 either lets it be written or is ignored.
     - Medium
     - The RTL drops the read-ahead copy and drains the waiting export at its
       start, counted in ``EXP_DROPS``. Sections 9.6 and 9.9 now say so, and
       busy stays set while an export waits.
     - ``test_export_run_cleared_waiting``
   * - 4
     - Export ``A`` (descriptor 4) has every data response, and its status
       write is queued behind the first bursts of export ``B`` (descriptor
       5). ``B``'s first burst gets ``SLVERR``, so the ring halts with
       ``ERR_SRC`` 2. ``A``'s status write is then issued, as section 9.9
       requires, and also gets ``SLVERR``. ``A`` is retired as a drop and
       ``HEAD`` stays at 4, but ``ERR_SRC`` keeps the first error, 2. The
       table of section 9.8 then tells software that the descriptor at
       ``HEAD`` "can be used again as it is", although ``A``'s status word
       may have landed, so the restart halts again with ``ERR_SRC`` 4 and
       drops one more export. The same split arises for ``ERR_SRC`` 1, 4
       and 5, which take effect at a younger job's check while an older
       job's data and status writes are still outstanding. With ``ERR_SRC``
       5 first, software rewrites descriptor 4 and leaves the bad descriptor
       5 in place. The sentence of section 9.8 that older jobs are written
       back "because all their responses came first" is false in these
       cases.
     - Medium
     - Specification. ``ERR_SRC`` and ``ERR_RESP`` keep the first error in time
       and may name a descriptor after ``HEAD``. Before ``RESTART`` software
       rewrites word 1 of the descriptor at ``HEAD`` if its done bit is set,
       and for causes 4 and 5 repairs the first bad descriptor from ``HEAD`` on
       (sections 9.8 and 9.9).
     - ``test_dma_error_second_error``,
       ``test_dma_error_descriptor_then_status``,
       ``test_dma_error_status_middle``
   * - 5
     - Record ring of 8 descriptors, ``HEAD`` 0, ``TAIL`` 3, columns on
       descriptors 0 and 1 in progress. Software writes ``TAIL`` 1, which
       moves it past ``HEAD``. Section 9.5 says the ring then owns only the
       descriptors from ``HEAD`` up to the new ``TAIL``. Both columns are
       finished, ``HEAD`` becomes 2, one beyond ``TAIL``, and the ring owns
       ``(1 - 2) mod 8 = 7`` descriptors, among them descriptors 3 to 7 that
       software never handed over. Any of them with its done bit clear is
       written. The stated outcome is wrong, and the formal harness leaves
       this case out.
     - Medium
     - Fixed. A ``TAIL`` write that lands among the descriptors held by jobs in
       progress, including one waiting for its descriptor, is ignored (sections
       9.4, 9.5 and 9.9), so ``HEAD`` never passes ``TAIL``. ``a_head_owned``
       and ``a_jobs_owned`` check it.
     - ``test_tail_past_head``, ``dma_owner`` (``make formal``)
   * - 6
     - ``REC_BASE`` 0xFFFFFF00 and ``REC_SIZE`` 32. Descriptors 16 to 31 lie
       at 2\ :sup:`32` and above, but ``o_axi_araddr`` has 32 bits. Section
       9.5 gives the address as ``BASE + 16 n`` and refuses a buffer past the
       top of the address space, but says nothing of the ring itself, so a
       model cannot tell whether the DMA reads and writes status words at
       0x00000000 upward or refuses the ring.
     - Medium
     - Specification. The ring itself must end at or below 2\ :sup:`32`, and
       otherwise its descriptor addresses wrap with no error (section 9.5).
     - none (known issue 13)
   * - 7
     - A descriptor read returns ``SLVERR`` on the first beat and
       ``DECERR`` on the second. Section 9.4 says ``ERR_RESP`` holds "the
       response of that transfer", but the two-beat read has two responses,
       so ``ERR_RESP`` can read 2 or 3.
     - Medium
     - Specification. ``ERR_RESP`` holds the response of the first beat that is
       not ``OKAY`` (section 9.4), as the RTL does.
     - ``test_dma_error_descriptor_beats``
   * - 8
     - Every period with both passes releases its zoom column's records
       after the last zoom job, so the record column enters the bus during
       the first coarse jobs of the same period. With four echoes on 32
       channels it has 129 beats and a status beat, which take 130 cycles of
       the write data channel from the export ring. The export lag at the
       last channel is then ``Lr + 12 + 31 x 6 + 130``, which stays at or
       below 608 words only while ``Lr`` is at most about 280 cycles. The
       unit description, section 5, states about 410 cycles as the limit of
       the full mask, derived with the record ring idle, although the
       record ring is never idle in the requirements' four-echo case.
     - Medium
     - Specification. With a zoom column of the record ring on the bus the
       read-latency limit is about 280 cycles, derived, and 410 cycles without
       (unit description, section 5).
     - none (derived, known issue 9)
   * - 9
     - The rows at and beyond the limits of section 5 do not follow from its
       model. At ``Lr`` 2 and ``Lb`` 240 the stated rate of 256 beats per
       ``Lb + 48`` cycles gives 468 cycles per export, and the admission
       rule (at most 608 words reserved) then refuses channels 13, 22 and 31
       and leaves a lag of about 760 cycles. The table reports one channel
       dropped and 1,200 cycles, which fits about 450 cycles per export. At
       ``Lr`` 420 and ``Lb`` 64 the model refuses channel 30 and gives about
       340 cycles of lag against 654 reported. Part of that gap is that the
       read of channel 31 is exposed again, because the drop leaves the
       engine less than ``Lr`` behind, which contradicts "every later read
       is hidden". The row "64, 256, about 494" comes from the same formula.
     - Medium
     - Specification. The rate beyond the outstanding limit is 16 writes per
       ``Lb`` plus a turn-around fitted to the measured runs, with 27 writes
       per export, and a drop exposes the next descriptor read (unit
       description, section 5).
     - ``test_export_latency_limit``, ``test_export_latency_sweep``
   * - 10
     - Section 5 says the gap between the coarse passes of two columns is at
       least 15,000 cycles. At ``PASS_MIN`` a period lasts 18,704 cycles or
       more at 32 channels and 6,384 at 8 (interface specification, section
       7.1), the coarse jobs take 13,312 and 3,328 cycles, and the bank
       release can vary by about 190 cycles, so the gap is about 5,200 cycles
       at 32 channels and 2,900 at 8. The figure holds only for the reset
       context of 128 and 128 shots. The buffer still empties within the
       stated latencies.
     - Medium
     - Specification. The gap is stated as about 5,200 cycles at 32 channels
       and 2,900 at 8, derived, and the buffer empties within it at every
       measured latency.
     - ``test_export_latency_sweep``
   * - 11
     - Section 5 says the four-entry job queue keeps up while ``Lb`` is below
       about 590 cycles. Only the oldest job writes back, so one status
       write of a ring is in flight at a time and status writes follow each
       other at ``Lb`` plus a few cycles at best. Against one export per 422
       cycles the queue fills once ``Lb`` exceeds about 415 cycles.
     - Low
     - Specification. The bound is about 415 cycles, set by the serial status
       writes, above the outstanding limit of about 208 cycles.
     - none (derived)
   * - 12
     - A status write-back gets ``SLVERR`` but lands in memory. Section 9.8
       counts the column in ``REC_DROPS`` and, in its last sentence, lets
       software that sees ``done`` read the buffer. Software that polls done
       bits takes the column whole, while the counter reports it dropped, so
       delivered columns plus ``REC_DROPS`` exceed the columns sent.
     - Low
     - Specification. A column or export whose status write failed counts as
       dropped even if its status word landed, and software that consumes by
       done bit discards the descriptor at ``HEAD`` after an ``ERR_SRC`` 3 halt
       (section 9.8).
     - ``test_error_status_writeback``, ``test_error_export_writeback``

The following were also recomputed from the documents, outside the tests
and make targets, and found to close.

* 422 cycles per export (416 data beats, one status beat and five intake
  cycles) and the lag ``Lr + 12 + 6 k`` at channel ``k``. This gives ``Lr``
  up to 410 cycles with the record ring idle and reproduces the measured lags
  of 207, 621 and 729 cycles to within three cycles.
* The outstanding limit of 13 completed bursts plus the burst being sent,
  one burst addressed ahead and one status write. It gives ``Lb`` up to 208
  cycles and meets the rate formula at one beat per cycle.
* The export buffer. The threshold of 608 reserved words plus one
  reservation of 416 fills exactly 1,024 words, and at most two taken exports
  wait, within the four-entry queue.
* The descriptor read, hidden once the engine is ``Lr`` behind for every
  export after the first of a column in which nothing is dropped.
* The top-of-memory check on 30 bits (a 29-bit beat address plus a 29-bit
  beat length). An end of exactly 2\ :sup:`32` passes and 2\ :sup:`32` + 8
  fails, in the order done bit, top of memory, short buffer.
* A short job between two data jobs, whose status word and ``HEAD`` step
  keep column order.
* A write-back response and a column header in one cycle. Owned descriptors
  minus jobs in progress are the same with old or new values, so the
  decision does not change.
* Rings of 0, 1 and 2 descriptors, which own none, none and one.
* ``TAIL`` and ``EXP_MASK`` writes in the cycle of a check, which follow the
  rule that a write takes effect at the end of its cycle.
* Reset during a burst.
* The record latency of a four-echo column, about 4,800 cycles (75 us) from
  the final zoom shot to the last status response at ``Lr`` 400 and ``Lb``
  208, within the 150 us of the requirements.

10 Review of the RTL before sign-off
====================================

Before the sign-off runs the RTL of the units not changed since their last
review (admission, ingress, histogram engines, pile-up, peak detector, range
estimator, MAC array, DSP scheduler, record buffer and registers) was read
against the unit descriptions and the interface specification. The host
side, the DMA, the top levels and the common wrappers were later read once
more, in full, against the interface specification. These readings are a
manual check with no test or make target of their own. The weight update of
the canceller and the release of context slots were changed at the same time
and were not read again in this way. They rest on the unit test of the
canceller (``test_xtalk``) with the assertions of its weight update, and on
the tests and assertions of finding 3. The faults found are listed below
with their covering tests.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - At 8 channels, one order error and one port error on the reference
       lane, then ``CNT_SEL`` = 32. Interface section 6.1 selects the
       reference lane with 32, but the ingress unit compared the select with
       ``NUM_CH``, so 32 read zeros and 8 read the reference lane's counters.
       At 32 channels both values coincide, and the unit testbench selected
       the lane with ``NUM_CH``.
     - Medium
     - RTL. 32 selects the reference lane in every build and a value naming
       no lane of the build reads 0, with an assertion. The testbench selects
       the lane with 32.
     - ``error_counters`` (``test_ingress``, unit, now also at 8 channels)
   * - 2
     - After the init sweep, ``i_acq_bank`` changes from 0 to 1 with no
       update. The histogram unit description, section 5, lowered
       ``o_cleared[1]`` in the next cycle, but the engines lower it only at
       the first update, as the datapath specification, section 5.3, has it.
       Changing the RTL to the unit description made every stop wait for
       ever: after the end marker the acquisition bank moves to a bank that
       no shot then writes or reads, so its flag never rises again.
     - Low
     - Specification. The flag falls with the first update of the bank,
       which still holds only zeros until then. The sequencer's release rule
       takes its low phase from the core's mask of periods in flight
       (sequencer description, section 3.2).
     - ``test_stop_mid_run``, ``test_commit_every_boundary`` (top level)
   * - 3
     - With a commit at every boundary the only free slot at a strobe is
       the one freed by the bank of the new period. The known issues took
       the sequencer's busy rule to free it at the engines' clear of that
       bank, with beats of the column still in the pile-up unit or the peak
       detector. The core already holds the bank and both slots until the
       range estimator closes the period, so those beats were covered.
       The canceller's adaptation batch was not. It reads ``R`` from the
       slot of its column's reference job for up to about 1,050 cycles
       after the last coarse beat, past the close of the period. An abort
       in the zoom-only drain of a stop ends the queued column's life at
       that close. Only the DSP time of the dropped zoom-only period, which
       the sequencer waits for before it reaches idle, then kept a commit in
       that idle from rewriting the slot under the batch, which would have
       updated the weights with another context's ``R``. Found by
       reasoning, not produced in a test.
     - Low
     - The core holds the slot of the canceller's column while the
       canceller is busy. A column lives until the last unit that reads its
       context has passed it (interface specification, section 7, datapath
       specification, section 8.1, sequencer description, section 3.2), and
       ``bk_dtof_core`` asserts that every slot named by a beat between the
       bank reader and the range estimator, by a period in flight or by the
       canceller is busy and unchanged.
     - ``a_read_slot_busy`` and ``a_read_slot_kept`` in every top-level
       test, ``test_slot_reuse_dsp_tail``, ``ctx_held_to_close``
       (``test_shot_seq``, unit). ``test_abort_batch_slot`` (top level, 8
       channels) reaches the case in which the canceller's hold alone keeps
       the slot, in which no commit can be taken (known issue 19).
   * - 4
     - At 8 channels with both passes at ``PASS_MIN``, an abort one cycle
       after the first coarse beat of column 3, while the last zoom job of
       column 1 is between the DSP scheduler and the range estimator. The
       peak detector takes a job's drop flag from its first beat and skips
       the bins of later dropped beats, and the core marked every beat from
       the cycle after the abort, so the job of channel 7 went on as kept
       with most of its bins missing. Column 1 left with 24 of its 26
       echoes and one zoom range 25/16 LSB off, against interface section 5.
       Found by a new top-level test.
     - High
     - RTL. The core drops at the range estimator every job whose first
       item arrives while an aborted period is in flight, so a column is
       delivered whole if the first item of its last zoom job arrived
       before the abort and dropped whole otherwise. A beat held at the peak
       detector keeps the drop flag it was first offered with.
       ``a_split_job_dropped`` asserts that a job cut in two at the peak
       detector reaches the range estimator dropped.
     - ``test_abort_zoom_tail``, ``test_abort_zoom_sweep`` (top level, 8
       channels)
   * - 5
     - The reset falls in the cycle after a trigger edge, as it does from a
       reset synchronizer. The trigger flop has a synchronous reset, so
       ``o_laser_trig`` stayed high for the first reset cycle, against
       interface section 1.2, and the laser fired once in reset.
     - Medium
     - RTL. The trigger output is gated by the reset, as ``o_pready`` is.
     - ``test_trigger_low_in_reset`` (top level, 8 channels)
   * - 6
     - A subordinate that holds ``awready`` low until it sees ``wvalid``,
       which AXI4 allows (AMBA AXI and ACE Protocol Specification, section
       A3.3.1). ``bk_dma_axi`` queued a burst for the write data channel only
       at its address handshake, so ``wvalid`` waited for ``awready`` and the
       port deadlocked at the first column.
     - High
     - RTL. A burst enters the write order queue in the cycle it enters the
       address register, so its beats are offered before the address is
       taken, still in address order. ``a_slice_data_queued`` asserts that a
       waiting write address has its burst queued or its beats sent. The
       proof harnesses let write data come ahead of their address.
     - ``test_dma_port[awready_after_wvalid]`` (unit), ``dma_port`` and
       ``dma_owner`` proofs
   * - 7
     - A record column refused while the ring is halted drains, and
       ``RESTART`` is written during the drain, which interface sections 9.8
       and 9.9 treat as a restart of an idle ring. The ring's stop flag
       cleared only in an idle cycle, so the next column, starting in the
       first idle cycle after the drain, was refused and counted in
       ``REC_DROPS`` instead of being written at ``HEAD``.
     - Medium
     - RTL. The stop flag, and the flag that drops the jobs behind a failed
       one, also clear as a drain ends with no job in flight.
     - ``test_dma_port[restart_during_refused_drain]``,
       ``test_dma_port[restart_then_late_column]`` (unit)
