.. ============================================================================
.. datapath.rst : behaviour of the event path and the DSP path
.. ============================================================================

======================================
Brisket-dToF datapath specification
======================================

1 Time base
===========

All timing is derived from the 64 MHz core clock. One clock period is exactly
125 TDC LSB (125 ps each). Timestamps are 16-bit unsigned values measured from
the laser trigger of the shot in which the event arrives at the port.

The following quantities are used below.

============================  ===========================================
Quantity                      Definition
============================  ===========================================
``t``                         timestamp after skew removal, ``ts - skew``
                              (17-bit signed, negative values are never
                              offered)
``HIST_START``                context field ``hist_start`` (LSB)
Coarse bin of ``t``           ``(t - HIST_START) >> 4``, valid for
                              ``0 <= t - HIST_START < 12288``
Pre-pulse bins                coarse bins 0 to 63
Range bin ``r``               coarse bin ``64 + r``, ``r`` in 0 to 703
Reference bin                 ``(ts_ref - REF_START) >> 4`` in 0 to 63
Dead time ``D``               context field ``dead_time``, 0 to 512 LSB
============================  ===========================================

2 Shots, periods and columns
============================

2.1 Shot attribution
--------------------

A shot begins in the cycle after its trigger pulse (``o_laser_trig``). An
event that arrives at a TDC port in the trigger cycle belongs to the shot
that is ending. Every event is tagged with its shot parity and with the bank
of its period, and it keeps them through admission and the histogram engine.

2.2 Periods and columns
-----------------------

Period ``k`` holds the coarse pass of column ``k`` and the zoom pass of
column ``k-2``, which is the column whose coarse pass ran two periods earlier.
Period ``k`` accumulates into bank ``k mod 2``, so both passes of a column land
in the same bank. A pass fires the ``shots_coarse`` or ``shots_zoom`` shots of
its own column's context, and a count of zero acts as one. The first two
periods after an enable carry no zoom pass.

The shots of the two passes are interleaved within the period as follows:

1. the first shot is a zoom shot when the period has a zoom pass,
2. zoom and coarse shots then alternate while both passes have shots left,
3. the remaining shots of the longer pass follow.

With 128 coarse and 128 zoom shots a period is therefore 256 shots that
alternate between two columns, starting with the zoom column. A period that has
only one pass fires it alone.

The sequencer raises its internal column-boundary strobe exactly two cycles
before the first trigger of every period. At the strobe the host applies a
pending commit (see the interface specification). A new column is bound one
cycle after the strobe to the context current in that cycle. Its address is 0
for the first column after an enable. Otherwise it is the previous column's
address plus one, or 0 when that value is not below ``columns`` of the bound
context. The column keeps its address and context for its zoom pass and its
DSP jobs, so a commit between its two passes changes neither. The rate limit
can delay the first trigger beyond the two cycles in one case only, given in
section 2.3.

The first shot of period ``k+1`` is fired only when bank ``(k+1) mod 2`` is
fully cleared. While the sequencer holds a trigger for this reason it counts
idle cycles and raises the overrun interrupt once per held boundary.

Every period ends with one column record (``col_done``), which names the
period's bank, its coarse column and its zoom column (section 8.1). A
zoom-only period has no coarse column.

A stop takes effect at the end of the running period. The sequencer then runs
zoom-only periods for the columns whose coarse pass is complete, at most two,
with the same bank and boundary rules, and goes idle once both banks are
cleared after the last of them. Every started column therefore fires its zoom
pass. When the stop falls into the first period after an enable, the period
after it would carry no pass and is skipped. An end marker then releases bank 0,
and column 0 fires its zoom pass on bank 0 once that bank has been cleared.
Idle cycles and overruns are not counted in zoom-only periods or at their
boundaries, because they wait for the DSP by design. Idle cycles are added
with the trigger that ends the wait, so a wait that is cut short by an abort,
or by a stop that leaves only zoom-only periods, is not counted.

2.3 Per-column rate limit
-------------------------

Two synthesis parameters bound the shot rate of every emitter column: a
minimum interval of ``RATE_MIN_INTERVAL`` cycles (default 224) between two
triggers of one column, and a token bucket per column of depth
``RATE_BUCKET_DEPTH`` (default 64) refilled with one token every
``RATE_REFILL_CYC`` cycles (default 256). A trigger consumes one token and is
held while its column has none or its interval has not passed. No register
setting changes these limits, and every trigger is checked against them.
Cycles held by the rate limit are counted as laser idle cycles.

At a period boundary the limit is checked for the column that fires first in
the new period. This is the stored zoom column when the period has a zoom
pass, and otherwise the new coarse column, whose address the sequencer derives
from the context current three cycles before the trigger. A commit at the
strobe that moves that address (possible only in the second period after an
enable) is checked again at the bind, and only then can the first trigger come
later than two cycles after the strobe.

With the default limits the laser never idles in whole sweeps at three or more
columns when both passes have the same shot count. Every column's shots are
then at least two triggers apart, which is at least 224 cycles, and at three
columns the zoom-first order keeps the zoom column of period ``k``, which is the
coarse column of period ``k+1``, three triggers apart across the boundary. One
column fires at most 256 shots in two successive periods, which the bucket
covers with more than 30 tokens to spare. The limit holds the trigger in the
cases below.

* In the first two periods after an enable and in zoom-only periods every shot
  hits one column, so every interval is 224 cycles.
