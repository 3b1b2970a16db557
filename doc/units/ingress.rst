.. ============================================================================
.. ingress.rst : TDC ingress unit
.. ============================================================================

==========================
TDC ingress (bk_ingress)
==========================

1 Design
========

``bk_ingress`` takes the 32 channel TDC ports and the reference port, and
turns each event into an offered event for admission, an entry record, or an
update of the reference histogram. In a zoom shot the channel lanes map
events to the windows of the channel's zoom plan and the reference lane fills
the reference zoom window. It contains one ``bk_ingress_lane`` per
channel and one ``bk_ingress_ref`` for the reference channel. Every lane
registers its port, checks and bins the event in the next cycle, and
registers the result, so an event that arrives in cycle ``n`` appears on
``o_offer`` in cycle ``n + 2``. The lanes share one set of current-shot
registers and one context selection.

The unit follows the datapath specification, sections 2.1, 3 and 8.2. This
document gives what the specification leaves to the implementation.

1.1 Ports
---------

The ports are listed below. Types are those of ``bk_pkg``.

=================  =====  ======================  ================================
Port               Dir    Type                    Description
=================  =====  ======================  ================================
``i_clk``          in     logic                   clock
``i_rst_n``        in     logic                   synchronous reset, active low
``i_tdc_valid``    in     logic [NUM_CH-1:0]      event strobe per channel
``i_tdc_time``     in     tstamp_t [NUM_CH-1:0]   timestamp per channel
``i_ref_valid``    in     logic                   reference strobe
``i_ref_time``     in     tstamp_t                reference timestamp
``i_shot_start``   in     logic                   trigger cycle marker
``i_shot``         in     shot_t                  shot that the marker starts
``i_ctx``          in     ingress_ctx_t           histogram start, dead time and
                          [NUM_CTX-1:0]           reference fields of the contexts
``i_chan_ctx``     in     ingress_chan_t          skew, gate and enable of each
                          [NUM_CTX-1:0]           channel of the contexts
                          [NUM_CH-1:0]
``i_plan``         in     zplan_t [1:0]           zoom plan per bank and channel,
                          [NUM_CH-1:0]            stable during the zoom pass
                                                  that uses it
``i_ref_zs``       in     logic [1:0][9:0]        reference window start ``Z``
                                                  per bank (LSB)
``o_shot_start``   out    logic                   marker, 2 cycles after the input
``o_shot``         out    shot_t                  shot of the forwarded marker
``o_offer_valid``  out    logic [NUM_CH-1:0]      offered event per channel
``o_offer``        out    offer_t [NUM_CH-1:0]    bin, parity and bank
``o_entry_valid``  out    logic [NUM_CH-1:0]      entry record per channel
``o_entry``        out    entry_t [NUM_CH-1:0]    region, start, slot, parity, bank
``o_ref_valid``    out    logic                   reference histogram update
``o_ref_upd``      out    ref_upd_t               bank and reference bin
``o_pending``      out    logic [1:0]             items of each bank in flight
``i_cnt_sel``      in     logic [5:0]             counter selection, 32 is the
                                                  reference lane
``i_cnt_clear``    in     logic                   clears every counter
``o_cnt_order``    out    logic [31:0]            order errors of the selection
``o_cnt_port``     out    logic [31:0]            port-contract errors of the
                                                  selection
``o_port_err``     out    logic                   one-cycle pulse per cycle in
                                                  which a counter increments
=================  =====  ======================  ================================

2 Operation
===========

2.1 Shot timing
---------------

The marker (``i_shot_start`` with ``i_shot``) is registered together with the
events of its cycle. In the following cycle those events are processed with
the ending shot's state, and at the end of that cycle the current-shot
registers (live, zoom, parity, bank) take the new shot and every lane loads
its settings. A zoom shot also loads the windows of ``i_plan[shot.bank]`` and
the reference window start ``i_ref_zs[shot.bank]``. The context, plan and
window start are therefore selected once per shot, and events from the cycle
after the trigger use the new shot.

The context fields ``i_ctx[shot.ctx]`` and ``i_chan_ctx[shot.ctx]`` are
selected in the trigger cycle itself and registered, one cycle ahead of the
lane settings, so that no context port reaches the limit sums of section 2.2.
The slot of a live shot must therefore hold the same contents in the trigger
cycle and in the cycle after it. The commit rule of the interface
specification, section 7, guarantees this, because a commit writes only a
slot that is neither current nor used by a live column. An assertion
(``a_ctx_held``) checks at every live marker that the registered context
equals the slot's contents in the marker cycle. A marker with ``live = 0``
is exempt, since the settings it loads are never read.

``o_shot_start`` and ``o_shot`` are the marker delayed by 2 cycles, the
latency of every lane. An offer or reference update in the cycle of
``o_shot_start`` belongs to the ending shot, and later ones to the new shot.
A marker with ``live = 0`` ends the shot without starting one, and events
that arrive while no shot is live are ignored without being counted.
Markers must be at least 3 cycles apart, which every shot period satisfies.

2.2 Lane checks
---------------

Each channel lane applies the steps below to an event in a live shot, in
order.

