.. ============================================================================
.. architecture.rst : block structure, column pipeline and budgets
.. ============================================================================

===========================
Brisket-dToF architecture
===========================

1 Overview
==========

Brisket-dToF is a 32-channel direct time-of-flight histogramming and ranging
processor for the logic die under a stacked SPAD die. An addressable VCSEL
array fires one emitter column per shot, and each channel reports photon
timestamps relative to the shot's laser trigger. A 33rd reference channel sees
the laser pulse inside the package. The block builds per-channel histograms,
corrects them for pile-up, detects up to four echoes per channel and emits one
point record per echo.

The whole block runs on one 64 MHz clock with one synchronous active-low
reset, so it has no clock-domain crossings. The channel count is a parameter:
32 channels in the product and 8 in the layout configuration, always split
over two histogram engines.

.. code-block:: text

   TDC x32 + ref
        |
   +----v-----+    +-----------+    +-----------+
   | ingress  |--->| admission |--->| histogram |  x2 engines
   +----------+    |  (x2)     |    | engine x2 |
        |          +-----------+    +-----+-----+
        v                                 |
   +----------+                     +-----v-----+    +---------+
   | ref hist |-------------------->| DSP sched |--->| pile-up |
   +----------+                     | + reader  |    | CORDIC  |
                                    +-----------+    +----+----+
   +----------+                                           |
   | shot seq |--> laser trigger, column            +----v----+
   +----------+                                     | xtalk   |<--+
                                                    | canceller|  |
                                                    +----+----+   |  +-----------+
                                                         |        +->| MAC array |
                                                    +----v----+   |  |  32 lanes |
                                                    | matched |<--+  +-----------+
                                                    | filter  |
                                                    +----+----+
                                                    +----v----+
                                                    |  peak   |
                                                    +----+----+
   APB4 or   +------+                                    |
   AXI4-Lite | host |<-----------------------------------+
   <-------->+------+   records, contexts, interrupts
   AXIS or AXI4 DMA <--- records (and histogram export in the DMA variant)

2 Units
=======

The units and their top modules are listed below.

===  =====================  ================  ==================================
#    Unit                   Top module        Role
===  =====================  ================  ==================================
1    TDC ingress            ``bk_ingress``    skew, gating, binning, order and
                                              port checks, entry records, shot
                                              tagging for 33 lanes
2    Admission arbiter      ``bk_admit``      per-channel FIFOs, guaranteed
                                              budget, pool by deficit round
                                              robin, prefix rule, finalization,
                                              counters (two instances)
3    Shot sequencer         ``bk_shot_seq``   trigger, dither, columns, periods,
                                              rate limit, stop and abort
4    Histogram engine       ``bk_hist``       read-modify-write with
                                              forwarding, ping-pong banks,
                                              truncation memory, clear behind
                                              the reader (two instances), and
                                              ``bk_ref_hist``
5    Pile-up and ambient    ``bk_pileup``     live-shot count, Coates
                                              correction on two
                                              ``bk_cordic_ln`` lanes, ambient
6    DSP scheduler          ``bk_dsp_sched``  bank hand-off, job order, bank
                                              reader
7    Crosstalk canceller    ``bk_xtalk``      regressor and normalized steps
                                              from the reference job,
                                              prediction and subtraction in
                                              the first ``R`` range bins,
                                              freeze detectors, calibration,
                                              adaptation batch
8    Folded MAC array       ``bk_mac_arb``    32 pipelined 16 x 16 lanes with
                                              accumulators and adder trees,
                                              shared by the matched filter
                                              (``bk_mfilt``) and the canceller
9    Peak detector and      ``bk_peak``       count-domain threshold on the
     zoom planner                             matched-filter output,
                                              non-maximum suppression, zoom
                                              plans, zoom detection
10   Range estimator        ``bk_range``      sub-bin interpolation on a
                                              restoring divider, reference
                                              time, offset, walk table, echo
                                              selection, records
11   Host side              ``bk_host``       registers, shadow commit,
                                              contexts, interrupts, counters,
                                              record buffer, and in the
                                              host-attached variant the
                                              AXI4-Lite slave and ``bk_dma``
                                              (DMA rings, histogram export,
                                              AXI4 manager port)
===  =====================  ================  ==================================

The DSP stream passes from the pile-up unit through the canceller and the
matched filter to the peak detector. Coarse jobs end in the zoom planner,
whose plans steer the ingress in the column's zoom pass two periods later.
Zoom jobs end in the range estimator, which writes the column's records.

Besides the units, the core ``bk_dtof_core`` holds three small modules of
its own, and it only instantiates and connects. They are listed below.

=====================  ======================================================
Module                 Contents
=====================  ======================================================
``bk_period_track``    periods in flight from ``col_done`` to ``o_per_done``
                       of the range estimator, abort of those periods,
                       context slot held for the canceller, busy slots and
                       bank state of both engines and the reference
                       histogram
``bk_abort_drop``      drop flags that an abort adds to beats at the peak
                       detector and to items at the range estimator
``bk_host_taps``       counters of both engines joined for the register
                       read, and the bank-read tap for the histogram export
=====================  ======================================================