* With one or two columns the coarse and zoom passes hit the same column, so
  every interval is at least 224 cycles. With one column the bucket also runs
  empty after about 115,000 cycles of continuous firing, and the column then
  fires once per refill.
* With unequal counts the longer pass fires adjacent shots of one column at
  its end, ``shots_coarse - shots_zoom`` of them when the coarse pass is longer
  and ``shots_zoom - shots_coarse - 1`` when the zoom pass is longer. Each is
  held to 224 cycles.
* With equal counts above 256 shots per pass at three columns, or above 512
  at four or more, a column's bucket can run empty late in its busy periods
  (without dither, the worst case), and its shots are then held to one per
  refill.

3 Ingress
=========

3.1 Offered events
------------------

Each of the 32 lanes handles its channel as follows, using the context of the
shot in which the event arrived.

1. A lane whose channel is disabled in the context drops every event without
   counting it.
2. The skew is subtracted, ``t = ts - skew``.
3. A timestamp that is not strictly greater than the previous accepted port
   timestamp of the same channel and shot is dropped and counted as an order
   error. Dropped events do not update the dead-time tracking.
4. An event that passes steps 1 and 3 and arrives fewer than four cycles
   after the previous event of the channel that passed them, in the same
   shot or an earlier one, is processed normally and counted as a
   port-contract error. Events dropped by step 1 or 3, and events that
   arrive while no shot is running, are not checked and do not move the
   cycle that the check counts from.
5. In a coarse shot the event is offered if its coarse bin ``b`` is a pre-pulse bin
   (``0 <= b < 64``) or a range bin inside the channel's range gate
   (``64 + gate_start <= b <= 64 + gate_end``). An empty gate
   (``gate_end < gate_start``) offers pre-pulse events only. The pre-pulse
   bins are offered whatever the gate, so a gate that opens late still leaves
   the ambient measurement intact.

Zoom shots map events to the windows of the zoom plan (section 8.2). An
offered event carries its event-layout bin (``b`` for coarse shots), its
shot parity and its bank. Events that are not offered consume no budget.

3.2 Entry records
-----------------

Events that are not offered still leave the detector dead for ``D``. Each lane
keeps the time of the last port event of the shot (offered or not) and
whether it was offered. A coarse shot has two regions:

* the span region, which starts at coarse bin 0 (``t = HIST_START``),
* the gate region, which starts at coarse bin ``64 + gate_start`` and exists
  only when ``gate_start > 0`` and the gate is not empty.

When the shot passes the start ``R`` of a region, the lane checks the last
port event before ``R``. If that event was not offered and
``t_last + D > R``, the lane emits an entry record with the live-from offset

``o = (t_last + D - R + 15) >> 4``, in 1 to 32,

meaning that the shot is dead in the first ``o`` bins of the region. The
region start is passed when the first port event with ``t >= R`` arrives, or
at the end of the shot. An offered last event needs no record, because the
pile-up unit's dead-time term already covers histogrammed events.

The entry record carries the region, the event-layout bin of the region start,
the slot ``o - 1``, the shot parity and the bank.

3.3 Reference lane
------------------

The reference lane applies ``REF_START`` instead of the skew and the gate, and
updates reference bin ``(ts - REF_START) >> 4`` when it lies in 0 to 63 and
the reference channel is enabled. It takes part in the order and port-contract
checks. The reference histogram accepts one update per cycle, so the lane
needs no FIFO of its own.

4 Admission
===========

4.1 Queues
----------

Each engine has one 8-entry FIFO per channel. The FIFOs sit in the admission
unit rather than in ingress, because their space check, the discard of an
ending shot's tail and the guarantee bound are all admission rules. An offered
event is marked guaranteed when it is among the first ``G`` offered events of
its channel's shot, using the ``G`` of that shot's context.

4.2 Service
-----------

Each engine serves at most one event per cycle. In every cycle:

1. If any channel's FIFO head is guaranteed, one such head is served, chosen
   by round robin among those channels, starting after the channel served
   last by this rule.
2. Otherwise a non-guaranteed head may draw on its shot's pool by deficit
   round robin. The pool of a shot holds ``112 - ENG_CH * G`` slots. Each
   channel's deficit counter gains the quantum when the round robin visits
   it, and a service costs one. A channel below the cap of 16 kept events in
   the shot is eligible.

4.3 Not kept
------------

An event is not kept in the following cases:

* it arrives while its FIFO is full (not kept for space),
* it reaches the head while its channel has kept 16 events of its shot, or
  its shot's pool is exhausted (not kept for budget),
* it is a queued non-guaranteed event of an ending shot at the moment its
  channel's first event of the new shot is written to the FIFO (not kept for
  budget, and the whole tail of the ending shot is discarded in that cycle),
* its channel's shot has already ended.

The first event of a shot that is not kept ends the channel's shot, and every
later event of the shot is discarded. Guaranteed events are never dropped for
space. Kept events therefore form a time-ordered prefix of the channel's
offered events in each shot.

4.4 Shot finalization
---------------------

Once a channel's shot has no pending events and the next shot has started,
its truncation bin (the bin of the earliest offered event that was not kept)
is written to the truncation histogram, followed by its entry records except
those whose region starts after the truncation bin. Truncation and entry
updates are queued and leave at one per cycle.

4.5 Counters
------------

