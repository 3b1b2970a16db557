.. ============================================================================
.. seq.rst : shot sequencer
.. ============================================================================

=============================
Shot sequencer (bk_shot_seq)
=============================

1 Design
========

``bk_shot_seq`` fires the laser trigger, steps the emitter columns, runs the
periods and tells the rest of the core which pass, bank and context every shot
uses. A period interleaves the coarse pass of a new column with the zoom pass
of the column two periods older, in the order and with the boundary, stop and
rate rules of the datapath specification (sections 2.2 and 2.3).

The unit holds a state machine (``seq_state_e``), a shot timer, a 16-bit
dither LFSR (``bk_seq_lfsr``) and the per-column rate limiter
(``bk_seq_rate``). Three column references (``col_ref_t``) carry the columns of
a period through the interleave: the coarse column of the running period, its
zoom column, and the queued column whose coarse pass ended last and whose zoom
pass comes next. At the first trigger of a period the queued column moves to
the zoom slot and the ending coarse column is queued. Every decision is taken
one cycle ahead and registered, so every output is a flop.

1.1 Ports
---------

The ports are listed below. Types are those of ``bk_pkg``.

===================  =====  ===================  ==============================
Port                 Dir    Type                 Description
===================  =====  ===================  ==============================
``i_clk``            in     logic                clock
``i_rst_n``          in     logic                synchronous reset, active low
``i_enable``         in     logic                start pulse
``i_stop``           in     logic                stop pulse
``i_abort``          in     logic                abort pulse
``i_dither_en``      in     logic                dither enable, sampled with
                                                 ``i_enable``
``i_dither_seed``    in     logic [15:0]         LFSR seed, sampled with
                                                 ``i_enable``
``i_ctx``            in     seq_ctx_t            shot counts and column count
                            [NUM_CTX-1:0]        of the contexts
``i_ctx_cur``        in     logic [1:0]          current context slot
``o_ctx_busy``       out    logic [3:0]          slots still used by a column
``o_col_boundary``   out    logic                boundary strobe
``i_init_done``      in     logic                init clear of the banks done
``i_bank_clear``     in     logic [1:0]          bank cleared, per bank
``o_laser_trig``     out    logic                one-cycle trigger
``o_column``         out    logic [5:0]          emitter column
``o_shot_start``     out    logic                shot record valid
``o_shot``           out    shot_t               shot record
``o_acq_bank``       out    logic                acquisition bank
``o_col_done``       out    logic                period finished, one cycle
``o_col_info``       out    col_info_t           both columns of the period
``o_state``          out    seq_state_e          sequencer state
``o_idle_cycles``    out    logic [31:0]         laser idle cycles, saturating
``o_overrun``        out    logic                one pulse per held boundary
``o_stopped``        out    logic                idle reached after a stop or
                                                 an abort
``o_lost_valid``     out    logic                columns lost to an abort, one
                                                 cycle
``o_lost_count``     out    logic [1:0]          number of lost columns (1 or
                                                 2), zero without
                                                 ``o_lost_valid``
===================  =====  ===================  ==============================

1.2 Parameters
--------------

The parameters set the rate limit and are never changed by a register.

================  ===========  ===============================================
Parameter         Default      Meaning
================  ===========  ===============================================
``MIN_INTERVAL``  224          minimum cycles between two triggers of one
                               column
``BUCKET_DEPTH``  64           tokens per column
``REFILL_CYC``    256          cycles between refills of one token
================  ===========  ===============================================

2 Shot timing
=============

Successive triggers are at least ``112 + d`` cycles apart, where ``d`` is the
dither drawn at the earlier trigger. ``d`` is zero when dither is disabled.
When neither a boundary hold nor the rate limit intervenes, the interval is
exactly ``112 + d``.

The LFSR is a Fibonacci register with the polynomial
``x^16 + x^14 + x^13 + x^11 + 1``. One step shifts the state left by one and
inserts ``s[15] ^ s[13] ^ s[12] ^ s[10]`` at bit 0. At an accepted enable the
state is loaded with ``i_dither_seed``, and a zero seed loads as one. At every
trigger the state advances by three steps, and ``d`` is bits 2:0 of the new
state, so successive dithers share no bits.

The trigger and the shot record leave in the same cycle. The shot record has
the fields below.

