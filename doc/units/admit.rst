.. ============================================================================
.. admit.rst : admission arbiter unit
.. ============================================================================

======================
Admission arbiter unit
======================

1 Design
========

``bk_admit`` decides which offered events of one histogram engine are kept.
Each of its ``ENG_CH`` channels has an 8-entry queue (``bk_admit_fifo``) and a
lane (``bk_admit_lane``) that holds the channel's shot state. The engine
serves at most one queue head per cycle, guaranteed heads first and pool heads
by deficit round robin, and writes the served event to ``o_upd``. When a shot
is over, each lane writes its truncation bin and its entry records to
``o_tr``. Both outputs are registered and carry the bank of the shot the item
came from.

Every input is registered once before use. In the text below "cycle ``t``"
is the cycle in which a value is present at the input port.

The ports are listed below. ``CH_BASE`` is the global number of local
channel 0.

===================  =====  =====================  ===============================
Port                 Dir    Type                   Description
===================  =====  =====================  ===============================
``i_ctx``            in     ``admit_ctx_t`` x 4    ``g`` and ``quantum`` of the
                                                   contexts, read at a live marker
``i_shot_start``     in     1                      shot marker
``i_shot``           in     ``shot_t``             ``live``, ``parity``, ``bank``,
                                                   ``ctx`` of the marker
``i_offer_valid``    in     ``ENG_CH``             offered event per channel
``i_offer``          in     ``offer_t`` x ENG_CH   event-layout bin, parity, bank
``i_entry_valid``    in     ``ENG_CH``             entry record per channel
``i_entry``          in     ``entry_t`` x ENG_CH   region, start bin, slot, parity,
                                                   bank
``o_upd_valid``      out    1                      kept event
``o_upd``            out    ``hupd_t``             bank, local channel, bin
``o_tr_valid``       out    1                      truncation or entry update
``o_tr``             out    ``hupd_t``             bank, local channel,
                                                   truncation-layout bin
``o_pending``        out    2                      items of the bank still held
``i_cnt_sel``        in     6                      global channel of the counters
``i_cnt_clear``      in     1                      clears every counter
``o_cnt_*``          out    32 each                offered, accepted, truncated
                                                   shots, not kept
===================  =====  =====================  ===============================

2 Shots
=======

2.1 Slots
---------

The lanes keep the state of two shots, in two slots indexed by the shot
parity. Per slot and channel this is the offered count, the kept count, an
ended flag with the truncation bin and its bank, up to three entry records
and a finalized flag. Per slot the engine keeps ``G``, the pool limit
``112 - ENG_CH * G`` and the number of pool services drawn.

A marker with ``live`` high starts its shot in the slot of its parity. That
slot's previous shot, two shots back, is retired in the same cycle. The shot
that was current becomes the ending shot. A marker with ``live`` low turns the
current shot into the ending shot, retires the other slot and starts nothing.
``G`` and ``quantum`` are taken from ``i_ctx[i_shot.ctx]`` at the marker.
``G`` above 4 is used as 4 and ``quantum`` 0 as 1, and both are asserted
against. Consecutive live markers must alternate in parity.

An offer belongs to the slot of its parity. An offer in the marker cycle
carries the ending shot's parity and is attributed to it. An offer for a
slot that is not the current shot is counted as offered and not kept, and is
flagged by an assertion.

2.2 Queue entry and guaranteed marking
--------------------------------------

An offer is marked guaranteed when fewer than ``G`` events of its channel's
shot were offered before it, with the ``G`` of that shot. An arriving offer is
handled in this order:

1. If its shot has ended, it is discarded (not kept).
2. If the queue holds non-guaranteed events of the ending shot, they are
   removed first (not kept, see section 4).
3. If the queue then holds 8 entries, the offer is not kept for space and
   ends its shot. The queue occupancy at the start of the cycle is used, so
   an entry that leaves in the same cycle does not make room.
4. Otherwise it is written behind the queue's other entries.

The queue holds at most the ending shot's entries followed by the current
shot's. Within a shot the guaranteed entries come first.

3 Service
=========