Each channel has 32-bit saturating counters of offered events, accepted
events (kept and written), truncated shots and not-kept events. Ingress holds
the order-error and port-contract-error counters.

5 Histogram engines
===================

5.1 Layouts
-----------

Each bank of an engine holds an event memory and a truncation memory. Bins
are 12-bit saturating counts packed two per 24-bit word. The channel layouts
are listed below.

=================  =========================  =============================
Memory             Channel-local bins         Content
=================  =========================  =============================
Event              0 to 767                   coarse bins
Event              768 to 863                 zoom bins
Truncation         0 to 767                   coarse truncation bins
Truncation         768 to 863                 zoom truncation bins
Truncation         864 to 895                 span entry counts, slot 0 to 31
Truncation         896 to 927                 gate entry counts, slot 0 to 31
Truncation         928 to 1023                zoom entry counts
=================  =========================  =============================

The word address of local channel ``c`` and bin ``b`` is
``(c * 864 + b) >> 1`` in the event memory and ``(c * 1024 + b) >> 1`` in the
truncation memory. Even bins sit in bits 11:0 and odd bins in bits 23:12.

5.2 Update and forwarding
-------------------------

An update reads its word on port A, increments the addressed bin with
saturation at 4095 and writes the word on port B two cycles later. An update
to a word that is still in flight uses the in-flight value. The compare
includes the bank, so updates on both sides of a bank swap never forward
across banks.

5.3 Release, read and clear
---------------------------

A bank is released to the DSP when it is not the acquisition bank and no
event, truncation or entry record for it remains in ingress, admission or the
engine pipeline. The DSP reads one word (two bins) per cycle from both
memories at the same pair index and each word read is cleared one cycle later
on port B. Pair indices 432 and above exist only in the truncation memory.
The bank counts as cleared one cycle after the last clear write that follows
the DSP's bank-done strobe, and stops counting as cleared when an update for
it arrives. The sequencer sees a bank as ready only when it is cleared and no
period of that bank is still in the DSP path, which ends when its last job
has left the range estimator (section 8.3). After reset every word of both banks is cleared
before the sequencer may fire.

The last shot of a run (stop or abort) is ended by an end marker, issued
when the next trigger would have fired, in place of that trigger. It
finalizes the shot like a trigger (entry records, truncation and the tail
discard). Only after the marker does the acquisition bank move off the last
period's bank, once the other bank is ready, so the engines can release the
last bank without a new period and no event of the last shot arrives after
its bank was read.

6 DSP path
==========

6.1 Job order
-------------

When a period ends and its bank is released, the scheduler runs the period's
DSP work in the order of section 8.3: the reference job, the zoom jobs of the
period's zoom column and the coarse jobs of its coarse column. The reference
job streams the 32 pairs of the reference coarse histogram as ``JOB_REF``
beats. A coarse job reads, for its channel, the 16 pairs of span entry
counts, the 16 pairs of gate entry counts and the 384 pairs of coarse bins.
The beats carry the job descriptor, the segment and the pair index. An
aborted column is read and cleared in the same order with the drop flag set
and produces no records, plan or canceller update.

The reader also finds the largest reference coarse count. The coarse column
is flagged no-reference when that count is below ``ref_min`` or the reference
channel is disabled, and the canceller does not adapt on it.

The stream passes the pile-up unit, the crosstalk canceller, the matched
filter and the peak detector in that order. The pile-up unit sends the
corrected rates of the 64 reference bins and of the 768 coarse bins of every
channel to the canceller. The canceller keeps the reference bins and forwards
only the 352 range pairs of each coarse job. After the last coarse job of a
column the canceller runs its adaptation batch (section 7.5), and it takes
the next column's reference job only when the batch is done.

6.2 Live-shot count and corrected rate
--------------------------------------

For coarse bin ``i`` of channel ``c`` with ``N = shots_coarse``:

* ``h_i`` is the event count and ``t_i`` the truncation count of the bin,
* ``T_i`` is the sum of ``t_j`` for ``j < i`` (truncations strictly before the
  bin),
* ``S_i`` is the sum of ``h_j`` for ``max(0, i - W) <= j < i`` with
  ``W = max(0, (D >> 4) - 1)``. An event leaves the rest of its own bin and
  about ``D / 16 - 0.5`` further bins dead, so the bin that holds the end of
  the dead time is counted as live,
* ``E_i`` is the number of shots still dead at the bin from entry records:
  for a bin ``d`` bins after the start of a region, the sum of the region's
  entry counts of slots ``d`` to 31 (offsets ``o > d``), and zero 32 or more
  bins after the region start.

The hits of the bin are ``H_i = h_i + t_i``, because a truncating event is a
detection in a live shot. The live-shot count is
``L_i = N - T_i - S_i - E_i``.

The bin carries no data when it is a range bin outside the gate, or when
``L_i`` is below ``max(live_floor, 1)``. Otherwise:

* when ``H_i = 0``, ``lambda_i = 0``,
* when ``H_i >= L_i``, the logarithm uses ``L_i - H_i = 1`` and the bin is
  flagged saturated (a target that fires in every live shot),
* otherwise ``lambda_i = ln(L_i / (L_i - H_i))``.

A bin whose event count ``h_i`` is 4095 is also flagged saturated. The carried
``L_i`` is clamped to 0..4095.