==========  ==================================================================
Field       Value
==========  ==================================================================
``live``    1 for a trigger, 0 for the end marker
``zoom``    1 for a shot of the zoom pass, 0 for a coarse shot and the marker
``parity``  toggles at every shot start, end marker included
``bank``    bank of the period, for the end marker the new ``o_acq_bank``
``ctx``     context slot of the column that the shot fires
``first``   1 on the first shot of a period, 0 on every other shot and on
            the end marker
==========  ==================================================================

``o_column`` changes only in a trigger cycle and holds until the next.
``o_acq_bank`` changes in the trigger cycle of the first shot of a period and
after an end marker, where it moves to the other bank once that bank is
cleared, so that the engines can release the bank of the last period.

3 Periods
=========

A period is complete when both of its passes have fired all their shots. The
next period starts with the boundary strobe ``o_col_boundary`` in cycle ``S``
and its first trigger in cycle ``S + 2``. The strobe is raised when all of the
following hold in cycle ``S - 1``:

* the sequencer is running without a stop in that cycle, or it is stopping and
  a column is queued for its zoom pass,
* no abort is present,
* the shot timer allows a trigger in ``S + 2``,
* the bank of the new period is cleared (``i_bank_clear``),
* the rate limit allows a trigger in ``S + 2`` for the lead column.

The lead column is the queued column when there is one, and otherwise the new
coarse address computed from ``i_ctx_cur`` in ``S - 1``. A strobe raised in
the running state starts a coarse pass, and a strobe raised while stopping
starts a zoom-only period. In ``S + 1`` the new column is bound to the slot
given by ``i_ctx_cur``, and the lead column is checked again with the rate
limit. The trigger waits there only when a commit at the strobe has moved the
coarse address of a period without a zoom pass.

A boundary in the running state that is ready but finds its bank uncleared is
held. The first cycle of each such hold produces one ``o_overrun`` pulse, and
both columns of the period that then starts are flagged with ``overrun = 1``
in its column record. The coarse column keeps the flag for its zoom pass.
The host refuses a commit whose coarse or zoom pass is below ``PASS_MIN``
(interface specification, section 7.1), so in operation the bank of a new
period is cleared before its boundary and no boundary is held. A hold remains
possible only for a clear later than that derivation allows, which the unit
testbench produces on purpose.

3.1 Column records
------------------

``o_col_done`` pulses one cycle after the shot start that ends a period, which
is the first trigger of the next period or an end marker. ``o_col_info`` holds
the bank of the period and one ``col_ref_t`` for each of its two columns, as
given below.

=============  ===============================  ==============================
Field          Coarse column                    Zoom column
=============  ===============================  ==============================
``valid``      0 in the zoom-only periods of a  0 in the first two periods of
               stop                             a run
``addr``       bound one cycle after the        stored with the column at its
               strobe                           coarse pass
``seq``        count of coarse passes           stored with the column at its
                                                coarse pass
``ctx``        slot current at the bind         stored with the column at its
                                                coarse pass
``drop``       an abort took effect in the      same as the coarse column
               period
``overrun``    the boundary of the period was   the boundary of the column's
               held                             coarse pass or of the period
                                                was held
=============  ===============================  ==============================

The zoom column of period ``k`` is therefore the coarse column of period
``k - 2``, or of period 0 after a stop in the first period. A column that is
not valid reads as zero in every field except ``drop``, which is set on both
columns so that either one tells the DSP path to discard the period. The
sequence number counts coarse passes from 0 after reset and is not reset by
an enable. A zoom-only period is reported like any other, without ``drop``,
because its bank holds zoom data for the DSP.

3.2 Contexts in use
-------------------

``o_ctx_busy`` has a bit set for the slots of the running coarse and zoom
columns, the queued column, and both columns of every bank that has not yet
been cleared since its period. A bank's slots are freed after
``i_bank_clear`` of that bank has been seen low and then high again once its
period has ended. The rule assumes that ``i_bank_clear`` of a bank is low by the cycle
after the period's ``o_col_done`` and rises only once the bank has been
cleared and the period has left the DSP path. In the core it is the engines'
cleared flag masked with the periods in flight, and a period leaves the DSP
path with ``o_per_done`` of the range estimator (datapath specification,
section 8.3). The engines lower their own flag only at the first update of
the bank, so the mask alone holds the low phase of a period without photons.
Beats of a column that are still in the pile-up unit, the canceller, the
matched filter, the peak detector or the range estimator after the engines
have cleared the bank therefore keep its slot busy. The unit test
ctx_held_to_close holds ``i_bank_clear`` low for 2,400 cycles after the
engines' clear and checks that the slot of the ending zoom column stays busy
until the rise.