3.1 Order in a cycle
--------------------

A head is the oldest entry of a channel's queue. Every cycle the engine picks
at most one head as follows.

1. If any head is guaranteed, the first guaranteed head in channel order after
   the channel last served by this rule is served (after reset the search
   starts at channel 0). The shot of the head does not matter, so an ending
   shot's guaranteed events keep their priority.
2. Otherwise pool service runs. A head is eligible when it is not guaranteed,
   its own slot's pool is not exhausted and its channel has kept fewer than
   16 events of that shot. The channel holding the turn is served while it is
   eligible and its deficit is above zero, and the deficit drops by one. If
   it cannot be served, the turn passes to the first eligible channel after it
   in channel order (the holder itself last), whose deficit is set to
   ``quantum - 1``, and that channel is served in the same cycle. After reset
   the turn is held by the last channel with a deficit of zero.

``quantum`` is that of the latest live shot. Pool service draws on the pool of
the head's own shot, so the ending and the current shot are counted apart.
Pool exhaustion and the cap are checked against the registered counts at the
start of the cycle.

3.2 Budget drop
---------------

A non-guaranteed head whose slot pool is exhausted, or whose channel has kept
16 events of its shot, is not kept for budget in the cycle it is at the head.
Every other queued entry of that shot is removed with it, so the next shot's
first entry, if any, becomes the head in the following cycle.

4 Not kept and truncation
=========================

An event is not kept in these cases:

* it arrives at a full queue (space),
* it is a non-guaranteed head whose pool is exhausted or whose channel is at
  the cap (budget),
* it is a queued non-guaranteed event of the ending shot when the channel's
  first event of the current shot arrives (budget),
* it is still queued when its slot is retired, two markers after its own,
* it arrives after its shot has ended.

The first event not kept ends the channel's shot, and every later event of
that shot is discarded, so the kept events are a time-ordered prefix of the
offered ones. The truncation bin is the bin of the earliest event not kept.
An event refused at arrival records its bin, and a removal from the queue
later in the shot replaces it with the earlier bin of the first removed entry.
A non-guaranteed event of the ending shot stays eligible for pool service until
the first event of the channel's current shot arrives or the slot is retired.

Guaranteed events are never removed and never find the queue full. When one
arrives, the queue holds at most the ending shot's guaranteed entries (at most
``G``) and the current shot's earlier guaranteed entries (at most ``G - 1``),
because the ending shot's other entries were removed at the current shot's
first arrival. That is ``2G - 1`` entries, 7 at ``G = 4``.

Guaranteed entries of a retired slot would be lost, so the strict-priority
service must clear them within a shot. A guaranteed head is served within
``ENG_CH`` cycles, because the round robin serves every other channel at most
once before it. The ending shot's guaranteed entries, at most ``G``, lead the
queue from the second cycle after its marker, so they are served within
``G_MAX * ENG_CH`` cycles of that point, long before the slot is retired at
the next marker. A guaranteed entry has at most ``2G - 1`` entries ahead of
it, all guaranteed, so it is served within ``2 * G_MAX * ENG_CH`` cycles of
its queue write and appears on ``o_upd`` at most two cycles later than that
bound after its offer. The bounds are listed below.

==========================================  ===============  ==============
Bound (cycles)                              ``ENG_CH = 16``  ``ENG_CH = 4``
==========================================  ===============  ==============
Guaranteed head to grant                    16               4
Ending shot's guaranteed entries cleared    64               16
Queue write to grant                        128              32
Offer to ``o_upd``                          130              34
==========================================  ===============  ==============

5 Finalization
==============

A channel's ending shot is finalized when all of these hold:

* ``ENTRY_WAIT`` (8) cycles have passed since the marker that ended it was
  registered,
* none of its events is queued,
* the channel's item buffer is empty.

The last two are judged on the state at the start of the cycle, so an event
granted, dropped or removed in that cycle, or an item leaving on ``o_tr`` in
it, still holds the shot back for one more cycle. A retired slot is finalized at once. Finalization moves the truncation bin
(when the shot ended) and then the entry records, in arrival order, into the
channel's item buffer. An entry record whose region starts after the
truncation bin is dropped. The truncated-shot counter counts at this point.

