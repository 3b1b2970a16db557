.. ============================================================================
.. verification.rst : test plan and results
.. ============================================================================

=====================================
Brisket-dToF verification
=====================================

1 Testbench
===========

The top-level testbench (``dv/tb/tb_top.sv``) instantiates
``bk_dtof_sensor`` with ``NUM_CH`` = 32, or 8 for the layout configuration,
generates the 64 MHz clock and a synchronous reset, and drives the 33 TDC
ports from an event player. cocotb tests in ``dv/top/`` configure the block
over APB4 (cocotbext-apb), receive records on AXI4-Stream (cocotbext-axi)
with random ``tready`` backpressure, and compare everything they see against
the reference model in ``dv/model/bk_model``. The tests start from random
initial state (``+verilator+rand+reset+2``) with assertions on.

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
test uses in the first cycle after reset. A free-running cycle counter in the
harness numbers the cycles and keeps counting through a reset.

1.2 Stimulus
------------

``dv/stim/photon_mc.py`` is a NumPy photon Monte Carlo with one named fixed
seed per test (``SEED_QUIET_SCENE`` = 101 to ``SEED_STOP_MID_RUN`` = 146,
and ``SEED_COMMIT_CLEAR`` = 150 and ``SEED_COMMIT_CHAIN`` = 151 in
``dv/top/bk_top_tests.py``).
Per shot and channel it draws Poisson ambient photons uniformly over the
shot, Poisson signal photons with a Gaussian pulse (FWHM given per target)
and, where the scene has one, a cover-glass return. It then applies a
non-paralysable dead time of 512 LSB and rounds to 125 ps stamps. The
reference lane gets one stamp per shot, the first of a Poisson number of
reference photons. The constants are listed below.

=========================  ====================================================
Constant                   Value
=========================  ====================================================
TDC latency                4 cycles, arrival cycle = trigger + 4 + ts / 125
Shot span of photons       (112 - 4) x 125 = 13,500 LSB after the trigger
Range bin 0                ``HIST_START + 1024`` LSB after the trigger
Target return              ``HIST_START + 1024 + 2d/c`` LSB, c = 299,792,458 m/s
Reference pulse            ``REF_START + 512`` LSB, 2 LSB rms, mean 50 photons
Cover-glass return         ``HIST_START + 1024 + delay`` LSB, moved with the
                           shot's reference stamp
=========================  ====================================================

The cover-glass return is a copy of the reference pulse. Its photon count per
shot is Poisson with the mean given by the scene (0.25 to 0.5 in the tests).
Its photons arrive together, moved from their nominal time by the same offset
as the shot's reference stamp, so the glass histogram is the reference
histogram shifted by the delay and scaled. The scenes use a delay of 32 LSB,
which places the return in range bin 2, inside the canceller's 32 range bins.

``HIST_START`` plus the latency stays at or below the 1,712 LSB limit of the
interface specification in every test (largest used: 1,023 + 500).
The light scenes are in ``dv/tests/cases/top_scenes.py``.

1.3 Monitor taps
----------------

The harness exposes the unit boundaries below as ``mon_*`` signals by
hierarchical reference. The busy taps (offers, kept events, truncations and
bank-read beats) are written once per cycle into a 64-entry log in the
harness, which the Python monitor reads in batches. The rare taps wake the
monitor at the falling edge of their own cycle through ``mon_active``, which
also rises when the log is nearly full. Every logged cycle reaches the
scoreboard before the rare taps of a later cycle, and a log overflow is an
error.

==================================================  ==========================
Tap                                                 Use
==================================================  ==========================
``u_seq.o_shot_start``, ``o_shot``                  shot to period and column
                                                    binding, zoom flag, bank,
                                                    context, first shot
``u_seq.o_col_boundary``                            commit timing, strobe
                                                    cycle, tied to the first
                                                    trigger
``u_seq.o_col_done``, ``o_col_info``                bank, and the coarse and
                                                    zoom column of the
                                                    period with their
                                                    sequence, context and
                                                    drop, their address
                                                    and overrun compared
                                                    with the model
``u_ingress.o_offer_valid``, ``o_offer``            offered events per channel
``u_ingress.i_plan``                                zoom plans of the shot's
                                                    bank, read at every zoom
                                                    shot
``g_engine[e].u_admit.o_upd_valid``, ``o_upd``      kept events
``g_engine[e].u_admit.o_tr_valid``, ``o_tr``        truncation and entry
                                                    records
``u_dsp.o_valid``, ``i_ready``, ``o_beat``          bank read of reference,
                                                    zoom and coarse jobs
                                                    (counts as read)
``u_peak.o_item_valid``, ``i_item_ready``,          plan of every coarse job,
``o_item``, ``o_plan``                              read when its job end
                                                    item is taken
``u_range.o_rec_valid``, ``o_rec_kind``,            cycles of each column's
``o_rec_data``                                      first and last record
``tvalid``, ``tready`` and ``tlast`` at the port    cycle at which each
                                                    column's last beat
                                                    leaves
==================================================  ==========================

The 16 reference zoom pairs that the reference job reads are not streamed,
so the reference zoom window is checked only through the reference time of
the records.

The expected column address and overrun flag of every record header come
from the model (sections 2.2 and 2.4), never from the column-done strobe,
and the copies that the strobe and the job descriptors carry are compared
with the model. The taps still decide which shots form a period, which
column each pass serves, and the bank, context slot and drop flag of each
column. The pass structure derived from them is checked against the
contexts and the trigger port (section 2.2).

2 Checks
========

2.1 Column checks
-----------------

Every column is checked in two steps, because its records leave two
periods after its coarse pass. The shots of one period belong to two columns
(the coarse pass of column ``j`` and the zoom pass of column ``j - 2``) and
land in one bank, so the tap streams of a period are split and run through
both columns' ``ColumnModel`` in firing order, once, when the first job of
the period's DSP work has been read. The ingress port state and the counters
are shared by all models, so both follow the shots in time order.

1. The events offered by ingress for a channel and bank over the period
   equal the offered events of the model's lanes fed with the stimulus as
   driven, including events in the trigger cycle. Coarse shots are mapped
   through the gate and zoom shots through the plan of the zoom column
   (``add_shot`` and ``add_zoom_shot``).
2. The kept-event stream and the truncation stream of each channel are split
   into one prefix per shot of either pass, at least ``min(G, offered)``
   long with the ``G`` of the shot's own column, with each shot's truncation
   bin and due entry records (span, gate and zoom window). A stream that
   cannot be split this way is reported as a prefix or guarantee violation.
3. Non-guaranteed kept events per engine and shot stay within the pool
   (``check_pool``).
4. The coarse and the zoom histogram sums of each channel read by the DSP
   equal its kept events of that pass (and are not larger when a bin
   saturates).

When the coarse jobs of column ``j`` have been read:

5. Event, truncation, span-entry and gate-entry counts equal the model's
   ``ColumnHist`` of the column, bin by bin, and every segment of a coarse
   job is read whole and in order. The reference coarse histogram read by
   the period's reference job is compared in the same way.
6. The model's crosstalk canceller is chained over the columns in the order
   they are read (``ColumnModel.cancel``). A calibration command is taken by
   the first column whose reference job is read after the ``CTRL.CAL``
   write. The canceller is given the drop flags of the beats as the bank
   reader sent them, because the pile-up unit copies each bin beat's
   descriptor. The first beat of the reference job decides whether the job
   takes a pending command, and the last beat of the last channel's coarse
   job whether the column runs its batch, updates the hold-over counts and
   counts as a calibration column. An abort during the coarse jobs marks
   only the beats from that point on, while the column-done strobe, sent
   before, keeps the column. The zoom plan of the column (``zoom_plan``) is
   then formed, and every zoom shot of the column two periods later is
   offered through it.

When the zoom jobs of column ``j`` have been read:

7. The zoom entry counts (``SEG_ZENTRY``) and the zoom event and truncation
   counts (``SEG_BINS``, pairs 0 to 47) equal the model's ``zoom_entries``,
   ``zoom_events`` and ``zoom_trunc`` bin by bin. Both segments are read
   whole and in order, the entry segment carries no event counts, the
   job's column address is the model's address of the column (section
   2.2), and its context is the one that the column-done strobe of the
   period names for its zoom column. Both column references of every
   column-done strobe must carry the model's address and overrun flag of
   their column (section 2.4).
   The drop flag is taken from every beat, not only the first. A job of a
   pass that the strobe drops must carry it from its first beat. In a kept
   pass the flag may rise part-way through a job, and only after a
   ``CTRL.ABORT`` write, and it must not fall again within the job. Every
   other field of the descriptor must stay that of the job's first beat.
   The descriptor of every coarse and zoom job also carries the bank of
   that strobe, the model's address and overrun flag of its column, the
   first and last flags on channels 0 and
   ``NUM_CH - 1``, and the period-last flag on the last job of the period's
   DSP work (the last coarse job, or the last zoom job of a zoom-only
   period). Its no-reference flag equals the model's, from the coarse
   reference bins for a coarse job (``no_ref``) and from the reference zoom
   window for a zoom job (``zoom_no_ref``).
8. The column's records are predicted by ``ColumnModel.beats`` with the
   model's column address and overrun flag and the column's sequence
   number counted from reset, fed
   with the observed kept counts, which equals the prediction when every
   channel offers at most ``G`` events. The received column must equal the
   predicted beats exactly. Columns are split on ``tlast``, so a column that
   leaves in part, with a wrong count or without its header is an error. A
   column whose zoom column is dropped must not be delivered. A zoom column
   of which any beat carries the drop flag is taken as dropped, because the
   items of that job reach the range estimator after the abort (datapath
   specification, section 8.3). Its end record from the range estimator
   must then be the dropped one, and a delivered column must have ended
   with the kept one.

The zoom plans are checked at both ends of the plan store.

9. A coarse job writes its plan before its first item (peak detector
   description, section 2.5), so the plan of ``(bank, ch)`` is read from
   ``o_plan`` when the job end item of the channel's coarse job is taken.
   Its three windows, valid bits and starts included, must equal the
   model's ``zoom_plan`` of the column and channel in window order, and an
   invalid window must have start 0. A job whose item carries the drop flag
   must leave an empty plan, and the flag may be set only in a column that
   the column-done strobe drops or after a ``CTRL.ABORT`` write. A job whose
   bank read began at or before an abort and whose job end item came after
   it may have lost the bins of its later beats at the peak detector
   (datapath specification, section 8.3), so its plan is not compared, and
   the test log lists each such job with the abort cycle. Every column whose
   coarse jobs have been read must have handed one plan per channel by the
   end of the test, and a second plan for the same column and channel, or a
   plan of a column whose coarse pass was not checked, is an error. Columns
   abandoned by a reset are exempt.
10. At every zoom shot the plans that ingress reads for the bank of the
    shot must equal the model's plans of the zoom column for every channel.
    They are sampled in the cycle of the sequencer's shot marker, not in
    the cycle in which ingress takes them (ingress description, section
    2.1).

A model call that fails or does not exist is reported as an error, so a
column is never passed without its prediction.

The scoreboard is checked without a simulator by ``test_scoreboard_model.py``
in ``dv/top``. It drives the period bookkeeping of the environment and every
tap of the scoreboard with traffic built from a second, independent run of
the model over four columns of 29 coarse and 29 zoom shots at 8 channels
(``PASS_MIN`` of that build, so that the model rules out a held boundary)
(one channel flooded and truncated in every shot), then with the two
zoom-only periods of a stop, then with a stop in the first period and with
an abort in the fourth period. Each run must pass with every delivered
column compared and the dropped ones neither delivered nor expected. One
wrong zoom bin, one wrong record beat and one wrong no-reference flag must
each be reported, and so must a zoom job whose drop flag rises at pair 20
of its bins, once with an abort before it and the column still delivered,
and once with no abort at all. A run aborted in the coarse jobs of column 2
from bin pair 100 of channel 3 on, after a calibration of two columns, must
leave the model's weights of column 1 and no calibration running, and with
a command written before column 2 it must leave the command taken, every
weight zero and the calibration running. In that run the plan of channel 3,
whose job the abort cuts, is the only one not compared, and the later
channels must leave empty plans. A wrong window start at the peak detector,
also in the flooded channel, a missing plan, a plan of a column that was
never read and a wrong window read by ingress in every fourth zoom shot must
each be reported. So must a column address one too high in the column-done
strobe, the job descriptors and the header of one column, an overrun flag
set in the strobe, the zoom jobs and the header of another, and zoom shots
of one column on another ``o_column``. With the triggers 112 cycles apart
the check of section 2.4 must find no held boundary, and it must report one
when the first trigger of a period comes 40 cycles late. The rate-limit
bound of that check is tested on its own. It also compares the monitor field
lists, the plan window included, with the shared package layouts.

The harness asserts that ``tdata`` and ``tlast`` hold while ``tvalid`` is
high and ``tready`` low, that ``pready`` is high in every access phase except
the one wait state of a read held through reset, that the trigger is a
one-cycle pulse, that the column address moves only with a trigger or a
reset, and that the outputs are quiet in reset.

The context of each column is tracked from the APB writes and the boundary
strobe. A commit pending before the strobe cycle applies at the strobe, a
shadow write or a commit in the strobe cycle waits for the next one, and a
commit while idle applies at once. The environment models the four context
slots. An applied commit copies the shadow set into the lowest slot that is
neither current nor held by the running coarse column, the running zoom
column or the queued column, and the first shot of each pass must fire the
slot of its column. A commit taken at idle also avoids the slot of the
canceller's last reference job while that column's adaptation batch can still
run. The canceller description gives the batch only as a bound (840 cycles
at 8 channels and 1,050 at 32, from the column end), so the environment takes
the batch as over 256 cycles beyond that bound after the bank reader's last
coarse beat of the column. An idle commit inside that time whose lowest free
slot would be the batch's slot is reported as an error, because its slot
cannot be predicted. A commit written during the initial clear stays pending
and is taken in the first idle cycle, 256 x ``NUM_CH`` + 1 cycles after
reset, with the shadow set of that cycle. A commit that finds no free slot
at a strobe stays pending. Legal settings cannot produce this at the top
level, and the host unit test ``commit_waits_for_slot`` covers it. A commit
whose coarse or zoom shot count is below ``PASS_MIN`` (84 at 32 channels, 29
at 8) is refused as the interface specification states. The tracked
context then stays unchanged, as the design's does, and the design raises
``COMMIT_ERR`` in place of ``COMMIT``, which ``test_commit_below_min``
checks. Every test asserts when it starts that its initial commit is taken,
so that a test whose passes are too short fails at once instead of running
at the reset context. Every test has a cycle watchdog and a simulated-time
limit.

Every ``STATUS`` read that the environment makes while it waits for idle is
checked at the cycle it samples. That is the setup phase of an APB read, and
on the host-attached top the cycle in which the AXI4-Lite slave performs the
read, which the environment follows at the slave's ports. The state must
read the init clear before the first idle cycle after reset and not from it
on, bit 16 must agree with the state, and the current context must be the
model's slot of that cycle and be shown in use. A commit taken in a cycle
shows from the next one. A commit left pending by a stop or an abort is
taken in the first idle cycle, which lies after the stop or abort, after the
last read that was not idle and no later than the first read that is idle.
Only a read sampled in that cycle still shows the slot from before the
commit. Reads on one bus are at least two cycles apart, so when they leave
the first idle cycle open, the first idle read must show either the old slot,
and was then sampled in the first idle cycle, or the model's new slot.
``test_apb_status_idle_commit`` and ``test_axil_status_idle_commit`` take the
first idle cycle from ``o_irq`` instead and check the reads of every cycle
around it.

2.2 Shot sequence
-----------------

At the end of every test the triggers and the sequencer's shot fields are
checked against the rules below. A period begins with the shot that the
sequencer flags as the first of a period.

1. Every period with a coarse pass fires exactly ``shots_coarse`` coarse
   shots of its column's context, all on one column address. A period cut
   short by an abort is exempt from the count.
2. The first two periods of a run fire no zoom shot, apart from the
   zoom-only period that drains column 0 after a stop in the first period.
   Every later period fires the ``shots_zoom`` zoom shots of the column two
   periods back, on that column's address. When both passes have the same
   count, coarse and zoom shots alternate shot by shot.
3. Every coarse and zoom shot of a column fires the model's address of the
   column (``next_address``). It is 0 for the first column after an enable,
   and otherwise the previous column's address plus one, or 0 when that is
   not below the column count of the context that the column is bound to
   (datapath specification, section 2.2). A commit of a smaller count
   therefore wraps at once, and a stop, an abort or a reset starts again at
   0. The header of the column must carry the same address. The
   specification ties the two. ``o_column`` is valid in the trigger cycle
   and held until the next trigger (interface specification, section 3),
   and a column keeps its address for its zoom pass, so the header's column
   equals ``o_column`` in the trigger cycle of every coarse and zoom shot of
   the column.
4. The boundary strobe tap comes exactly two cycles before the first
   trigger of its period, and later only in the second period of a run
   (datapath specification, sections 2.2 and 2.3). The context tracking
   takes the commit timing from the strobe, so the context and the column
   count that a column is bound to are tied to the trigger port.
5. Every trigger comes at least ``112 + d`` cycles after the previous trigger
   of its run, with ``d`` the dither that the model draws from the seed in
   ``DITHER``.
6. For every column, no two triggers are closer than 224 cycles, and no
   window holds more triggers than a token bucket of depth 64 refilled every
   256 cycles allows.

The same triggers predict ``LASER_IDLE``. Every delay beyond ``112 + d`` is
counted for the triggers of periods with a coarse pass, and not in zoom-only
periods, which wait for the DSP by design.

2.3 End of test
---------------

With the sequencer idle, every test reads the registers below and compares
them with the model. The checks specific to a test come on top of these, and
a test fails when any check of this section or its own fails.

1. ``LASER_IDLE`` equals the idle cycles predicted from the triggers.
2. ``COL_DONE`` equals the columns received, ``COL_DROPS`` the columns
   started but not received, and ``REC_ERRS`` is zero.
3. The six counters (``CNT_OFFERED`` to ``CNT_PORT``) of every channel equal
   the model's counters, also for the reference lane (``CNT_SEL`` = 32),
   where the model counts only order and port errors. A ``CNT_CLEAR`` write zeroes the model's counters before the next
   shot.
4. ``STATUS.XT_CALIBRATED``, the calibration-running bit of ``STATUS``,
   ``CTRL.CAL`` and ``IRQ_RAW.CAL_DONE`` agree with the state of the model's
   canceller.
5. Every canceller weight (16 taps of every channel) is read through
   ``XT_WSEL`` and ``XT_WDATA``, polling until bit 31 is set, and equals the
   model's weight. In a test without calibration every weight must read zero.
6. ``IRQ_RAW.PORT_ERR`` is set exactly when the model counted an order or
   port-contract error on a channel or the reference lane since the last
   clear of the bit. A W1C of the bit within 32 cycles of the span of a shot
   with such errors leaves its value open, and the check is then made only
   when a later shot has errors, which sets it. The test log names such a
   skipped check.
7. ``OVERRUNS`` reads 0 and ``IRQ_RAW.OVERRUN`` is clear, as section 2.4
   predicts.

2.4 Overrun flag
----------------

The boundary that starts period ``k + 1`` waits for the bank of period
``k - 1``, whose DSP work runs while period ``k`` fires. With 32 MAC lanes
and every pass of period ``k`` at least ``PASS_MIN`` shots long, period
``k`` lasts at least ``W`` and the boundary is not held (interface
specification, section 7.1). A run starts from idle with both banks
cleared, so its first boundary is not held either. The model
(``boundary_may_hold``) gives this rule from the shot counts of the contexts
that the period fires. Both top levels are tested with 32 lanes, and a
commit below ``PASS_MIN`` is refused, so every boundary of every top-level
test is predicted not held. The overrun flag of a column, which is set when
the boundary of its coarse pass or of its zoom pass was held, is therefore
predicted 0 in every header, job descriptor and column-done strobe.
``OVERRUNS`` must read 0 and the ``OVERRUN`` interrupt must stay low at the
end of every test that runs the end-of-test checks of section 2.3, and on
the host-attached top at the end of every test that finishes through the
DMA checks. A period that the rule leaves open would be reported as an
error, because its flag and the counter cannot be predicted.

The triggers give an independent check at the ports. The first trigger of
a period comes exactly ``112 + d`` cycles after the previous trigger unless
the boundary is held or the rate limit holds the period's first column
(interface specification, section 3). For every period of a run from the
third on that has a coarse pass, the environment finds from the earlier
triggers whether the rate limit would let that column fire at ``112 + d``.
The bucket is bounded from below, because the phase of the refill tick is
not specified, and each window since an earlier trigger is given one refill
fewer than its length allows. Where the column is free, a later first
trigger is reported as a held boundary. Where the rate limit may hold it
(at one column every shot fires one address), a hold cannot be seen at the
ports and the period is counted as not checked. The test log gives the
periods checked and those left to the rate limit. The second
period of a run is left out, because a commit at its strobe can move the
column that the strobe checks against the rate limit, and its bank was
cleared before the run started. Zoom-only periods wait for the DSP by
design and are not counted.

3 Tests
=======

3.1 Top-level tests
-------------------

The tests are listed below. Unless stated, a test runs 32 channels, 84 coarse
and 84 zoom shots per column (``PASS_MIN``), four emitter columns,
``G`` = 4, ``HIST_START`` = 512, dither on and random backpressure with
``tready`` low 30% of the time, and stops after two or three columns, whose
records the zoom-only periods of the stop deliver. The canceller keeps its
reset settings (``R`` = 32, adaptation on, hold-over of four columns) and is
calibrated only where stated. The false-echo and canceller tests count
echoes of the coarse pass, and the first ``R`` range bins are never zoomed,
so their zoom pass is ``PASS_MIN`` long (written 128 + 84 below). Every
committed pass is at least ``PASS_MIN`` long, apart from the commits that
``test_commit_below_min`` expects to be refused. The shot counts of the
older tests are below the 128 + 128 of the requirements' targets to keep the
suite short. The range offset register keeps its reset value of zero unless
stated, and the checks of those tests convert the range field to a range bin
with the reference pulse 512 LSB after ``REF_START``. The backpressure is drawn by
an LFSR in the harness, which lowers ``tready`` to the block and masks
``tvalid`` toward the cocotbext-axi sink in the same cycles, so both agree on
every transfer. The sink has no ``tready`` of its own, and its clock runs only
in cycles that transfer a beat. The APB host's clock runs only while a
transfer is requested or under way.

==================================  ==============================================
Test                                Stimulus and what it checks
==================================  ==============================================
``test_quiet_scene``                Targets at 15, 60, 120 and 190 m, one photon
                                    per shot, 2 Mcps, every eighth channel
                                    without a target, three columns. Records
                                    exact, every target found within two bins,
                                    echoes on target-free channels counted.