A column's slot is busy from the trigger after its bind, as the coarse,
queued and zoom column in turn and then through its bank, until its zoom
period has left the range estimator. Two assertions check it for both
columns of every record at ``o_col_done``. A column lost to an abort keeps
its slot through the bank of its coarse pass.

The busy vector that the core passes to the host is the OR of
``o_ctx_busy`` and the two terms below, and a commit is taken only into a
slot that none of them holds. The terms are listed below.

==========================  ================================================
Term                        Slots held
==========================  ================================================
``o_ctx_busy``              columns of the sequencer and of uncleared banks
periods in flight           both columns of every period from its
                            ``o_col_done`` until ``o_per_done``
canceller                   slot of the last reference job while ``o_busy``
                            of ``bk_xtalk`` is set
==========================  ================================================

The canceller reads every field of its column from that slot until the
adaptation batch is done, up to about 1,050 cycles after the column's last
coarse beat and so possibly after the period has left the range estimator.
In a run the column is then still queued for its zoom pass, but a column
lost to an abort in the zoom-only drain of a stop can end before its batch.
``bk_dtof_core`` asserts that a slot named by a beat or item between the
bank reader and the range estimator, by a period in flight or by the
canceller is busy and is not rewritten by a commit.

4 Rate limit
============

Every column has an interval counter and a token bucket, 64 of each. A
trigger of column ``c`` loads its counter with ``MIN_INTERVAL`` and takes one
token. The counter counts down to zero, and the column may fire again once it
is zero and a token is left. A common tick every ``REFILL_CYC`` cycles adds
one token to every bucket that is not full. The buckets are full after reset,
and neither an enable nor a stop resets them, so a restart never exceeds the
limit. Within any window of ``W`` cycles a column therefore fires at most
``BUCKET_DEPTH + W / REFILL_CYC + 1`` times.

The limiter offers two ready vectors: ``ready_now`` for a trigger in the next
cycle, used for shots inside a period and at the bind, and ``ready_soon`` for
a trigger three cycles later, used at the boundary decision. Both are indexed
by exactly the column that fires next. ``ready_soon`` also counts a refill
tick in the decision cycle or the cycle after it, which fills an empty bucket
by the bind. The first trigger of a period therefore comes in the same cycle
as a trigger inside a period would, exactly ``REFILL_CYC`` cycles after the
last one once the bucket is empty.

A concurrent assertion in ``bk_shot_seq`` checks every trigger at
``o_laser_trig`` and ``o_column`` against its own copy of the limit: at least
``MIN_INTERVAL`` cycles since the column's previous trigger and a token in its
bucket. It is compiled into every simulation.

4.1 Idle cycles
---------------

``o_idle_cycles`` counts the cycles in which the laser could have fired but
waited. It is defined by the triggers alone. Within one run, let trigger
``i`` leave in cycle ``t(i)`` and let ``d(i)`` be the dither drawn at it.
Every trigger ``i > 0`` of a period with a coarse pass adds
``t(i) - t(i-1) - 112 - d(i-1)``, and it does so in its own trigger cycle, so
the count changes only with ``o_laser_trig``. The first trigger of a run and
every trigger of a zoom-only period add nothing.

The sequencer holds the late cycles since the last trigger in a separate
counter and adds them only with a trigger that counts. A wait is therefore discarded when no
counted trigger ends it. This is the case for a wait cut short by an abort,
for the wait before the end marker, and for a held boundary in the running
state that a stop turns into a zoom-only period. A stop in the strobe or bind
cycle still starts the column, and its first trigger adds its whole delay.
The count saturates at ``2^32 - 1`` and is cleared only by reset.

5 States, stop and abort
========================

The states are listed below.

==============  ==============================================================
State           Behaviour
==============  ==============================================================
``INIT``        after reset until ``i_init_done``. An enable here is kept and
                acted on when the clear ends, a stop or abort cancels it
``IDLE``        no shots, an enable starts a run
``RUN``         shots and boundaries
``STOPPING``    from the cycle after a stop, the running period completes,
                then the zoom-only periods of the queued columns, then the end
                marker, then wait for both banks cleared
``ABORTING``    from the cycle after an abort, no further trigger, then the
                end marker, then wait for both banks cleared
==============  ==============================================================