``lambda`` is a signed Q4.11 value produced by the CORDIC lanes described in
the pile-up unit section. The float64 NumPy model sets its error bound.

The reference bins of a ``JOB_REF`` beat use the same rules with
``N = shots_coarse``, no truncation and no entry counts, so
``L_j = N - S_j`` with ``S_j`` summed over the reference counts of the
``W`` bins before bin ``j``. Their ``amb_sum`` is zero.

6.3 Ambient
-----------

With ``P = 2^pre_len_log2`` and guard ``g`` (clamped to ``64 - P``), the
pre-pulse gate is coarse bins ``64 - g - P`` to ``64 - g - 1``. The ambient sum
``A_sum`` is the sum of the Q4.11 lambda values over the gate, treating a
no-data bin as zero. The ambient rate per bin and shot, in Q4.11, is

``A = (A_sum + P / 2) >> pre_len_log2`` (``A = A_sum`` when ``P = 1``).

6.4 Residual stream
-------------------

For range bin ``r`` (0 to 703) the canceller forwards the residual and the
variance base below, with ``y_r`` the crosstalk prediction of section 7.2
(zero for ``r >= R``, where ``R = min(xt_range, 32)``):

* ``e_r = sat16(lambda_r - A - y_r)``, or 0 for a no-data bin,
* ``b_r = min(65535, A + max(0, y_r))``, the expected rate under the square
  root of the threshold, which adds the predicted crosstalk in the first
  ``R`` bins,
* ``L_r``, the no-data flag and the saturated flag of the bin.

``sat16`` clamps to -32768..32767.

6.5 Matched filter
------------------

The filter correlates the residual with the coarse template ``t[0..15]``
(signed Q2.14, context field ``tmpl_coarse``):

``F_r = (sum over k of t[k] * e[r + k - 7] + 2^13) >>> 14``

where ``e`` is zero outside range bins 0 to 703. ``F_r`` is a signed Q12.11
value in 24 bits and never overflows. Output ``r`` carries ``b_r``, ``L_r``
and the flags of bin ``r``. Per job the filter also forwards the template
energy ``S2 = (sum over k of t[k]^2 + 2^13) >> 14`` (Q7.14) and the largest
tap magnitude ``T = max |t[k]|`` (Q2.14, with ``|-32768| = 32768`` clamped to
32767). The default template has ``t[7] = 1.0`` and ``t[6] = t[8] = 0.5``.

6.6 Detection
-------------

The test is made in the count domain, where a bin's expected ambient count
is small late in the range. For a range bin that carries data, with
``kq`` the unsigned Q4.4 context field ``k``:

* ``X_r = F_r * L_r``, the excess count in Q.11,
* ``Mg = (kq^2 * T) >> 13``, a margin of ``k^2 / 4`` counts scaled by the
  largest tap,
* ``M_r = X_r - Mg``.

The bin passes the threshold when

``M_r > 0`` and ``M_r^2 * 2^11 > kq^2 * S2 * b_r * L_r``.

For a single-tap template this is ``H - mu > k sqrt(mu) + k^2 / 4`` with
``mu`` the expected count ``L (A + y)``, the square-root (Anscombe) form of a
Poisson upper bound. For large ``mu`` it tends to the Gaussian test
``lambda - A > k sqrt(A / L)``, and for ``mu`` near zero it needs at least
``k^2 / 4`` hits. The false-echo probability per bin is therefore at most the
one-sided Gaussian tail of ``k``, about 2.9e-7 at ``k = 5`` and 1.3e-3 at
``k = 3``, and far below it where ``mu`` is small. The figure assumes a
corrected rate well below one per bin and shot, because the variance of the
corrected count grows as ``L (e^lambda - 1)`` rather than ``L lambda``. At
20 Mcps (``lambda`` near 0.04) the rate can exceed the Gaussian tail by about
a quarter. With a longer template the
terms are correlated over neighbouring bins, and the figure holds per
independent group of bins. ``M_r`` values of ``2^31`` or more pass without the
square.

A bin is a peak when it passes the threshold, its ``F`` is greater than the
``F`` of every data bin in the ``radius`` bins before it and not less than the
``F`` of every data bin in the ``radius`` bins after it. Bins without data
take no part in the comparison. The four peaks with the largest ``F`` are
kept, ties to the lower bin, and are then reported in order of increasing
bin.

6.7 Echo values
---------------

The echoes of a coarse job go to the zoom planner (section 8.5). For a peak
at range bin ``r`` (coarse bin ``64 + r``):

* ``intensity = min(65535, (N * F_r) >> 11)``,
* ``confidence`` is the largest ``c`` in 0 to 255 with
  ``c^2 * S2 * b_r * L_r <= M_r^2 * 2^11`` (``c`` on the Q4.4 scale of
  ``k``, so an echo at the threshold has a confidence near ``kq``), and 255
  when ``b_r = 0``,
* the saturated flag is the flag of the peak bin,
* the double-talk flag is the channel's detector result of section 7.4 for
  the column.

7 Crosstalk canceller
=====================

7.1 Regressor
-------------

The regressor is the corrected reference coarse histogram, aligned so that
reference bin ``xt_align`` lies under range bin 0:

``x[m] = lambda_ref[xt_align + m]`` for ``m`` in -15 to 31,

