.. ============================================================================
.. seq.rst : shot sequencer
.. ============================================================================

=============================
Shot sequencer (bk_shot_seq)
=============================

1 Design
========

``bk_shot_seq`` fires the laser trigger, steps the emitter column, opens and
closes the column periods and tells the rest of the core which bank and
context every shot uses. In the present build every shot is a coarse shot, so
a period is the coarse pass of one column (``shots_coarse`` shots), and
consecutive periods alternate between banks 0 and 1, starting with bank 0 at
each enable.

The unit holds a state machine (``seq_state_e``), a shot timer, a 16-bit
dither LFSR (``bk_seq_lfsr``) and the per-column rate limiter
(``bk_seq_rate``). Every decision is taken one cycle ahead and registered, so
every output is a flop.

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
``i_ctx``            in     ctx_t [NUM_CTX-1:0]  column contexts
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
``o_col_done``       out    logic                column finished, one cycle
``o_col_info``       out    col_info_t           finished column
``o_state``          out    seq_state_e          sequencer state
``o_idle_cycles``    out    logic [31:0]         laser idle cycles, saturating
``o_overrun``        out    logic                one pulse per held boundary
``o_stopped``        out    logic                idle reached after a stop or
                                                 an abort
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
``zoom``    0
``parity``  toggles at every shot start, end marker included
``bank``    bank of the period, for the end marker the new ``o_acq_bank``
``ctx``     context slot of the column
``first``   1 on the first shot of a period, 0 on every other shot and on
            the end marker
==========  ==================================================================

``o_column`` changes only in a trigger cycle and holds until the next.
``o_acq_bank`` changes in the trigger cycle of the first shot of a period and
in the cycle of an end marker, where it moves to the other bank so that the
engines can release the bank of the last period.

3 Column boundary
=================

A column ends once it has fired ``shots_coarse`` shots of its context (a zero
count acts as one). The next column starts with the boundary strobe
``o_col_boundary`` in cycle ``S`` and its first trigger in cycle ``S + 2``.
The strobe is raised only when all of the following hold in cycle ``S - 1``:

* the sequencer is running and no stop or abort is present in that cycle,
* the shot timer allows a trigger in ``S + 2``,
* the bank of the new period is cleared (``i_bank_clear``),
* the rate limit allows a trigger in ``S + 2`` both for column 0 and for the
  column after the current one.

The column binds in cycle ``S + 1`` to the slot given by ``i_ctx_cur`` in
that cycle, so a commit that the host applies at the strobe is used by the
column. The new address is 0 for the first column after an enable. Otherwise
it is the current address plus one, or 0 when that value is not below
``columns`` of the bound context, which also covers a current address that is
out of range after the column count shrank.

The rate limit is checked for both possible addresses because the column
count is only known at the bind. This is conservative: leaving a column whose
last trigger is less than ``MIN_INTERVAL`` old for column 1 waits for column
0 as well, which costs up to ``MIN_INTERVAL - 112`` cycles once per sweep of
the columns when column 0 is the one being left.

A boundary that is ready but finds its bank uncleared is held. The first
cycle of each such hold produces one ``o_overrun`` pulse, and the column that
then starts carries ``overrun = 1`` in its column record.

3.1 Column records
------------------

``o_col_done`` pulses one cycle after the shot start that ends a period,
which is the first trigger of the next column or the end marker. ``o_col_info``
holds the finished column's address, sequence number, context slot, bank,
drop and overrun flags. The sequence number counts started columns from 0
after reset and is not reset by an enable.

3.2 Contexts in use
-------------------

``o_ctx_busy`` has a bit set for the slot of the running column and for the
slot of every column whose bank has not yet been cleared. A bank's slot is
freed after ``i_bank_clear`` of that bank has been seen low and then high
again once its period has ended. The rule assumes that an engine lowers its
cleared flag when the bank becomes the acquisition bank and raises it only
after the clear that follows the DSP's bank-done strobe. Beats of a column
that are still inside the pile-up unit or the peak detector after the bank
has been cleared are not covered.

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

Because every shot of a coarse pass hits the same column, the 224-cycle
interval binds on every shot of the present build. Cycles held by the rate
limit count as laser idle cycles.

4.1 Idle cycles
---------------