The end marker is a shot start with ``live = 0``. It leaves ``112 + d``
cycles after the last trigger, or two cycles after the stop or abort when that
is later, so the last shot is finalized downstream, and ``o_col_done`` of the
last period follows one cycle later. A stop in the first period of a run also
produces an end marker after that period, because the next period is skipped
(datapath specification, section 2.2). The sequencer reaches ``IDLE`` in the
first cycle in which both banks are cleared after the last ``o_col_done``, and
``o_stopped`` pulses in that cycle. A stop or abort that arrives before the
first period of a run goes to ``IDLE`` without an end marker or a column
record.

Requests that meet are resolved as follows.

=========================================  ===================================
Case                                       Outcome
=========================================  ===================================
Stop in the cycle before the strobe        No new column. A zoom-only period,
                                           when one is due, strobes one cycle
                                           later
Stop in the strobe or bind cycle           The column starts and is the last
                                           one
Abort in a trigger cycle                   The trigger fires and its shot is
                                           the last one. The period finished
                                           at that trigger and the new one
                                           are both recorded with drop = 1
Abort in the strobe or bind cycle          The period does not start, the
                                           period in flight is dropped
Abort and stop in one cycle                Abort wins
Abort while stopping                       Changes to ``ABORTING``, the
                                           queued zoom passes are dropped
Enable outside ``IDLE`` and ``INIT``       Ignored
Enable with a stop or abort in one cycle   Ignored
Stop or abort in ``IDLE``                  Ignored
=========================================  ===================================

An abort sets the drop flag of both columns of the period in flight and of a
finished period whose ``o_col_done`` has not yet been raised, and the DSP
scheduler, which receives the same pulse, drops what it already holds. The
queued column, whose coarse pass was recorded earlier, loses its zoom pass and
gets no record of its own.

5.1 Lost columns
----------------

Every column that is bound ends exactly once. It ends either as the zoom
column of a period record, dropped or not, or as a lost column. The records
of the host stream come only from zoom jobs, so a column whose zoom pass never
runs would otherwise leave no trace. The zoom column of the aborted period
reaches the range estimator with its drop flag and is counted by the record
buffer. The sequencer counts the others.

An abort taken in ``RUN`` or ``STOPPING`` loses the columns below, as they
stand in the abort cycle.

==========================  ==================================================
Column                      Lost when
==========================  ==================================================
Coarse column of the        always, because its zoom pass would run two
period in flight            periods later
Queued column               always, because its zoom pass has not started
Zoom column of the period   never, it ends in the dropped record
in flight
==========================  ==================================================

The period in flight is the one whose ``o_col_done`` is still to come. It
is the previous period when the abort falls into the strobe or bind cycle,
and the new one when it falls into the cycle after a first trigger. When the
count is not zero, ``o_lost_valid`` pulses one cycle after the abort with the
count on ``o_lost_count`` (at most 2). A stop loses nothing, because every
started column fires its zoom pass in the drain, and an abort in
``ABORTING``, ``IDLE`` or ``INIT`` finds nothing left to lose. The host adds
the count to ``COL_DROPS`` and raises ``COL_DROP``.

6 Verification
==============

The cocotb testbench drives the unit through a small wrapper that can raise a
stop or an abort in the exact cycle of a strobe or a trigger. Python models
the engines' cleared flags (low from the first trigger of a period, high a
set time after its ``o_col_done``). One test also keeps every period in
flight for a longer set time, as the core does until the range estimator
closes it. A schedule model written from the datapath specification walks
every run shot by shot and predicts each
trigger's cycle, column, pass, bank and context slot, each strobe, overrun
pulse and column record (both columns, field by field), the lost-column
pulses, and the idle count, from the LFSR model, the bench's
clear edges, the commands and a model of both rate limits. Five builds are
used: the default rate limit (three of them, so the long 128-shot runs go in
parallel), the rate limit out of the way (interval 8, refill every 2 cycles)
so that the shot timer is seen alone, and a bucket of 3 tokens refilled every
1,000 cycles.