and ``x[m] = 0`` where ``xt_align + m`` is outside 0 to 63 or the reference
bin carries no data. ``x`` is Q4.11. ``x_max`` is the largest ``x[m]`` for
``m`` in -15 to ``R - 1``. ``xt_align`` is a calibration value: it places
the reference bin that holds the laser pulse under the range bin of a
cover-glass return. With the reset values of ``REF_START`` and ``HIST_START``
the reference pulse is expected 512 LSB after ``REF_START`` (reference bin 32)
and a return from the cover glass in range bin 0, which ``xt_align = 32``
lines up.

From the regressor the reference job derives, for every sample ``i`` in 0 to
``R - 1``:

* the energy ``p_i = sum over k of x[i-k]^2`` (unsigned, 22 fractional
  bits, exact, below ``2^33``),
* ``den_i = (xt_eps << 8) + p_i``, which is at least 256 because ``xt_eps``
  is clamped to at least 1,
* the shift ``z_i`` in 0 to 37 that puts the leading one of ``den_i << z_i``
  at bit 37, and ``dn_i = (den_i << z_i) >> 22``, in 2^15 to 2^16 - 1,
* the quotient ``q_i = floor(xt_mu * 2^16 / dn_i)``, in 0 to 2^17 - 1, from
  a sequential restoring divider.

This represents the normalized step ``nu_i = mu / (eps + p_i)`` as
``q_i * 2^(z_i - 31)`` in units of 1/lambda^2.

7.2 Prediction
--------------

Each channel ``c`` has 16 weights ``w_c[k]`` (signed Q1.14), kept across
columns. For the first ``R`` range bins the prediction is

``y_r = sat16((sum over k of w_c[k] * x[r-k] + 2^13) >>> 14)`` (Q4.11).

The weights are those left by the previous column's adaptation batch. A
channel that has not been calibrated since reset has all weights zero.

7.3 Freeze rules
----------------

Two detectors look at a channel's first ``R`` range bins in each coarse job.
The double-talk (Geigel) detector fires when any data bin has

``e_r * 16 > xt_dt_gain * x_max``,

and is off when ``xt_dt_gain`` is zero or ``x_max`` is not positive (no
reference light, where the comparison would fire on noise). The residual detector fires when any
data bin's residual passes the single-bin form of the detection threshold,
``M = e_r * L_r - 2 kq^2 > 0`` and ``M^2 > 8 kq^2 * b_r * L_r``, which is
section 6.6 with ``t[7] = 1.0`` alone. A glass return that is predicted well
therefore never freezes its own channel, while a target in the region does,
before it can be learned as crosstalk. The Geigel test uses the residual
rather than the raw rate, so a strong cover-glass return that the weights
predict well does not freeze its channel either.

7.4 Calibration and hold-over
-----------------------------

Weights are learned from zero only under the calibration command. Writing 1
to ``CTRL.CAL`` latches the command with the column count in ``XT_CAL``
(0 counts as 1, reset value 16). The next reference job that is not dropped
takes the command and sets every weight to zero, even when an abort later
drops its column during the coarse jobs. From that column on, the columns
that end neither dropped nor flagged no-reference are calibration columns,
``XT_CAL`` of them, during which every channel adapts and neither detector
freezes it. A column flagged no-reference during calibration does not adapt
and does not count, because its regressor carries no reference light. One
calibration column moves the weights only part of the way (about 25% at the
default step), and a residual left above the detection threshold would then
freeze the channel for good, so the reset value of ``XT_CAL`` is 16, after
which the float64 model leaves about 1% of the crosstalk. After the last calibration column
``STATUS.XT_CALIBRATED`` is set and the ``CAL_DONE`` interrupt is raised.

Outside calibration a channel adapts in column ``j`` only when it is enabled
in the column's context, the column is not dropped and not flagged
no-reference, the canceller has been calibrated, ``xt_adapt`` is set, neither
detector fired in column ``j``, and its hold-over count is zero. A disabled
channel therefore keeps its weights outside calibration. At the end of column ``j`` the hold-over count
becomes ``xt_hold`` when a detector fired, or else decreases by one unless it
is zero. The record's double-talk flag is set for a channel when either
detector fired in the column. A step change of the crosstalk larger than the
detection threshold after calibration keeps the channel frozen, with the
flag set in every column, until the host calibrates again. Calibration columns clear the hold-over counts.
A channel whose weights are all zero and that does not adapt predicts zero.

A channel that is disabled during calibration sees no events, so it learns
no crosstalk weights. Once enabled, it predicts no cover-glass
return, its residual detector fires in every column and it is frozen with
the flag set, so such a channel must be calibrated again after it is
enabled.

7.5 Adaptation batch
--------------------

The batch takes, for every channel ``c`` and sample ``i`` in 0 to ``R - 1``,
the ambient-removed rate ``d_{c,i} = lambda_i - A`` that the stream carried
(0 for a no-data bin), in the order sample-major, channel-minor, so two
samples of one channel are ``NUM_CH`` pairs apart. For each pair of an
adapting channel:

* ``y = (sum over k of w_c[k] * x[i-k] + 2^13) >>> 14``, with the weights
  as updated by the channel's previous samples,
* ``e = sat16(d_{c,i} - y)``,
* ``g = sat16(round(q_i * e * 2^(z_i - 24)))``, where a right shift rounds
  half up (``(v + 2^(s-1)) >>> s``) and a left shift is exact before the
  saturation,