``o_idle_cycles`` counts, between triggers of one run, every cycle in which
the shot timer would allow a trigger and none fires while a shot is wanted.
For each trigger it therefore adds its delay beyond ``112 + d``. The first
trigger of a run and the time after the last shot of a stopped column are not
counted. The count saturates at ``2^32 - 1`` and is cleared only by reset.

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
``STOPPING``    from the cycle after a stop, the running column completes,
                then the end marker, then wait for both banks cleared
``ABORTING``    from the cycle after an abort, no further trigger, then the
                end marker, then wait for both banks cleared
==============  ==============================================================

The end marker is a shot start with ``live = 0``. It leaves exactly
``112 + d`` cycles after the last trigger, so the last shot is finalized
downstream, and ``o_col_done`` of the last column follows one cycle later.
The sequencer reaches ``IDLE`` in the first cycle in which both banks are
cleared after that ``o_col_done``, and ``o_stopped`` pulses in that cycle.
A stop or abort that arrives before the first column of a run goes to
``IDLE`` without an end marker or a column record.

Requests that meet are resolved as follows.

=========================================  ===================================
Case                                       Outcome
=========================================  ===================================
Stop in the cycle before the strobe        No strobe, the running column is
                                           the last one
Stop in the strobe or bind cycle           The column starts and is the last
                                           one
Abort in a trigger cycle                   The trigger fires and its shot is
                                           the last one. The column finished
                                           at that trigger and the new one
                                           are both recorded with drop = 1
Abort in the strobe or bind cycle          The column does not start, the
                                           column in flight is dropped
Abort and stop in one cycle                Abort wins
Abort while stopping                       Changes to ``ABORTING``
Enable outside ``IDLE`` and ``INIT``       Ignored
Enable with a stop or abort in one cycle   Ignored
Stop or abort in ``IDLE``                  Ignored
=========================================  ===================================

An abort sets the drop flag of the column in flight and of a finished column
whose ``o_col_done`` has not yet been raised, and the DSP scheduler, which
receives the same pulse, drops what it already holds.

6 Verification
==============

The cocotb testbench drives the unit through a small wrapper that can raise a
stop or an abort in the exact cycle of a strobe or a trigger. Python models
the engines' cleared flags (low from the first trigger of a period, high a
set time after its ``o_col_done``) and checks every output against an LFSR
model and against the rules above. Three builds are used: the default rate
limit, the rate limit out of the way (interval 8, refill every 2 cycles) so
that the shot timer is seen alone, and a bucket of 3 tokens refilled every
1,000 cycles.

The tests are listed below. All of them passed on Verilator 5.052 with
assertions on.

=====================  ========  =============================================
Test                   Build     Checks
=====================  ========  =============================================
spacing_no_dither      free      intervals of 112, strobes two cycles before
                                 first shots, addresses, banks, parity,
                                 column records
spacing_dither         free      intervals of 112 plus the LFSR model's
                                 dither, seed 0 loading as 1
boundary_hold          free      held boundary, one overrun, idle count equal
                                 to the delay, overrun flag of the column
ctx_binding            free      binding to the slot current one cycle after
                                 the strobe, busy slots
column_wrap            free      address stepping after a column count change
                                 and wrap of an out-of-range address
stop_mid_column        free      complete column, end marker, stopped pulse,
                                 restart at column 0 and bank 0
stop_in_strobe         free      the strobed column starts and is the last
stop_before_strobe     free      no strobe after a stop one cycle ahead
abort_mid_column       free      no trigger after the abort, drop flag,
                                 abort wins over stop
abort_in_trigger       free      the trigger of the abort cycle is the last,
                                 both columns dropped
abort_in_strobe        free      the strobed column never starts
enable_in_init         free      enable taken during the init clear
stop_before_first      free      stop, abort and enable corner cases in idle
reset_mid_run          free      reset in mid-run, enable in the first cycle
                                 after reset
rate_one_column        default   every interval 224 with one column
rate_two_columns       default   intervals against a model of both limits
rate_bucket            bucket    bucket depth, then one shot per refill
random_run             default   ten runs with random contexts, clear delays,
                                 commits into free slots, stops and aborts.
                                 Every trigger time against a model of the
                                 shot timer, dither, bank holds and rate
                                 limit, every address, column record, overrun
                                 flag, drop flag and busy slot
=====================  ========  =============================================

The concurrent assertions check the trigger spacing, the end marker spacing,
the strobe-to-trigger distance, that ``o_column`` holds between triggers,
that a boundary only starts on a cleared bank and that the rate limiter only
fires a column that is ready.