``test_flood_all``                  100 Mcps on all 32 channels, two columns.
                                    Kept events per shot measured (nominal 7).
``test_flood_eight``                100 Mcps on channels 0 to 7 (one engine),
                                    nominal 10.
``test_flood_one``                  100 Mcps on channel 5, nominal 16.
``test_retro_saturation``           4,095 coarse shots and 84 zoom shots, 40
                                    photons per shot in one bin on channel 2, two
                                    quiet channels, one column, dither off. The
                                    coarse bin holds 4,095 and the target is
                                    reported once, from its zoom window, within
                                    one coarse bin and flagged saturated.
``test_trigger_cycle_event``        Stamps between 12,100 and 12,400 LSB arriving
                                    in the next trigger cycle on four channels,
                                    including column boundaries. They count in
                                    the ending shot and its bank.
``test_bank_swap_same_bin``         Every channel hits coarse bin 0 in the
                                    trigger cycle and again eight cycles into the
                                    new shot, so hits on one word meet across
                                    each bank swap, three columns, dither off.
                                    Counts exact per column.
``test_commit_on_boundary``         Both passes at ``PASS_MIN`` at the start,
                                    dither off. Shadow write of ``SHOTS`` in the
                                    strobe cycle with a commit pending,
                                    ``CTRL.COMMIT`` in the strobe cycle, and one
                                    cycle before it, each committing new coarse
                                    and zoom shot counts of at least
                                    ``PASS_MIN`` and a new column count, and
                                    each tried again at the next boundary when
                                    the strobe moves. The shot counts of the
                                    next columns follow section 8 of the
                                    interface specification.
``test_host_stall_drop``            ``tready`` low from the start until eight
                                    columns have started, then random, eleven
                                    columns. Columns 0 and 1 fill the record
                                    buffer and at least columns 2 and 3 find no
                                    slot. ``COL_DROPS`` equals the columns
                                    missing, which run on from column 2,
                                    ``COL_DROP`` is raised, no column leaves in
                                    part, no trigger inside a period is late
                                    during the stall, and the later columns are
                                    whole.
``test_stop_abort_reenable``        Stop in mid-column delivers every started
                                    column and raises ``STOPPED``. Abort in
                                    mid-column drops the columns in flight whole
                                    and counts them. Re-enable runs normally.
``test_reset_mid_traffic``          Reset in mid-column, an APB read of ``ID``
                                    set up and a TDC event in the first cycle
                                    after reset, then a normal run.
``test_reset_short``                Runs at 32 and 8 channels. Three columns,
                                    passes of ``PASS_MIN``. Four resets of 1, 1
                                    and twice 1 to 3 cycles (drawn), each 10 to
                                    100 cycles after a trigger while ``o_column``
                                    is 1. An APB read of ``ID`` is set up and a
                                    TDC event arrives in the first cycle after
                                    each reset, the read is ready and returns
                                    ``ID``, and the event is not offered. The
                                    scoreboard starts afresh after each reset,
                                    because it keeps the columns checked before a
                                    reset and the sequence numbers restart at 0. A
                                    run of two columns after the last reset is
                                    checked against the model. An assertion that
                                    fails stops the simulation and fails the test.
                                    ``LASER_IDLE`` is read before each reset until
                                    it is nonzero and must equal the idle cycles of
                                    the triggers before the read.
``test_pre_gate_ambient``           20 Mcps on every fourth channel with
                                    ``HIST_START`` = 1,023, two columns.
                                    Pre-pulse ambient within 5% of truth on
                                    average, ``A_sum`` within the float64 bound,
                                    and the same figure with the entry records
                                    removed. The 5% check is a known miss.
``test_pre_gate_ambient_wide``      The same on all 32 channels over three
                                    columns (96 samples).
``test_flood_echo_live_floor``      20 Mcps on all channels, a 100 m target on
                                    every second one, 128 + 128 shots. The echo
                                    is found in every channel-column, and no echo
                                    sits on a bin under the live floor. Further
                                    echoes are counted for design and model.
``test_clear_many_columns``         100 Mcps on every third channel with
                                    ``HIST_START`` = 1,000, eight columns.
                                    Truncation and entry counts exact in every
                                    column of both engines, no deadlock.
``test_context_in_flight``          Every fifth channel at 100 Mcps. Commit of
                                    ``SHOTS`` = 96, ``G`` = 2 and new gates in
                                    mid-column. The column in flight keeps its
                                    shot count and context (84, 96, 96 shots).
``test_stop_disable_channel``       Two channels at 100 Mcps disabled by a commit
                                    with events queued, stop after three columns,
                                    re-enable for two more. Every column
                                    delivered.
``test_bright_saturated_echo``      Ten photons per shot in one bin on channel 6,
                                    128 + 128 shots. The echo is reported within
                                    one bin and flagged saturated.
``test_late_gate``                  Gate opening at 10 m (range bin 33) on five
                                    channels with a target at 5 m before it and
                                    one at 60 m. No echo before the gate,
                                    pre-pulse ambient present, gate entry records
                                    written.
``test_apb_register_fields``        Every read-write field at 32 and 8 channels
                                    through APB4, with ones, zeros, a pattern and
                                    byte strobes, and the channel registers past
                                    the last channel at 8. Fields as in the
                                    register tables, reset values restored.
``test_apb_write_read``             Idle block, APB4 driven at the pins one
                                    phase per cycle. Each read-write register
                                    is written and read in the next setup
                                    phase, with four patterns, one byte lane at
                                    a time, and read just before a write. No
                                    wait state, the written value read at once,
                                    ``PRDATA`` 0 outside the last access cycle
                                    of a read. Writes to ``ID`` and
                                    ``PASS_MIN`` are ignored without an error.
                                    Ten unmapped addresses (``0x300`` and two
                                    not word aligned among them) answer
                                    ``PSLVERR`` with data 0 and change no
                                    register. Weight fetches at idle, with
                                    ``XT_WDATA`` read from the cycle after the
                                    ``XT_WSEL`` write: bit 31 low in that read
                                    and high from the end of the fetch on,
                                    also when a second write restarts it.
``test_apb_reset_edges``            Five resets, each released so that a read
                                    or a write is set up in the last reset
                                    cycle, three cycles before it (access
                                    phase in reset) or in the first cycle after
                                    it. A read set up in reset waits one cycle
                                    with ``PRDATA`` 0 and returns the reset
                                    value, and an unmapped one ``PSLVERR``. A
                                    write set up in reset, or whose access
                                    phase starts there, completes in the first
                                    cycle after it. ``PREADY`` is low in every
                                    reset cycle. Back-to-back ``STATUS`` reads
                                    set up from three cycles before to three
                                    after the first idle cycle (``256 NUM_CH +
                                    1``) show the state of their setup cycle.
                                    A commit after the last reset takes the
                                    lowest free slot.
``test_apb_status_idle_commit``     8 channels, both passes at ``PASS_MIN`` (29),
                                    no events, dither off, only ``STOPPED``
                                    enabled. Runs stopped 1,500 cycles after the
                                    strobe of their second period and runs aborted
                                    1,500 cycles after the strobe of their third,
                                    each with ``COLUMNS`` changed and
                                    ``CTRL.COMMIT`` written 48 cycles after the
                                    last column-done strobe, so the commit waits
                                    for idle. ``STATUS`` is read back to back from
                                    64 cycles after that strobe until three reads
                                    after idle. The first read is 0 or 1 cycle
                                    later in the first two passes, and any further
                                    pass moves it onto the cycles still missing.
                                    Every read is also handed to the environment.
                                    The first idle cycle is the one before
                                    ``o_irq`` rises. A read set up before it shows
                                    stopping or aborting, a read set up in it or
                                    later shows idle, and a read set up in it or
                                    earlier shows the slot from before the commit,
                                    a later one the model's new slot, both in use.
                                    The reads of each kind of run must cover every
                                    cycle from four before to four after the first
                                    idle cycle, in at most four passes.
``test_apb_weight_fetch``           Glass return of 0.25 photons per shot,
                                    calibration over two columns, four columns.
                                    In mid-run four ``XT_WSEL`` writes, each
                                    followed at once by an ``XT_WDATA`` read
                                    with bit 31 low, then reads until bit 31
                                    rises and stays high. At idle four nonzero
                                    weights, and a fetch restarted by a second
                                    write, equal the model.
``test_apb_counter_switch``         Three target lanes (0, 14 and 29) carry
                                    events, port-contract errors and order
                                    errors in the first 30 shots only, three
                                    busy lanes carry them in every shot and the
                                    others a glass scene, and the reference
                                    lane has errors in the first 30 shots. In
                                    three rounds in mid-run, two ``CNT_SEL``
                                    writes (a busy lane, then a target) are
                                    followed at once by the six counter reads
                                    in every order of rotation, which must
                                    equal the model's final counters. A busy
                                    lane is read before, right after and after
                                    a switch to it, and the reads must not
                                    decrease or pass the model's final value.
                                    Chains of one write and one read per lane
                                    are checked the same way, and
                                    ``IRQ_RAW.PORT_ERR`` must be set at the
                                    end.
``test_apb_counter_settled``        As ``test_apb_counter_switch``, with
                                    ``CNT_SEL`` moved only among the target
                                    lanes and the reference lane.
``test_apb_weight_past_last``       Runs at 8 channels. Glass return of 0.25
                                    photons per shot, calibration over two
                                    columns, four columns of ``PASS_MIN``
                                    shots. At idle ``XT_WSEL`` selects
                                    channels 8, 15 and 31 at taps 0 and 15 and
                                    at the largest weight of channel
                                    ``ch % 8``. Each fetch of such a channel
                                    reads exactly ``0x80000000`` once done,
                                    after a fetch of ``ch % 8`` that reads its
                                    model weight, and also when a second write
                                    restarts the fetch from ``ch % 8``. At
                                    least three of these weights of
                                    ``ch % 8`` must be nonzero, so an alias
                                    would show.
``test_irq_port_err_again``         Runs at 8 channels. Glass return of 0.25
                                    photons per shot on every channel but
                                    channel 3, two columns of ``PASS_MIN``
                                    shots, ``IRQ_EN`` holding only
                                    ``PORT_ERR``. Shots 8 and 32 carry a
                                    port-contract and an order error on
                                    channel 3, and shots 20 and 44 an order
                                    and a port-contract error on the
                                    reference lane. After each of the first
                                    three, a W1C of ``COL_READY`` leaves
                                    ``PORT_ERR`` set and a W1C of
                                    ``PORT_ERR`` clears it, and the next error
                                    must raise it again. ``IRQ_RAW``,
                                    ``IRQ_STATUS`` and ``o_irq`` are read
                                    before the first error and after every
                                    error and clear, and each must agree with
                                    the model's error shots (section 2.3,
                                    check 6). The model must find errors in
                                    exactly the four planned shots.
``test_counter_clear_sweep``        Runs at 8 and 32 channels. Light that ends 9,000 LSB
                                    into the shot on the engine without channel 2,
                                    so the increments of channel 2 meet no other
                                    head. In every second shot channel 2 carries
                                    one increment of a swept counter: a lone kept
                                    event (offered and accepted), a stamp pair two
                                    cycles apart (port contract), a stamp at the
                                    next trigger below the shot's last (order),
                                    and 17 stamps 4 cycles apart (the 17th not
                                    kept, then the truncated shot after the next
                                    trigger). Two probe shots per counter clear
                                    early and read the counter back to back over
                                    the window, one cycle apart, which gives cycle
                                    ``I`` before the first read sample that shows
                                    the increment. A ``CNT_CLEAR`` is then written
                                    at one offset per shot over 11 or 12
                                    consecutive cycles. The six counters, read in
                                    the following shot, must never exceed the
                                    model's counts, and the swept one must be kept
                                    by every clear in ``I - 1`` or earlier and
                                    wiped by every clear in ``I`` or later
                                    (interface specification, sections 4, 6.1 and
                                    8). A last clear in a quiet tail leaves the
                                    end-of-test counters to the model. At 32
                                    channels the admission counters are swept on
                                    channel 20 of the second engine and the order
                                    and port counters on the reference lane
                                    (``CNT_SEL`` 32), whose other four counters
                                    must read 0.
``test_apb_read_after_clear``       Runs at 8 channels. Channel 2 offers 18 stamps
                                    with two port-contract errors, the cap and an
                                    order error at the next trigger in every odd
                                    shot. In the quiet tail of each even shot the
                                    six counters are read (the model's counts of
                                    the shot before, none zero), ``CNT_CLEAR`` is
                                    written, one counter is read with its setup
                                    phase in the cycle after the write's access
                                    phase and must read 0, and all six must read 0
                                    after it. Each counter twice.
``test_false_echo_quiet``           2 Mcps on every channel and no target,
                                    128 + 84 shots, ten columns. False echoes at
                                    most the 99.9% Poisson limit for 2.9e-7 per
                                    range bin (section 6.6 of the datapath
                                    specification) and 704 bins per
                                    channel-column.
``test_false_echo_bright``          The same at 20 Mcps over six columns.
``test_strongest_100m``             20 Mcps and a 100 m target of one photon per
                                    shot on every channel, 128 + 128 shots, four
                                    columns. The target is found within two bins
                                    and is the strongest echo of its channel in
                                    every channel-column.
``test_laser_never_idles``          128 + 128 shots, four columns, dither on, dim
                                    light, eleven columns (two sweeps and the
                                    wrap). No trigger later than ``112 + d`` in
                                    the periods that carry both passes, over at
                                    least 2,048 triggers.
``test_column_count_change``        Column count committed from 4 to 3 after
                                    five columns and to 6 after ten, 17 columns.
                                    Addresses and zoom passes follow each
                                    column's own context (section 2.2).
``test_few_columns``                One, two and three columns, six columns each
                                    with a stop between. The rate limit may hold
                                    the trigger but is never exceeded, and
                                    ``LASER_IDLE`` counts the held cycles.
``test_rate_limit_empty_bucket``    One column, dither off, passes of 84 to 86
                                    shots (drawn once) at 32 channels and of 64 at
                                    8, one run until the token bucket of column 0
                                    is empty and one more period has started, then
                                    a stop. The refill phase and the order of a
                                    refill and a trigger at a full bucket, which
                                    the datapath specification (section 2.3)
                                    leaves open, are fitted to the triggers inside
                                    the periods, and exactly one phase must fit.
                                    Every trigger, the first of each period and of
                                    each zoom-only period included, must then come
                                    in the earliest cycle that the interval of 224
                                    cycles, the bucket of 64 and the refill every
                                    256 cycles allow, and at least two first
                                    triggers must wait for a refill.
                                    ``LASER_IDLE``, read 40 cycles after every
                                    period's first trigger and at the end, must
                                    equal the idle cycles of the triggers that the
                                    limit alone gives, and a read must have been
                                    checked after every first trigger that waited.
``test_dsp_worst_column``           Targets at 20, 55, 100 and 160 m, 0.6 photons
                                    per shot each, on every channel, 128 + 128
                                    shots, four columns. Four echoes on every
                                    channel, and at most 28,672 cycles (one
                                    column period) from a period's reference job
                                    to the later of its last coarse beat and the
                                    last record of its zoom column.
``test_counter_clear``              Light that ends 9,000 LSB into the shot.
                                    ``CNT_CLEAR`` in the quiet tail of a shot in
                                    mid-run and of the last shot of a period,
                                    six columns. Counters against the model.
``test_xt_glass_calibrate``         Cover glass of 0.25 photons per shot at
                                    2 Mcps on every channel, 84 + 84 shots,
                                    ``XT_CAL`` = 4 and ``CTRL.CAL`` before the
                                    enable, ten columns. The glass gives echoes
                                    in the first 32 range bins during calibration
                                    and none after it.
``test_xt_frozen``                  Glass of 0.3, three calibration columns, then
                                    ``xt_adapt`` committed to 0, nine columns.
                                    The weights at the end equal those left by
                                    the last column that adapted.
``test_xt_near_target``             Glass of 0.25, three calibration columns,
                                    then a 3 m target of 0.5 photons per shot on
                                    five channels, ten columns. The target is
                                    found in every later column, every echo of
                                    those channels in the target's first column
                                    carries ``double_talk``, and their weights do
                                    not move.
``test_xt_wide_object``             8 channels only. Glass of 0.25, three
                                    calibration columns, 128 + 29 shots, then a
                                    2.4 m object of 0.2 photons per shot on every
                                    channel for 40 columns. The object is found
                                    on every channel in the last column, which
                                    is a known miss.
``test_xt_long_glass``              8 channels only. Glass of 0.25, four
                                    calibration columns, 32 + 29 shots, 100
                                    columns after calibration. Echoes in the
                                    first 32 range bins at most the 99.9% Poisson
                                    limit for 2.9e-7 per bin.
``test_xt_ranges``                  Targets at 4, 30, 90 and 170 m, one photon
                                    per shot, at 2 or 20 Mcps in groups of four
                                    channels, 128 + 128 shots, four columns,
                                    canceller not calibrated. Every target found
                                    within two bins, a known miss at 170 m and
                                    20 Mcps.
``test_xt_large_mu``                Glass of 0.5, 400 reference photons per shot,
                                    ``mu`` written as ``0xFFFF`` and ``eps`` as
                                    1, three calibration columns, eight columns.
                                    No weight at the format limit.
``test_xt_glass_lanes``             8 channels and 8 MAC lanes only. Glass of
                                    0.25 and one target of 0.6 photons per shot
                                    on every channel between 40 and 82 m,
                                    84 + 84 shots, three calibration columns,
                                    six columns. Glass echoes in the first 32
                                    range bins during calibration and none
                                    after it, a zoom echo in every column, no
                                    late trigger while both passes run,
                                    ``OVERRUNS`` 0 and no overrun flag or
                                    interrupt. Every period with both passes
                                    takes at least ``353 x 4 x 8`` = 11,296
                                    cycles of DSP time, the pace of the matched
                                    filter's coarse jobs at 8 lanes (MAC array
                                    description, section 4.5).
``test_xt_disabled_no_echo``        8 and 32 channels. One event per channel and
                                    shot in a random pre-pulse bin from 40 to
                                    63, none in range, the reference pulse in
                                    reference bin 32, 40 + 40 shots (84 + 84 at
                                    32 channels), three columns, dither off,
                                    hold-over 0, ``dt_gain`` 0, ``k`` = 0.5,
                                    radius 1, three calibration columns. After
                                    ``CAL_DONE`` a commit disables the odd
                                    channels for four columns. The calibration
                                    leaves negative weights, and every column in
                                    the new context has header count 0.
``test_xt_reenabled_no_glass``      8 channels only. 128 + 128 shots, three
                                    columns, dither off, 2 Mcps and glass of 0.5
                                    photons per shot in range bin 0, the
                                    reference pulse in reference bin 32, 16
                                    calibration columns. After ``CAL_DONE``
                                    channel 1 is disabled by a commit for six
                                    columns, then enabled for six more. Its tap
                                    0, read at every column start, equals the
                                    model and does not move while it is
                                    disabled, and it has no echo once enabled.
                                    At least ten of these reads must have a model
                                    value to compare with.
``test_target_range``               Targets at 20, 100 and 180 m in turn over the
                                    channels, 1 ns pulse, one photon per shot,
                                    2 Mcps, 128 + 128 shots, ten columns (at
                                    least 100 trials per distance). Range bias
                                    and standard deviation against truth
                                    (section 7).
``test_target_flood``               20 Mcps and a 100 m target of one photon per
                                    shot on every channel, 128 + 128 shots, four
                                    columns. Corrected ambient of every coarse
                                    job and the range bias against truth.
``test_target_isolation``           Channels 2, 5, 9, 14, 17, 20, 27 and 30 at
                                    100 Mcps with a 20-photon target, the others
                                    cut to ``G`` stamps per shot, three columns.
                                    The same shots are then replayed with the
                                    eight disabled. Every echo beat of the other
                                    24 channels is equal in both runs.
``test_target_latency``             Four echoes on every channel as in
                                    ``test_dsp_worst_column``, 128 + 128 shots,
                                    seven columns, no backpressure.
                                    ``LASER_IDLE`` does not move and no trigger
                                    is late while both passes run, and each
                                    column's last beat leaves within 9,600
                                    cycles of its final zoom shot.
``test_close_echoes``               Two targets of 1.5 photons per shot one, two
                                    or three coarse bins apart behind 60 m,
                                    three columns. Both are reported as zoom
                                    echoes within 0.15 m, which is a known miss
                                    at one bin. Where both are found, they come
                                    from one window up to two bins apart and
                                    from two windows at three.
``test_four_groups``                Targets at 20, 55, 100 and 160 m of 1.5, 2,
                                    0.5 and 1.2 photons per shot, three columns.
                                    Three zoom echoes and one coarse-only echo,
                                    the weakest target, on every channel.
``test_xt_region_target``           A 3 m target of 1.5 photons per shot on every
                                    channel, inside the first ``R`` range bins.
                                    It gets no window and is reported coarse-only
                                    within 0.3 m.
``test_flood_second_echo``          Two targets of one photon per shot 10 ns
                                    apart behind 60 m at 20 Mcps, three columns.
                                    Both are reported as zoom echoes, and the
                                    mean ratio of their intensities is within
                                    10% of the true ratio of 1. Both checks are
                                    known misses.
``test_flood_second_echo_strong``   As ``test_flood_second_echo`` with 1.75
                                    photons per shot in the second target. Both
                                    are reported as zoom echoes, and the ratio
                                    of their mean intensities is within 10% of
                                    the true ratio of 1.75.
``test_commit_in_flight``           Commit of 96 coarse and 84 zoom shots and
                                    three columns with two columns in flight,
                                    seven columns. Each column fires both passes
                                    with its own counts, and every record
                                    matches the model.
``test_stop_mid_run``               Stop 5,000 cycles into the fourth column. Two
                                    zoom-only periods follow, and every started
                                    column is delivered.
``test_min_period``                 At 32 and at 8 channels. Both passes at
                                    ``PASS_MIN`` (84 or 29), dither off, four
                                    echoes on every channel as in
                                    ``test_dsp_worst_column``, seven columns.
                                    At 8 channels each target gives 1.74
                                    photons per shot, the signal of an
                                    84-shot pass.
                                    ``PASS_MIN`` reads the model's value and
                                    ignores a write. No trigger is late while
                                    both passes run, ``LASER_IDLE`` does not
                                    move, ``OVERRUNS`` stays zero and the
                                    ``OVERRUN`` interrupt low, and the DSP
                                    work of every period ends within ``W``
                                    cycles.