* ``w_c[k] = sat16(w_c[k] + ((g * x[i-k] + 2^14) >>> 15))`` for every ``k``.

This is the NLMS update ``w[k] += mu e_i x[i-k] / (eps + sum x^2)``. Because
``mu`` is clamped to 1 to ``0xFFF0`` (below 2 by more than the truncation of
``dn_i`` can add), the normalized step-size bound holds (thesis on
the FPGA implementation of LMS and QRD-RLS adaptive filters, section 2.5, The
Normalised LMS Filter), and the weights also saturate at their format limits,
so they stay bounded for every input.

With the pipeline of the filter, the error and the update shorter than
``NUM_CH`` pairs, the interleave hides the recursion latency. A build whose
channel count is below that latency inserts idle slots so that a channel's
samples stay at least that many cycles apart.

8 Zoom pass and ranging
=======================

8.1 Column life
---------------

The DSP work of period ``k`` runs after the period ends, on bank ``k mod 2``,
while period ``k + 1`` fires. A column ``j`` passes through four stages. Its
coarse pass fires in period ``j`` and its coarse jobs run in the DSP work of
period ``j``, where they produce the column's zoom plan, its coarse-only
echoes and its ambient. Its zoom pass fires in period ``j + 2`` through the
windows of the plan, and its zoom jobs run in the DSP work of period
``j + 2``, where they produce the column's records. Both passes land in bank
``j mod 2``, so plans, echo lists and stored ambients are kept in two sets
indexed by the bank. The set of column ``j`` is overwritten by the coarse
jobs of column ``j + 2`` only after the zoom jobs of column ``j`` have
passed, because zoom jobs run first in the DSP work of a period.

The column record of a period (``col_done``) names two columns: the coarse
column of the period and the zoom column of the period, each with a valid
bit, its address, sequence number, context, drop flag and overrun flag. The
overrun flag of a zoom column is set when a boundary of its coarse pass or of
its zoom pass was held. The first two periods after an enable carry no zoom
column, and the zoom-only periods of a stop carry no coarse column. An abort
sets the drop flag of both columns of the period in which it takes effect,
and the columns whose zoom pass has not yet run are dropped without a period
of their own. The zoom column of that period reaches the range estimator
with its drop flag and ends as a dropped column in the record stream. The
coarse column of that period and a column whose coarse pass is complete but
whose zoom pass has not started have no records, so the sequencer reports
them to the host. Every started column therefore ends exactly once,
delivered or dropped, and a dropped column counts once in ``COL_DROPS`` with
the ``COL_DROP`` interrupt. A column is alive from its
bind until the last unit that reads its context has passed it, and its
context slot stays in use for that whole time, including the period between
its coarse jobs and its zoom pass. That is when its zoom period is closed
(section 8.3), or for a column dropped before its zoom pass when the period
of its coarse pass is closed, and in both cases not before the canceller has
finished the adaptation batch of its coarse pass (section 7.5), which can
run past the close of that period. A column whose valid bit is 0 reads
as zero in every field except the drop flag. The overrun flag of a pass is
that of the boundary that starts it.

8.2 Zoom shots at the ingress
-----------------------------

In a zoom shot a lane uses the plan of its channel in the set of the shot's
bank. A plan holds three windows, each with a valid bit and a start ``s`` in
zoom bins from the start of range bin 0 (0 to 5600). Valid windows occupy
the lowest indices in increasing order of ``s`` and never overlap. Window
``w`` covers ``W_w <= t < W_w + 64`` with ``W_w = HIST_START + 1024 + 2 s_w``
(``t`` after skew removal). An event inside a valid window is offered with
event-layout bin ``768 + 32 w + ((t - W_w) >> 1)``. Every other event of a
zoom shot is not offered. The range gate and the pre-pulse bins do not apply
to zoom shots, and the order, port-contract and channel-enable rules of
section 3.1 apply unchanged.

Each valid window is a region for entry records (region ``ZOOM0`` to
``ZOOM2``, start bin ``768 + 32 w``). When the shot passes ``W_w``, the lane
checks the last port event before ``W_w``, offered or not, because an event
histogrammed in an earlier window also leaves the detector dead in a later
one. If ``t_last + D > W_w`` it emits an entry record with

``o = min(32, (t_last + D - W_w + 1) >> 1)``, in 1 to 32,

and slot ``o - 1``. An offset of 32 means that the shot is dead through the
whole window. Admission writes zoom entry records at shot finalization like
the coarse ones (section 4.4), so a window that starts after the truncation
bin gets none.

The reference lane in a zoom shot updates reference bin
``64 + ((ts - REF_START - Z) >> 1)`` when ``0 <= ts - REF_START - Z < 64``,
where ``Z`` is the reference window start of the shot's bank (section 8.4).

8.3 Zoom jobs
-------------

The DSP work of a period runs, in this order:

1. the reference job, which reads the 32 reference coarse pairs and the 16
   reference zoom pairs. The coarse pairs are streamed as ``JOB_REF`` beats
   only when the period has a coarse column. The zoom pairs are never
   streamed,
2. one zoom job per channel in channel order when the period has a zoom
   column,
3. one coarse job per channel in channel order when the period has a coarse
   column.