The bench above runs Python in every cycle, at about 30,000 cycles per
second, so the 14.7 million cycles needed to pass the 16-bit sequence number
would take about 8 minutes. A sixth build (long) therefore uses a second
wrapper (``tb_shot_seq_long.sv``) with the default rate limit. It generates
its own clock, numbers the cycles, raises each enable, stop and abort in the
cycle that Python wrote into it, and clears the banks by the same rule as
the Python bench, a fixed delay after ``o_col_done``. It copies every cycle
with an event into one word and toggles a flag, so Python wakes only for
those cycles. The same schedule model checks its runs. The sequence number
cannot be loaded, so the shortest column that the unit takes is used
instead: one coarse and one zoom shot per pass over 64 columns, 224 cycles
a period. The host refuses such passes (``PASS_MIN``), and they show the
sequencer's own counting only.

The tests are listed below.

=====================  ========  =============================================
Test                   Build     Checks
=====================  ========  =============================================
spacing_no_dither      free      intervals of 112, strobes two cycles before
                                 first shots, the first two periods without
                                 zoom shots, the interleave, banks, parity,
                                 both columns of every record
spacing_dither         free      intervals of 112 plus the LFSR model's
                                 dither, seed 0 loading as 1
boundary_hold          free      held boundary, one overrun, idle count equal
                                 to the delay, overrun flag of the period and
                                 again on the column's zoom pass
ctx_binding            free      binding to the slot current one cycle after
                                 the strobe, zoom passes with their own
                                 context and shot count, the record's zoom
                                 context, busy slots until the zoom bank is
                                 cleared
ctx_held_to_close      free      a commit into the lowest free slot at every
                                 strobe, one free slot from the fourth
                                 strobe on, the ending zoom column's slot
                                 busy until its bank's clear, held 2,400
                                 cycles past the engines' clear
column_commit          free      column-count commits in mid-run, zoom passes
                                 firing the stored columns
stop_mid_run           free      stop completes the period, two zoom-only
                                 periods deliver every started column and are
                                 recorded without drop and without a coarse
                                 column, end marker, stopped pulse, restart
                                 at column 0
stop_first_period      free      stop in the first period, skipped period,
                                 column 0's zoom pass on bank 0 and in the
                                 next record
stop_in_strobe         free      the strobed column starts and is the last
stop_before_strobe     free      no new column after a stop one cycle ahead,
                                 in the first and in a later period
abort_mid_column       free      no trigger after the abort, drop flag on
                                 both columns, abort wins over stop, two
                                 lost columns
abort_in_zoom          free      abort in an interleaved period, both columns
                                 dropped, queued column without a record,
                                 two lost columns
abort_in_trigger       free      the trigger of the abort cycle is the last,
                                 both periods dropped, two lost columns
abort_in_strobe        free      the strobed period never starts, one lost
                                 column
abort_in_drain         free      abort during a stop's drain: before the
                                 first zoom-only period (two lost), inside
                                 it (one lost), after the last marker (none),
                                 and after a stop in the first period (one)
idle_cut_short         free      a held boundary ended by an abort and by a
                                 stop adds no idle cycles, a stop in the
                                 strobe that ends a hold adds the whole delay
enable_in_init         free      enable taken during the init clear
stop_before_first      free      stop, abort and enable corner cases in idle
reset_mid_run          free      reset in mid-run, enable in the first cycle
                                 after reset, no zoom in the first two periods
reset_one_cycle        default   three resets of one cycle, 10, 37 and 100
                                 cycles after a trigger of column 1 with idle
                                 cycles counted, column and idle count zero
                                 after each, then a run from column 0
rate_one_column        default   every interval 224 with one column
abort_in_rate_hold     default   an abort while the rate limit holds a shot
                                 adds nothing for that wait
rate_columns           default   1, 2 and 3 columns at 16 + 16 shots, the
                                 bucket running empty with one column
rate_empty_boundary    default   1 column at 84 + 84 shots without dither,
                                 intervals of 224 until the bucket is empty,
                                 then every trigger 256 after the last, the
                                 first shots of running and zoom-only periods
                                 included, 144 idle cycles per counted first
                                 shot, depth plus one per refill in every
                                 window
idle_settings          settings  3 columns at 128 + 64, 64 + 128, 129 + 128
                                 and 128 + 129 shots, held shots per period
unequal_counts         default   3 columns at 6 + 3, 3 + 6, 5 + 4, 4 + 5 and
                                 6 + 6 shots, order and held shots
no_idle_sweeps         sweep     3 and 8 columns at 128 + 128 shots with
                                 dither, two sweeps with their wraps
random_run             default   twelve runs with random shot counts, column
                                 counts, clear delays, commits into free
                                 slots, stops and aborts
