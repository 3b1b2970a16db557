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

The results below are from one run of ``pytest -n 8 dv/top/test_top.py`` at
32 channels on the RTL of that run, with seed 12345. The suite took 4 min 36 s
of wall time on 8 cores, build included. A test fails when any check of
section 2 or any of its own checks fails, and all its failures are listed.

==============================  ======  ==========  ======  =====================================
Test                            Result  Simulated   Wall    Failures and measured figures
==============================  ======  ==========  ======  =====================================
``test_quiet_scene``            fail    1.33 ms     21 s    Records exact in 3 columns, every
                                                            target found. Stop not idle.
``test_flood_all``              pass    1.10 ms     24 s    7.00 kept per channel and shot
                                                            (21.0 offered)
``test_flood_eight``            pass    1.10 ms     20 s    9.83 kept per channel and shot
``test_flood_one``              pass    1.10 ms     24 s    16.00 kept per shot
``test_retro_saturation``       fail    16.79 ms    199 s   Bin at 4,095, echo saturated,
                                                            records exact. Stop not idle.
``test_trigger_cycle_event``    fail    1.10 ms     22 s    125 shots with a trigger-cycle
                                                            event, 1 at a boundary, counts
                                                            exact. Stop not idle.
``test_bank_swap_same_bin``     fail    1.32 ms     26 s    Counts exact in 3 columns. Stop not
                                                            idle.
``test_commit_on_boundary``     fail    3.48 ms     70 s    All three cases met a strobe (one
                                                            retry), shot counts follow the
                                                            context model. Stop not idle.
``test_host_stall_drop``        fail    3.03 ms     62 s    1 column dropped and counted (column
                                                            2). Column 0 arrived without its
                                                            header beat. Stop not idle.
``test_stop_abort_reenable``    fail    1.68 ms     22 s    Stop not idle, so abort and
                                                            re-enable did not run.
``test_reset_mid_traffic``      fail    1.50 ms     33 s    APB read and TDC event in the first
                                                            cycle after reset correct, records
                                                            exact after reset. Stop not idle.
``test_pre_gate_ambient``       fail    1.10 ms     19 s    Ambient +6.0% against truth (spread
                                                            8.9%, 16 channel-columns), -15.8%
                                                            without entry records. Stop not
                                                            idle.
``test_flood_echo_live_floor``  fail    1.55 ms     36 s    100 m echo found in 32 of 32, no
                                                            echo under the live floor, 15 other
                                                            echoes (model 15). Stop not idle.
``test_clear_many_columns``     fail    1.60 ms     30 s    ``a_rd_released`` in engine 1 fired
                                                            after the stop, simulation ended.
``test_context_in_flight``      fail    1.55 ms     34 s    Shots per column 64, 96, 96 as
                                                            committed. Stop not idle.
``test_stop_disable_channel``   fail    1.83 ms     29 s    Stop not idle, re-enable did not
                                                            run.
``test_bright_saturated_echo``  fail    1.55 ms     24 s    Saturated echo reported in both
                                                            columns. Stop not idle.
``test_late_gate``              fail    1.10 ms     16 s    No echo before the gate, ambient and
                                                            gate entries present. Stop not idle.
==============================  ======  ==========  ======  =====================================

"Stop not idle" means that every started column was delivered after
``CTRL.STOP``, but ``STATUS`` stayed in state 3 (stopping) with one bank not
reported cleared for 20,000 cycles. In every run the bank-read histograms,
truncation and entry counts, admission prefixes, guarantees and pool bounds
matched the model. The known issues are listed below.

==============================================  ===================================
Issue                                           Seen in
==============================================  ===================================
Sequencer stays in STOPPING after the last      15 of 18 tests
column, one bank not reported cleared
Column delivered without its header beat        ``test_host_stall_drop`` (column 0)
``a_rd_released`` fires in engine 1 after a     ``test_clear_many_columns``
stop with every boundary held
Pre-pulse ambient mean error above 5%           ``test_pre_gate_ambient``
==============================================  ===================================

The ambient figure comes from 16 channel-columns, so its standard error is
about 2.2%. The 5% target of the requirements is a mean over 100 trials,
which this suite does not run.

6 Not covered
=============

The zoom pass, the crosstalk canceller, the MAC array, the range estimator
and the DMA variant are not in this build and are not tested. The items below
are not checked by these tests.

* The reference histogram, because the reference job did not appear on the
  bank read stream in any run.
* The per-channel counters (``CNT_*``) against the model, apart from the
  offered count after a reset.
* The overrun flag of the header, which is taken from the sequencer's column
  information rather than predicted.
* The 8-channel configuration, which the harness supports
  (``BK_NUM_CH=8``) but which was not run.
* The range, bias and isolation targets of the requirements.

The kept events of a shot are found by splitting each channel's update
stream, because an update carries no shot tag. When a later shot's first
event has the bin of an earlier shot's next event, two splits can explain the
same stream. The truncation stream must then match as well, and the split
that is kept satisfies every rule, but it need not be the one the design
took.
