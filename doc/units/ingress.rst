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
update of the reference histogram. It contains one ``bk_ingress_lane`` per
channel and one ``bk_ingress_ref`` for the reference channel. Every lane
registers its port, checks and bins the event in the next cycle, and
registers the result, so an event that arrives in cycle ``n`` appears on
``o_offer`` in cycle ``n + 2``. The lanes share one set of current-shot
registers and one context selection.

The unit follows the datapath specification, sections 2.1 and 3. This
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
``i_ctx``          in     ctx_t [NUM_CTX-1:0]     column contexts
``i_chan_ctx``     in     chan_cfg_t              channel part of the column
                          [NUM_CTX-1:0]           contexts
                          [NUM_CH-1:0]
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
its settings from ``i_ctx[shot.ctx]`` and ``i_chan_ctx[shot.ctx]``. The
context is therefore selected once per shot, and events from the cycle after the trigger use the new shot.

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
Offer                  The event is offered when ``b < 64`` or
                       ``64 + gate_start <= b <= 64 + gate_end``, in a coarse
                       shot.
=====================  ======================================================

An event dropped for order neither moves the previous-event cycle of the
port-contract check nor updates the dead-time tracking. Both readings follow
the reference model.

The lane compares the raw timestamp with limits computed once per shot
(``skew + HIST_START`` and the gate edges in timestamp units), so the per-event
path is one subtraction for the bin and a few comparisons in parallel.

2.3 Entry records
-----------------

Every accepted event in a coarse shot updates the lane's tracking of the last
port event. For each region (span, and gate when ``gate_start > 0`` and the
gate is not empty) the lane stores, at that event, whether a record would be
due if the event stayed the last one before the region start ``R``, together
with its slot. The test is made on ``y = ts - (R + skew - D + 1)``: the record
is due when the event is not offered, lies before ``R`` and ``y >= 0``, and
the slot ``o - 1`` is ``y >> 4``.

A region is passed by the first accepted event with ``t >= R``, and the stored
record is then pushed. At a marker, every region not yet passed pushes its
stored record, taking the marker cycle's own event into account. Records of
the ending shot carry its parity and bank, and may follow the forwarded marker
by one cycle. The records are placed in a two-entry queue per lane and leave
at one per cycle. The span record goes ahead of the gate record when both are
pushed together. A shot pushes at most two records and the next shot cannot
push before its second event, so the queue never overflows, which an
assertion checks.

2.4 Reference lane
------------------

The reference lane applies the enable (``ref_enable``), order and port-contract
rules of a channel lane. In a coarse shot it writes reference bin
``(ts - REF_START) >> 4`` when ``0 <= ts - REF_START < 1024``. It writes
nothing in a zoom shot.

2.5 Zoom shots
--------------

Zoom windows are not yet part of the design, so a lane offers no event and
emits no entry record in a zoom shot. The order and port-contract checks
still apply.

3 Counters
==========

Each of the 33 lanes has a 32-bit saturating order-error counter and a
port-contract-error counter. ``o_cnt_order`` and ``o_cnt_port`` show the
counters of lane ``i_cnt_sel`` one cycle after the selection, and read zero
for selections above 32. ``i_cnt_clear`` clears every counter and wins over
an increment in the same cycle. ``o_port_err`` is high for one cycle after
any counter increments.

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
records, reference bins and counters come from the reference model
(``bk_model.ingress``). Each test also checks that every offer has its event
exactly 2 cycles earlier, that the tags match the shot by the marker rule,
and that ``o_pending`` covers every output item. The tests are listed below.

==============================  =============================================
Test                            Content
==============================  =============================================
``entry_records_directed``      span and gate records with values worked out
                                by hand, an end-of-shot record
``trigger_cycle_attribution``   event in the trigger cycle, end marker, events
                                while no shot is live
``error_counters``              order and port-contract errors on a channel
                                and on the reference lane, clear, selection
                                out of range
``zoom_and_disabled``           disabled lane and reference, zoom shot
``reset_midstream``             reset in mid-shot, marker and event in the
                                first cycle after reset
``random_shots``                14 shots on all 33 lanes with random contexts,
                                an end marker in the middle, fixed seed
==============================  =============================================

``trigger_cycle_attribution`` and ``random_shots`` also run at
``NUM_CH = 8``. All eight runs pass. Lint with ``verilator --lint-only -Wall``
and ``slang -Weverything`` is clean at ``NUM_CH`` of 32 and 8, apart from
unused package parameters.