rate_bucket            bucket    bucket depth, then one shot per refill
seq_wrap               long      65,837 columns in three runs: a stop once
                                 65,000 periods have started, an abort after the coarse
                                 shot of the column numbered 0, which loses
                                 it and column 65,535, and 300 columns from
                                 number 1, each coarse column one above the
                                 last modulo 2^16, the zoom column its own
                                 coarse number, every record against the
                                 schedule model
=====================  ========  =============================================

Every test except reset_mid_run, reset_one_cycle and rate_bucket checks its
runs against the schedule model, and with it that the zoom column of every record is the
coarse column two records earlier (address, sequence number, context and
bank), taken from the records alone. For every finished run it also checks
from the records alone that each started column ends once, as a zoom column
or in the lost count. The concurrent assertions check the trigger spacing, the end
marker spacing, the rate limit on every trigger, the strobe-to-bind and
bind-to-trigger steps, that ``o_column`` and ``o_idle_cycles`` hold between
triggers except where a reset clears them, that a boundary only starts on a cleared bank, that the shot
counts stay bounded, that every record has a valid column and that the slots
of both columns are busy at ``o_col_done``. A ledger of bound columns, less
zoom columns at ``o_col_done`` and lost columns, must be zero in ``IDLE`` and
``INIT``, and ``o_lost_valid`` may only follow an abort taken in ``RUN`` or
``STOPPING``.

The saturation of ``o_idle_cycles`` and of the separate count of late
cycles is proved with every input free (``formal/seq/seq_count.sby``,
verification specification, section 3.6), because no test reaches
``2^32 - 1``.

6.1 Results
-----------

All 30 tests passed on Verilator 5.052 with assertions on, in six builds
(free, default, sweep, settings, bucket and long), each build run on its own
with one pytest worker (``test_shot_seq`` and ``test_shot_seq_long``). The
schedule model agreed with every trigger, strobe, overrun pulse, column record,
lost-column pulse and idle count of the runs it checked. The random run
covered 12 runs with 624 triggers and 107 periods, of which 17 held a
boundary, 6 were dropped and 12 were zoom-only, 31 zoom columns carried the
overrun flag, and its aborts lost 12 columns. The wrap run simulated
14,747,350 cycles (65,841 periods, 131,672 triggers) in 49 to 61 s over three
runs on a machine shared with layout runs, and took 53 s with pytest on a
model already built. The sequence numbers ran from 0 to 65,535 and from 0 to
300, and the abort lost columns 65,535 and 0, so the run after it started
at 1.

The idle cycles measured with the default limit and dither on are listed
below. The testbench clears a bank 20,200 cycles after its ``o_col_done``,
which is above the worst DSP work ``W`` of a period at 32 channels (18,773
cycles, interface specification, section 7.1). A period's figure runs from its
first trigger to the first trigger of the next period. The testbench drives
the contexts directly, so the rows with 64 or 16 shots run passes that the
host refuses at 32 channels (``PASS_MIN`` of 84), and 16 shots is refused at 8
channels as well (29). They show the sequencer's own timing only.

=======  =========  ======================  ==================================
Columns  Shots      Periods 0 and 1         Each later period
=======  =========  ======================  ==================================
3        128 + 128  13,820 and 13,819       0 over two sweeps with two wraps
                                            (177,490 cycles)
8        128 + 128  13,820 and 13,819       0 over two sweeps with two wraps
                                            (473,285 cycles)
3        128 + 64   13,820 and 13,819       6,924
3        64 + 128   6,875 and 12,812        6,843
3        129 + 128  13,927 and 13,929       107
3        128 + 129  13,820 and 13,819       0
2        128 + 128  13,820 and 13,819       27,697
1        128 + 128  13,927 and 13,929       28,053, then 35,927 and 35,944
                                            once the bucket is empty
3        16 + 16    --                      0
2        16 + 16    --                      3,347 to 3,399
1        16 + 16    --                      3,455 to 3,515, then 3,733 in
                                            period 16 and 4,476 to 4,512
                                            from period 17 on
=======  =========  ======================  ==================================

A held shot costs ``112 - d`` cycles, so the figures are the number of held
shots times about 108.5. The second start-up period at 64 + 128 includes a
boundary held for bank 0, because its 64 coarse shots end before the bank's
clear. The one- and two-column figures at 128 shots were measured once,
outside the make targets, with those settings added to idle_settings, which
runs only the three-column settings in the suite to keep its run time short.