A zoom job reads, for its channel, the 48 pairs of zoom entry counts
(truncation bins 928 to 1023, segment ``SEG_ZENTRY``) and then the 48 pairs
of zoom bins (event and truncation bins 768 to 863, segment ``SEG_BINS``,
pair index 0 to 47). Its descriptor names the zoom column (address, sequence
number, context, drop and overrun flags) and its no-reference flag is that of
the reference window (section 8.4). Every word read is cleared. A job of a
dropped column is read and cleared and produces nothing downstream of the
reader except its pass through the stream with the drop flag set.

Every job descriptor carries the bank of the period and a flag on the last
job of the period's DSP work. The period is closed when that job has left
the range estimator, which also means that every plan and echo list of the
period is written. A column is in flight, and its bank is not ready, from
its ``col_done`` until its period is closed.

An abort also reaches the work that has already left the scheduler. From the
cycle after the abort until every period then in flight is closed, every
beat offered to the peak detector carries the drop flag, and so does every
item of a job whose first item is offered to the range estimator in that
time. A beat or an item keeps the flag it was first offered with while it is
held. A job that the peak detector had started before the abort loses the
bins of its later beats, but its items can only follow its last beat, so the
job is dropped at the range estimator. A zoom column whose last zoom job
offered its first item to the range estimator before the abort is therefore
delivered whole, and any other zoom column in flight is dropped whole.

For zoom bin ``d`` (0 to 31) of window ``w`` with ``N = shots_zoom`` of the
zoom column's context, the pile-up unit computes:

* ``h`` and ``t``, the event and truncation counts of the bin,
* ``T``, the sum of the truncation counts of every zoom bin before this one
  in layout order (earlier windows included, because they are earlier in
  time),
* ``S``, the sum of ``h`` over the bins ``max(0, d - Wz) <= j < d`` of the
  same window, with ``Wz = max(0, (D >> 1) - 1)``,
* ``E``, the sum of the window's entry counts of slots ``d`` to 31.

``H``, ``L``, the no-data rule, saturation and ``lambda`` then follow section
6.2. The range gate does not apply.

The pile-up unit keeps, per bank and channel, the ambient sum ``A_sum`` of
the channel's last coarse job, and it sends it with every beat of the
channel's zoom job. The canceller forwards zoom beats without prediction or
adaptation: with ``A`` from ``A_sum`` and the zoom column's ``pre_len`` as in
section 6.3, the zoom ambient is ``Az = (A + 4) >> 3`` (one eighth, the zoom
bin width), the residual is ``e = sat16(lambda - Az)`` (0 for a no-data bin),
the base is ``min(65535, Az)`` and the double-talk flag is 0. Every coarse
job, dropped or not, replaces the stored ambient sum of its bank and
channel.

The matched filter correlates each window on its own with the zoom template
``tz`` (context field ``tmpl_zoom``),

``F_{w,d} = (sum over k of tz[k] * e_{w, d + k - 7} + 2^13) >>> 14``,

where ``e_{w,x}`` is zero outside ``0 <= x < 32``. The template energy and
largest tap are those of ``tz``. The zoom template resets to ``0x2000`` at
taps 5 and 9 and ``0x4000`` at taps 6 to 8, a 1.25 ns box centred on tap 7.

8.4 Reference time
------------------

The reference job finds, on the coarse reference bins, the first bin ``m``
with the largest count, and sets the reference window start of the coarse
column's bank to ``Z = min(960, max(0, 16 m - 24))`` LSB, so the window
covers ``m`` and 1.5 coarse bins on either side. The zoom pass of that
column, two periods later, fills the reference zoom window at this position.
Before the first coarse column of a run sets it, ``Z`` is 0.

On the 32 reference zoom bins ``g_b`` the reference job forms

* ``S0 = sum of g_b``,
* ``S1 = sum of g_b * (2 b + 1)``, the first moment in LSB,

and the zoom column's no-reference flag, which is set when the largest
``g_b`` is below ``ref_min``, when ``S0`` is zero or when the reference
channel is disabled in the zoom column's context. ``Z`` here is the start
that the zoom pass used, so the reader takes it before the same reference job
writes the start for the period's coarse column. The range estimator computes the reference time in units of
1/16 TDC LSB as

``t0 = 16 * (REF_START + Z) + floor((32 * S1 + S0) / (2 * S0))``,

with ``REF_START`` and ``Z`` of the zoom column, or ``t0 = 0`` when the flag
is set.

8.5 Zoom planner
----------------

The coarse job of a channel ends with up to four echoes (section 6.6). With
``R = min(xt_range, 32)`` of the column's context and the echoes in
increasing range bin ``r``, the planner works as follows.

1. Echoes with ``r < R`` get no window.
2. The other echoes are grouped in order of range. A group starts at the
   first echo not yet grouped and takes every later echo with ``r`` at most
   two bins above that first echo's ``r``.
3. A group's strength is the largest ``F`` of its echoes. Windows go to at
   most three groups, strongest first (equal strengths to the lower range).
4. A group from ``r_a`` to ``r_b``, with ``u_a`` and ``u_b`` the sub-bin
   offsets of its first and last echo on the coarse filter output (section
   8.7, ``G = 128``), wants the window start
   ``d = min(5600, max(8 R, 4 (r_a + r_b) - 12 + ((u_a + u_b) >>> 6)))``,
   which centres the window between the interpolated echo positions. Two
   echoes two bins apart leave a flat filter output over three bins, so
   suppression often keeps only one of them, and its offset then moves the
   window by up to 4 zoom bins towards the other. For a group of one echo
   ``u_a`` and ``u_b`` are both its offset, and ``>>>`` rounds the signed
   sum towards minus infinity.
