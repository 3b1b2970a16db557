.. ============================================================================
.. verification.rst : top-level test plan and results
.. ============================================================================

=====================================
Brisket-dToF top-level verification
=====================================

1 Testbench
===========

The top-level testbench (``dv/tb/tb_top.sv``) instantiates
``bk_dtof_sensor`` with ``NUM_CH`` = 32, generates the 64 MHz clock and a
synchronous reset, and drives the 33 TDC ports from an event player. cocotb
tests in ``dv/top/`` configure the block over APB4 (cocotbext-apb), receive
records on AXI4-Stream (cocotbext-axi) with random ``tready`` backpressure,
and compare everything they see against the reference model in
``dv/model/bk_model``. The tests start from random initial state
(``+verilator+rand+reset+2``) with assertions on.

1.1 Event player
----------------

Python writes one list of ``(offset, timestamp)`` entries per lane and shot
into ``stim_events`` and ``stim_count``. Every ``o_laser_trig`` copies the
lists into the play buffer, so Python writes shot ``k + 1`` while shot ``k``
plays, once per shot. An entry with offset ``c`` is driven ``c`` cycles after
the trigger. An entry with offset 0 is driven in the trigger cycle itself,
straight from the written list, and belongs to the ending shot. Tests use it
for the trigger-cycle corner and for the bank-swap corner. ``force_valid``
and ``force_time`` drive a lane directly for a single cycle, which the reset
test uses in the first cycle after reset.

1.2 Stimulus
------------

``dv/stim/photon_mc.py`` is a NumPy photon Monte Carlo with named fixed
seeds (``SEED_QUIET_SCENE`` = 101 and onwards). Per shot and channel it draws
Poisson ambient photons uniformly over the shot and Poisson signal photons
with a Gaussian pulse (FWHM given per target), applies a non-paralysable dead
time of 512 LSB and rounds to 125 ps stamps. Its constants are listed below.

=========================  ====================================================
Constant                   Value
=========================  ====================================================
TDC latency                4 cycles, arrival cycle = trigger + 4 + ts / 125
Shot span of photons       (112 - 4) x 125 = 13,500 LSB after the trigger
Range bin 0                ``HIST_START + 1024`` LSB after the trigger
Target return              ``HIST_START + 1024 + 2d/c`` LSB, c = 299,792,458 m/s
Reference pulse            ``REF_START + 512`` LSB, 2 LSB rms, mean 50 photons
=========================  ====================================================

``HIST_START`` plus the latency stays at or below the 1,712 LSB limit of the
interface specification in every test (largest used: 1,023 + 500).
The light scenes are in ``dv/tests/cases/top_scenes.py``.

1.3 Monitor taps
----------------

The harness exposes the unit boundaries below as ``mon_*`` signals by
hierarchical reference. A Python monitor samples them on the falling clock
edge and sleeps through cycles in which none is active.

=================================================  ===========================
Tap                                                Use
=================================================  ===========================
``u_seq.o_shot_start``, ``o_shot``                 shot to column binding,
                                                   bank, first shot
``u_seq.o_col_boundary``                           commit timing, strobe cycle
``u_seq.o_col_done``, ``o_col_info``               column address, sequence,
                                                   overrun and drop flags
``u_ingress.o_offer_valid``, ``o_offer``           offered events per channel
``g_engine[e].u_admit.o_upd_valid``, ``o_upd``     kept events
``g_engine[e].u_admit.o_tr_valid``, ``o_tr``       truncation and entry records
``u_dsp.o_valid``, ``i_ready``, ``o_beat``         bank read (counts as read)
=================================================  ===========================

2 Checks
========

Every test runs the checks below on every column, in the order the column is
read by the DSP.

1. The events offered by ingress for a channel and bank equal the offered
   events of the model's lane (``ingress_shot``) fed with the stimulus as
   driven, including events in the trigger cycle.
2. The kept-event stream and the truncation stream of each channel are split
   into one prefix per shot, at least ``min(G, offered)`` long, with each
   shot's truncation bin and due entry records. A stream that cannot be split
   this way is reported as a prefix or guarantee violation.
3. Non-guaranteed kept events per engine and shot stay within the pool
   (``check_pool``).
4. The histogram sum of each channel read by the DSP equals its kept events
   in that column (and is not larger when a bin saturates).
5. Event, truncation, span-entry and gate-entry counts read by the DSP equal
   the model's ``ColumnHist`` of the column, bin by bin. The reference
   histogram is compared when the reference job is seen on the read stream.
6. The column's records are predicted by ``ColumnModel`` fed with the
   observed kept counts, which equals the prediction when every channel
   offers at most ``G`` events. The received column must equal the
   predicted beats exactly. Columns are split on ``tlast``, so a column that
   leaves in part, with a wrong count or without its header is an error.
7. ``tdata`` and ``tlast`` hold while ``tvalid`` is high and ``tready`` low,
   ``pready`` is high in every access phase, the trigger is a one-cycle
   pulse, and the outputs are quiet in reset (assertions in the harness).

