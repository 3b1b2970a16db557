.. ============================================================================
.. design_review.rst : faults found in the plan and how they are covered
.. ============================================================================

=====================
Design review record
=====================

1 First review
==============

The plan was reviewed before design by reviewers who had only the
requirements and the plan. Each fault below was shown with a concrete case.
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
       records at the span start and the gate start. The pile-up unit
       subtracts the shots still dead at each bin.
     - ``test_pre_gate_ambient``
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
       four slots.
     - ``test_context_in_flight``
   * - 5
     - Disabling the sequencer in mid-period stranded a bank, and a disabled
       channel with queued events blocked release.
     - High
     - Stop drains at a column boundary, abort drops whole columns at a shot
       boundary, enable starts only from idle, and channel enable gates
       ingress only.
     - ``test_stop_abort_reenable``, ``test_stop_disable_channel``
   * - 6
     - Two echoes one coarse bin apart merge after the matched filter.
     - High
     - Zoom jobs run detection at zoom resolution. The zoom pass is not part
       of this release.
     - None yet, the zoom pass is not built.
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
     - None yet, the target is measured with the zoom pass.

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
     - None yet, the canceller is not built. The case is in the test plan.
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
     - None yet, the canceller is not built. The case is in the test plan.
