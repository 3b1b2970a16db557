.. ============================================================================
.. range.rst : range estimator
.. ============================================================================

===========================
Range estimator (bk_range)
===========================

1 Design
========

``bk_range`` takes the echo candidates of the peak detector, interpolates
their sub-bin offset, keeps the coarse-only echoes of each coarse job in the
echo lists and builds the point records of each zoom column. The arithmetic
follows the datapath specification, sections 8.4, 8.7 and 8.8, and the
record layouts follow the interface specification, section 5.

The unit has three stages. The intake sends every candidate to one of two
restoring dividers (``bk_div``) in turn. The collector writes the
interpolated coarse-only echoes of a coarse job into the echo list and
gathers the zoom peaks of a zoom job. The emitter (``bk_range_emit``) reads
the echo list of the zoom job's bank and channel, ranks the zoom peaks and
listed echoes, and sends the records through a three-stage output pipeline.
A third, smaller divider computes the fraction of the reference time.
``bk_range_pkg`` holds the internal widths and types.

1.1 Ports
---------

The ports are listed below. Types are those of ``bk_pkg``.

================  ===  ====================================  ===================================
Port              Dir  Type                                  Description
================  ===  ====================================  ===================================
``i_clk``         in   logic                                 clock
``i_rst_n``       in   logic                                 synchronous reset, active low
``i_ctx``         in   range_ctx_t [NUM_CTX-1:0]             ``hist_start``, ``ref_start`` and
                                                             walk table of the contexts
``i_chan_ctx``    in   range_chan_t                          range offset of each channel of
                       [NUM_CTX-1:0][NUM_CH-1:0]             the contexts
``i_item_valid``  in   logic                                 item valid
``o_item_ready``  out  logic                                 item taken when high
``i_item``        in   pk_item_t                             candidate or job end
``i_t0_valid``    in   logic                                 reference sums valid, one cycle
``i_t0``          in   t0_stats_t                            ``S0``, ``S1``, ``Z``, no-reference
``o_rec_valid``   out  logic                                 record valid, never stalled
``o_rec_kind``    out  rec_kind_e                            start, echo, end or end-drop
``o_rec_data``    out  logic [63:0]                          record beat
``o_per_done``    out  logic                                 period closed, one cycle
================  ===  ====================================  ===================================

The parameter ``NUM_CH`` is the channel count of the build, a power of two up
to 32. The unit reads ``hist_start``, ``ref_start`` and ``walk`` of the
column's context and ``offset`` of the channel.

2 Operation
===========

2.1 Items
---------

Items of a job arrive in stream order, zero to four ``ITEM_CAND`` items and
then one ``ITEM_JOB_END``. Within a period the zoom jobs come first, in
channel order, then the coarse jobs. ``o_item_ready`` depends on the item
kind and, for a job end, on the job fields, so the sender must hold the item
stable while it is not taken. It is low in the cases below.

=========================  =====================================================
Item                       Held while
=========================  =====================================================
candidate                  the divider next in turn is busy or its result has
                           not been collected
job end                    a candidate of the job is still in a divider
zoom job end               the emitter is working on the previous zoom job
last job end of a period   (coarse or reference job) a record of the period
                           is still in the emitter
=========================  =====================================================

2.2 Interpolation
-----------------

Each candidate starts a division with numerator ``2 G |p| + q`` and
denominator ``2 q``, with ``G = 16`` in a zoom job and ``G = 128`` in a
coarse job. The 8-bit quotient is negated when ``p < 0``. The bin centre
time ``te - u`` (``16 hist_start + 16384 + 32 pos + 16`` or
``16 hist_start + 16384 + 256 r + 128``, 18 bits) is formed when the
candidate is taken, with ``hist_start`` of the job's context. A division takes
nine cycles and one more to collect, so each divider takes a new candidate
every eleven cycles. The two dividers are started alternately, and because
their latency is equal the results return in item order.

2.3 Echo lists
--------------

The echo lists hold, per bank and channel, up to four coarse-only echoes as
bin centre time, ``u``, ``F``, intensity, confidence and saturated flag. They
are stored in one ``bk_ram_1p`` of ``2 x NUM_CH x 4`` words of 75 bits (256
words at 32 channels). The entry count and the double-talk flag of
each list are flops, written at the coarse job end. A dropped coarse job
leaves a count of zero. The emitter's reads have the port first, and a
coarse echo waits while they run, so a zoom job always reads the list as it
was before the coarse job of the same period rewrites it.

2.4 Reference time
------------------

The reference sums are queued two deep. The divider computes
``floor((32 S1 + S0) / (2 S0))`` for the head as soon as it arrives, unless
``S0`` is zero or the no-reference flag is set. The first job of a kept zoom
column waits for this fraction and forms

``t0 = 16 (ref_start + Z) + fraction``, or 0 when ``S0 = 0`` or no-reference,

with ``ref_start`` of the job's context. Later jobs of the column use the
same value. The head leaves the queue when the column's last zoom job has
been emitted, for a dropped column as well.

2.5 Selection and range
-----------------------

A zoom job has up to four zoom peaks and four listed echoes. While the
emitter waits for the reference time, each zoom peak is compared with every
listed echo, and a peak whose bin centre time lies within 256 of a listed
one (``|difference| <= 256``) is removed. Bin centre times are multiples of
16, so with one context per column the closest kept and removed distances
are 272 and 240. The remaining candidates are compared pairwise in one cycle
(larger ``F``, then earlier bin centre, then the zoom peak), the ranks are
counted in the next, and the four best leave in rank order. For each the
output pipeline forms