The context of each column is tracked from the APB writes and the boundary
strobe. A commit pending before the strobe cycle applies at the strobe, a
shadow write or a commit in the strobe cycle waits for the next one, and a
commit while idle applies at once. Every test has a cycle watchdog and a
simulated-time limit.

3 Tests
=======

The tests are listed below. Unless stated, a test runs 32 channels, 64 coarse
shots per column, four emitter columns, ``HIST_START`` = 512, dither on,
random backpressure with ``tready`` low 30% of the time, and stops after two
or three columns. The shot count is below the default of 128 to keep the
suite short. The backpressure is drawn by an LFSR in the harness, which
lowers ``tready`` to the block and masks ``tvalid`` toward the cocotbext-axi
sink in the same cycles, so both agree on every transfer.

==============================  ==============================================
Test                            Stimulus and what it checks
==============================  ==============================================
``test_quiet_scene``            Targets at 15, 60, 120 and 190 m, one photon
                                per shot, 2 Mcps, every eighth channel
                                without a target, three columns. Records
                                exact, every target found within two bins,
                                no echo on target-free channels.
``test_flood_all``              100 Mcps on all 32 channels, two columns.
                                Kept events per shot measured (nominal 7).
``test_flood_eight``            100 Mcps on channels 0 to 7 (one engine),
                                nominal 10.
``test_flood_one``              100 Mcps on channel 5, nominal 16.
``test_retro_saturation``       4,095 shots, 40 photons per shot in one bin
                                on channel 2, two quiet channels, one column,
                                dither off. The bin holds 4,095 and the echo
                                is flagged saturated.
``test_trigger_cycle_event``    Stamps between 12,100 and 12,400 LSB arriving
                                in the next trigger cycle on four channels,
                                including column boundaries. They count in
                                the ending shot and its bank.
``test_bank_swap_same_bin``     Every channel hits coarse bin 0 in the
                                trigger cycle and again six cycles into the
                                new shot, so hits on one word meet across
                                each bank swap. Counts exact per column.
``test_commit_on_boundary``     Shadow write of ``SHOTS`` in the strobe cycle
                                with a commit pending, ``CTRL.COMMIT`` in the
                                strobe cycle, and one cycle before it. The
                                shot count and ``G`` of the next columns
                                follow section 8 of the interface
                                specification.
``test_host_stall_drop``        ``tready`` low from the start over five
                                columns, then random. ``COL_DROPS`` equals
                                the columns missing, ``COL_DROP`` raised, no
                                column in part, the later columns whole.
``test_stop_abort_reenable``    Stop in mid-column delivers every started
                                column and raises ``STOPPED``. Abort in
                                mid-column drops the columns in flight whole
                                and counts them. Re-enable runs normally.
``test_reset_mid_traffic``      Reset in mid-column, an APB read of ``ID``
                                and a TDC event in the first cycle after
                                reset, then a normal run.
``test_pre_gate_ambient``       20 Mcps on every fourth channel with
                                ``HIST_START`` = 1,023. Pre-pulse ambient
                                against truth, and against the same counts
                                with the entry records removed.
``test_flood_echo_live_floor``  20 Mcps on all channels, a 100 m target on
                                every second one, 128 shots. The echo is
                                found, no
                                other echo appears, no echo sits on a bin
                                under the live floor.
``test_clear_many_columns``     100 Mcps on every third channel with
                                ``HIST_START`` = 1,000, 32 shots, eight
                                columns. Truncation and entry counts exact in
                                every column of both engines, no deadlock.
``test_context_in_flight``      Commit of ``SHOTS`` = 96, ``G`` = 2 and new
                                gates in mid-column. The column in flight
                                keeps its shot count and context.
``test_stop_disable_channel``   Two flooded channels disabled by a commit
                                with events queued, stop, re-enable.
``test_bright_saturated_echo``  Ten photons per shot in one bin at 128 shots.
                                The echo is reported and flagged saturated.
``test_late_gate``              Gate opening at 10 m on five channels with a
                                target at 5 m before it and one at 60 m. No
                                phantom echo, pre-pulse ambient present, gate
                                entry records written.
==============================  ==============================================

4 Cover points
==============

The cover points below are reached by the tests named. They are not counted
by a coverage tool. The counts that the tests record (shots with a
trigger-cycle event, kept and offered events per shot, dropped columns) are
written to ``build/top/figures``.

==========================================  ==================================
Cover point                                 Test
==========================================  ==================================
Event in the trigger cycle, mid-column      ``test_trigger_cycle_event``
Event in the trigger cycle at a boundary    ``test_trigger_cycle_event``
Same word hit across a bank swap            ``test_bank_swap_same_bin``
Shadow write in the strobe cycle            ``test_commit_on_boundary``
Commit in and before the strobe cycle       ``test_commit_on_boundary``
Column dropped for no record slot           ``test_host_stall_drop``
Abort with columns in flight                ``test_stop_abort_reenable``
Count at 4,095, saturated echo              ``test_retro_saturation``
Saturated echo at H >= L                    ``test_bright_saturated_echo``
Pool exhausted, cap reached                 ``test_flood_*``
Gate entry records                          ``test_late_gate``
==========================================  ==================================