=====================  ======================================================
Step                   Rule
=====================  ======================================================
Enable                 A lane disabled in the shot's context drops the event
                       and counts nothing.
Order                  A timestamp not above the last accepted timestamp of
                       the same shot is dropped and counted as an order error.
Port contract          An accepted event fewer than 4 cycles after the
                       previous accepted event of the lane, in any shot, is
                       counted and processed.
Bin                    ``b = (ts - skew - HIST_START) >> 4`` for
                       ``0 <= ts - skew - HIST_START < 12288``.
Offer (coarse)         The event is offered when ``b < 64`` or
                       ``64 + gate_start <= b <= 64 + gate_end``.
Offer (zoom)           The event is offered with bin
                       ``768 + 32 w + ((t - W_w) >> 1)`` when a valid window
                       ``w`` has ``W_w <= t < W_w + 64``, with
                       ``W_w = HIST_START + 1024 + 2 s_w``.
=====================  ======================================================

An event dropped for order neither moves the previous-event cycle of the
port-contract check nor updates the dead-time tracking.

The lane compares the raw timestamp with limits computed once per shot, so
the per-event path is a few subtractions in parallel followed by a bin select.
Each lane holds three regions, each with a valid bit, a start and a base in
timestamp units, loaded at the marker as listed below.

======  =======================================  ============
Region  Coarse shot                              Zoom shot
======  =======================================  ============
0       span, starting at ``skew + HIST_START``  window 0
1       gate, valid when the region exists       window 1
2       not valid                                window 2
======  =======================================  ============

The distance from the timestamp to region 0 gives the coarse bin, and the
distance to each window start gives the window test (``0 <= d < 64``) and the
zoom bin (``d >> 1``). The plan guarantees that valid windows never overlap,
which an assertion checks in every zoom shot. The start and base of a coarse
region are one sum of registered context fields each. The plan still comes
from the ports in the marker cycle, so a window start or base is a sum of the
context fields, shared by the three windows, to which the plan start is added
last.

2.3 Entry records
-----------------

Every accepted event updates the lane's tracking of the last port event. For
each valid region the lane stores, at that event, whether a record would be
due if the event stayed the last one before the region start ``R``, together
with its slot. The test is made on ``y = ts - (R + skew - D + 1)``, and the
record is due when the event lies before ``R`` and ``y >= 0``. The rest of the
rule depends on the pass, as the table below shows.

=============  ==========================  ===============================
Pass           Due also needs              Slot ``o - 1``
=============  ==========================  ===============================
Coarse         the event was not offered   ``y >> 4``
Zoom           no further condition        ``min(31, y >> 1)``
=============  ==========================  ===============================

Zoom records carry the region ``ZOOM0 + w`` and the start bin ``768 + 32 w``.

A region is passed by the first accepted event with ``t >= R``, and the stored
record is then pushed. At a marker, every region not yet passed pushes its
stored record, taking the marker cycle's own event into account. Records of
the ending shot carry its parity and bank, and may follow the forwarded marker
by up to two cycles. One event can pass several regions, so up to three
records are pushed in one cycle, in region order. The records are placed in a
four-entry queue per lane and leave at one per cycle. A shot pushes at most
three records, and the next shot cannot push before its second event, which
arrives one cycle after its first at the earliest. By then at most two records
of the ending shot remain, so four entries are enough even when the port
contract is broken, and an assertion checks that the queue never overflows.

2.4 Reference lane
------------------

The reference lane applies the enable (``ref_enable``), order and port-contract
rules of a channel lane. In a coarse shot it writes reference bin
``(ts - REF_START) >> 4`` when ``0 <= ts - REF_START < 1024``. In a zoom shot
it writes reference bin ``64 + ((ts - REF_START - Z) >> 1)`` when
``0 <= ts - REF_START - Z < 64``, with ``Z`` from ``i_ref_zs`` of the shot's
bank. The lane adds ``Z`` to its start at the marker (``Z = 0`` in a coarse
shot), so both passes use the same subtraction. ``bk_ref_hist`` holds the 96
bins of each bank, and its updates, pair reads (pairs 32 to 47 for the zoom
bins) and clears need no change for the zoom bins.

3 Counters
==========

Each of the 33 lanes has a 32-bit saturating order-error counter and a
port-contract-error counter. ``o_cnt_order`` and ``o_cnt_port`` show the
counters of lane ``i_cnt_sel`` one cycle after the selection. Selection 32 is
the reference lane at every channel count, and a selection that names no lane
of the build (8 to 31 at 8 channels, or above 32) reads zero.
``i_cnt_clear`` is the pulse that the host raises in cycle ``k + 1`` for a
``CNT_CLEAR`` write in cycle ``k``. Each lane keeps its errors of the cycle
before, and at the edge that ends ``k + 1`` every counter restarts from the
errors of ``k`` and ``k + 1``, also when it was saturated, while the read
registers take the errors of ``k`` of the selected lane. From ``k + 2`` on the
outputs are those of a clear at the end of ``k``: an error that a lane
reports in cycle ``k`` still counts and shows first in ``k + 2``, and every
earlier one is dropped. The outputs in ``k + 1`` are not zeroed, and no host
read samples them, because a read is never requested in the cycle of a
write. At the host this gives the clear rule of the interface specification,
section 8. ``o_port_err`` is high for one cycle after
any counter increments, and in ``k + 1`` for any error of cycle ``k``.