Entry records of a shot must arrive no later than ``ENTRY_WAIT`` cycles after
the marker that ends it, and at most three may arrive per channel and shot.
Both limits are asserted.

Items leave on ``o_tr`` one per cycle. The channel is picked by round robin
after the channel of the previous item, starting from channel 0 after reset,
and a channel's items leave in buffer order. Every round-robin pick of the unit is made by ``bk_admit_pick``, which
asserts in every evaluation that its choice is the lowest requester above the
last winner, or the lowest requester when none is above it. The ``o_tr`` bin uses the truncation layout as shown below.

==================  ==================================
Item                ``o_tr.bin``
==================  ==================================
Truncation          ``TR_COARSE_BASE + bin``
Span entry          ``TR_SPAN_BASE + slot``
Gate entry          ``TR_GATE_BASE + slot``
Zoom window ``w``   ``TR_ZENTRY_BASE + 32 w + slot``
==================  ==================================

6 Pending, counters and latency
===============================

``o_pending[b]`` is high while bank ``b`` has any of the following: an offer
or entry record in the input stage, a started shot that is not finalized, an
item in a channel's buffer, or a valid ``o_upd`` or ``o_tr`` register. A
shot's bank is held pending from the second cycle after its marker until its
last item has left. Offers and records at the input ports themselves are not
included.

Each channel has four 32-bit saturating counters, listed below. Increments
pass through one register stage. The selected counters are registered and
read zero when ``i_cnt_sel`` is not in ``CH_BASE`` to
``CH_BASE + ENG_CH - 1``. ``i_cnt_clear`` is the pulse that the host raises in
cycle ``k + 1`` for a ``CNT_CLEAR`` write in cycle ``k``. Each lane keeps its
registered increments one cycle longer, and at the edge that ends ``k + 1``
the counters restart from the increments waiting in ``k`` and ``k + 1``, while
the selected counters take those of ``k``. From ``k + 2`` on the outputs are
those of a clear at the end of ``k``: the counters keep the increment that
lands in cycle ``k``, which the outputs show first in ``k + 2``, and drop
every earlier one. The outputs in ``k + 1`` are not zeroed, and no host read
samples them. At the host this gives the clear rule of the interface
specification, section 8. After a clear in cycle ``k`` an offer therefore
counts when
it arrived in cycle ``k - 2`` or later, and a grant when it was on ``o_upd``
in cycle ``k`` or later.

==================  ====================================================
Counter             Counts
==================  ====================================================
``o_cnt_offered``   offers of the channel
``o_cnt_accepted``  events served to ``o_upd``
``o_cnt_trunc``     shots finalized with a truncation bin
``o_cnt_notkept``   events not kept, for every reason in section 4
==================  ====================================================

The latencies are listed below.

=========================================  ===========================
Path                                       Cycles
=========================================  ===========================
Offer to queue write                       end of cycle ``t + 1``
Offer to ``o_upd`` (empty queue, no
competition)                               3
Marker to slot update                      end of cycle ``m + 1``
Marker to first ``o_tr`` of the ending
shot                                       11 at the earliest
``i_cnt_sel`` to ``o_cnt_*``               1
Offer to ``o_cnt_offered``                 4
``o_upd`` to ``o_cnt_accepted``            2
=========================================  ===========================

The ending shot's non-guaranteed events may still leave on ``o_upd`` up to
cycle ``t + 2`` when the current shot's first offer arrives in cycle ``t``.

7 Verification
==============

The unit testbench drives the ports from Python each cycle. A cycle model
of one engine (``admit_service`` in ``bk_model``), written from sections 2
to 5, predicts ``o_upd`` and ``o_tr`` cycle by cycle for each stimulus. The
testbench compares with it the kept count of each channel and shot, the
order of each channel's kept events, and both output words in each cycle.
Any difference fails the test.

The ``o_tr`` timing depends on where the search starts after reset and on
the state that the finalization test reads (section 5). The model follows
section 5 on both, and every stimulus of both builds matches it exactly.