``test_commit_below_min``           Both passes at ``PASS_MIN`` at the start,
                                    dither off. Commits with the coarse or the
                                    zoom pass one shot below ``PASS_MIN``, while
                                    idle and at a boundary (one with a legal
                                    ``SHOTS`` write in the strobe cycle), are
                                    refused. ``CTRL.COMMIT`` clears,
                                    ``COMMIT_ERR`` is raised in place of
                                    ``COMMIT`` and no column takes a refused
                                    count. A legal commit is then applied.
``test_commit_in_clear``            Four resets, each followed by a ``SHOTS``
                                    write in the first cycle after reset
                                    (``PASS_MIN`` + 8 coarse and ``PASS_MIN`` +
                                    4 zoom shots), ``CTRL.COMMIT`` and a
                                    ``COLUMNS`` write of 2 during the initial
                                    clear. The write completes without a wait
                                    state or ``pslverr``, and during the clear
                                    ``CTRL.COMMIT`` reads 1 and
                                    ``IRQ_RAW.COMMIT`` stays low. Reads placed
                                    on exact cycles find ``STATUS`` in the
                                    clear one cycle before the first idle cycle
                                    and idle in it, and ``CTRL.COMMIT`` at 1 in
                                    it and 0 one cycle later. Two columns then
                                    fire the committed counts on addresses 0
                                    and 1.
``test_commit_enable_in_clear``     During the initial clear after the
                                    power-on reset, ``SHOTS`` (``PASS_MIN`` + 6
                                    coarse and ``PASS_MIN`` + 2 zoom shots),
                                    ``COLUMNS`` = 2, ``CTRL.COMMIT``,
                                    ``CTRL.ENABLE`` and then ``COLUMNS`` = 3
                                    are written. ``CTRL.COMMIT`` reads 1 and
                                    ``IRQ_RAW.COMMIT`` stays low in the
                                    clear. ``STATUS``, polled every 50 cycles,
                                    reads the clear state before its end,
                                    running from its end on and never idle,
                                    and a read placed on the first cycle after
                                    the clear finds the run started. After the
                                    first trigger ``CTRL.COMMIT`` reads 0 and
                                    only ``COMMIT`` is raised. Four columns
                                    fire the committed counts on addresses 0,
                                    1, 2 and 0. No shadow write falls between
                                    the end of the clear and the first
                                    trigger.
``test_commit_every_boundary``      Both passes at ``PASS_MIN``, five columns. A
                                    new ``SHOTS`` value is written and committed
                                    after each of the first four strobes, so
                                    every boundary from the second on has a
                                    commit pending. Each column fires the
                                    counts of its own commit, the columns take
                                    context slots 1, 0, 2, 3 and 1, and no
                                    commit waits for a slot. A commit written
                                    after the last zoom-only strobe of the stop
                                    stays pending until idle and then takes
                                    slot 0.
``test_slot_reuse_dsp_tail``        8 channels only. Targets at 20, 55, 100 and
                                    160 m, 0.6 photons per shot each, on every
                                    channel, both passes at ``PASS_MIN`` (29),
                                    dither off, 16 columns. A new set is
                                    committed after every strobe. It changes
                                    the range offset of every channel, the walk
                                    table, ``k``, ``zradius``, the pre-pulse
                                    gate length and guard, the canceller range
                                    ``R`` and taps 6 to 8 of the coarse
                                    template, each field repeating after 3, 5,
                                    9 or 11 columns. From column 4 on, each
                                    column takes the slot of the column four
                                    earlier with a different set. Every record
                                    matches the model run with its own
                                    column's context, the last record of the
                                    slot's previous column leaves the range
                                    estimator before the strobe that rewrites
                                    the slot, no commit waits, and every column
                                    reports at least three echoes per channel.
``test_abort_zoom_tail``            8 channels only. The scene and passes of
                                    ``test_slot_reuse_dsp_tail`` without
                                    commits. An abort follows the first coarse
                                    beat of column 3, when every zoom job of
                                    column 1 has been read and the last one is
                                    still downstream, so column 1 has a record
                                    after the abort. Every column that is
                                    delivered matches the model, and
                                    ``COL_DROPS`` counts the others.
``test_abort_zoom_sweep``           8 channels only. Nine runs, each aborted
                                    once, from zoom pair 36 of the last zoom job
                                    of the run's second column at the bank
                                    reader to 240 cycles after its last zoom
                                    beat is read. Every delivered column matches
                                    the model, and ``COL_DROPS`` counts every
                                    other column.
``test_abort_batch_slot``           8 channels only. Glass of 0.25 on every
                                    channel, two calibration columns, both
                                    passes at ``PASS_MIN``, dither off. Six
                                    runs of three columns, each column with
                                    its own slot and canceller fields (``R``,
                                    ``mu``, ``eps``). Each run stops in the
                                    period of its third column, a commit at
                                    the first zoom-only strobe moves the
                                    current slot off that column's slot, and
                                    an abort follows 0 to 700 cycles after the
                                    bank reader's last coarse beat of the
                                    column, so the column is lost while its
                                    batch runs. A commit written right after
                                    the abort is taken in the first idle
                                    cycle. ``STATUS`` and a weight fetch are
                                    read in turn until idle. A fetch is done
                                    only once no batch runs, so each
                                    ``STATUS`` read followed by an
                                    ``XT_WDATA`` read with bit 31 at 0 was
                                    made during the batch and must show the
                                    column's slot in use. At idle, after the
                                    batch, only the current slot is in use.
                                    At least four aborts fall inside the
                                    batch. A last run on the set committed
                                    at idle is delivered, and every record,
                                    counter and weight matches the model.
``test_abort_first_zoom_job``       8 channels only. Seventeen runs, each aborted
                                    once by a write whose access phase is 8
                                    cycles before to 8 cycles after the cycle in
                                    which zoom pair 0 of channel 0's job of the
                                    run's first column is due at the peak
                                    detector. That cycle is taken as 44 cycles
                                    (pile-up unit 25, canceller stream 7,
                                    matched filter 12) after the pair leaves the
                                    DSP scheduler. The column must end with a
                                    dropped end record and not be delivered.
                                    In every run the laser fires without a late
                                    trigger from the third period to the abort
                                    and not later than two cycles after it, and
                                    ``COL_DROPS`` rises by the columns of the run
                                    that were not delivered.
``test_abort_last_zoom_job``        8 channels only. As
                                    ``test_abort_first_zoom_job``, around the
                                    zoom job of the last channel.
``test_abort_first_coarse_job``     8 channels only. As
                                    ``test_abort_first_zoom_job``, around range
                                    pair 0 (bin pair 32) of channel 0's coarse
                                    job of the run's third column, which follows
                                    the last zoom job of the first. The first
                                    column may be delivered whole or dropped.
``test_abort_last_coarse_job``      8 channels only. As
                                    ``test_abort_first_coarse_job``, around the
                                    coarse job of the last channel.
``test_abort_xt_calibration``       8 channels only. Glass of 0.25 and one
                                    target per channel between 40 and 82 m,
                                    ``mu`` of 1.0, both passes at
                                    ``PASS_MIN``, dither off. A run of three
                                    columns calibrates over three. A second
                                    command of two columns is then written,
                                    and the next run is aborted three cycles
                                    after bin pair 200 of channel 3's coarse
                                    job of its first column leaves the bank
                                    reader. The following run finishes the
                                    calibration in its first two columns and
                                    is aborted in the same way in its fourth.
                                    Each time the column's reference job must
                                    be read without drop and its coarse jobs
                                    with drop from channel 3 on, and at idle
                                    ``STATUS``, ``CTRL.CAL``, ``CAL_DONE`` and
                                    every weight must equal the model. The
                                    model of the second abort is also run as
                                    if the column had ended clean, and that
                                    run must move some weight. A last run of
                                    three columns is delivered, and every
                                    record, counter and weight matches the
                                    model.
==================================  ==============================================

The five tests with a known miss above are expected failures, with the
figures of the README's known issues 3 to 7. A missed statistical check of
these tests is recorded apart from the other checks, and the environment
raises it as ``TargetMiss`` only when every other check of the run has
passed. pytest expects exactly that type, with ``strict`` set. A record,
counter or weight unlike the model's, an assertion, the watchdog or a
time-out fails such a test as it fails every other test, and so does a pass,
so a test that meets its target must leave ``KNOWN_FAILING``.

``test_top`` runs every test above except the twelve marked for 8 channels
only and ``test_xt_glass_lanes``. ``test_top_8ch`` runs the configuration of
two engines of four channels with ``test_xt_wide_object`` and
``test_xt_long_glass``, whose many columns are short at 8 channels, with
``test_min_period`` at the 29 shots of that build, with
``test_slot_reuse_dsp_tail`` and the eight abort tests that follow it in the
table above, whose period at ``PASS_MIN`` is shortest there, with
``test_apb_register_fields``, whose channel range differs, with
``test_xt_disabled_no_echo`` (also at 32 channels) and
``test_xt_reenabled_no_glass``, whose 16 calibration columns of 128 + 128
shots are short at 8 channels, and with ``test_rate_limit_empty_bucket`` and
``test_reset_short``, which also run at 32 channels. The cycles of the first
held trigger of ``test_rate_limit_empty_bucket`` at both sizes are given in
the README's measured results.
``test_top_8ch_lanes8`` runs ``test_xt_glass_lanes`` on the 8-channel build
with ``MAC_LANES`` 8, the least value that section 1 of the interface
specification allows at 8 channels. The canceller and the matched filter
then take four beats for each result. The array's sums are exact at every
lane count (MAC array description, section 2.1), so only the timing changes,
and the model and every check are those of the other runs. The passes are
longer than ``PASS_MIN``, because ``W`` assumes 32 lanes.
``test_top_bus`` runs ``test_apb_write_read``, ``test_apb_reset_edges``,
``test_apb_weight_fetch``, ``test_apb_counter_switch``,
``test_apb_counter_settled`` and ``test_counter_clear_sweep`` from
``dv/top/bk_top_bus_tests.py``, at 32 channels.
``test_top_bus_8ch`` runs ``test_apb_status_idle_commit``,
``test_apb_weight_past_last``, ``test_irq_port_err_again``,
``test_counter_clear_sweep`` and ``test_apb_read_after_clear`` from the same
file at 8 channels, whose periods
are short and whose channels end at 8. Their own APB4 master
changes the inputs just after the rising edge, samples the outputs at the
falling edge and records every cycle, so each access is checked against the
read timing of sections 1.2, 4 and 6.1 of the interface specification.
``test_top_reset`` runs ``test_trigger_low_in_reset`` and
``test_reset_one_cycle`` on the 8-channel model. The first enables the
sequencer, lowers the reset just after a trigger edge and checks that
``o_laser_trig``, ``o_pready`` and the stream's valid are low in that first
reset cycle. The second runs 29 + 29 shots over three columns, lowers the
reset for exactly one cycle 37 cycles after the first trigger of column 1
after which ``LASER_IDLE`` reads nonzero and equal to the delays of the
triggers beyond 112 cycles, and then enables again, with every assertion of
the top and the harness compiled in. The runs
of many columns
(``test_laser_never_idles``, the two false-echo tests, the range, isolation
and latency targets, ``test_xt_wide_object`` and ``test_xt_long_glass``) are
marked ``long`` and can be left out with ``-m "not long"``.

3.2 Host-attached tests
-----------------------

The host-attached testbench (``dv/host/tb_dtof_host.sv``) instantiates
``bk_dtof_host`` with 8 channels, and with 32 for ``test_host_32ch``. Its
environment extends the top-level one and keeps its scoreboard, with the APB
host and the stream sink replaced by an AXI4-Lite master and an AXI4 memory
(cocotbext-axi) with random backpressure and error injection. Test code runs
the record and export descriptor rings as host software would. The delay
line ``dv/host/bk_axi_delay.sv`` holds read data and write responses for a
set number of cycles. A commit is taken from the cycle in which the register
file performs its ``CTRL`` write, not from the AXI4-Lite response, and is
pending from the next cycle as on APB.

The tests that reach the limits of the ring engine and its races with
register writes are listed below. Where the write meets a waiting or
started job, the ring must go idle within 4,000 cycles. Every race test then
runs one more column and checks that ``REC_DROPS`` equals the columns that
did not land. The other host-attached tests cover records landing in order
(``test_records_in_order``), histogram export with mask changes and drops
(``test_export_histograms``, ``test_export_mask_change`` and
``test_export_drops``), ring stalls and ``RUN`` cleared under traffic
(``test_ring_stall_drops`` and ``test_run_cleared``), one error response
or used descriptor on each ring (the eight ``test_error_*`` tests), the
AXI4-Lite register map, every register field and the handshakes
(``test_axil_register_map``, ``test_axil_register_fields`` and
``test_axil_handshakes``), the read timing cycle by cycle with back-to-back
reads and ``rready`` low and with a read and a write ready in one cycle,
each answered with the error of its own address
(``test_axil_read_in_flight`` and ``test_axil_read_write_cycles``), and a
reset in mid-burst
(``test_reset_mid_burst``).

``test_host_32ch`` runs ``test_latency_full_mask`` and
``test_records_in_order`` on the 32-channel build, with every check of the
8-channel runs. The passes are ``PASS_MIN`` (84 shots) long there in place
of 32, and the cycle limits of the tests grow in the same ratio.

``test_host_bus`` runs the seven ``test_axil_*`` tests at the end of the
table below, from ``dv/host/bk_host_bus_tests.py``. Their own AXI4-Lite
master drives the slave through the testbench's direct inputs one cycle at a
time. In the first four, every ready, valid, data and response output is
compared in every cycle with a model of the slave written from section 9.3
of the interface specification. The model holds one request per channel and
keeps each performed request in flight for one cycle before its response. It
performs a read only with no read in flight and no read response waiting,
and a write only with no write in flight and no write response waiting. At
most one request is performed in a cycle, and the read goes first, so a
write ready beside a read is performed in the next cycle. In
``test_axil_status_idle_commit`` the read address ready and the read
response valid are compared with the same rules.

====================================  ==============================================
Test                                  Stimulus and what it checks
====================================  ==============================================
``test_latency_full_mask``            Every channel exported beside the record
                                      ring, read data and write responses 64
                                      cycles late, 29 + 29 shots, five columns,
                                      no backpressure. Nothing is dropped on
                                      either ring or in the core, every channel
                                      of every column lands, and the histograms
                                      and records match the model.
``test_top_of_space_record``          A record buffer ending exactly at 2^32
                                      once bits 2:0 of its address and length
                                      are cleared is used. A buffer one beat
                                      above the top and a two-beat buffer at
                                      2^32 - 8 each halt the ring with
                                      ``ERR_SRC`` 5 after one descriptor read.
                                      ``ERR`` and ``DROP`` are raised, the drop
                                      is counted, ``HEAD`` does not move and
                                      nothing is written, including the low
                                      4 KB that a wrapped address would reach.
                                      The same buffer with the done bit set
                                      halts with ``ERR_SRC`` 4, because the done
                                      bit is checked first. After a restart a
                                      rewritten descriptor lands and the ring
                                      runs on normally.
``test_top_of_space_export``          The same on the export ring with channels
                                      0 and 4 exported. The last data burst into
                                      the buffer at the top must end at 2^32. A
                                      16-byte buffer ending at the top is
                                      written back short,
                                      with ``DONE`` and ``DROP`` raised and the
                                      export counted in ``EXP_DROPS``.
``test_ring_wrap_record``             A record ring of five descriptors at
                                      2^32 - 32, so descriptors 2 to 4 lie at
                                      0x00 to 0x20, and eight columns, so the
                                      ring passes the top twice. Every
                                      descriptor read (two beats) and status
                                      write-back goes to the wrapped address
                                      of the next descriptor in ring order,
                                      every write lies in a buffer or a status
                                      word, memory beside the ring is
                                      untouched, ``DMA_STATUS`` reads 0, no
                                      ``ERR`` or ``DROP`` event is raised, no
                                      drop is counted, ``HEAD`` and ``DESCS``
                                      agree with the descriptors returned, and
                                      every column equals the model.
``test_ring_wrap_export``             The same on the export ring, channels 0
                                      and 4 exported over four columns (eight
                                      exports), the record ring in low memory,
                                      every export equal to the model. The two
                                      rings cannot both run past the top, since
                                      they would share descriptors.
``test_run_cleared_read_waiting``     An export descriptor read is held on the
                                      read address channel, so the record
                                      descriptor read of the next column waits,
                                      and ``REC_RUN`` is cleared in the first
                                      cycle of that column's header. The column
                                      is still written back into its descriptor,
                                      and ``REC_BASE`` and ``REC_SIZE`` written
                                      with the ring stopped are performed.
``test_tail_back_read_waiting``       As above, with ``REC_TAIL`` written back
                                      to ``REC_HEAD`` one cycle after the first
                                      header cycle. The column is written back,
                                      and the ``TAIL`` write, which would land
                                      on the descriptor of the started job, is
                                      ignored.
``test_tail_back_take_cycle``         The same ``REC_TAIL`` write performed in
                                      the first header cycle, in which the
                                      column is taken. ``HEAD`` and ``TAIL``
                                      read equal, the column is dropped and
                                      counted with ``REC_DROP`` raised, and its
                                      descriptor and buffer are not written.
``test_ring_moved_during_drain``      The record ring is stopped and idle, so
                                      the next column is refused and drained.
                                      ``REC_BASE`` written between its header
                                      and its last beat is performed with an
                                      OKAY response. After the rest of the move
                                      two columns land in the new ring, and no
                                      transfer goes below it and no old
                                      descriptor or buffer is written.
``test_export_run_cleared_waiting``   Read latency 300 cycles and response
                                      latency 2. ``EXP_RUN`` is cleared while
                                      one export is sent and the descriptor of
                                      the next is already read. The export
                                      being sent lands, the waiting one is
                                      drained without writing its descriptor or
                                      buffer, ``EXP_HEAD`` stays on its
                                      descriptor, and ``EXP_DROPS`` counts it
                                      and every export started while
                                      ``EXP_RUN`` was 0.
``test_tail_past_head``               Three record descriptors given and write
                                      responses held, so two columns are in
                                      progress. ``REC_TAIL`` written to 1 is
                                      ignored. Once the responses flow, later
                                      columns are dropped, ``HEAD`` and
                                      ``TAIL`` both read 3, descriptors 0 to 2
                                      are returned and the others are never
                                      written.
``test_export_abort_sweep``           Channels 0, 2, 3 and 6 exported, read data
                                      and write responses 64 cycles late. One
                                      run per abort cycle, from 6 cycles before
                                      to 3 after the first tap beat of the
                                      coarse job of channel 3 in the run's
                                      second column, so a job taken before the
                                      abort waits behind channel 2. A job whose
                                      first beat is taken before cycle 2 after
                                      the ``CTRL.ABORT`` write lands whole and
                                      equal to the model, is counted in
                                      ``EXP_DESCS`` and raises ``EXP_DONE``. A
                                      later one writes no buffer, uses no
                                      descriptor and is not counted. Both
                                      outcomes must occur for channel 3.
                                      ``EXP_DROPS`` stays 0. No coarse beat
                                      taken before cycle 2 carries the drop
                                      flag, and every beat offered from cycle 2
                                      on carries it. A run without an abort
                                      then exports every job of three columns.