``range = sat19(te - t0 - offset - walk[i])``,

where ``i`` is the highest set bit of ``F`` (0 for 0 and 1), limited to 15.
The sum is 21 bits wide, so it cannot wrap before the clamp. The reported
intensity is the one found by the peak detector.

2.6 Records and period done
---------------------------

The first zoom job of a column sends the start record, with the column
address, sequence number, overrun and no-reference flags of the job and a
count of zero. Each zoom job then sends its echo records, and the column's
last zoom job sends the end record, or the dropped end record when the job
has ``drop`` set. A dropped column sends no echo records. A period without a
zoom column sends no records. The records of a job leave on consecutive
cycles, at most one per cycle.

``o_per_done`` pulses once for the job with ``per_last``. For a zoom job it
comes with the job's last record, which is the end record of its column. For
a coarse job it comes in the cycle after the job end is taken, when the echo
list is written and no record of the period is left in the emitter.

3 Throughput
============

The worst zoom job has four zoom peaks. Its candidates are taken in cycles
0, 1, 11 and 12, and its job end in cycle 23, so a zoom column of 32 such
jobs needs about 24.5 cycles per job. The emitter takes about 11 to 16 cycles
per job and overlaps the next job's divisions. The results measured by the
``throughput`` test (``make test``, ``test_range``) are listed below.

=======================================================  ==================
Case (32 channels, four peaks and four listed echoes)    Cycles
=======================================================  ==================
Items offered back to back, first item to last record    785
One zoom job per 48 cycles, first item to last record    1,553 (upstream 1,536)
=======================================================  ==================

A coarse job of 352 beats needs at most 24 cycles here, so coarse jobs never
stall the stream.

4 Reset
=======

Reset clears the dividers, the collector, the list counts and double-talk
flags, the reference queue and the emitter. ``o_item_ready`` is low during
reset. The echo list memory is not cleared, because only the entries below
a list's count are read.

5 Assertions
============

The concurrent assertions are listed below.

=============================  ==============================================
Assertion                      Checks
=============================  ==============================================
``a_item_stable``              an item that is not taken is held
``a_same_job``                 the items of a job carry the same job
``a_four_items``               at most four candidates per job
``a_zoom_before_coarse``       no zoom job after a coarse job in a period
``a_cand_terms``               ``q > 0`` and ``|p| <= q``
``a_cand_kind``                the candidate's zoom flag matches its job
``a_cand_pos``                 the position lies in the range bins or the
                               zoom windows
``a_t0_no_overflow``           reference sums never arrive to a full queue
``a_t0_pop_full``              a column never ends with an empty queue
``a_t0_moment``                ``S1 <= 63 S0``, so the fraction fits
``a_t0_flag``                  the job's no-reference flag equals the sums'
``a_result_order``             the dividers never finish together
``a_start_closed``             no start record inside an open column
``a_inside_open``              echo and end records only inside a column
``a_echo_limit``               at most 128 echo records per column
``a_no_echo_on_drop``          no echo record for a dropped job
``a_selected_echo``            a reported echo is valid and within ``G``
``a_f_order``                  the echoes of a job leave in decreasing ``F``
=============================  ==============================================

6 Verification
==============

``dv/unit/range`` drives items and reference sums directly and compares
every record, in order, with an independent Python implementation of
sections 8.4, 8.7 and 8.8 written from the specification. The divider has
tests of its own against Python integer division. The tests are listed
below, and every one of them passes.

======================  ======================================================
Test                    Content
======================  ======================================================
``interp_signs``        ``p < 0``, ``p = 0``, ``|p| = q`` and rounding at both
                        gains, widest operands
``t0_cases``            ``S0 = 0``, no-reference, largest sums and starts
``sat19_ends``          ranges clamped at both ends
``walk_edges``          ``F`` of 0, 1, 2, 3, 32767, 32768, 65535 and
                        ``2^23 - 1``, intensities unrelated to ``F``
``rank_by_f``           ranking on ``F`` with intensities in the opposite order
``ordering_ties``       equal ``F``, zoom peaks and listed echoes
``equal_intensity``     equal intensities whose ``F`` differ by less than one
                        intensity step, ranked on ``F``
``repeat_window``       zoom peaks at 240 and 256 from a listed echo removed,
                        at 272 and 288 kept, both signs, ``u`` across the
                        limit
``more_than_four``      eight candidates per channel, four reported
``dropped_columns``     dropped zoom column and dropped coarse job
``per_done_periods``    coarse-only and zoom-only periods
``back_to_back``        ten periods without gaps, sums queued early
``random_periods``      random columns, contexts and idle cycles, two seeds
``throughput``          the cycle counts of section 3
``reset_midstream``     reset inside a zoom column, then a clean run
``short_dropped``       dropped and kept zoom columns alternating
``div_edges``           zero numerator, the largest quotient, unit and largest
                        denominators
``div_random``          2,000 random divisions within the caller's bound
``div_back_to_back``    a start in the done cycle, a start while busy not
                        taken
``div_reset``           reset in mid-division, then a division in the first
                        cycle after it
======================  ======================================================

The four divider tests run at both divider shapes of the unit (33/27/8 and
30/19/10 bits).

The tests run at 32 channels, and four of them also at 8 channels.