4 Pending items
===============

``o_pending[b]`` is high while any item of bank ``b`` is in the unit. The
items counted are listed below.

===========================  ================================================
Item                         Bank
===========================  ================================================
Event in an input register   bank of the current shot, while a shot is live
Marker in the input stage    bank of the ending shot, for its end records
Offer or reference update    its own bank
Queued entry record          its own bank
===========================  ================================================

An event in the input register is counted before its checks, so a disabled
lane or a dropped event can hold the bit for one cycle.

5 Verification
==============

The unit tests are in ``dv/unit/ingress`` and run with
``pytest dv/unit/ingress`` at ``NUM_CH = 32``. The expected offers, entry
records, reference bins and counters of coarse shots come from the reference
model (``bk_model.ingress``). Those of zoom shots come from a separate Python
implementation of the datapath specification, section 8.2, kept with the
tests (``zoom_model.py``), which was written before the reference model had
its zoom lanes (``zoom_shot`` and ``ref_zoom_shot`` of ``bk_model.ingress``).
Each test also checks that every offer has its event exactly 2 cycles
earlier, that the tags match the shot by the marker rule, that zoom records
come in window order, and that ``o_pending`` covers every output item. The
tests are listed below.

==============================  =============================================
Test                            Content
==============================  =============================================
``entry_records_directed``      span and gate records with values worked out
                                by hand, an end-of-shot record
``trigger_cycle_attribution``   event in the trigger cycle, end marker, events
                                while no shot is live
``error_counters``              order and port-contract errors on a channel
                                and on the reference lane, clear, selections
                                that name no lane
``zoom_and_disabled``           disabled lane and reference, zoom shot with
                                an empty plan
``reset_midstream``             reset in mid-shot, marker and event in the
                                first cycle after reset
``random_shots``                14 shots on all 33 lanes with random contexts,
                                an end marker in the middle, fixed seed
``zoom_window_edges``           events at ``W - 1``, ``W``, ``W + 63`` and
                                ``W + 64`` of three windows, with a skew
``zoom_entry_records``          records after offered and not-offered events,
                                three in one cycle and three at the shot end,
                                ``o = 32``, ``t_last + D = W`` and one LSB
                                above, values worked out by hand
``zoom_invalid_and_disabled``   invalid windows, an empty plan, a disabled
                                channel, the plan of the shot's bank, a window
                                at start 5600
``zoom_reference_window``       reference zoom bins at the window edges with
                                ``Z`` of both banks, and a coarse shot
``zoom_queue_depth``            three records at a shot end and three at the
                                second event of the next shot, one cycle after
                                the first
``random_zoom_shots``           24 mixed coarse and zoom shots on all 33 lanes
                                with random plans, window starts and contexts,
                                plans changed between passes, fixed seed
``counter_clear_sweep``         a clearing write in each of the 10 cycles from
                                3 before to 6 after the arrival of an order
                                error and of a port-contract error, on
                                channel 5 and the reference lane, with errors
                                before and after the swept cycles
``counter_clear_read``          the stimulus of ``counter_clear_sweep`` with
                                channel 5 or the reference lane selected,
                                a clearing write in each of the 5 cycles from
                                3 before to 1 after every cycle in which the
                                outputs show a new count, outputs compared in
                                every cycle that a host read can sample
==============================  =============================================

``error_counters``, ``trigger_cycle_attribution``, ``random_shots``, the
six zoom tests and both clear tests also run at ``NUM_CH = 8``. All
twenty-five runs pass.

Section 3 does not give the cycle in which an error increments its counter,
so ``counter_clear_sweep`` checks only what the clear rule fixes. After every
clear each counter must hold the model's errors (``ingress_shot`` and
``ref_shot``) of the events after the clear, plus 0 or 1 for the swept event,
and the swept event must be kept by the early clears and dropped by the late
ones with exactly one step between. The test logs the step it finds.
``counter_clear_read`` takes its expected outputs from a run without the
clear and the rule of section 3 alone. A clear in cycle ``k`` leaves every
output up to ``k`` as in that run, and from ``k + 2`` on the outputs must read
the count of the run less its count in ``k + 1``. Lint
of the unit alone with
``verilator --lint-only -Wall`` and ``slang -Wextra`` is clean at ``NUM_CH``
of 32 and 8, and Yosys elaborates it at ``NUM_CH = 8`` without latches or
undriven nets.

The saturation of the order-error and port-contract-error counters of all
33 lanes, and their clear, are proved at ``NUM_CH = 32`` with every input
free (``formal/ingress/ingress_count.sby``, verification specification,
section 3.6). No test reaches ``2^32 - 1``.

The admission tests in ``dv/unit/admit`` add ``zoom_entries``, which offers
zoom bins with three window records per shot and checks that a record
reaches the truncation memory only when its window does not start after the
truncation bin (truncated in window 0, at the start of window 1, inside
window 1, and not truncated).