``test_irq_clear_event_cycle``        Write responses 48 cycles late, so a
                                      record write-back is answered 48 cycles
                                      after its status beat, and only
                                      ``REC_DONE`` enabled. One column finds
                                      the cycle in which ``o_irq`` rises, and
                                      seven more each perform a W1C of
                                      ``REC_DONE`` in one cycle from 4 before
                                      to 2 after that rise. A W1C before the
                                      rise, including the cycle just before
                                      it (the event's own cycle), leaves the
                                      bit set, and one from the rise on clears
                                      it and lowers ``o_irq`` in the next
                                      cycle. ``DMA_IRQ_RAW`` read in the cycle
                                      before the rise is 0 and in the rise
                                      cycle 1. After a data error halts the
                                      ring, ``DMA_IRQ_RAW`` written with ones
                                      under strobes 0x0 and 0xE clears
                                      nothing, and under 0x1 it clears the bit
                                      written. ``REC_RESTART`` (bit 8) under
                                      strobe 0x1 leaves the ring halted with
                                      ``ERR_SRC`` 2, and under 0x2 it clears
                                      the halt and the error fields and keeps
                                      ``REC_RUN``. The next column lands at
                                      ``HEAD``.
``test_ring_geometry_busy``           Write responses held while a column's
                                      data are on the bus, then ``REC_RUN``
                                      cleared. ``REC_BASE`` and ``REC_SIZE``
                                      written while ``REC_BUSY`` reads 1 are
                                      answered ``OKAY`` and change none of
                                      ``BASE``, ``SIZE``, ``HEAD`` and
                                      ``TAIL``. Once the responses flow, the
                                      column is written back into its
                                      descriptor, and the same writes with the
                                      ring idle are performed and set ``HEAD``
                                      and ``TAIL`` to 0. Two columns then land
                                      in the moved ring from descriptor 0, and
                                      nothing reaches the old one.
``test_reset_first_cycle``            Two resets of four cycles, each with the
                                      record ring's write address and data or
                                      its descriptor read held on the bus. The
                                      first comes with a read response
                                      waiting (``rready`` low), a read held
                                      and a third read offered, and a write
                                      offered from the first reset cycle. The
                                      second is the same with writes and
                                      reads swapped. Every output named in
                                      section 9.2 is low in every reset
                                      cycle, the first included. From the
                                      first cycle after the reset the slave
                                      outputs follow the slave model below
                                      from an empty state, so the three ready
                                      outputs are high and nothing held or
                                      waiting at the reset is answered. The
                                      offered read of ``EXP_MASK`` returns its
                                      reset value and the offered write is
                                      stored. ``bready`` and ``rready`` rise in
                                      the second cycle, and the manager
                                      presents nothing with both rings
                                      stopped.
``test_reset_short``                  Three columns, passes of ``PASS_MIN``, the
                                      export of every channel beside the record
                                      ring, read data 24 cycles late and
                                      backpressure on half the cycles. Six resets:
                                      10 to 100 cycles after a trigger while
                                      ``o_column`` is 1, in the third beat of a
                                      write burst, and two cycles after a descriptor
                                      read address, each once of one cycle and once
                                      of 1 to 3 (drawn). The read of ``ID`` and the
                                      write of ``EXP_MASK`` presented in the first
                                      cycle after each reset are taken and answered,
                                      and the DMA registers read their reset values.
                                      After the last reset two columns land and are
                                      checked against the model with their exports.
                                      Before each reset ``LASER_IDLE`` is read as in
                                      the sensor test.
``test_axil_same_register``           Idle block. A read and a write of one
                                      register offered in cycle 0, for six
                                      registers of both pages, and a second read
                                      from cycle 1. Ready and valid outputs as
                                      in section 9.3, the write performed in
                                      cycle 2, the old value in cycle 3, the
                                      write response in cycle 4 and the new
                                      value in cycle 6. With ``rready`` low
                                      until cycle 8 the write response still
                                      comes in cycle 4, and the old value is
                                      held until it is accepted.
``test_axil_read_hold``               The two reads of the cycle table of
                                      section 9.3 (a core and a DMA register,
                                      ``rready`` from cycle 10), three reads
                                      with ``rready`` from cycle 0, 1, 3 and 6,
                                      and eight reads with ``rready`` toggling
                                      and a write between them.
``test_axil_page_switch``             Nine pairs of a core and a DMA address
                                      with the same low bits, read back to back
                                      in both orders with ``rready`` high and
                                      with it low every third cycle, and a
                                      write to one page between reads of the
                                      other. Every response from its own page.
``test_axil_random_cycles``           Six batches of 60 reads and 30 writes at
                                      random cycles on both pages, read-only
                                      and unmapped addresses among them, data
                                      before, with or after its address, random
                                      strobes, and ``rready`` and ``bready`` low
                                      in 0, 30 or 60% of the cycles. Writes
                                      performed beside a read in flight and
                                      reads beside a write in flight must both
                                      occur.
``test_axil_status_idle_commit``      The runs and checks of
                                      ``test_apb_status_idle_commit``, with a record
                                      ring of 16 descriptors, its interrupt
                                      disabled, and ``STATUS`` offered in every
                                      cycle with ``rready`` high, so a read is
                                      performed every third cycle. The first read is
                                      0, 1 or 2 cycles later in the first three
                                      passes. Each read is taken at the cycle it is
                                      performed in, and its response must come two
                                      cycles later. The reads of each kind of run
                                      must cover every cycle from four before to
                                      four after the first idle cycle, in at most
                                      six passes.
``test_axil_read_after_clear``        The stimulus of ``test_apb_read_after_clear``
                                      with a record ring of 16 descriptors. In the
                                      quiet tail of each even shot the six counters
                                      are read (the model's counts), then
                                      ``CNT_CLEAR`` is written and one counter read
                                      offered one cycle later, so the write is
                                      performed in cycle 1 and the read in cycle 2.
                                      The read and the six after it must return 0,
                                      and every output is compared with the slave
                                      model in every cycle.
``test_axil_clear_sweep``             The stimulus and rule of
                                      ``test_counter_clear_sweep`` with each clear
                                      performed on the pins in its planned cycle,
                                      W two cycles after AW at every odd offset,
                                      and three probe shots per counter, since
                                      reads held back to back are performed every
                                      third cycle.
====================================  ==============================================

3.3 DMA error tests
-------------------

The tests in ``dv/host/bk_dma_error_tests.py`` inject bus errors on the
host-attached top while several jobs of a ring are in progress. Where a test
needs several jobs in flight, write responses are held in the delay line for
60,000 cycles until the testbench sees the wanted number of jobs in flight at
the ports of the DUT, and are then released at 8 cycles. A job is counted
from the first data burst addressed into its buffer until the response to
its status write has been taken, so four counted jobs fill the job queue.
The testbench records write and read addresses, with the cycle in which
each was first presented, write responses and read data at the DUT side of
the delay line.

The tests check the following against the interface specification, section
9.8, and the reference model.

* ``ERR_SRC``, ``ERR_RESP`` and ``HALTED``, the ``ERR`` and ``DROP`` events
  and ``o_irq``.
* ``HEAD`` stops at the failing descriptor, or at an older one whose own
  write-back failed later, and every descriptor before it is returned with
  its records or export equal to the model.
* No status word is written to the failing descriptor or a later one, apart
  from a failing write-back itself.
* The buffer of a dropped job holds a prefix of its model records or export
  beats and nothing past its addressed bursts, and a failed write-back leaves
  the whole column or export.
* No data burst and no descriptor read of the ring is addressed more than 4
  cycles after the error response has been taken, with no backpressure on
  the address channels (interface specification, section 9.8). A failed
  descriptor read takes effect only when its job starts, so until then the
  jobs before it may still be addressed.
* A column or export whose write-back failed is not counted in ``DESCS`` and
  raises no ``DONE``. At the end of every test ``DESCS`` equals the
  descriptors that ``HEAD`` has passed, and with the sequencer idle
  ``COL_DONE`` equals ``REC_DESCS`` plus ``REC_DROPS`` less the short
  columns.
* An error halts only its own ring, and the other ring is not halted, raises
  no ``ERR`` or ``DROP`` and drops nothing.
* While the ring is halted, later jobs are dropped and counted and the ring
  makes no transfer.
* After the restart of the interface specification, section 9.8, the next
  job lands in the descriptor at ``HEAD``. At the end the landed columns
  plus ``REC_DROPS`` equal the columns offered to the ring, and the landed
  exports plus ``EXP_DROPS`` equal the selected channel jobs.

The tests are listed below. Jobs and descriptors are counted from 0.

==========================================  ==========================================
Test                                        Stimulus and what it checks
==========================================  ==========================================
``test_dma_error_data_first``               Four columns in flight, ``SLVERR`` on the
                                            data of column 0. Nothing is returned,
                                            all four are dropped and ``HEAD`` stays
                                            at 0.
``test_dma_error_data_middle``              As above with ``DECERR`` on column 2.
                                            Columns 0 and 1 are written back and
                                            ``HEAD`` stops at 2.
``test_dma_error_data_last``                ``EXOKAY`` on column 3, so ``ERR_RESP``
                                            reads 1. Three columns are written back.
``test_dma_error_status_middle``            ``SLVERR`` on the status write of
                                            column 1, whose status word lands. Its
                                            buffer holds the whole column, the
                                            younger columns are dropped, and word 1
                                            is written again before ``RESTART``.
``test_dma_error_descriptor_in_flight``     ``DECERR`` on the read of descriptor 3
                                            with three columns in flight. The ring
                                            halts at once while still busy, a
                                            ``RESTART`` then is ignored, the three
                                            columns are written back and ``HEAD``
                                            stops at 3 with nothing written there.
``test_dma_error_second_error``             ``SLVERR`` on the data of column 2 and
                                            ``DECERR`` on the status write of column
                                            1, responses at 600 cycles. ``ERR``,
                                            cleared after the first error, is not
                                            raised by the second, ``ERR_SRC`` keeps
                                            2 with ``SLVERR`` and ``HEAD`` stops at 1.
``test_dma_error_descriptor_then_status``   ``SLVERR`` on the read of descriptor 3
                                            with three columns in flight, then
                                            ``DECERR`` on the status write of column
                                            1, whose status word lands. ``ERR`` is
                                            not raised again, ``ERR_SRC`` keeps 1,
                                            and ``HEAD`` stops at 1 ahead of the
                                            descriptor that ``ERR_SRC`` names.
``test_dma_error_descriptor_waiting``       Read latency 3,000 cycles. A data error
                                            on column 0 arrives while the read of
                                            descriptor 1 is on the bus. The ring
                                            stays halted and busy until the read
                                            returns, ignores ``RESTART`` meanwhile,
                                            and drains column 1 without a write.
``test_dma_error_record_long``              Four echoes per channel, every channel
                                            exported, response latency 2,
                                            ``SLVERR`` on the first burst of column
                                            1. The ring halts with ``HEAD`` at 1 and
                                            the exports run on.
``test_dma_error_record_beside_export``     ``SLVERR`` on the data of column 2
                                            while four channels are exported, with
                                            the delay line switched on and off while
                                            write responses are open. The export
                                            ring runs on with its exports and
                                            counters whole.
``test_dma_error_unused_read_answered``     ``EXP_RUN`` cleared while the failed
                                            read ahead of a waiting export is held.
                                            The export is drained, the ring does
                                            not halt, ``ERR_SRC``, ``ERR_RESP`` and
                                            ``ERR`` are unchanged, and the
                                            descriptor is read again.
``test_dma_error_unused_read_on_bus``       As above with the failed read still on
                                            the bus when ``EXP_RUN`` is cleared.
``test_dma_error_export_sending``           Response latency 64, ``SLVERR`` on the
                                            sixth burst of export 1. The export
                                            stops part-way, export 2 is not written,
                                            and the record ring runs on without a
                                            drop.
``test_dma_error_export_status_sending``    ``DECERR`` on the status write of export
                                            0, which lands, while export 1 is sent.
                                            Export 1 stops part-way.
``test_dma_error_descriptor_beats``         Descriptor reads answered ``OKAY`` then
                                            ``DECERR``, ``SLVERR`` then ``DECERR``,
                                            and ``EXOKAY`` then ``OKAY``, each with a
                                            column in flight. ``ERR_RESP`` reads 3,
                                            2 and 1.
``test_dma_error_both_rings``               Four record columns and 16 export writes
                                            held, ``DECERR`` on the data of column 1
                                            and ``SLVERR`` on the third burst of
                                            export 0. Each ring halts with its own
                                            fields and ``HEAD`` (1 and 0), and both
                                            run on after their restarts.
``test_dma_error_tail_back_answered``       Read latency 300 and response latency 2.
                                            ``EXP_TAIL`` is moved back onto
                                            descriptor 7 while its failed read ahead
                                            is held and descriptor 6 is sent. The
                                            write is performed, export 6 lands, the
                                            waiting export is drained, and it and
                                            every channel started since the write
                                            are counted in ``EXP_DROPS``. The ring
                                            makes no read, does not halt and leaves
                                            ``ERR_SRC``, ``ERR_RESP`` and ``EXP_ERR``
                                            as they were, and descriptor 7 is not
                                            written. Once ``TAIL`` is moved forward
                                            again, descriptor 7 is read exactly once
                                            more and the next export lands in it.
``test_dma_error_tail_back_on_bus``         As above with the failed read still on
                                            the bus when ``EXP_TAIL`` is written.
``test_dma_error_reset_data``               Four columns in flight, ``SLVERR`` on the
                                            data of column 1, then responses at 600
                                            cycles. With the ring halted and busy
                                            and the status write of column 0 open,
                                            the block is reset in mid-burst, and
                                            ``DMA_STATUS`` is read and ``REC_BASE``
                                            written in the first cycle after it.
``test_dma_error_reset_descriptor``         ``DECERR`` on the read of descriptor 3
                                            with three columns in flight. The reset
                                            comes in mid-burst with the ring halted
                                            and four record writes open.
``test_dma_error_reset_read_ahead``         Read latency 300. The failed read ahead
                                            of export descriptor 7 is held, with no
                                            halt, while descriptor 6 is sent, and
                                            the reset comes in mid-burst.
                                            ``DMA_IRQ_RAW`` is read and ``EXP_BASE``
                                            moved in the first cycle after it, and
                                            the export ring starts at descriptor 0
                                            of the new base with no halt.
``test_dma_error_reset_export_data``        Response latency 64, ``SLVERR`` on the
                                            tenth burst of export 1 after export 0
                                            has been written back, then every
                                            response held. The export ring reads
                                            halted and busy with ``ERR_SRC`` 2,
                                            ``HEAD`` and ``DESCS`` at 1, ``EXP_ERR``
                                            and ``EXP_DONE`` raised, export 0 equal
                                            to the model and export 1 a prefix of
                                            it. The reset comes in mid-burst of a
                                            record column with export writes open,
                                            and ``DMA_STATUS`` is read and
                                            ``EXP_BASE`` moved in the first cycle
                                            after it.
``test_dma_error_reset_writeback``          Four columns in flight, ``DECERR`` on
                                            the status write of column 1, whose
                                            status word lands, responses at 600
                                            cycles. The record ring halts with
                                            ``ERR_SRC`` 3, ``HEAD`` and ``DESCS`` at
                                            1, ``REC_DROPS`` at 3 or more and
                                            ``REC_ERR``, ``REC_DROP`` and
                                            ``REC_DONE`` raised, and stays quiet
                                            for two columns. The reset comes in
                                            mid-burst of an export, and
                                            ``REC_HEAD`` is read and ``REC_BASE``
                                            moved in the first cycle after it.
``test_dma_error_reset_export_writeback``   Response latency 64, ``DECERR`` on the
                                            status write of export 1, whose status
                                            word lands, then every response held.
                                            The export ring reads halted and busy
                                            with ``ERR_SRC`` 3, ``HEAD`` and
                                            ``DESCS`` at 1, ``EXP_DROPS`` at 1 or
                                            more and ``EXP_ERR``, ``EXP_DROP`` and
                                            ``EXP_DONE`` raised. Export 0 and the
                                            buffer of export 1 equal the model, and
                                            export 2 holds a prefix of its model
                                            export. The reset comes in mid-burst of
                                            a record column with export writes
                                            open, and ``EXP_DESCS`` is read and
                                            ``EXP_BASE`` moved in the first cycle
                                            after it.
``test_dma_error_reset_export_descriptor``  ``SLVERR`` on the read ahead of export
                                            descriptor 1, response latency 64 and
                                            responses held from the last burst of
                                            export 0. Export 1 takes the failed
                                            copy and the ring halts while busy with
                                            ``ERR_SRC`` 1 and ``DONE`` still low,
                                            and ignores ``RESTART``. Once the
                                            responses are released, export 0 is
                                            written back, ``HEAD`` and ``DESCS``
                                            stop at 1, descriptor 1 is read once
                                            and nothing is written for it or later.
                                            The reset comes in mid-burst of a record
                                            column, and ``EXP_HEAD`` is read and
                                            ``EXP_BASE`` moved in the first cycle
                                            after it.
``test_dma_error_reset_record_used``        Record descriptor 2 armed with its done
                                            bit set, every response held. Column 2
                                            halts the ring with ``ERR_SRC`` 4 and
                                            ``ERR_RESP`` 0 while columns 0 and 1 are
                                            in flight. The checks are those of the
                                            test above, with ``HEAD`` at 2 and word
                                            1 of descriptor 2 left as armed. The
                                            reset comes in mid-burst of an export,
                                            and ``REC_DESCS`` is read and
                                            ``REC_BASE`` moved in the first cycle
                                            after it.
``test_dma_error_reset_export_top``         As ``_reset_export_descriptor``, with
                                            the buffer of export descriptor 1 ending
                                            one beat above 2^32 in place of the
                                            read error. The ring halts with
                                            ``ERR_SRC`` 5 and ``ERR_RESP`` 0, and
                                            neither the buffer nor low memory is
                                            written. ``DMA_STATUS`` is read in the
                                            first cycle after the reset.
``test_dma_error_reset_record_top``         As ``_reset_record_used``, with the
                                            buffer of record descriptor 2 ending
                                            one beat above 2^32 in place of the
                                            done bit. The ring halts with
                                            ``ERR_SRC`` 5 and ``ERR_RESP`` 0, and
                                            neither the buffer nor low memory is
                                            written. The run is then stopped and
                                            counted as described below the table
                                            and started again. The reset comes in
                                            mid-burst of an export, and
                                            ``REC_DROPS`` is read and ``REC_BASE``
                                            moved in the first cycle after it.
``test_dma_error_reset_export_used``        As ``_reset_export_descriptor``, with
                                            export descriptor 1 armed with its
                                            done bit set in place of the read
                                            error. The ring halts with ``ERR_SRC``
                                            4 and ``ERR_RESP`` 0, and word 1 of
                                            descriptor 1 is left as armed. The run
                                            is stopped, counted and started again
                                            as above. ``EXP_TAIL`` is read and
                                            ``EXP_BASE`` moved in the first cycle
                                            after the reset.
``test_dma_error_random_0`` to ``_2``       Seeds 351 to 353, backpressure 0, 0 and
                                            0.3, five errors each on a random ring,
                                            transfer, response and descriptor (0 to
                                            3 past ``HEAD`` on the record ring, with
                                            the responses held until the columns
                                            ahead of it are in flight, 0 or 1 on the
                                            export ring), read latency 4, 16 or 200
                                            and response latency 8, 64 or 300. The
                                            4-cycle address check is left out at
                                            backpressure 0.3.
``test_dma_error_random_both_0`` and        Seeds 361 and 362, backpressure 0 and
``_1``                                      0.3, four episodes each with one drawn
                                            error on each ring at once, checked and
                                            restarted ring by ring.
==========================================  ==========================================

The eleven reset tests check the rules of the interface specification,
sections 1.2 and 9.2. Before the reset the ring reads halted, or busy and
not halted while the failed read ahead is held. After the failed record
write-back the halted ring has no transfer open at the reset, because the
columns behind the failed one had all their data answered before its
status write. In the five tests that halt at a descriptor check, the
responses are released so that the jobs before the failing one are written
back, and the halted ring is idle at the reset. In these six tests the
reset falls in a burst of the other ring. In the other five tests the ring
that holds the error still has writes open.

In ``_reset_record_top`` and ``_reset_export_used`` the run is stopped
after the halt and the counts are read with the sequencer idle. The halted
ring still reads halted and idle with its error fields, ``HEAD`` and
``DESCS`` equal to the failing descriptor and ``TAIL`` as software last
wrote it. Every column has either landed or is counted once in
``REC_DROPS``, ``COL_DONE`` equals ``REC_DESCS`` plus ``REC_DROPS``, and
every selected channel job has either landed as an export equal to the
model or is counted once in ``EXP_DROPS``. After the record error exactly
the columns before the failing descriptor have landed, and after the export
error exactly the export before it, with no column dropped. The other ring
is not halted, with ``ERR_SRC`` 0 and its ``ERR`` event clear. A new run is
then started, and the reset comes in its traffic.

In
every reset cycle, including the first, the AXI4-Lite ready and response
valid outputs, the manager's valid, ``bready`` and ``rready`` outputs and
``o_laser_trig`` are low, so no beat is taken on any channel. In the first cycle after the reset
the three AXI4-Lite ready outputs are high, a read and a write presented in
that cycle are taken and answered ``OKAY``, the read with the reset value,
and ``bready`` and ``rready`` are low in that cycle and high in the next.
The live registers (apart from ``STATUS``, ``LASER_IDLE``, ``XT_WDATA`` and
``PASS_MIN``), the shadow registers from ``SHOTS`` to the walk table and
every DMA register then read their reset values, apart from the ring base
written in the first cycle, ``o_irq`` is low and the manager presents no
address for 200 cycles. Both
rings are then programmed again, one at a new base, with a new scoreboard,
because sequence numbers restart at reset. The first column and the first
export land in descriptor 0 with sequence 0, every landing equals the
model, and at the end neither ring has halted or dropped anything.

The drain of a column that is still being sent when its error response
arrives is reached only on the export ring. At 8 channels a column has at
most 33 beats in three bursts, and every burst of a column was addressed
before the response to its first burst in every run. A reset is tested
after a data error, a failed descriptor read and a failed write-back on
each ring, the failed read on the export ring being one that an export has
taken, after a descriptor still marked done (``ERR_SRC`` 4) and a buffer
past the top of the address space (``ERR_SRC`` 5) on each ring, and with a
failed read ahead held on the export ring. A read ahead
taken back by ``TAIL`` exists only on the export ring, because the record
ring reads a descriptor only for a column that has started (description of
the DMA and export unit, section 3.1). The ring beside an error is checked against the model and for no
drops, not against a second run without the error.

3.4 Gate-level runs
-------------------

``make gls`` runs outside CI on the 8-channel netlist
(``build/syn/results/ihp-sg13g2/bk_dtof_sensor/ch8/1_2_yosys.v``). It checks
the reset from unknown state in Icarus (``dv/gls/tb_gls_reset.sv``) and runs
``test_quiet_scene`` of the top level on the netlist
(``dv/gls/bk_gls_tests.py``). The runs and their results are described in
the synthesis document, section 6.

The netlist is synthesized again with ``make -C syn synth NUM_CH=8`` when it
is missing or older than any of the files below. The results of the earlier
synthesis step are removed first, because the flow itself rebuilds only for
newer RTL or SDC files.

* ``rtl/bk_dtof_sensor.f`` and the lists it includes with ``-f``,
* every source file named in those lists,
* ``syn/config.mk`` and ``syn/constraint.sdc``.

The ``synth`` target of ``syn/Makefile`` writes the revision it started from
to ``revision.txt`` next to the netlist, once the netlist is made. It is the
short commit hash, with ``+dirty`` added when ``git status --porcelain rtl
syn`` lists any change. ``dv/gls/gls.sh`` prints that revision before the
runs and again at the end, and keeps its whole output in
``build/gls/gls.log``. A netlist without the file, or newer than it, is
reported as of revision ``unknown``. The make variable ``BUILD`` (default
``build``) moves the netlist and the gate-level build to another folder.

3.5 Formal proofs
-----------------

``make formal`` runs ``scripts/formal.sh``, which calls SymbiYosys once for
every task of every ``.sby`` file in the folders under ``formal``, four tasks
at a time and each with a limit of 1,200 s. A task passes only when
SymbiYosys ends it with ``PASS``. A time-out, an error or any other result
fails the target. The harnesses, their sizes and their properties are
described with their units, as listed below.

=============================================  =====  ==========================
Files                                          Tasks  Description
=============================================  =====  ==========================
``formal/admit/admit.sby``                     8      admission arbiter unit,
                                                      section 7
``formal/hist/hist.sby``, ``hist_bmc.sby``     2      histogram engines and
                                                      reference histogram,
                                                      section 10
``formal/recbuf/recbuf.sby``                   2      host unit, section 9
``formal/dma/dma_port.sby``,                   12     DMA and export unit,
``dma_owner.sby``, ``dma_wback.sby``                  section 8.1
``formal/seq/seq_count.sby``,                  5      32-bit counters,
``formal/host/host_count.sby``,                       section 3.6
``formal/dma/dma_count.sby``,
``formal/admit/admit_count.sby``,
``formal/ingress/ingress_count.sby``
=============================================  =====  ==========================

The DMA proofs include the order of the status write-backs of both rings and
their place after the data responses of their own jobs (``dma_wback.sby``).

All 29 tasks passed in the ``make formal`` stage of ``.ci/run`` on a clean
clone of revision ``2ab009e``, which holds the registered counter clear and its
proof harnesses.

``make formal`` alone, with the 23 tasks of revision ``3d5cdf3``, took 2 min
58 s of wall time and 7.3 CPU-min at that revision, four at a time on a
machine shared with layout runs, under a load average near 8.

3.6 Counter saturation
----------------------

Every 32-bit counter of the interface specification (sections 6.1 and 9.4)
is proved at its full width in the module that holds it. One check,
``formal/common/bk_count_fv.sv``, is attached to each counter together with
the counter's increment ``k`` of the cycle and its clear, and compares each
cycle with the one before. Its assertions are listed below.

=================  =========================================================
Assertion          Rule
=================  =========================================================
``a_reset_zero``   after a reset cycle the counter reads 0
``a_cleared``      after a cycle with its clear it reads 0, or
                   ``min(j + k, 0xFFFFFFFF)`` for the six event counters,
                   where ``j`` is the increment of the cycle before, because
                   their clear pulse follows its write by one cycle
``a_never_down``   otherwise the counter never decreases
``a_full_stays``   otherwise 0xFFFFFFFF stays 0xFFFFFFFF, for any ``k``
``a_step_added``   otherwise a counter below 0xFFFFFFFF reads
                   ``min(old + k, 0xFFFFFFFF)``
=================  =========================================================

The first cycle is a reset cycle, and from then on reset and every input of
the module are free unless stated below. Each task is an unbounded proof by
k-induction at depth 1. The saturation lies 2\ :sup:`32` increments from
reset, so no bounded run or simulation reaches it and only the induction step
covers it.

The counters, their increments and their clears are listed below.

=================  ===================  ==================================  ===============
Counter            Module (task)        Increment ``k`` in a cycle          Clear
=================  ===================  ==================================  ===============
``LASER_IDLE``     ``bk_shot_seq``      at a trigger that counts            none
                   (``seq_count``)      (``idle_add``), the held wait
                                        ``late_r`` plus that cycle's
                                        ``late``, up to 2\ :sup:`32`
``late_r`` (wait)  ``bk_shot_seq``      ``late``                            a trigger or
                   (``seq_count``)                                          a start
``OVERRUNS``       ``bk_host_regs``     ``i_overrun``                       none
                   (``host_count``)
``COL_DROPS``      ``bk_host_regs``     ``i_col_drop`` plus                 none
                   (``host_count``)     ``i_lost_count`` when
                                        ``i_lost_valid``, 0 to 4
``COL_DONE``       ``bk_host_regs``     ``i_col_done``                      none
                   (``host_count``)
``REC_ERRS``       ``bk_host_regs``     ``i_rec_err``                       none
                   (``host_count``)
``CNT_OFFERED``    ``bk_admit_lane``    ``i_offer_valid`` of the cycle      ``i_cnt_clear``
                   (``admit_count``)    before
``CNT_ACCEPTED``   ``bk_admit_lane``    ``i_grant`` of the cycle before     ``i_cnt_clear``
                   (``admit_count``)
``CNT_TRUNC``      ``bk_admit_lane``    ``inc_trunc_r``                     ``i_cnt_clear``
                   (``admit_count``)
``CNT_NOTKEPT``    ``bk_admit_lane``    ``inc_notkept_r``, up to 9          ``i_cnt_clear``
                   (``admit_count``)
``CNT_ORDER``      ``bk_ingress``       ``order_err`` of the lane, each of  ``i_cnt_clear``
                   (``ingress_count``)  the 33 lanes at ``NUM_CH = 32``
``CNT_PORT``       ``bk_ingress``       ``port_err`` of the lane, each of   ``i_cnt_clear``
                   (``ingress_count``)  the 33 lanes
``REC_DROPS``      ``bk_dma_regs``      ``i_drops`` of the record ring,     none
                   (``dma_count``)      0 to 3
``EXP_DROPS``      ``bk_dma_regs``      ``i_drops`` of the export ring      none
                   (``dma_count``)      plus ``i_exp_refused``, 0 to 4
``REC_DESCS``      ``bk_dma_regs``      ``i_done`` of the record ring       none
                   (``dma_count``)
``EXP_DESCS``      ``bk_dma_regs``      ``i_done`` of the export ring       none
                   (``dma_count``)
=================  ===================  ==================================  ===============

The increments of ``LASER_IDLE``, ``CNT_TRUNC`` and ``CNT_NOTKEPT`` are
read from the module's own registers, so these proofs cover the saturating
sum and not the number of idle cycles or events counted, which the
simulations compare with the model (section 2.3). The wait of a trigger is
checked as a counter of its own, so a wait of more than 2\ :sup:`32` - 1
cycles saturates before it is added instead of wrapping.

For the six event counters the harness also proves that the module's own
copy of the increment of the cycle before equals ``j`` (``a_prev_tied``), a
lemma that the induction needs.

The not-kept increment adds the queue entries removed in a cycle and a
refused arrival in the 4 bits of a queue count. Task ``notkept`` of
``admit.sby`` proves at ``ENG_CH = 4``, in the environment and with the
occupancy lemmas of the ``guarantee`` task, that this sum never wraps
(``a_notkept_whole``, at most 9).

The DMA harness leaves the drop counts of both rings free. Its first form
assumed at most two drops per ring and cycle, as ``bk_dma_ring`` drives
them, because ``bk_dma_regs`` then added an export refused at its first beat
to the export ring's drops in 2 bits, and ``a_step_added`` of ``EXP_DROPS``
failed for three drops in the cycle of a refusal. The sum is now formed in
3 bits and the assumption is gone.

Each harness was also run once, outside ``make formal``, against copies of
its RTL with one fault planted by hand. Seven copies lost a saturation, two
a clear, three part of an increment (the lost columns of ``COL_DROPS``, the
refused export of ``EXP_DROPS`` and the offers of a lane), and one formed the
not-kept sum in 3 bits. Every one of the 13 copies failed its proof.

At revision ``d7f6538`` the tasks were each run alone with ``sby -f`` and a
prefix of their own, as ``scripts/formal.sh`` calls them, on a machine of 8
cores shared with layout runs under a load average between 11 and 15. The
times are listed below, and section 3.5 gives the last run of each task.

==========================  ===============  ==========  =========
Task                        Proof            Wall (s)    CPU (s)
==========================  ===============  ==========  =========
``seq_count``               k-induction, 1   2.8         1.9
``host_count``              k-induction, 1   2.0         1.6
``dma_count``               k-induction, 1   0.8         0.6
``admit_count``             k-induction, 1   1.0         0.8
``ingress_count``           k-induction, 1   16.1        15.0
``admit.sby`` ``notkept``   k-induction, 6   2.6         2.4
==========================  ===============  ==========  =========

With the clear pulse registered in ``bk_host_regs``, ``ingress_count``,
``admit_count``, ``host_count`` and ``admit.sby`` ``notkept`` were run again
in the same way and passed, in 21.5 s, 1.2 s, 2.2 s and 5.4 s of wall time.
The other tasks of ``admit.sby`` were not run again. Their harness holds the
clear low, and the change touches only the counters.

The same five rules run in simulation as concurrent assertions
(``dv/check/bk_count_check.sv``, written with ``assert property`` and
``$past``). One bind file for each module of the counter table
(``dv/check/bk_<module>_count_check.sv``) attaches the check to every
counter of that module, with the increment and the clear of its proof
harness. ``bk_runner.py`` adds a bind file to every build whose sources
contain its target module, plain and instrumented alike, so the counters
are checked in the unit tests of the five modules, in the export testbench
and in every top-level and host-attached test. A build fails when a bind
names a module that no file under ``rtl/`` holds, so that a renamed file
cannot drop its check. The RTL bodies hold none of these checks.

A bind copies the offer and grant of a lane into registers of its own,
which only a reset aligns with the lane, so the three counting rules start
after the first reset cycle. No test brings a counter near 0xFFFFFFFF, so
in simulation ``a_full_stays`` never applies and ``a_step_added`` never
saturates. Those two cases rest on the proofs. A failed assertion stops the
simulation at Verilator's error limit of one, and cocotb then reports the
running test as failed.

Two faults were planted by hand in copies of ``rtl/`` outside the
repository and run once outside the make targets. Both were stopped by a
bound assertion, as listed below.

===================================  ==============================  ===========================================
Fault                                Test                            First failure
===================================  ==============================  ===========================================
``COL_DROPS`` adds 1 for every loss  ``test_host[lost_columns]``     ``u_col_drops.a_step_added`` at 141 ns, the
of ``i_lost_count`` columns                                          first abort that loses two columns
``CNT_ACCEPTED`` drops a grant in a  ``test_admit[4-4]``             ``u_accepted.a_step_added`` of lane 3 in
cycle with an offer of the lane                                      ``g_sweep``, after three tests that passed
===================================  ==============================  ===========================================

The binds were timed on the models of ``dv/top`` and ``dv/host``, each
built twice with and twice without them in fresh folders, with only the
Verilator runtime in the compiler cache, on a machine of 8 cores shared
with layout runs. The figures are listed below.

=========================  ===========  ===========  ==============  ==============
Model                      C++ without  C++ with     CPU without     CPU with
                           (MB)         (MB)         (s)             (s)
=========================  ===========  ===========  ==============  ==============
``tb_top``, 8 channels     13.5         14.4         55.0, 61.6      65.8, 67.0
``tb_dtof_host``, 8        15.5         15.8         64.0, 63.4      64.5, 72.5
``tb_top``, 32 channels    26.8         29.9         96.2, 99.3      110.5, 96.3
=========================  ===========  ===========  ==============  ==============

The generated C++ grows by 2% to 12%. A build with the binds took between
3 CPU-s less and 14 CPU-s more than one without, which is of the order of
the spread between two runs of the same build (up to 14 s).

Two 32-channel tests were run twice on each built model, with the times
listed below. The assertions add no simulation time that can be told from
the spread of that machine.

==================================  ==================  ==================
Test                                CPU without (s)     CPU with (s)
==================================  ==================  ==================
``test_top[test_counter_clear]``    14.8, 16.4          23.5, 16.9
``test_top[test_flood_all]``        10.3, 12.4          10.6, 9.9
==================================  ==================  ==================

The following tests have run with the binds and passed: every test of
``test_host.py`` (48), ``test_ingress.py`` (21), ``test_admit.py`` (2) and
``test_dma_port.py`` (4), ``test_shot_seq`` ``bucket``, ``free`` and
``default``, ``test_export_no_drop[64]`` and ``test_export_with_records``,
``test_top_8ch`` ``test_apb_register_fields`` and
``test_abort_first_coarse_job``, ``test_top`` ``test_counter_clear``,
``test_reset_mid_traffic`` and ``test_flood_all``, and ``test_host_variant``
``test_axil_register_map`` and ``test_ring_stall_drops``. The rest of the
suite has not yet run with them.

4 Coverage
==========

``make coverage`` runs the whole suite once more with every testbench built
by Verilator with ``--coverage-line --coverage-user``. The instrumented
models are built in folders of their own (the build name with ``_cov``
added), so they never mix with the plain models of ``make test``. Each run
of a simulator writes its own data file, named after its build, its test
and a random suffix, into ``build/coverage/data``.
``scripts/coverage.py`` merges the files with ``verilator_coverage
--write`` and ``--write-info``, removes the excluded lines, prints the
figures per unit (the folders of ``rtl/``) and for the whole RTL, and
writes the HTML report with ``genhtml`` to ``build/coverage/html``. CI runs
``make coverage`` in place of ``make test``, so the suite runs once per
landing (section 4.8). A failed test still gets its report, and the target
then fails.

The target fails when any of the following holds:

* line coverage of the RTL is below 90%,
* branch coverage of the RTL is below 90%,
* a cover point of ``dv/cover`` or of the RTL is not hit, is missing from
  the data or is not named in section 4.3,
* there is no data file, a file of ``bk_dtof_sensor.f`` or
  ``bk_dtof_host.f`` that holds procedural code has no data, a line of the
  merged data or of the exclusion file cannot be parsed, or an exclusion
  names no measured file or line,
* a line or branch arm excluded as unreachable was hit, or an excluded arm
  matches no point of the data,
* ``verilator_coverage``, ``lcov`` or ``genhtml`` fails, or ``lcov`` counts
  other figures than the script.

4.1 Lines and branches
----------------------

Verilator places a coverage point on every statement block, on each arm of
an ``if`` (with an implicit ``else`` where none is written) and of a
``case``, and on both results of a conditional operator. A line counts as
hit when any point whose block spans it is hit. The branches are the
``BRDA`` records that ``verilator_coverage`` writes into its tracefile, one
for every point on every line that the point shares with another point.
Verilator keeps the points of each specialization of a module in each build
apart, so a module's branches count once for every build and parameter set
that elaborates it. An arm that a tie-off fixes in one instance therefore
stays unhit there, for example the port A write and the port B read of
``bk_ram_2p`` in the histogram memories, and such arms are excluded in
those instances only (section 4.2). The script counts the lines and
branches of the filtered tracefile itself and stops when ``lcov --summary``
gives other counts.

Only files under ``rtl/`` are counted. The bind modules of ``dv/cover``
and ``dv/check``, the testbenches and the formal harnesses are left out. Packages count
through their functions.

4.2 Exclusions
--------------

The excluded lines and arms are listed in ``dv/coverage/exclusions.txt``,
one pattern a line with its lines and its reason. The lines are given as a
range or as a construct that the script finds in the file: every
``ifndef SYNTHESIS`` block (``assertions``), the default arm that sets the
state in a ``case`` on ``state_r`` (``state-default``) or a whole function
(``function:`` and its name). A shipped file that Verilator gives no
coverage points is listed as ``no-points``. One arm of a branch is given
as its line and the arm name of the Verilator point (``199:if``), and
``@`` with an instance pattern limits it to the instances whose hierarchy
matches (``199:if@*.g_bank[*].u_ram``). Excluded arms are taken out of the
merged data before the tracefile is written, so a tie-off in one instance
leaves the same arm counted in every other instance. A line of the
``state-default`` or ``function:`` kind and an excluded arm must never be
hit, and an arm exclusion must match at least one point, or the report
fails. Nothing is excluded because no test reaches it, and the RTL
carries no coverage pragmas. The exclusions are listed below.

===============================  ==============================  ============================================
File                             Lines or arm                    Reason
===============================  ==============================  ============================================
``rtl/*/*.sv``                   assertions                      Assertion, cover and checker code, not built
                                                                 into the netlist
``rtl/peak/bk_peak_echo.sv``     state-default                   The state register holds only its enumerated
                                                                 states from reset on, so the default arm
                                                                 never runs
``rtl/peak/bk_peak_plan.sv``     state-default                   As above
``rtl/range/bk_range_emit.sv``   state-default                   As above
``rtl/host/bk_dma_ring.sv``      state-default                   As above
``rtl/xtalk/bk_xtalk_norm.sv``   state-default                   As above
``rtl/seq/bk_shot_seq.sv``       state-default                   As above
``rtl/pkg/bk_pkg.sv``            no-points                       ``dsp_work_cyc`` and ``pass_min`` run at
                                                                 elaboration, and the context view functions
                                                                 are field copies in package scope, where
                                                                 Verilator keeps no points
``rtl/pileup/bk_pileup_pkg.sv``  no-points                       Its functions run only at elaboration, for
                                                                 the CORDIC stage parameters
``rtl/range/bk_range_pkg.sv``    no-points                       Verilator keeps no points in package scope,
                                                                 so ``walk_index``, ``sub_bin`` and
                                                                 ``to_echo`` are not measured
``rtl/common/bk_ram_2p.sv``      ``199:if@*.g_bank[*].u_ram``    The histogram memories tie ``i_a_we`` low,
                                                                 so port A never writes
``rtl/common/bk_ram_2p.sv``      ``199:if@*.g_engine[*].u_ram``  As above
``rtl/common/bk_ram_2p.sv``      ``212:if@*.g_bank[*].u_ram``    The histogram memories tie ``i_b_we`` high,
                                                                 so port B never reads
``rtl/common/bk_ram_2p.sv``      ``212:if@*.g_engine[*].u_ram``  As above
``rtl/common/bk_ram_2p.sv``      ``202:if@*.u_rec_buf.u_ram``    The record buffer ties ``i_b_we`` low, so
                                                                 port B never writes
``rtl/common/bk_ram_2p.sv``      ``209:if@*.u_rec_buf.u_ram``    The record buffer drives ``i_a_we`` from
                                                                 ``i_a_en``, so port A never reads
``rtl/common/bk_ram_2p.sv``      ``202:if@*.u_export.u_buf``     The export buffer ties ``i_b_we`` low, so
                                                                 port B never writes
``rtl/common/bk_ram_2p.sv``      ``209:if@*.u_export.u_buf``     The export buffer ties ``i_a_we`` high, so
                                                                 port A never reads
``rtl/host/bk_rec_buf.sv``       ``235:else``                    A column ends only in a filling slot, and
                                                                 ``a_filling_not_queued`` holds ``q_count_r``
                                                                 at 1 while one fills, so the arm for two
                                                                 queued columns never runs
``rtl/host/bk_dma_regs.sv``      ``139:case``                    ``is_ring`` needs address bits 1:0 at zero,
                                                                 so ``ring_ofs`` takes only the four listed
                                                                 offsets and the default arm never runs
===============================  ==============================  ============================================

4.3 Cover points
----------------

The cover points are SVA ``cover property`` statements. The ones of the
test plan are placed in bind modules under ``dv/cover``, one file for each
bound module, which ``bk_runner.py`` adds to a coverage build when the
bound module is among the sources, so the RTL bodies hold none of them. The
record buffer keeps three cover points of its own in its assertion block.
Verilator counts every hit of a ``cover property`` in the user coverage of
the data file, and ``scripts/coverage.py`` adds the counts of all
instances of a label. The cover points are listed below, with the tests
that hit them in the run of section 4.5.

================================  ======================================  ====================================
Cover point                       Event (bound module)                    Reached by
================================  ======================================  ====================================
``c_trigger_cycle_event``         TDC event in the trigger cycle, which   ``test_bank_swap_same_bin`` (top
                                  belongs to the ending shot              level), ``test_trigger_cycle_event``
                                  (``bk_ingress``)                        (top level) and 3 more
``c_trigger_cycle_reference``     Reference stamp in the trigger cycle    ``random_shots`` (ingress unit)
                                  (``bk_ingress``)
``c_queue_full``                  Offer refused by a full admission       ``test_target_flood`` (top level),
                                  queue (``bk_admit_lane``)               ``test_flood_all`` (top level) and 4
                                                                          more
``c_guarantee_spent``             Offer beyond the ``G`` guaranteed       ``test_target_flood`` (top level),
                                  events of its shot (``bk_admit_lane``)  ``test_flood_echo_live_floor`` (top
                                                                          level) and 33 more
``c_pool_spent``                  Queue head dropped because the shot's   ``test_target_flood`` (top level),
                                  pool is used up (``bk_admit_lane``)     ``test_flood_echo_live_floor`` (top
                                                                          level) and 5 more
``c_cap_reached``                 Queue head dropped at the cap with      ``test_target_isolation`` (top
                                  pool left (``bk_admit_lane``)           level), ``test_admit`` (admission
                                                                          unit) and 2 more
``c_forward_one``                 Update forwarded from the write one     ``test_hist`` (histogram unit),
                                  cycle ahead (``bk_hist_rmw``)           ``test_hist_fv_sim`` (histogram
                                                                          unit)
``c_forward_two``                 Update forwarded from the write two     ``test_hist`` (histogram unit),
                                  cycles ahead (``bk_hist_rmw``)          ``test_hist_fv_sim`` (histogram
                                                                          unit)
``c_forward_both``                Three updates of one word in a row      ``test_hist`` (histogram unit),
                                  (``bk_hist_rmw``)                       ``test_hist_fv_sim`` (histogram
                                                                          unit)
``c_bank_swap_same_word``         Same word hit in both banks within the  ``test_hist_fv_sim`` (histogram
                                  pipeline, across a bank swap, so        unit), ``test_hist`` (histogram
                                  nothing is forwarded (``bk_hist_rmw``)  unit)
``c_count_saturated``             Increment of a count at 4,095           ``test_hist_fv_sim`` (histogram
                                  (``bk_hist_rmw``)                       unit), ``test_hist`` (histogram
                                                                          unit)
``c_xt_region_echo``              Coarse echo inside the first ``R``      ``plan_sets`` (peak unit),
                                  range bins, which gets no window        ``threshold_boundary`` (peak unit)
                                  (``bk_peak_plan``)                      and 11 more
``c_zoom_pair_one_bin``           Two reported zoom peaks of one column   ``rank_by_f`` (range unit),
                                  within 1.5 coarse bins, from one        ``test_close_echoes`` (top level)
                                  window (``bk_range_emit``)              and 5 more
``c_commit_on_boundary``          Shadow set copied in the                ``commit_at_boundary`` (host unit),
                                  column-boundary cycle                   ``test_commit_on_boundary`` (top
                                  (``bk_host_regs``)                      level) and 40 more
``c_commit_written_on_boundary``  ``CTRL.COMMIT`` written in the          ``commit_at_boundary`` (host unit),
                                  boundary cycle, which waits for the     ``commit_refused`` (host unit) and 1
                                  next one (``bk_host_regs``)             more
``c_commit_while_idle``           Commit taken at once while the          ``zoom_fields`` (host unit),
                                  sequencer is idle (``bk_host_regs``)    ``xt_context`` (host unit) and 4
                                                                          more
``c_commit_refused``              Commit refused for a pass below         ``commit_refused`` (host unit),
                                  ``PASS_MIN`` (``IRQ_RAW.COMMIT_ERR``)   ``test_commit_below_min`` (top
                                  (``bk_host_regs``)                      level) and 1 more
``c_column_drop``                 Whole column dropped because no slot    ``random_columns`` (host unit),
                                  is free (``bk_rec_buf``)                ``random_faults`` (host unit) and 7
                                                                          more
``c_protocol_error``              Record-stream protocol error            ``random_faults`` (host unit),
                                  (``REC_ERRS``) (``bk_rec_buf``)         ``protocol_fault`` (host unit)
``c_start_in_column``             Column start inside an open column      ``random_faults`` (host unit),
                                  (``bk_rec_buf``)                        ``protocol_fault`` (host unit)
``c_record_outside_column``       Echo or end record outside a column     ``random_faults`` (host unit),
                                  (``bk_rec_buf``)                        ``protocol_fault`` (host unit)
``c_echo_overflow``               Echo record past the column's limit     ``random_faults`` (host unit),
                                  (``bk_rec_buf``)                        ``protocol_fault`` (host unit)
``c_record_halt_descriptor``      Record ring halted, ``ERR_SRC`` 1       ``test_error_descriptor_read`` (host
                                  (descriptor read) (``bk_dma_regs``)     variant)
``c_record_halt_data``            Record ring halted, ``ERR_SRC`` 2       ``test_error_data_write`` (host
                                  (data write) (``bk_dma_regs``)          variant)
``c_record_halt_writeback``       Record ring halted, ``ERR_SRC`` 3       ``test_error_status_writeback``
                                  (status write-back) (``bk_dma_regs``)   (host variant),
                                                                          ``test_error_used_descriptor`` (host
                                                                          variant)
``c_record_halt_used``            Record ring halted, ``ERR_SRC`` 4       ``test_error_used_descriptor`` (host
                                  (descriptor already used)               variant)
                                  (``bk_dma_regs``)
``c_export_halt_descriptor``      Export ring halted, ``ERR_SRC`` 1       ``test_error_export_descriptor``
                                  (descriptor read) (``bk_dma_regs``)     (host variant)
``c_export_halt_data``            Export ring halted, ``ERR_SRC`` 2       ``test_error_export_data`` (host
                                  (data write) (``bk_dma_regs``)          variant)
``c_export_halt_writeback``       Export ring halted, ``ERR_SRC`` 3       ``test_error_export_writeback``
                                  (status write-back) (``bk_dma_regs``)   (host variant),
                                                                          ``test_error_export_used`` (host
                                                                          variant)
``c_export_halt_used``            Export ring halted, ``ERR_SRC`` 4       ``test_error_export_used`` (host
                                  (descriptor already used)               variant)
                                  (``bk_dma_regs``)
``c_export_halt_top``             Export ring halted, ``ERR_SRC`` 5       ``test_top_of_space_export`` (host
                                  (buffer past the top of the address     variant)
                                  space) (``bk_dma_regs``)
``c_record_drop``                 Record column dropped on a full ring    ``test_error_data_write`` (host
                                  (``bk_dma_regs``)                       variant),
                                                                          ``test_error_descriptor_read`` (host
                                                                          variant) and 4 more
``c_export_drop``                 Export job dropped on a full ring       ``test_error_export_data`` (host
                                  (``bk_dma_regs``)                       variant),
                                                                          ``test_error_export_descriptor``
                                                                          (host variant) and 2 more
``c_export_refused``              Export job refused for want of buffer   ``test_export_drops`` (host
                                  space or a descriptor                   variant), ``test_error_export_data``
                                  (``bk_dma_regs``)                       (host variant) and 3 more
================================  ======================================  ====================================

4.4 Directed scenarios
----------------------

The scenarios below are reached by the tests named and are checked by
those tests' own checks. They are not counted by the coverage tool. The
figures that the tests record are written to ``build/top/figures``, one
JSON file per test (``figures_ch8`` at 8 channels and ``figures_ch8_lanes8``
for 8 MAC lanes).

============================================  ====================================
Scenario                                      Test
============================================  ====================================
Event in the trigger cycle, mid-column        ``test_trigger_cycle_event``
Event in the trigger cycle at a boundary      ``test_trigger_cycle_event``
Same word hit across a bank swap              ``test_bank_swap_same_bin``
Shadow write in the strobe cycle              ``test_commit_on_boundary``
Commit in and before the strobe cycle         ``test_commit_on_boundary``
Column-count commit in mid-run                ``test_column_count_change``
Column dropped for no record slot             ``test_host_stall_drop``
129th echo, then a start inside the column    ``kept_column_faults`` (host unit)
Start inside a column dropped at its start    ``dropped_column_faults`` (host
                                              unit)
Protocol error as a slot is released          ``kept_column_faults``,
                                              ``dropped_column_faults``,
                                              ``stray_records`` (host unit)
Echo or end between columns, slots held       ``stray_records`` (host unit)
Abort with columns in flight                  ``test_stop_abort_reenable``
Count at 4,095                                ``test_retro_saturation``
Saturated echo at H >= L                      ``test_bright_saturated_echo``
Pool exhausted, cap reached                   ``test_flood_*``
Gate entry records                            ``test_late_gate``
Equal passes interleaved, both sweeps         ``test_laser_never_idles``
Trigger held by the rate limit                ``test_few_columns``
Four echoes on every channel                  ``test_dsp_worst_column``
``CNT_CLEAR`` before a bank swap              ``test_counter_clear``
Clear against each counter's increment        ``test_counter_clear_sweep``,
                                              ``counter_clear_sweep`` (ingress
                                              and admission units)
``PORT_ERR`` cleared, then raised again       ``test_irq_port_err_again``
Calibration and ``CAL_DONE``                  ``test_xt_glass_calibrate``
Adaptation off after calibration              ``test_xt_frozen``
Target inside the crosstalk region            ``test_xt_near_target``
Hold-over over 40 columns                     ``test_xt_wide_object``
Step near 2 with a large regressor            ``test_xt_large_mu``
Canceller and filter on 8 MAC lanes           ``test_xt_glass_lanes``
Channels disabled with negative weights       ``test_xt_disabled_no_echo``
Channel enabled again after calibration       ``test_xt_reenabled_no_glass``
Two echoes one coarse bin apart, one window   ``test_close_echoes``
Echoes three bins apart, split windows        ``test_close_echoes``
Four groups, one coarse-only echo             ``test_four_groups``
Echo inside the first ``R`` bins              ``test_xt_region_target``
Second echo 10 ns behind under 20 Mcps        ``test_flood_second_echo*``
Commit of shot and column counts in flight    ``test_commit_in_flight``
Zoom-only periods after a stop                ``test_stop_mid_run``
Commit pending through the initial clear      ``test_commit_in_clear``
Commit and enable kept through the clear      ``test_commit_enable_in_clear``
Write in the first cycle after reset          ``test_commit_in_clear``
Commit pending at every boundary              ``test_commit_every_boundary``
Commit after the last zoom-only strobe        ``test_commit_every_boundary``
``STATUS`` around idle with a commit pending  ``test_*_status_idle_commit``
Slot reused, a field of every DSP stage new   ``test_slot_reuse_dsp_tail``
Abort with a zoom job in the DSP path         ``test_abort_zoom_tail``,
                                              ``test_abort_zoom_sweep``
Abort at a job's start at the peak detector   ``test_abort_first_zoom_job``,
                                              ``test_abort_last_zoom_job``,
                                              ``test_abort_first_coarse_job``,
                                              ``test_abort_last_coarse_job``
Abort in coarse jobs, command pending         ``test_abort_xt_calibration``
Abort in coarse jobs, canceller calibrated    ``test_abort_xt_calibration``
Full export mask at 64 cycles of latency      ``test_latency_full_mask`` (8
                                              and 32 channels)
Record ring wrapping at 32 channels           ``test_records_in_order``
Buffer ending at or above 2^32                ``test_top_of_space_*``
``REC_RUN`` cleared while a read waits        ``test_run_cleared_read_waiting``
``REC_TAIL`` moved back while a read waits    ``test_tail_back_read_waiting``
``REC_TAIL`` moved back as a column is taken  ``test_tail_back_take_cycle``
``REC_BASE`` written while a column drains    ``test_ring_moved_during_drain``
``EXP_RUN`` cleared with an export waiting    ``test_export_run_cleared_waiting``
Abort with exports taken and waiting          ``test_export_abort_sweep``
``REC_TAIL`` written past ``REC_HEAD``        ``test_tail_past_head``
``REC_BASE`` written while the ring is busy   ``test_ring_geometry_busy``
W1C of ``REC_DONE`` in its event's cycle      ``test_irq_clear_event_cycle``
W1 and W1C bits under byte strobes            ``test_irq_clear_event_cycle``
Reset with AXI4-Lite responses waiting        ``test_reset_first_cycle``
``XT_WSEL`` of a channel past the last        ``test_apb_weight_past_last``
``EXP_TAIL`` moved back over a read ahead     ``test_dma_error_tail_back_*``
Reset with a halted ring in mid-burst         ``test_dma_error_reset_data``,
                                              ``test_dma_error_reset_descriptor``,
                                              ``test_dma_error_reset_export_data``,
                                              ``test_dma_error_reset_writeback``
Reset with a failed read ahead held           ``test_dma_error_reset_read_ahead``
============================================  ====================================

Two of these scenarios are reached only by expected failures (section
3.1), in which every check but the named statistical one applies as in
every other test. In
``test_xt_wide_object`` the object must be held over 40 columns, and its
detection on every channel of the last column is the known miss. In
``test_close_echoes`` two echoes one coarse bin apart must share one window
wherever both are found, and both being found in every channel-column is
the known miss.

4.5 Measured coverage
---------------------

The figures below come from the data of ``make coverage`` inside one run of
``.ci/run`` on a clean clone at revision ``01a20d9``, in which the whole
suite ran once instrumented: 571 tests passed and the 6 expected failures
failed as expected. The 20 exclusions of section 4.2 were applied, and
every one of the 34 cover points was hit. The figures per unit are listed
below.

=========  ========================  ==========================
Unit       Lines                     Branches
=========  ========================  ==========================
admit      373 of 374 (99.7%)        2,038 of 2,100 (97.0%)
common     55 of 55 (100%)           668 of 670 (99.7%)
dsp        265 of 267 (99.3%)        1,391 of 1,418 (98.1%)
hist       132 of 132 (100%)         1,071 of 1,083 (98.9%)
host       930 of 931 (99.9%)        4,595 of 4,999 (91.9%)
ingress    266 of 266 (100%)         1,021 of 1,038 (98.4%)
mac        298 of 298 (100%)         2,119 of 2,148 (98.6%)
peak       596 of 597 (99.8%)        2,920 of 2,961 (98.6%)
pileup     293 of 293 (100%)         2,025 of 2,041 (99.2%)
range      292 of 293 (99.7%)        1,671 of 1,699 (98.4%)
seq        293 of 296 (99.0%)        1,724 of 1,845 (93.4%)
top        83 of 83 (100%)           219 of 219 (100%)
xtalk      656 of 657 (99.8%)        3,914 of 4,081 (95.9%)
Total      4,532 of 4,542 (99.8%)    25,376 of 26,302 (96.5%)
=========  ========================  ==========================

Every measured line of ``rtl/pkg`` is excluded, so the unit has no row.
The files of ``common`` and ``host`` are listed below, from the data of an
earlier run at revision ``6da2187`` (``scripts/coverage.py`` with ``--only
common,host``), which the present run has not replaced. The DMA ring and the
export engine have the lowest branch figures. Which of their arms no test
takes has not been examined.

=============================  ==================  ==================
File                           Branches            Lines
=============================  ==================  ==================
``common/bk_div.sv``           248 of 248          26 of 26
``common/bk_ram_1p.sv``        42 of 42            5 of 5
``common/bk_ram_2p.sv``        252 of 254 (99.2%)  10 of 10
``common/bk_skid.sv``          126 of 126          14 of 14
``host/bk_apb_slave.sv``       8 of 8              2 of 2
``host/bk_axil_slave.sv``      33 of 33            47 of 47
``host/bk_dma.sv``             12 of 12            4 of 4
``host/bk_dma_axi.sv``         226 of 240 (94.2%)  56 of 57
``host/bk_dma_regs.sv``        452 of 486 (93.0%)  126 of 126
``host/bk_dma_ring.sv``        1,412 of 1,686      217 of 217
                               (83.7%)
``host/bk_export.sv``          270 of 315 (85.7%)  81 of 81
``host/bk_host_regs.sv``       1,735 of 1,760      282 of 282
                               (98.6%)
``host/bk_rec_buf.sv``         295 of 309 (95.5%)  82 of 82
=============================  ==================  ==================

4.6 Mutants
-----------

``make mutants`` runs ``scripts/mutants.py run``. Each row of
``dv/mutants/mutants.tsv`` is applied to its own copy of ``rtl/`` under
``build/mutants``, and the row's test is run on that copy with pytest,
which stops at the first failed test. Builds that do not contain the patched
file are skipped, because they would give the result of the original
design. The ``test`` column holds one of the following:

* one or more pytest node ids (``dv/unit/hist/test_hist.py::test_hist[16]``),
* a node id followed by ``@`` and the cocotb tests to keep, which the
  runner passes on in ``BK_TESTCASES``
  (``dv/unit/seq/test_shot_seq.py::test_shot_seq[free]@spacing_no_dither``),
* a whole test file, for the two waived rows, because a survivor must pass
  every test of its unit,
* an eqy configuration under ``formal/mutants``, for a row proved
  equivalent.

Every killed row names the narrowest test that was seen to fail on its
fault, so most rows take well under a minute on one core. A fault that
stops the design from making progress is caught by the cycle watchdog of
the testbench, which counts as a failed test. The runner gives each row one
of the verdicts below, with its wall time.

================  ==========================================================
Verdict           Meaning
================  ==========================================================
killed            at least one test failed
equivalent        eqy proved the patched design equal to the original
survived          every test ran and passed
no build          the build of the patched file failed
not reached       every test was skipped
no test result    pytest failed without a failed test, for example on a
                  node id that does not exist
timed out         the row ran past ``--timeout`` (1,800 s by default), and
                  its process group was killed
line gone         the row's text is no longer in its file
================  ==========================================================

The target fails on a survivor without a waiver, on more than two waivers
and on every verdict from ``no build`` down. A build error or a time-out is
never counted as a kill. The rows run on ``JOBS`` workers, the equivalence
proof first (with two eqy jobs), then the waived rows, then the rest.

Every model is compiled through ccache when it is installed, with the
cache in ``build/ccache``, and its hot files at ``-O1`` rather than
Verilator's ``-Os``, which halves the compile time of the large models and
leaves their run time unchanged. A clean clone starts with an empty cache,
so a parallel run first builds two empty models, with and without timing,
to put the Verilator runtime in the cache once. The generated C++ holds the
absolute paths of the sources, so the models of a mutant copy share only
the runtime with other builds. Identical models in different folders take
turns to build, so the later ones come from the cache.

4.7 Planted test bugs
---------------------

``dv/mutants/planted.tsv`` holds faults planted in a copy of the RTL to
show that a check can fail. They are deliberate test bugs, not drawn
mutants, and ``make mutants`` does not run them. The table has the columns
of the mutant table, and ``make planted``
(``scripts/mutants.py run --table dv/mutants/planted.tsv``) applies each row to its own copy of ``rtl/`` under ``build/mutants/planted``
and gives it a verdict as in section 4.6. It runs outside CI.

Rows ``p1`` and ``p2`` move the clear of the pending bit in
``bk_xtalk_batch`` earlier and run ``test_xtalk[xtalk8w-one_channel]``, in
which a single adapting channel reads each pair right behind the last
update of the pair before.
The simulation stops at the first failed assertion, so the other checks
that fail on each copy were found in two further runs of the same copies
outside the make targets: one with Verilator's error limit raised, so that
the run went on past failed assertions, and one built with
``--no-assert``, which leaves only the test's own checks. The results are
listed below.

======  ============================  =================================  ==========================================
Row     Pending bit clears            Verdict, first failure             Other checks that fail
======  ============================  =================================  ==========================================
``p1``  when the result of the last   killed,                            in the same cycle
        update group leaves the MAC   ``no_read_of_channel_in_flight``   ``channel_read_after_write``,
        array, one stage before the   at 31,360 ns                       ``write_has_pending_pair`` and the store's
        write register                                                   ``no_read_of_arriving_write``; without
                                                                         assertions the output beats and weights
                                                                         of column 1 differ from the model
``p2``  when the last update beat of  killed,                            ``write_has_pending_pair`` from
        the pair enters the MAC       ``no_read_of_channel_in_flight``   35,390 ns; ``channel_read_after_write``
        array                         at 31,300 ns                       and ``no_read_of_arriving_write`` never;
                                                                         without assertions the output beats and
                                                                         weights of column 1 differ from the model
======  ============================  =================================  ==========================================

``write_has_pending_pair`` fails on both copies because the write register
then holds an update of a channel whose pending bit is already clear, unless
a new read of that channel has set it again.

Rows ``p3`` to ``p11`` each change one line of the RTL that a test must
catch. Row ``p4`` adds a second register to the counter clear of
``bk_host_regs``, so the pulse comes two cycles after the access phase of its
write and a read set up right after the write can return the count from
before it. Rows ``p5`` and ``p6`` let the clear pulse drop the increments
that the counter keeps for it, those of the write cycle and of the pulse
cycle, for the order error counter of ``bk_ingress`` and the offered counter
of ``bk_admit_lane``. Each row names the narrowest unit test that checks the
line, apart from ``p9``, which removes the reset term from the look-back
assertion ``a_idle_at_trig`` of ``bk_shot_seq`` and is run on the top-level
test that resets for one cycle. Rows ``p10`` and ``p11`` leave the read
registers of ``bk_ingress`` and ``bk_admit`` at 0 in the cycle of the clear
pulse, where they must take the increments kept from the write cycle. No
proof covers that branch, so these rows show that the unit tests do. The same copies were also run on the top-level test of
the repair (``--test`` of the same script), and the copies that stop on an
assertion were built again with ``--no-assert``, both outside the make
targets. The faults and tests are listed below.

=======  ================================  ==========================================  ===============================================
Row      Planted fault                     Unit test                                   Top-level test
=======  ================================  ==========================================  ===============================================
``p3``   ``bk_seq_rate`` needs a token     ``test_shot_seq[default]``,                 ``test_top_8ch[test_rate_limit_empty_bucket]``
         now for ``o_ready_soon``          ``rate_empty_boundary``
``p4``   ``o_cnt_clear`` one more cycle    ``test_host[counter_clear_timing]``         ``test_top_bus_8ch[test_counter_clear_sweep]``
         late
``p5``   a clear drops the order errors    ``test_ingress[counter_clear_read]``        ``test_top_bus_8ch[test_counter_clear_sweep]``
         of its write and pulse cycles
``p6``   a clear drops the offers of its   ``test_admit[4-4]``,                        ``test_top_bus_8ch[test_counter_clear_sweep]``
         write and pulse cycles            ``counter_clear_read``
``p7``   the canceller adapts a disabled   ``test_xtalk[xtalk8w-disabled_channel]``    ``test_top_8ch[test_xt_reenabled_no_glass]``
         channel
``p8``   the peak intake searches a        ``test_peak[disabled_channel]``             ``test_top_8ch[test_xt_disabled_no_echo]``
         disabled channel
``p9``   ``a_idle_at_trig`` looks back     none                                        ``test_reset_one_cycle``
         into the cycle of a reset
``p10``  the order read register loads 0   ``test_ingress[counter_clear_read]``        not run
         in the clear pulse cycle
``p11``  the offered read register loads   ``test_admit[4-4]``,                        not run
         0 in the clear pulse cycle        ``counter_clear_read``
=======  ================================  ==========================================  ===============================================

Every row is killed on both tests. The first failure of each run is listed
below, with the checks that fail when the copy is built without assertions.
Rows ``p3`` and ``p4`` fail on the tests' own checks only, so they were not
built again. Rows ``p5`` and ``p6`` have not been built without assertions
since the clear pulse was registered.

=======  =======================================  =======================================  =======================================
Row      Unit test, first failure                 Top-level test, first failure            Without assertions
=======  =======================================  =======================================  =======================================
``p3``   the triggers after an empty bucket come  the first triggers of periods 5 to 8     not run
         258 cycles after the one before and the  come 258 cycles after the one before,
         next 254 later                           where 256 are allowed, and
                                                  ``LASER_IDLE`` is 2 cycles over
``p4``   the clear pulse comes two cycles after   a clear one cycle before an increment    not run
         the access phase                         is first shown wipes it, for every
                                                  swept counter, where it must keep it
``p5``   ``a_cleared`` of the order count of      ``a_cleared`` of the order count of      not run
         lane 0 at 2,510 ns                       lane 2 at 294,902 ns
``p6``   ``a_cleared`` of the offered count at    ``a_cleared`` of the offered count at    not run
         15,130 ns                                88,732 ns
``p7``   ``disabled_channel_frozen`` at           ``disabled_channel_frozen`` at           unit: the weights of channels 1, 4 and
         167,560 ns                               8,159,108 ns                             7 differ from the model after column 4,
                                                                                           for example (1, 0) reads 2440 against
                                                                                           4058; top: tap 0 of channel 1 decays
                                                                                           from column 19 (1283 against 1711), and
                                                                                           columns 23 to 28 carry an echo that
                                                                                           the model does not have, the first at
                                                                                           11,692,115 ns
``p8``   ``a_no_echo_when_disabled`` at           ``a_no_echo_when_disabled`` at           unit: coarse echoes and plans of
         28,740 ns                                756,525 ns                               channels 1 and 3 and zoom echoes of 1,
                                                                                           3 and 5; top: columns 4 to 7 carry
                                                                                           four echo beats of disabled channels,
                                                                                           the first at 1,023,542 ns
``p9``   none                                     ``a_idle_at_trig`` at 132,688 ns, right  not applicable, the fault is in the
                                                  after a one-cycle reset                  assertion
``p10``  a clear in cycle 14 reads (0, 0) in      not run                                  the unit test fails on its own check
         cycle 16 where the rule gives (1, 0),                                             with assertions on
         on lane 5 and the reference lane
``p11``  a clear in cycle 184 reads offered 0     not run                                  the unit test fails on its own check
         in cycle 186 where the rule gives 1                                               with assertions on
=======  =======================================  =======================================  =======================================

4.8 CI flow
-----------

``.ci/run`` installs ``lcov`` and ``ccache`` from Debian when they are
missing and the Python packages into ``build/venv``, and then runs the
stages of ``make ci``: ``lint`` first and alone, then ``coverage``, with
``elab``, ``formal`` and ``mutants`` in turn beside it at lower priority.
Started together, the mutants were held back by the suite for so long that
the two longest rows reached their time-out of 1,800 s, so they run last. The suite runs the top-level tests first and then the longest
unit tests, so that no long test starts near the end. The run prints the
wall and CPU time of each stage and of the whole run, also when a stage fails. CI must finish
within 30 min of wall time on eight cores and 180 min of CPU time, so that
a machine of two cores still completes the run within two hours.

With ``BK_TIME_LOG`` set to a file, every test of a pytest run appends a
line with its node id, its wall time and its CPU time in seconds,
simulator and build included. ``make coverage`` takes ``PYTEST_ARGS``
like ``make test``, so the suite can be profiled as it runs in CI:

.. code-block:: sh

   BK_TIME_LOG=$PWD/build/times.tsv make coverage PYTEST_ARGS=--durations=0

A test that waits for a model that another worker is building is charged
the wall time of the wait but not its CPU time.

The stage times below come from the run of ``.ci/run`` on a clean clone at
revision ``c277a92``, with an empty ``HOME``, on a machine of eight cores
that ran nothing else. ``elab``, ``formal`` and ``mutants`` run one after
the other beside ``coverage``, at lower priority.

=========  ==========  ===========  =============================================
Stage      Wall (min)  CPU (min)    Result
=========  ==========  ===========  =============================================
lint       0.5         0.5          passed
coverage   11.4        67.9         551 passed, 6 expected failures, lines
                                    99.8%, branches 96.3%, 34 cover points hit
elab       2.6         0.9          passed
formal     6.9         6.7          23 tasks passed, four at a time
mutants    2.8         15.5         27 killed, 1 proved equivalent, 2 waived
Total      13.2        91.9         passed
=========  ==========  ===========  =============================================


5 Results
=========

At revision ``e077050`` the whole suite was run once by ``make coverage`` on
eight workers of an otherwise idle machine, with the models built from an
empty folder: 459 passed and 6 expected failures (the tests of
``KNOWN_FAILING``) in 18 min 8 s. The minimum pass length raised the
default passes from 64 to 84 shots, so the figures of the rows below that
name 64 or fewer shots, and their times, are from the earlier builds
described next and were not measured again, except for the figures quoted
in the README.

The results below are from the build that holds the zoom path. The tests
of ``make test`` were run with pytest on three workers of a shared machine, at simulator seed
12345 and the named stimulus seeds. A later build adds the window placement
on interpolated coarse positions, the count of the columns lost at an
abort and the saturated flag of a zoom peak taken from its bin and both
neighbours. On that build, ``test_stop_abort_reenable``,
``test_close_echoes``, ``test_four_groups``, the two second-echo tests and
``test_retro_saturation`` were run at 32 and 8 channels, and
``test_quiet_scene``, ``test_commit_in_flight``, ``test_stop_mid_run``,
``test_xt_region_target`` and ``test_strongest_100m`` at 32 channels, on
two workers. Their rows give those runs. Every other row is from the earlier
build, on which every other test at 32 and 8 channels and the host-variant
suite were run. The time
is the wall time of the simulation of one test, with other runs beside it,
and does not include the build. The figures are those that the tests write
to ``build/top/figures`` (``build/top/figures_ch8`` for the runs at 8
channels). An expected failure keeps no log of its own.

Except where a row names a difference, every column checked matched the
model in every check of section 2.1, and the end-of-test checks of section
2.3 passed.

The runs at 32 channels are listed below.

==================================  ======  =====  ========================================
Test                                Result  Time   Figures from the log
                                            (s)
==================================  ======  =====  ========================================
``test_target_range``               pass    243    Bias -0.2, +1.6 and +0.6 mm, standard
                                                   deviation 11.0, 10.7 and 10.2 mm at 20,
                                                   100 and 180 m (110, 110 and 100 trials)
``test_target_latency``             pass    184    Worst 3,698 cycles from the final zoom
                                                   shot to the last beat, no late trigger
                                                   in 1,280 interleaved triggers
``test_target_isolation``           pass    228    72 echo beats, none different, no shot
                                                   over ``G``
``test_target_flood``               pass    115    Ambient +2.15% over 128 samples (spread
                                                   9.33%), range bias +1.0 mm, standard
                                                   deviation 16 mm over 128 trials
``test_commit_in_flight``           pass    158    Coarse shots 128, 128, 128, then 96,
                                                   zoom shots 128 then 64
``test_close_echoes``               xfail   107    Resolved 31, 33 and 30 pairs at one, two
                                                   and three bins, 2 one-bin pairs reported
                                                   as the near echo alone
``test_four_groups``                pass    95     96 trials, the weakest target
                                                   coarse-only in each, mean error +0.1 mm
``test_flood_second_echo``          xfail   107    Second echo missing in 11 of 96 trials,
                                                   intensity ratio 1.13 (spread 0.42) over
                                                   the other 85
``test_flood_second_echo_strong``   pass    105    None missing in 96 trials, ratio of mean
                                                   intensities 1.598 (95.75 and 152.96)
                                                   against 1.75, 8.7% under
``test_stop_mid_run``               pass    74     Columns 0 to 3 delivered by two
                                                   zoom-only periods
``test_xt_region_target``           pass    81     64 trials, mean error +1.1 mm
``test_laser_never_idles``          pass    243    2,304 interleaved triggers, none late
``test_false_echo_quiet``           pass    255    No false echo in 320 channel-columns
                                                   (2 allowed)
``test_false_echo_bright``          pass    126    No false echo in 192 channel-columns
                                                   (1 allowed)
``test_few_columns``                pass    217    880, 400 and 160 triggers per column at
                                                   one, two and three columns
``test_column_count_change``        pass    197    17 columns
``test_dsp_worst_column``           pass    123    Worst 16,495 of 28,672 cycles
``test_strongest_100m``             pass    121    Target strongest in 128 of 128
                                                   channel-columns
``test_xt_glass_calibrate``         pass    141    10 columns
``test_xt_near_target``             pass    34     Target found in 25 of 25 channel-columns
``test_xt_frozen``                  pass    167    5 columns with adaptation off
``test_xt_ranges``                  xfail   113    170 m target at 20 Mcps missed in 6 of
                                                   its 16 channel-columns
``test_xt_large_mu``                pass    199    Largest weight 2,837
``test_counter_clear``              pass    102    Two clears, counters as the model
``test_retro_saturation``           pass    470    Bin at 4,095, one echo within one bin,
                                                   flagged saturated
``test_quiet_scene``                pass    64     3 columns, no target missed
``test_flood_all``                  pass    93     7.00 kept per channel and shot in both
                                                   engines (21.01 offered)
``test_flood_eight``                pass    70     9.83 kept per channel and shot (21.05
                                                   offered)
``test_flood_one``                  pass    41     One channel flooded
``test_trigger_cycle_event``        pass    50     253 shots with a stamp in the trigger
                                                   cycle, one at a column boundary
``test_bank_swap_same_bin``         pass    53     3 columns
``test_commit_on_boundary``         pass    132    Three variants aligned with a strobe,
                                                   5 columns of 128 shots
``test_host_stall_drop``            pass    178    Columns 2 and 3 dropped and counted,
                                                   7 boundaries held about 1,800 cycles
                                                   for the DSP, none inside a period
``test_stop_abort_reenable``        pass    103    Columns 2 and 3 lost at the abort and
                                                   counted in ``COL_DROPS``, 0, 1, 4 and 5
                                                   delivered
``test_reset_mid_traffic``          pass    54     2 columns after the reset
``test_pre_gate_ambient``           xfail   34     +6.01% over 16 samples (spread 8.95%)
``test_pre_gate_ambient_wide``      pass    61     +0.18% over 96 samples (spread
                                                   12.48%), -19.08% without entry records
``test_flood_echo_live_floor``      pass    56     Echo found in 32 of 32 channel-columns,
                                                   none under the live floor
``test_clear_many_columns``         pass    68     8 columns, 370 to 375 truncations each
``test_context_in_flight``          pass    50     Shots per column 64, 96, 96
``test_stop_disable_channel``       pass    54     Every column delivered
``test_bright_saturated_echo``      pass    78     Echo flagged saturated
``test_late_gate``                  pass    30     No echo before the gate
``test_commit_enable_in_clear``     pass    12     Commit taken with ``COLUMNS`` = 3,
                                                   columns of 90 + 86 shots on addresses
                                                   0, 1, 2 and 0, ``STATUS`` 0x10132
                                                   (running) in the first cycle after the
                                                   clear
==================================  ======  =====  ========================================

``test_commit_enable_in_clear`` was run on the build that added the
``PORT_ERR`` check of section 2.3, one test at a time on a machine shared
with layout runs, and so were ``test_quiet_scene``, ``test_min_period``,
``test_reset_mid_traffic``, ``test_commit_below_min``,
``test_commit_in_clear``, ``test_apb_counter_switch`` and
``test_apb_counter_settled``, which passed again with that check. In
``test_apb_counter_switch`` the model counted errors in 498 shots and
``IRQ_RAW.PORT_ERR`` read 1, and in ``test_quiet_scene`` both were 0. The
time is the wall time of the test alone.

The runs at 8 channels are listed below. ``test_slot_reuse_dsp_tail`` and
``test_abort_zoom_tail`` were run alone, on one worker of a shared machine,
on the build that added them. Their times include the start of the
simulator. ``test_abort_zoom_sweep`` and the four job-start abort tests
were run later, two at a time on a shared and loaded machine, and their
times are those of the simulation alone. Three earlier runs of the four
job-start tests, two of them on seeds 155 to 158, took 69 to 149 seconds
each and gave the same outcomes. ``test_abort_xt_calibration`` was run with
the other 8-channel tests, two at a time, and its time is that of the
simulation alone.

==================================  ======  =====  ========================================
Test                                Result  Time   Figures from the log
                                            (s)
==================================  ======  =====  ========================================
``test_xt_long_glass``              pass    300    No near echo in 800 channel-columns
                                                   after calibration
``test_xt_wide_object``             xfail   436    Object found on 2 to 6 of 8 channels
                                                   per column, 3 in the last
``test_quiet_scene``                pass    26     3 columns
``test_flood_one``                  pass    18     16.00 kept per shot (20.88 offered)
``test_stop_abort_reenable``        pass    41     Two columns lost at the abort and
                                                   counted, 0, 1, 4 and 5 delivered
``test_host_stall_drop``            pass    76     Columns 2 and 3 dropped and counted,
                                                   no trigger late during the stall
``test_counter_clear``              pass    40     6 columns
``test_xt_glass_calibrate``         pass    56     10 columns
``test_close_echoes``               xpass   45     Resolved 9, 9 and 6 pairs at one, two
                                                   and three bins, no failure
``test_four_groups``                pass    46     24 trials, the weakest target
                                                   coarse-only in each, mean error +0.3 mm
``test_flood_second_echo``          xfail   40     Second echo missing in 5 of 24 trials,
                                                   intensity ratio 1.24 (spread 0.35) over
                                                   the other 19
``test_flood_second_echo_strong``   pass    33     None missing in 24 trials, ratio of mean
                                                   intensities 1.659 (99.58 and 165.17)
                                                   against 1.75, 5.2% under
``test_retro_saturation``           pass    243    Bin at 4,095, one echo within one bin,
                                                   flagged saturated
``test_stop_mid_run``               pass    32     Columns 0 to 3 delivered
``test_xt_region_target``           pass    37     No failure
``test_slot_reuse_dsp_tail``        pass    40     16 columns, slots 1, 0, 2, 3 in turn, no
                                                   commit waits, 29 to 32 echoes per column,
                                                   DSP work at most 4,159 of 6,293 cycles,
                                                   5,519 cycles at the least from the last
                                                   record of a slot's previous column to
                                                   the strobe that rewrites the slot
``test_abort_zoom_tail``            pass    17     Abort at cycle 28,676, last record of
                                                   column 1 at 28,776. Column 1 dropped
                                                   whole, columns 1 to 4 counted
                                                   (``COL_DROPS`` 4)
``test_abort_zoom_sweep``           pass    105    Pairs 36 and 46 and 0, 30 and 60 cycles
                                                   after the last zoom read drop the column,
                                                   90, 120, 160 and 240 cycles deliver it
                                                   whole. 45 columns started, 13
                                                   delivered, ``COL_DROPS`` 32
``test_abort_first_zoom_job``       pass    83     17 aborts, column dropped whole each
                                                   time with a dropped end record. Pairs
                                                   38 to 47 of the job carried the drop
                                                   flag at the scheduler for offsets -8
                                                   to +1, and for +2 to +8 the next job
                                                   from entry pair 0 to 6. 68 columns
                                                   started, 0 delivered, ``COL_DROPS`` 68
``test_abort_last_zoom_job``        pass    83     17 aborts, column dropped whole each
                                                   time. Pairs 38 to 47 flagged for -8
                                                   to +1, no zoom beat flagged from +2
                                                   on. ``COL_DROPS`` 68 of 68
``test_abort_first_coarse_job``     pass    86     17 aborts, the run's first column
                                                   delivered whole and equal to the model
                                                   each time. 68 columns started, 17
                                                   delivered, ``COL_DROPS`` 51
``test_abort_last_coarse_job``      pass    92     As ``test_abort_first_coarse_job``
``test_abort_xt_calibration``       pass    5      Both aborts 3 cycles after bin pair 200
                                                   of channel 3, drop from that job on.
                                                   Pending: command taken by column 3,
                                                   weights zero, calibration running.
                                                   Calibrated: column 8 left the weights
                                                   of column 7, a clean end would have
                                                   moved all 8 channels. 8 columns
                                                   delivered, ``COL_DROPS`` 5
``test_min_period``                 pass    3      No late trigger of 290 interleaved,
                                                   ``OVERRUNS`` 0, ``OVERRUN`` low,
                                                   ``LASER_IDLE`` unchanged, DSP work at
                                                   most 4,159 of 6,293 cycles, four
                                                   echoes on every channel
==================================  ======  =====  ========================================

``test_min_period`` at 8 channels was run alone on the build that added it
to ``test_top_8ch``, and its time is the wall time of the test alone. At
0.6 photons per shot and target it passed every check but the four echoes
on every channel, which 7 of 7 columns missed (22 to 29 echoes of 32), so
the targets were made as bright as an 84-shot pass.

The host-variant suite (``dv/host``, 8 channels) is listed below.
``test_axil_register_map`` and ``test_ring_stall_drops`` failed on their
first run and passed after the test fixes described below them.

==================================  ======  =====
Test                                Result  Time
                                            (s)
==================================  ======  =====
``test_error_data_write``           pass    88
``test_error_export_data``          pass    44
``test_error_export_descriptor``    pass    46
``test_error_export_writeback``     pass    45
``test_error_status_writeback``     pass    70
``test_error_descriptor_read``      pass    71
``test_error_used_descriptor``      pass    53
``test_error_export_used``          pass    24
``test_ring_stall_drops``           pass    47
``test_run_cleared``                pass    59
``test_reset_mid_burst``            pass    20
``test_export_drops``               pass    31
``test_export_mask_change``         pass    24
``test_export_histograms``          pass    22
``test_records_in_order``           pass    33
``test_axil_register_map``          pass    0.2
``test_axil_handshakes``            pass    0.1
==================================  ======  =====

``test_axil_register_map`` still expected the register map before the zoom
path. It now expects ``zradius`` = 4 in ``PEAK``, the zoom template reset of
section 6 of the interface specification and the ``WALK`` words at
``0x180`` to ``0x19C``, and takes ``0x1A0`` as its unmapped address in that
range. ``test_ring_stall_drops`` gave three record descriptors and looked
for two dropped columns once seven columns had started, but with records
leaving three periods after the coarse pass only one column had been
dropped by then. It now waits for nine columns.

The DMA error tests of section 3.3 were run at revision ``c539627`` with the
rest of ``dv/host`` (``pytest dv/host -n 3``, which ``make test`` includes)
on a shared machine. All 44 tests of the folder passed, and the error tests
among them are listed below. Some failed on their first runs and passed
after the test fixes described below the table.

==========================================  ======  =====
Test                                        Result  Time
                                                    (s)
==========================================  ======  =====
``test_dma_error_random_0``                 pass    16
``test_dma_error_random_1``                 pass    20
``test_dma_error_random_2``                 pass    40
``test_dma_error_random_both_0``            pass    18
``test_dma_error_random_both_1``            pass    23
``test_dma_error_data_first``               pass    10
``test_dma_error_data_middle``              pass    10
``test_dma_error_data_last``                pass    10
``test_dma_error_status_middle``            pass    10
``test_dma_error_descriptor_in_flight``     pass    10
``test_dma_error_second_error``             pass    10
``test_dma_error_descriptor_then_status``   pass    10
``test_dma_error_descriptor_waiting``       pass    10
``test_dma_error_record_long``              pass    13
``test_dma_error_export_sending``           pass    8
``test_dma_error_export_status_sending``    pass    4
``test_dma_error_descriptor_beats``         pass    9
``test_dma_error_both_rings``               pass    8
==========================================  ======  =====

The address check first took the cycle of the memory's address handshake,
which comes long after the address is presented while the memory works
through earlier bursts, and reported an export burst 10 cycles after an
error. It now takes the cycle in which the address was first presented.
A random error on a write-back could also fall on a later use of a
descriptor that had already been returned once in the same episode, so
dropped jobs are now found from the data written after the last ``OKAY``
write-back of each descriptor. The random tests with errors on both rings
first reported export data addressed after a failed export descriptor read,
which the specification allows for the export before it, and the check now
leaves those out.

The random episodes were also run on 18 further seeds (600 to 617, six
episodes each, every third seed with an error on each ring at once) through
a scratch pytest file that is not part of the suite. On seed 605
``EXP_BUSY`` stayed set for good. The cause was the test, which turned the
delay line on while a write was in flight, so ``bk_axi_delay`` held that
write's response until the next last beat and one response of the export
ring was always outstanding. The random tests now set the latencies before
the rings start, and every later change is between nonzero values. All 18
seeds then passed, and so did 12 more (700 to 711) with four echoes per
channel, read latencies up to 600 cycles, response latencies up to 900
cycles and backpressure 0.5 on every third seed.

The three reset tests and the two ``EXP_TAIL`` tests of section 3.3 were
added later and run at revision ``6afccf5`` with ``pytest
dv/host/test_dma_errors.py -n 2`` (part of ``make test``) on a shared machine
under a load average near 28, together with the 21 error tests above, and
all 26 passed. The times of the five new tests, from the time
log of ``BK_TIME_LOG``, are listed below. The rest of ``dv/host`` and the
instrumented suite of ``make coverage`` were not run again.

==========================================  ======  =====  =====
Test                                        Result  Wall   CPU
                                                    (s)    (s)
==========================================  ======  =====  =====
``test_dma_error_reset_data``               pass    47     39
``test_dma_error_reset_descriptor``         pass    43     37
``test_dma_error_reset_read_ahead``         pass    41     34
``test_dma_error_tail_back_answered``       pass    27     24
``test_dma_error_tail_back_on_bus``         pass    27     23
==========================================  ======  =====  =====

The reset tests after an export data error and after a failed record
write-back were added later and run at revision ``c0a2132`` with ``pytest
dv/host/test_dma_errors.py -k reset -n 2`` on a shared machine under a load
average near 17, together with the three reset tests above, and all five
passed. Their times, from the time log of ``BK_TIME_LOG``, are listed below.
The other 23 tests of the file, the rest of ``dv/host`` and the instrumented
suite of ``make coverage`` were not run again.

==========================================  ======  =====  =====
Test                                        Result  Wall   CPU
                                                    (s)    (s)
==========================================  ======  =====  =====
``test_dma_error_reset_data``               pass    24     11
``test_dma_error_reset_descriptor``         pass    23     11
``test_dma_error_reset_read_ahead``         pass    20     9
``test_dma_error_reset_export_data``        pass    21     10
``test_dma_error_reset_writeback``          pass    17     14
==========================================  ======  =====  =====

``test_dma_error_reset_record_top`` and ``test_dma_error_reset_export_used``
were added later and run with ``pytest dv/host/test_dma_errors.py -n 2``
on a shared machine under a load average near 9, together with the other
32 tests of the file, and all 34 passed. The times of the two new tests,
from the time log of ``BK_TIME_LOG`` in a second run of the two alone, are
listed below. The rest of ``dv/host`` and the instrumented suite of ``make
coverage`` were not run again.

==========================================  ======  =====  =====
Test                                        Result  Wall   CPU
                                                    (s)    (s)
==========================================  ======  =====  =====
``test_dma_error_reset_record_top``         pass    19     17
``test_dma_error_reset_export_used``        pass    14     12
==========================================  ======  =====  =====

No failure is open in the design. ``test_stop_abort_reenable`` passes at
both widths now that ``COL_DROPS`` counts the columns lost at an abort.
``test_four_groups`` passes at both widths. Its earlier failure (column 1,
channel 4, echo 1 the 20 m zoom echo in the design and the 160 m one in the
model, both of intensity 138) came from a build made before the range
estimator ranked echoes on ``F``. A difference in the records is now
reported with the index of every differing beat, so two swapped echoes show
as two beats.

``test_retro_saturation`` requires the saturated flag on the
retroreflector's echo again. The return lands in one 2 LSB zoom bin in
every shot, and the box zoom template gives equal filter outputs on that
bin and its neighbours, of which the peak rule keeps the first. A zoom peak
is flagged saturated when its bin or either neighbour is saturated, so the
reported echo carries the flag.

The weak second echo of ``test_flood_second_echo`` sees about 17 live shots
in its bin, because the first echo and the 20 Mcps flood keep most shots
dead at that point. On the model alone, 16% of trials miss it, and scoring
only the trials that find both gives a mean ratio near 1.10 where the ratio
of the mean filter outputs is 0.994. The test stays an expected failure.
``test_flood_second_echo_strong`` checks the same requirement with a second
echo of 1.75 photons per shot, taken from a model study of 1,920 trials on
seeds other than the test's. At 1.5, 1.75 and 2 photons the model missed
the second echo in 21, 5 and 5 trials, and the ratio of mean intensities
was 1.8%, 4.4% and 10.2% under the truth. A stronger echo takes live shots
from its own bin, so it is read lower and is missed no less often. No
strength was found at which the model never misses it, so the test can
fail on a rare miss that the model shares.

``test_host_stall_drop`` held ``tready`` low for five columns, which no
longer fills the record buffer now that records leave three periods after
the coarse pass, so no column was dropped. The stall now lasts eight
columns. Its first run at 32 channels also required no late trigger during
the stall and found four period boundaries held by about 1,800 cycles
(cycles 68,072, 84,665, 101,261 and 117,854). The same run without the
stall holds the same boundaries by the same amounts, because at 64 + 64
shots and 32 channels the DSP work of a period outlasts its shots. The check
now excludes the first trigger of a period.

The five expected failures were run once each on the RTL of revision
``acc2cf2``, two at a time with pytest on a shared machine, and
``test_xt_near_target`` passed on the same RTL. Each failed on
``TargetMiss`` alone, so every record, counter and weight equalled the model
and no assertion fired.
``test_pre_gate_ambient`` read +5.03% over 16 samples (spread 7.26%), so its
standard error is near 1.8% and the 5% check on their mean is too weak to
decide. ``test_pre_gate_ambient_wide`` makes the same measurement on 96
samples and passed at +0.05%, and ``test_flood_second_echo_strong`` passed
at a ratio of mean intensities of 1.598 against 1.75. A copy whose
scoreboard changed one bit of one expected echo beat failed
``test_close_echoes`` on that beat. ``test_close_echoes`` passed at 8
channels on the earlier build, where it has 9 one-bin pairs instead of 33,
and is not run there.

``test_abort_zoom_tail`` first failed with data. Column 1 left in part,
with a header count of 24 and two of the four echoes of channel 7, and its
remaining zoom echo on channel 7 was 25/16 LSB from the model's. The peak
detector takes a job's drop flag from its first beat and skips the bins of
later dropped beats, and the abort marked the beats of channel 7's last zoom
job from pair 9 on. The core now drops at the range estimator every job whose
first item arrives while an aborted period is in flight, so a job cut in two
at the peak detector ends its column with a dropped end record
(``a_split_job_dropped``).

The register-bus tests (``test_top_bus`` and ``test_host_bus``) were run
one at a time with ``pytest -n 1``, then each group once with ``-n 2``, at
lower priority on a machine shared with layout runs. The host-attached group
gave 4 passed. The sensor-die group first gave 3 passed and 2 failures, in
which the hold assertion of the read data in ``bk_host`` stopped both
counter tests a few cycles after the first ``CNT_SEL`` write that followed
a counter read. That assertion did not allow for the counter registers,
which are sampled as their data leave, and it now exempts them. The group
then gave 5 passed. The whole of ``dv/host/test_host_variant.py`` was also run once on
two workers (34 passed in 173 s). The times below are those of pytest for
each test alone, with the model already built. The two counter tests were
not timed alone after the assertion was changed. The two
``*_status_idle_commit`` tests were added later and run alone in the same way
at 8 channels. In both, the first idle cycle came 926 cycles after the last
column-done strobe of every stopped run and 6,153 cycles after that of every
aborted run, so the first passes covered every cycle from four before to
four after it.

==================================  ======  =====
Test                                Result  Time
                                            (s)
==================================  ======  =====
``test_apb_write_read``             pass    2.4
``test_apb_reset_edges``            pass    2.7
``test_apb_weight_fetch``           pass    10.1
``test_apb_counter_switch``         pass    -
``test_apb_counter_settled``        pass    -
``test_axil_same_register``         pass    1.6
``test_axil_read_hold``             pass    1.7
``test_axil_page_switch``           pass    1.8
``test_axil_random_cycles``         pass    1.8
``test_apb_status_idle_commit``     pass    6.2
``test_axil_status_idle_commit``    pass    16.0
==================================  ======  =====

The zoom-plan checks of section 2.1 (checks 9 and 10) were run, after they
were added, on the tests listed below, one at a time with pytest under a
shared load. ``H`` marks the host-attached variant. The table gives the
plans compared at the peak detector, the valid windows among them, the plans
left out after an abort and the zoom shots whose ingress plans were
compared. Every compared plan equalled the model, and the dropped jobs left
empty plans. ``test_close_echoes`` failed only its own check (known issue
6). ``test_apb_register_fields``, ``test_trigger_low_in_reset``,
``test_apb_write_read``, ``test_axil_read_hold`` and the 18 tests of
``test_scoreboard_model.py`` also passed. The other top-level tests, the
instrumented suite and the gate-level run were not run with these checks.

================================  ========  ======  ========  ========  ========  ========
Test                              Channels  Result  Compared  Valid     Left      Zoom
                                                    plans     windows   out       shots
================================  ========  ======  ========  ========  ========  ========
``test_quiet_scene``              32        pass    96        84        0         252
``test_four_groups``              32        pass    96        288       0         384
``test_close_echoes``             32        xfail   96        126       0         384
``test_stop_abort_reenable``      32        pass    191       120       1         336
``test_reset_mid_traffic``        32        pass    64        56        0         168
``test_xt_region_target``         32        pass    64        0         0         256
``test_column_count_change``      32        pass    544       544       0         1428
``test_commit_in_flight``         32        pass    224       196       0         720
``test_bright_saturated_echo``    32        pass    64        56        0         256
``test_retro_saturation``         32        pass    32        3         0         84
``test_abort_zoom_tail``          8         pass    40        72        0         62
``test_slot_reuse_dsp_tail``      8         pass    128       384       0         464
``test_abort_first_coarse_job``   8         pass    534       810       10        578
``test_abort_last_coarse_job``    8         pass    526       1144      18        799
``test_abort_first_zoom_job``     8         pass    544       813       0         510
``test_abort_last_zoom_job``      8         pass    544       809       0         561
``test_abort_zoom_sweep``         8         pass    357       645       3         563
``test_abort_batch_slot``         8         pass    167       0         1         385
``test_abort_xt_calibration``     8         pass    102       75        2         243
``test_records_in_order``         8 H       pass    56        49        0         224
``test_error_data_write``         8 H       pass    136       119       0         544
``test_dma_error_data_middle``    8 H       pass    104       91        0         377
================================  ========  ======  ========  ========  ========  ========

The four tests that check a channel past the last one in ``XT_WSEL``, a W1C
in the cycle of its event with W1 and W1C bits under byte strobes, ring
registers written while the ring is busy, and the outputs in the first reset
cycle were run on the revision that added them, each alone with ``pytest
-n 1`` at lower priority on a machine shared with layout runs. All four
passed on their first run of the final code, and the times below are those
of pytest for the test call, with the model already built. In
``test_apb_weight_past_last`` channels 8, 15 and 31 read ``0x80000000`` at
taps 0, 2 and 15, while channels 0 and 7 held nonzero weights at the same
taps (-62 to +668 LSB of Q1.14). In ``test_irq_clear_event_cycle`` the
write-back was answered 48 cycles after its status beat and ``o_irq`` rose
in the next cycle. ``REC_DONE`` stayed set after a W1C from 4 to 1 cycles
before that rise and was cleared from the rise to 2 cycles after it. The
model tests (``dv/model/test_model.py``, 75 passed) were run again for the
absent-channel rule of the model's weight read.

==================================  ======  =====
Test                                Result  Time
                                            (s)
==================================  ======  =====
``test_apb_weight_past_last``       pass    4.3
``test_irq_clear_event_cycle``      pass    16.3
``test_ring_geometry_busy``         pass    10.4
``test_reset_first_cycle``          pass    6.0
==================================  ======  =====

The unit clear sweeps passed at revision ``f1e567e``. The unit rows below
are of a later run on the same unit RTL, each sweep alone at lower priority
on a machine shared with layout runs, whose revision is not recorded.
``test_irq_port_err_again`` ran at revision ``f02d2d9``, which added it. The
unit times are those of the simulator for the sweep, and the top-level times
those of the simulator for the test. The last column gives the first
clear that drops the swept increment. In the unit runs it is counted from
the event's arrival at the unit port (``n`` for ingress, ``t`` for an offer),
from the ``o_upd`` cycle ``u`` of a kept event, and from the marker ``m``
that ends a truncated shot. At the top level it is the access phase of the
``CNT_CLEAR`` write, counted from the TDC port event, or from the next
trigger for the order error and the truncation. The offered and accepted
cycles of the admission unit are those its specification gives, and the
others are only observed. In the ingress sweep ``o_port_err`` rose 3 cycles
after the arrival of the error.

============================  ==========  ======  ========  ===========================
Test                          Build       Result  Time (s)  First dropping clear
============================  ==========  ======  ========  ===========================
``counter_clear_sweep``       ingress 32  pass    0.7       order and port ``n + 3``,
                                                            channel 5 and reference
``counter_clear_sweep``       ingress 8   pass    0.5       the same
``counter_clear_sweep``       admit 16    pass    10.0      offered ``t + 3``, accepted
                                                            ``u + 1``, not kept
                                                            ``t + 4``, truncated
                                                            ``m + 11``
``counter_clear_sweep``       admit 4     pass    6.9       the same
``test_counter_clear_sweep``  top 8       pass    6.1       offered +5, accepted +6,
                                                            port +3, order +3, not
                                                            kept +6, truncated +13,
                                                            each at its ``I``
``test_irq_port_err_again``   top 8       pass    2.9       -
============================  ==========  ======  ========  ===========================

The top-level row of ``test_counter_clear_sweep`` and the tests below ran
at revision ``517c494``, each with pytest (``-n 2``) on a machine shared
with layout runs, and the times are those of the simulator for the test.

================================  ===========  ======  ========
Test                              Build        Result  Time (s)
================================  ===========  ======  ========
``test_counter_clear_sweep``      top 8        pass    6.1
``test_apb_read_after_clear``     top 8        pass    2.1
``test_axil_read_after_clear``    host 8       pass    4.2
``test_rate_limit_empty_bucket``  top 8        pass    16.8
``test_rate_limit_empty_bucket``  top 32       pass    40.7
``test_reset_short``              top 8        pass    5.2
``test_reset_short``              top 32       pass    29.8
``test_reset_short``              host 8       pass    20.8
``test_reset_mid_traffic``        top 32       pass    18.8
``test_reset_mid_burst``          host 8       pass    8.7
================================  ===========  ======  ========

The checks of the column address and the overrun flag (sections 2.2 and
2.4) were run, after they were added, on the tests below, one at a time with
pytest under a shared load. ``H`` marks the host-attached variant, which
reads ``OVERRUNS`` and ``IRQ_RAW`` when it finishes through the DMA checks.
The table gives the periods of each test and the periods whose first
trigger was checked at the port or left to the rate limit. Every header,
job descriptor and column-done strobe carried the model's address and a
clear overrun flag, and ``OVERRUNS`` read 0 with ``OVERRUN`` low in every
test. ``test_apb_status_idle_commit`` (8 channels), which does not run the
end-of-test checks, ``test_scoreboard_model.py`` (27 passed) and
``dv/model/test_model.py`` (78 passed) also passed. The other tests, the
instrumented suite and the gate-level run were not run with these checks.

================================  ========  ======  =======  =======  ========
Test                              Channels  Result  Periods  Checked  Rate
                                                                      limit
================================  ========  ======  =======  =======  ========
``test_column_count_change``      32        pass    19       15       0
``test_stop_abort_reenable``      32        pass    10       0        0
``test_commit_every_boundary``    32        pass    7        3        0
``test_stop_mid_run``             32        pass    6        2        0
``test_few_columns``              32        pass    24       8        4
``test_min_period``               32        pass    9        5        0
``test_reset_mid_traffic``        32        pass    6        0        0
``test_commit_in_flight``         32        pass    9        5        0
``test_commit_on_boundary``       32        pass    9        5        0
``test_stop_disable_channel``     32        pass    9        1        0
``test_min_period``               8         pass    9        5        0
``test_abort_zoom_tail``          8         pass    5        3        0
``test_slot_reuse_dsp_tail``      8         pass    18       14       0
``test_abort_zoom_sweep``         8         pass    45       27       0
``test_records_in_order``         8 H       pass    9        5        0
``test_ring_stall_drops``         8 H       pass    14       10       0
================================  ========  ======  =======  =======  ========

The periods not counted in the last two columns are the first two of each
run and the zoom-only periods of a stop. The four left to the rate limit in
``test_few_columns`` are those of the run at one column, where every shot
fires the same address.

``test_host_32ch`` and ``test_top_8ch_lanes8`` were run on the revision that
added them, each test alone with ``pytest -n 1`` at lower priority on a
machine shared with layout runs, and all three passed. The times below come
from the time log of ``BK_TIME_LOG``. The 32-channel host model was built
first for ``test_axil_register_map``, which took 107 CPU-seconds with the
build and 111 with coverage, so the two host times are those of the test
alone. The time of ``test_xt_glass_lanes`` includes the build of its model.
Each test was then run once more with coverage, as ``make coverage`` runs
it. With coverage the three tests and their two models take 5.3
CPU-minutes. ``test_records_in_order``, ``test_latency_full_mask`` and
``test_dma_error_tail_back_on_bus`` passed again at 8 channels. The rest of
the suite and ``make coverage`` were not run.

============================  ================  ======  ========  =======  ========
Test                          Build             Result  Wall (s)  CPU (s)  CPU (s),
                                                                           coverage
============================  ================  ======  ========  =======  ========
``test_latency_full_mask``    host 32           pass    33        33       42
``test_records_in_order``     host 32           pass    39        38       54
``test_xt_glass_lanes``       top 8, 8 lanes    pass    42        76       111
============================  ================  ======  ========  =======  ========

At 32 channels ``test_latency_full_mask`` landed 160 of 160 exports of five
columns, each equal to the model, with ``EXP_DROPS``, ``REC_DROPS`` and
``COL_DROPS`` 0 and at most 7 beats held in the delay line.
``test_records_in_order`` landed seven columns of 29 beats in order through
five descriptors. In ``test_xt_glass_lanes`` the DSP time was 11,784 cycles
in the two coarse-only periods of the start and 13,445 in every period with
both passes, against a ``W`` of 6,293 at 32 lanes and a shortest period of
18,816 cycles at 84 + 84 shots. The calibration columns gave 8 glass echoes
and the later columns none, every column held 8 zoom echoes, and the largest
weight was 523. Every record, counter and weight equalled the model.

The same test was also run once outside the suite on the 32-lane build of 8
channels, with ``BK_MAC_LANES`` set to 8. It failed only its check of the
DSP time, at 4,159 cycles in the periods with both passes (3,375 in the
start), and every record, counter and weight equalled the model, with the
same largest weight and the same ``LASER_IDLE`` (17,999).

6 Not covered
=============

The items below are not checked by these tests.

* The reference zoom histogram, which is read but not streamed, except
  through the reference time in the records.
* A header, a job or a column-done strobe with the overrun flag set, and
  ``OVERRUNS`` above 0. No legal setting holds a boundary at the top level
  (section 2.4), so every flag is predicted 0, and only the sequencer's
  unit test ``boundary_hold`` produces a held boundary. A build with fewer
  MAC lanes, where a hold depends on DSP timing that the model does not
  carry, is not tested at the top level.
* The order of the shots in a period whose passes differ in length. Only
  equal passes are checked for alternation here, and the unit testbench of
  the sequencer checks the rest.
* The 8-channel configuration beyond the tests of ``test_top_8ch``.
* A sensor-die build with fewer than 32 MAC lanes beyond
  ``test_xt_glass_lanes`` at 8 lanes. A build of 16 lanes is not run.
* The host-attached variant at 32 channels beyond the two tests of
  ``test_host_32ch``.
* A context slot rewritten while beats of its previous column are still in
  the DSP path. The slot taken at a strobe belongs to the zoom column of the
  bank that the strobe waits for, and that column's zoom jobs run first in
  the bank's DSP work. Its last record therefore leaves the range estimator
  well before the strobe, 5,519 cycles at the least in
  ``test_slot_reuse_dsp_tail``, where both passes are at ``PASS_MIN`` and
  dither is off. Only the unit test ``ctx_held_to_close`` of the sequencer
  holds a slot behind a late bank clear.
* The cycle in which a job starts at the peak detector. The testbench has
  no tap at its input, so the job-start abort tests take it as 44 cycles after the
  job's first range pair leaves the DSP scheduler, and whether an abort cut
  a job at the peak detector itself is not observed. Only the outcome of
  each column and the drop flags at the scheduler's output are checked.
* The plan of a coarse job that an abort may have cut at the peak detector
  (section 2.1, check 9).

The kept events of a shot are found by splitting each channel's update
stream, because an update carries no shot tag. When a later shot's first
event has the bin of an earlier shot's next event, two splits can explain the
same stream. The truncation stream must then match as well, and the split
that is kept satisfies every rule, but it need not be the one the design
took.

7 Targets
=========

The targets of the requirements are measured at 128 coarse and 128 zoom
shots per column with dither on, using the 32 channels as parallel trials,
by the top-level tests of ``make test``. Each test writes its figures to ``build/top/figures`` and logs them on one
line that starts with ``FIGURE`` and the test's name, followed by the
figures in JSON. A missed limit fails the test.

The truth of a range is the distance of the stimulus. The Monte Carlo places
range bin 0 at the emission, ``HIST_START + 1024`` LSB after the trigger,
and the reference pulse 512 LSB after ``REF_START``. The target tests
therefore write every channel's offset register with
``16 (HIST_START + 1024 - REF_START - 512)`` (4,096 at the reset values),
as a calibration would, so the range field reads the round-trip time. An
echo within 1 m of the truth counts as the target's, and a trial without one
fails the test.

The measurements and their limits are listed below.

================================  ==========================  ================
Measurement                       Test                        Limit
================================  ==========================  ================
Range bias at 20, 100 and 180 m   ``test_target_range``       2 cm
Range standard deviation          ``test_target_range``       3 cm
Corrected ambient at 20 Mcps,     ``test_target_flood``       5% of truth
mean over at least 100 trials
(spread reported)
Range bias at 100 m, 20 Mcps      ``test_target_flood``       5 cm
24 channels beside 8 blinded      ``test_target_isolation``   bit-identical
Laser idle with both passes       ``test_target_latency``     none
Last record after the final       ``test_target_latency``     9,600 cycles
zoom shot                                                     (150 us)
================================  ==========================  ================

The corrected ambient is taken from the counts that the design read for
each coarse job, through the model's pile-up correction, as in
``test_pre_gate_ambient_wide``. In ``test_target_isolation`` the 24 channels
never offer more than ``G`` events in a shot, which the test checks from the
offered events of every shot of both passes.

8 Unit testbenches
==================

The hardest units have testbenches of their own, which drive the unit's
ports from cocotb and compare against the reference model or a model of the
unit's rules. Each unit specification describes its testbench in detail. The
suites are listed below.

=====================  ======================  ================================
Suite                  Unit                    Checks
=====================  ======================  ================================
``dv/unit/ingress``    ``bk_ingress``, 32 and  Entry records, trigger-cycle
                       8 channels              attribution, order and port
                                               counters, a clear swept around
                                               an error, zoom shots and
                                               disabled lanes, random shots
                                               against the model, reset
``dv/unit/admit``      ``bk_admit``, 16 and 4  Every output word against the
                       channels per engine     cycle model, prefix, guarantee,
                                               pool and cap under floods,
                                               ``G`` sweep, quantum, shot
                                               markers, full FIFOs, budget
                                               drops, counters and
                                               ``CNT_CLEAR``, a clear swept
                                               around each counter's
                                               increment, random traffic
``dv/unit/hist``       ``bk_hist`` (16 and 4   Init sweep, hot bins and
                       channels),              same-word runs across bank
                       ``bk_ref_hist``, the    swaps, saturation, reset, and
                       forwarding proof        the proof harness in simulation
                       harness
``dv/unit/seq``        ``bk_shot_seq``, six    Spacing and dither, interleave,
                       builds of the rate      held boundaries, context
                       limit and the long-run  binding, stop and abort in
                       wrapper                 every phase, resets of one
                                               cycle, rate limit at one
                                               to three columns, with an
                                               empty bucket and at unequal
                                               passes, no idle over two
                                               sweeps, the sequence number
                                               past 2^16 columns with two
                                               columns lost across the wrap
``dv/unit/dsp``        ``bk_dsp_sched``, 8     Job order and beat contents,
                       and 32 channels         backpressure, release wait,
                                               abort, reset
``dv/unit/pileup``     ``bk_pileup``, the      Logarithm against float64 on a
                       CORDIC lane             grid, at random and over every
                                               operand pair, photon
                                               histograms, arithmetic limits,
                                               throughput, ambient bias,
                                               reference jobs, reset
``dv/unit/mac``        ``bk_mac_array`` (32,   Matched-filter, block-FIR and
                       8 and 2 lanes),         adaptation shapes, extreme
                       ``bk_mac_arb`` and      operands and guard bits, grant
                       ``bk_mfilt`` (32 and 8  rules of the arbiter, filter
                       lanes)                  jobs on an array shared with the
                                               canceller, reset
``dv/unit/xtalk``      ``bk_xtalk`` on the     Every output beat and weight
                       arbiter, three builds   against the model, random
                                               columns, glass scene against
                                               the float64 NLMS, large step,
                                               freezes, one adapting channel,
                                               disabled channels,
                                               zoom jobs passed through,
                                               backpressure, reset in a coarse
                                               job and at five cycles of the
                                               adaptation batch
``dv/unit/peak``       ``bk_peak``, and        Threshold and confidence
                       ``bk_peak_plan`` alone  boundaries, echoes one bin
                                               apart, ties, wide values,
                                               double-talk flag, dropped and
                                               back-to-back columns, disabled
                                               channels, random
                                               jobs, zoom plans and zoom
                                               peaks, reset
``dv/unit/range``      ``bk_range``, 32 and 8  Interpolation signs and
                       channels, ``bk_div``    rounding, ``t0``, range clamps,
                       at both shapes of the   walk index edges, ranking on
                       unit                    ``F`` and ties, the duplicate
                                               rule, more than four
                                               candidates, dropped columns,
                                               period ends, random periods,
                                               throughput, reset, and the
                                               divider against integer
                                               division
``dv/unit/host``       ``bk_apb_slave`` and    Reset values, strobes, unmapped
                       ``bk_host``, 32 and 8   addresses, commits at the
                       channels                boundary, context clamps,
                                               interrupts, record
                                               buffer and drops, protocol
                                               faults and their
                                               combinations beside a
                                               queued or leaving column,
                                               canceller context,
                                               calibration handshake, weight
                                               read-back, reset
``dv/unit/common``     ``bk_ram_1p``,          Every read of both RAMs against
                       ``bk_ram_2p`` and       a model of the words written,
                       ``bk_skid``             reads and writes of one word in
                                               a cycle, read data held through
                                               idle cycles, order, full flag
                                               and held output of the skid
                                               buffer, reset
``dv/unit/export``     ``bk_dma``, 32          Every export beat and status
                       channels                word against the player's hash,
                                               64 back-to-back channel jobs
                                               without drops at 4 and 64
                                               cycles of latency, unequal read
                                               and response latencies each
                                               side of the rate limits, AXI4
                                               burst rules, latency sweep from
                                               16 to 256 cycles, 17 record
                                               columns beside the exports with
                                               a short buffer and two columns
                                               past the owned descriptors
``dv/unit/dma``        ``bk_dma``, 8           Write data offered while a
                       channels                subordinate holds ``awready``
                                               low until it sees ``wvalid``,
                                               against one that does not
                                               wait, and a ``RESTART`` written
                                               while a refused record column
                                               drains, with the next column
                                               arriving in the first idle
                                               cycle after the drain and one
                                               cycle later
``dv/host``            ``bk_dtof_host``, 8     Records landing in order,
                       channels                histogram export with mask
                                               changes and drops, ring stalls,
                                               error responses and descriptors
                                               still marked done on both rings,
                                               AXI4-Lite register map, every
                                               register field and handshakes,
                                               reset in mid-burst,
                                               full export mask at 64 cycles
                                               of latency, buffers at the top
                                               of the address space, ring
                                               races with register writes, bus
                                               errors with up to four columns
                                               in flight
=====================  ======================  ================================

The wrappers have no unit description of their own. Their tests are
``ram_1p_random``, ``ram_2p_random``, ``skid_random`` and ``skid_reset``
(``test_common``).

In ``test_export_with_records`` the record columns come far faster than
one a period, so an export job may be refused for want of bus time. Every
job must land or be counted in ``EXP_DROPS``, and one of 64 was dropped in
the run of section 4.5. Each record descriptor must carry its column's
status word and beats, the short buffer none, and ``REC_DROPS`` must count
the short column and the two past the owned descriptors.

In ``dv/unit/export`` the export ring must keep up at read and response
latencies of 4 and 208 cycles and of 400 and 64 cycles. At 4 and 240 and at
420 and 64 every channel job must land or be counted as dropped. The latency
sweep writes the largest latency without a drop to
``build/export/sweep.txt``.