The testbench also checks the rules of sections 2 to 4 without the model. For
every channel and shot the kept events must equal a prefix of the offered
events. No guaranteed event may be missing, at most 16 events may be kept
per channel and shot, and the non-guaranteed events kept per shot must not
exceed the pool. The truncation and entry stream of each channel must equal
the one computed from the first event not kept. The counters must match and
``o_pending`` must stay high while an item is held. Concurrent assertions in
the RTL are enabled.

The tests are listed below. Each runs at ``ENG_CH = 16`` (``CH_BASE = 16``)
and at ``ENG_CH = 4``, on the named seed given in the test. Both runs passed
at revision ``dd9974f``, with ``test_admit`` run on its own under pytest.

=======================  =====================================================
Test                     Stimulus
=======================  =====================================================
``flood_single``         one channel offers every 4 cycles, the others are
                         idle
``flood_all``            every channel offers every 4 cycles, then again with
                         no event in the first 16 cycles of each shot
``flood_half``           half the channels flooded, the others 2 events per
                         shot
``g_sweep``              full flood with ``G`` from 0 to 4, one context per
                         ``G``
``quantum``              half flood at quantum 1, 3 and 15
``marker_cycle``         offers in the marker cycle and the cycle after it
``end_marker``           ``live`` low markers, restart on the same and the
                         other parity, entry records
``fifo_full``            back-to-back offers on one channel while the others
                         hold the engine with guaranteed events
``overlap``              every queue full of the ending shot at the marker,
                         half the channels offering early in the next shot
``budget_drop``          one channel reaches the cap just before the marker
                         while the guaranteed heads of the others hold the
                         engine past it, so the drop shows in the ``o_tr``
                         timing
``random_traffic``       three seeds of random rates, ``G``, quantum, dither,
                         banks, stops and entry records (60 shots each)
``counter_clear``        clears between bursts and in the middle of traffic
``zoom_entries``         zoom shots truncated in window 0, at the start of
                         window 1, inside window 1 and not at all, with an
                         entry record in each of the three windows, records
                         and truncation bins checked per shot
``counter_clear_sweep``  a clearing write swept over the cycles around an
                         increment of each counter on one channel, which also
                         has bursts before and after the swept cycles: a lone
                         kept offer (10 cycles each for the offer and its
                         ``o_upd``), the 17th offer of a shot, not kept at the
                         cap (13 cycles), and the end of that truncated shot
                         (20 cycles)
``counter_clear_read``   the stimulus of ``counter_clear_sweep`` with the
                         channel selected, a clearing write in each of the
                         5 cycles from 3 before to 1 after the first output
                         cycle that shows each of the four swept increments,
                         all four outputs compared in every cycle that a
                         host read can sample
=======================  =====================================================

``counter_clear_sweep`` and ``counter_clear_read`` passed at both sizes at
revision ``9936ae6``. The offered and accepted counts of the
sweep must equal the checker's exactly. They follow from the clear rule and the latencies of section 6. An offer in cycle ``t`` counts
after a clear in cycle ``t + 2`` or earlier, and a grant on ``o_upd`` in cycle
``u`` after a clear in cycle ``u`` or earlier. Section 6 does not give the
cycle in which a truncation or a not-kept event counts, so for those the test
requires only that no count from before a clear survives, that the swept one
counts 0 or 1 times, and that it is kept by the early clears and dropped by
the late ones with exactly one step between. The test logs the step it finds
for each counter.

``counter_clear_read`` takes its expected outputs from a run without the clear
and the clear rule of section 6 alone. A clear in cycle ``k`` leaves every
output up to ``k`` as in that run, and from ``k + 1`` on each output must read
the count of the run less its count in ``k + 1``.

Not covered by the tests: counter saturation at ``2^32 - 1`` and ``G`` above
4 (asserted at the input instead). The saturation and the clear of the four
counters are proved on one lane with every input free (``admit_count.sby``,
verification specification, section 3.6).