The host-attached top ``bk_dtof_host`` joins four blocks: the AXI4-Lite
slave, the core, ``bk_dma_join`` and the DMA subsystem ``bk_dma``.
``bk_dma_join`` splits the register bus by address between the core and
``bk_dma``, selects the answer by the page of the previous cycle, and ORs
the two interrupt outputs. ``bk_dma`` takes the core's
record stream and bank-read tap and owns the AXI4 manager port. The
sensor-die top ``bk_dtof_sensor`` joins the APB4 slave and the core.

3 Column pipeline
=================

Period ``k`` holds the coarse pass of column ``k`` interleaved shot by shot
with the zoom pass of column ``k - 2`` (datapath section 2.2). Each engine
has two banks. Period ``k`` accumulates into bank ``k mod 2`` while the DSP
path reads and clears bank ``(k - 1) mod 2``. The first trigger of period ``k + 1`` waits until
that bank is cleared, so nothing is ever overwritten or half processed.

Every column is bound to a context, the committed configuration current when
it started. Every stage that touches the column's data uses that context,
never the live registers. At most four contexts are alive, and a commit waits
while none is free.

The host holds the four contexts (``ctx_t`` and the per-channel
``chan_cfg_t``), and the core hands each unit a view of them that holds only
the fields the unit reads, one entry per context slot. The unit selects the
slot by the context tag of its shot or job, because columns of different
contexts are in flight at once. The views of ``bk_pkg`` are listed below.
The canceller and the peak detector also take the channel enables of every
slot as a plain bit array (``i_ctx_chan_en``), outside their views.

==================  ======================  ====================================
View                Unit                    Fields
==================  ======================  ====================================
``ingress_ctx_t``   ``bk_ingress``          ``hist_start``, ``dead_time``,
                                            ``ref_start``, ``ref_enable``
``ingress_chan_t``  ``bk_ingress``          ``skew``, ``gate_start``,
                                            ``gate_end``, ``enable``
``admit_ctx_t``     ``bk_admit``            ``g``, ``quantum``
``seq_ctx_t``       ``bk_shot_seq``         ``shots_coarse``, ``shots_zoom``,
                                            ``columns``
``dsp_ctx_t``       ``bk_dsp_sched``        ``ref_min``, ``ref_enable``
``pileup_ctx_t``    ``bk_pileup``           ``shots_coarse``, ``shots_zoom``,
                                            ``dead_time``, ``pre_len_log2``,
                                            ``guard``, ``live_floor``
``pileup_chan_t``   ``bk_pileup``           ``gate_start``, ``gate_end``
``xtalk_ctx_t``     ``bk_xtalk``            ``pre_len_log2``, ``k``, ``xt_range``,
                                            ``xt_adapt``, ``xt_hold``,
                                            ``xt_dt_gain``, ``xt_mu``,
                                            ``xt_eps``, ``xt_align``
``mfilt_ctx_t``     ``bk_mfilt``            ``tmpl_coarse``, ``tmpl_zoom``
``peak_ctx_t``      ``bk_peak``             ``shots_coarse``, ``shots_zoom``,
                                            ``k``, ``radius``, ``zradius``,
                                            ``xt_range``
``range_ctx_t``     ``bk_range``            ``hist_start``, ``ref_start``,
                                            ``walk``
``range_chan_t``    ``bk_range``            ``offset``
==================  ======================  ====================================

The DSP work of a period is fixed except for the number of echoes. At 32
channels it is the reference job (48 reads, 32 beats), 32 zoom jobs of 96
beats (48 entry beats and 48 zoom bin pairs) that produce the records of
the zoom column, 32 coarse jobs of 416 beats each (two entry segments of 16
beats and 384 bin pairs) that produce the plans of the coarse column, and
the canceller's adaptation batch of about 1,050 cycles, which holds the next
period's reference job. The work fits well inside a period of at least
28,672 cycles at 128 coarse and 128 zoom shots (datapath section 8).

4 Event path budgets
====================

Each engine performs one update per cycle and has 112 update slots per shot.
A channel's first ``G`` offered events in a shot are guaranteed and are
served with strict priority. The other events draw on the pool of
``112 - 16G`` slots by deficit round robin, with a cap of 16 kept events per
channel and shot. A guaranteed event can never find its FIFO full, because the
ending shot's non-guaranteed tail is discarded when the channel's next shot
starts and strict round robin serves every guaranteed head within 16 cycles,
which bounds the occupancy at ``2G - 1`` entries. ``G`` is therefore limited to
half the FIFO depth.

5 Storage
=========

The storage at 32 channels is listed below.

===========================  ===================  =====  ====================
Storage                      Geometry             Count  Implementation
===========================  ===================  =====  ====================
Event histogram bank         6,912 x 24 bits      4      two-port SRAM macros
Truncation histogram bank    8,192 x 24 bits      4      two-port SRAM macros
Reference histogram          96 x 12 bits, 2      1      flops
Record buffer                512 x 64 bits        1      two-port SRAM macros
Column contexts              4 sets               1      flops, the per-channel
                                                         part sized by the
                                                         channel count
NLMS weights                 32 x 16 x 16 bits    1      flops (two reads per
                                                         cycle)
Canceller rate store         1,024 x 24 bits      1      two-port SRAM macro
Export buffer (DMA variant)  1,024 x 64 bits      1      two-port SRAM macros
===========================  ===================  =====  ====================