5. The chosen groups are taken in order of range. The first keeps
   ``s_0 = d_0``. Group ``j`` keeps ``s_j = d_j`` when
   ``d_j >= s_{j-1} + 32``. Otherwise the two windows are split at the
   midpoint ``M = (s_{j-1} + d_j + 32) >> 1`` of their centres:
   ``s_{j-1}`` becomes ``max(M - 32, L)``, where ``L`` is ``s_{j-2} + 32``
   for ``j >= 2`` and ``8 R`` otherwise, and ``s_j = s_{j-1} + 32``. A
   window whose start then exceeds 5600 is dropped.
6. An echo at ``r >= R`` is zoomed when a window ``w`` of the plan has
   ``s_w + 4 < 8 r + 4 < s_w + 28``, that is when its bin centre lies more
   than 1 ns inside the window. Every other echo is coarse-only.

The windows are stored in increasing order of start, and an invalid window
has start 0. The coarse-only echoes
are interpolated on the coarse filter output (section 8.7) and kept in the
echo list of the bank and channel with their intensity, confidence and
saturated flag, together with the channel's double-talk flag. A dropped
column, a channel without echoes and a disabled channel get an empty plan
and an empty echo list.

8.6 Zoom detection
------------------

In a zoom job the threshold of section 6.6 is applied to every bin of every
valid window, with the zoom template's ``S2`` and ``T``, the zoom base and
``L`` of the bin. Bin ``d`` of window ``w`` is a zoom peak when

* the window is valid in the plan of the zoom column's bank and channel,
* ``1 <= d <= 30``,
* the bin passes the threshold,
* its ``F`` is greater than the ``F`` of every data bin of the same window
  among the ``zradius`` bins before it, and not less than the ``F`` of every
  data bin of the window among the ``zradius`` bins after it.

The four zoom peaks of the job with the largest ``F`` are kept, equal values
to the lower window and then the lower bin. A zoom peak is flagged saturated
when bin ``d - 1``, ``d`` or ``d + 1`` of its window is saturated, because a
retroreflector fills a single zoom bin and the box of the zoom template then
gives equal outputs on that bin and its neighbours, of which suppression
keeps the first. The flags of bins ``d - 1`` and ``d + 1`` count whether or
not those bins carry data. Their intensity is
``min(65535, (N * F) >> 11)`` with ``N = shots_zoom`` and their confidence
follows section 6.7 with the zoom terms.

8.7 Interpolation
-----------------

A peak at ``F0`` with neighbours ``Fl`` (one bin before) and ``Fr`` (one bin
after) in the same window or the coarse range gets

``p = Fr - Fl``, ``q = 2 F0 - Fl - Fr``,

and ``p = 0``, ``q = 1`` when a neighbour lies outside the window or the
range bins or carries no data. Suppression makes ``q > 0`` and
``|p| <= q``. The sub-bin offset in units of 1/16 TDC LSB is

``u = floor((2 G |p| + q) / (2 q))``, negated when ``p < 0``,

with ``G = 16`` for a zoom peak (half a zoom bin is 16 units) and ``G = 128``
for a coarse peak, so ``|u| <= G``. This is the vertex of the parabola
through the three points, rounded to the nearest unit. The quotient comes
from a restoring divider.

The echo time, in 1/16 TDC LSB from the trigger after skew removal, is

* ``te = 16 HIST_START + 16384 + 32 (s_w + d) + 16 + u`` for a zoom peak,
* ``te = 16 HIST_START + 16384 + 256 r + 128 + u`` for a coarse-only echo,

where ``16384`` is the 64 pre-pulse bins and ``+16`` or ``+128`` is the bin
centre.

8.8 Echo selection and range
----------------------------

A zoom job's echoes are its zoom peaks and the coarse-only echoes of the
echo list of its bank and channel. A zoom peak whose bin centre time
``te - u`` lies within 256 (8 zoom bins) of the bin centre time of one of
these coarse-only echoes is not reported, because the target it repeats is
already reported from the coarse histogram. This happens when an echo sits
near the edge of a window that was placed for another group. Of the rest, the
four with the largest ``F`` (the filter output of the peak bin, Q12.11 per
shot) are reported, in order of decreasing ``F``. Equal values go to the
smaller bin centre time, and then to the zoom peak. The echo index of the
record is its place in that order. Ranking on ``F`` rather than on the
intensity keeps coarse and zoom echoes comparable when the two passes have
different shot counts.

For each reported echo:

* ``range = sat19(te - t0 - offset - walk[i])``, where ``offset`` is the
  channel's signed offset from the zoom column's context and
  ``walk[i]`` the signed walk-correction entry of index ``i``, the position
  of the highest set bit of ``F`` (0 for ``F`` of 0 or 1), limited to 15, so
  the correction follows the signal per shot and not the shot count, and
  ``sat19`` clamps to -262144..262143,
* intensity, confidence and the saturated flag as found,
* coarse-only set for an echo from the echo list,
* no-reference as the zoom column's flag of section 8.4,
* double-talk as the channel's flag stored with the echo list.

The records of a zoom column are its header, then channels in order with
their echoes in the order above, then the end record. A dropped zoom column
ends with the dropped end record. Periods without a zoom column produce no
records.