The shares measured by the flood tests above (``test_admit`` at
``ENG_CH = 16``), at ``G = 4``, quantum 1 and dither on unless stated, are
listed below (kept events per shot, mean over the steady shots). Beside them
is the share that follows from the rules alone, ``G`` plus an equal part of
the pool left by the other channels, up to the cap.

=========================================  ===========================  ===============
Load                                       Kept per flooded channel     By the rules
=========================================  ===========================  ===============
One channel of 16 flooded                  16.0                         16 (cap)
All 16 flooded                             7.0 each                     4 + 48 / 16 = 7
All 16 flooded, first event 16 cycles      7.0 each                     7
after the trigger
8 of 16 flooded, the others 2 per shot     10.0 each                    4 + 48 / 8 = 10
All 16 flooded, ``G = 0``                  6.6 to 7.4, mean 7.0         112 / 16 = 7
8 of 16 flooded, ``G = 2``, quantum 15,    15.8, 11.6 and 10.0 for the  at most
the others 3 per shot                      other six                    2 + 72 / 8 = 11
=========================================  ===========================  ===============

With a large quantum the channel that takes the turn first in a shot keeps
up to the cap before the others, so the shares are no longer equal.

The SymbiYosys proofs in ``formal/admit`` run at ``ENG_CH = 4`` under the
environment of the TDC and sequencer contracts. Offers of a channel are at
least 4 cycles apart, markers at least 112 cycles apart, live markers
alternate in parity, offers are made only while a shot is live, and ``G`` is
at most 4. The harness tags every offer with its shot number and offer index
in the bin field. Entry records are not driven. The tasks are listed below,
and every one is an unbounded proof by k-induction.

=================  ==========================================  ===========
Task               Property                                    Induction
                                                               depth
=================  ==========================================  ===========
``guarantee``      a guaranteed offer never finds its queue    6
                   full (lane assertion under ``FORMAL``)
``rules``          a shot that refused an event takes no       6
                   further event, and after a removal none of
                   its non-guaranteed events is left queued
``prefix_ch0`` to  on ``o_upd`` the kept events of channel     3
``prefix_ch3``     ``c`` in a shot are offers 0, 1, 2 and so
                   on without a gap (one task per channel)
``progress``       a guaranteed head is granted within 4       4
                   cycles, and a guaranteed offer appears on
                   ``o_upd`` within 34 cycles
``notkept``        the not-kept increment of a lane, removed   6
                   entries plus a refused arrival, never
                   wraps in its 4 bits
=================  ==========================================  ===========

The induction closes with lemmas on the queue occupancy (in the lanes) and on
the kept-event stream of the checked channel (in the harness), which are
proved together with the property. The same rules run as concurrent
assertions in every unit test (``a_guarantee_space``, ``a_no_push_after_end``,
``a_removal_clears_slot``). Run as part of ``make formal``, the seven tasks
before ``notkept`` took 7 minutes 41 seconds in all in parallel on a machine
loaded by other jobs, with 5 minutes 40 seconds of processor time.

In the ``progress`` task the solver picks one offer among the first ``G`` of
its channel's shot, with ``G`` taken from the context at the live marker, and
the harness counts the cycles from the offer until its bin and channel appear
on ``o_upd``. Its lemmas tie the watched entry to its queue position, bound
the time it has waited by its position and the wait of the head, and bound
the time since a shot ended by its guaranteed entries still queued. The task
takes between half a minute and a minute of processor time. The same bounds
run in every simulation at the engine's own ``ENG_CH`` as ``a_g_head_served``
and ``a_g_entry_served`` in ``bk_admit``. The latter reads an observer that
stamps every guaranteed queue write with its cycle.

The prefix property itself is also a concurrent assertion in every
simulation, ``a_accepted_prefix`` in ``bk_admit_lane``. It does not read the
queue. An observer records the first 16 offers of each shot slot in arrival
order and counts the grants of the slot, and every grant must carry the bin
and bank of the offer whose index equals the number of earlier grants in its
shot. Once an event of a shot is not kept, no later event of that shot can
therefore be accepted. The observer is excluded from synthesis and from the
formal runs, which prove the same property on ``o_upd``.