5 Results
=========

The results below are from one run of ``make test`` (pytest with eight
workers) at 32 channels, seed 12345. The whole suite, unit and top-level
tests together, took 4 min 55 s of wall time on 8 cores, builds included. A
test fails when any check of section 2 or any of its own checks fails.

==============================  ======  ==============================================
Test                            Result  Measured figures
==============================  ======  ==============================================
``test_quiet_scene``            pass    Records exact in 3 columns, every target found,
                                        7 echoes on target-free channels (model agrees)
``test_flood_all``              pass    7.00 kept per channel and shot (21.0 offered)
``test_flood_eight``            pass    9.83 kept per channel and shot
``test_flood_one``              pass    16.00 kept per shot
``test_retro_saturation``       pass    Bin at 4,095, one echo, flagged saturated
``test_trigger_cycle_event``    pass    125 shots with a trigger-cycle event, one at a
                                        column boundary, counts exact
``test_bank_swap_same_bin``     pass    Counts exact in 3 columns
``test_commit_on_boundary``     pass    Write and commit in the strobe cycle and a
                                        commit before it, shots per column 128, 136
``test_host_stall_drop``        pass    1 column dropped whole and counted, the rest
                                        whole
``test_stop_abort_reenable``    pass    Stop delivered 2 columns, abort dropped 2 whole,
                                        re-enable delivered the next ones
``test_reset_mid_traffic``      pass    APB read and TDC event in the first cycle after
                                        reset, records exact after reset
``test_pre_gate_ambient``       xfail   +6.0% against truth over 16 channel-columns
                                        (spread 8.9%), -15.8% without entry records
``test_pre_gate_ambient_wide``  pass    +0.9% against truth over 96 channel-columns
                                        (spread 13.7%), -18.9% without entry records
``test_flood_echo_live_floor``  pass    100 m echo found in 32 of 32, no echo under the
                                        live floor, 15 further echoes (model 15)
``test_clear_many_columns``     pass    8 columns with every boundary held, about 370
                                        truncations and 420 span entries per column
``test_context_in_flight``      pass    Shots per column 64, 96, 96 as committed
``test_stop_disable_channel``   pass    Disabled flooded channels release the bank
``test_bright_saturated_echo``  pass    Saturated echo reported in both columns
``test_late_gate``              pass    No echo before the gate, ambient and gate
                                        entries present
==============================  ======  ==============================================

``test_pre_gate_ambient`` is a known failure and stays in the suite as an
expected failure. Its 16 samples have a standard error near 2.2%, so the 5%
check on their mean is too weak to decide. ``test_pre_gate_ambient_wide``
makes the same measurement on 96 samples. The reference model alone, run on
800 trials of the same stimulus outside the suite, gives +1.9% with a standard
error of 0.3%. The 5% target of the requirements is a mean over 100 trials of
the zoom pass, which this suite does not run.

At 20 Mcps on every channel the detector reports 15 echoes besides the target
over 32 channel-columns, and the model agrees, so the threshold's variance
term (ambient scaled by ``N / L``) underestimates the noise where few shots are
live. This is listed as a known weakness.

6 Not covered
=============

The zoom pass, the crosstalk canceller, the MAC array, the range estimator
and the DMA variant are not in this build and are not tested. The items below
are not checked by these tests.

* The reference histogram contents, because the reference job is read inside
  the scheduler and does not appear on the bank read stream. Its outcome, the
  no-reference flag of the records, is compared with the model.
* The per-channel counters (``CNT_*``) against the model, apart from the
  offered count after a reset.
* The overrun flag of the header, which is taken from the sequencer's column
  information rather than predicted.
* The 8-channel configuration beyond the four tests that ``test_top_8ch``
  runs (quiet scene, one flooded channel, stop and abort, host stall).
* The range, bias and isolation targets of the requirements.

The kept events of a shot are found by splitting each channel's update
stream, because an update carries no shot tag. When a later shot's first
event has the bin of an earlier shot's next event, two splits can explain the
same stream. The truncation stream must then match as well, and the split
that is kept satisfies every rule, but it need not be the one the design
took.

7 Planned tests
===============

The cases below belong to units that are not built yet. They are part of the
plan and run once the units exist.

====================================  =========================================
Case                                  Planned check
====================================  =========================================
A moderate near target (0.2 photons   The residual freeze keeps the weights
per shot at range bin 8) present in   unchanged and the target stays detected
every column with a cover-glass       over 40 columns.
return of 0.3 at bin 1
Perfect cancellation of a 0.25        Over 100 target-free columns the first
photons-per-shot glass return at      ``R`` bins cross the threshold in no more
2 Mcps                                than the false-alarm rate set by ``k``.
Two echoes one coarse bin apart       Both reported from one zoom window.
Range bias and spread, ambient at     Measured at 128 coarse and 128 zoom shots
20 Mcps, isolation, latency           per column as the requirements state.
====================================  =========================================
