.. ============================================================================
.. dsp_sched.rst : DSP scheduler and bank reader
.. ============================================================================

=============================================
DSP scheduler and bank reader (bk_dsp_sched)
=============================================

1 Design
========

``bk_dsp_sched`` takes the columns that the shot sequencer reports as
finished, waits until their bank is released and reads the bank out as a
stream of job beats for the pile-up unit. Reading a word also clears it, so
the engines and the reference histogram clear behind the reader. The unit
contains a two-entry column queue, the bank reader (``bk_dsp_reader``) and a
four-entry output FIFO (``bk_dsp_fifo``). In the present build a column
produces one reference job and one coarse job per channel, and both kinds
of job stream beats.

1.1 Ports
---------

The ports are listed below. Types are those of ``bk_pkg``.

====================  =====  ==========================  =========================
Port                  Dir    Type                        Description
====================  =====  ==========================  =========================
``i_clk``             in     logic                       clock
``i_rst_n``           in     logic                       synchronous reset,
                                                         active low
``i_ctx``             in     ctx_t [NUM_CTX-1:0]         column contexts
``i_abort``           in     logic                       abort pulse
``i_col_done``        in     logic                       column finished
``i_col_info``        in     col_info_t                  finished column
``i_released``        in     logic [1:0]                 bank released, per bank
``o_bank_done``       out    logic [1:0]                 last read of a bank done
``o_rd_valid``        out    logic [1:0]                 read request per engine
``o_rd_bank``         out    logic                       bank of the read
``o_rd_ch``           out    logic [3:0]                 local channel
``o_rd_pair``         out    logic [8:0]                 pair in the channel
``i_rd_valid``        in     logic [1:0]                 read data valid
``i_rd_hist``         in     count_t [1:0][1:0]          event counts per engine
``i_rd_trunc``        in     count_t [1:0][1:0]          truncation or entry
                                                         counts per engine
``o_ref_rd_valid``    out    logic                       reference read request
``o_ref_rd_bank``     out    logic                       bank of the read
``o_ref_rd_pair``     out    logic [5:0]                 reference pair
``i_ref_rd_valid``    in     logic                       reference data valid
``i_ref_rd_hist``     in     count_t [1:0]               reference counts
``o_valid``           out    logic                       beat valid
``i_ready``           in     logic                       beat taken when high
``o_beat``            out    rd_beat_t                   job beat
``o_busy``            out    logic                       a column is queued, read
                                                         or still in the FIFO
====================  =====  ==========================  =========================

The parameter ``NUM_CH`` (32 or 8) sets the channel count. Engine 0 serves
channels 0 to ``NUM_CH / 2 - 1`` and engine 1 the rest.

2 Column queue and release
==========================

Every ``i_col_done`` pushes its column record into the queue. At most two
columns are outstanding, counting the one being read, which the sequencer
guarantees because a period starts only on a cleared bank. The oldest column
starts once ``RELEASE_WAIT`` cycles (4) have passed since its
``i_col_done`` and ``i_released`` of its bank is high, and the reader is idle.
The first read follows one cycle after the start. The entry leaves the queue
with the last read of the column, and ``o_bank_done`` of its bank pulses in
the next cycle.

3 Job order and read addresses
==============================

The reference job comes first and reads pairs 0 to 31 of the reference
coarse histogram. Then channels 0 to ``NUM_CH - 1`` are read in order, each with the
segments below, on the engine of the channel with its local channel number.

==================  ============  ===========  ==================================
Segment             Beats         Read pair    Beat ``pair``
==================  ============  ===========  ==================================
``SEG_SPAN_ENTRY``  16            432 to 447   0 to 15
``SEG_GATE_ENTRY``  16            448 to 463   0 to 15
``SEG_BINS``        384           0 to 383     0 to 383
==================  ============  ===========  ==================================

Reads have a fixed latency of ``HIST_RD_LAT`` (2) cycles and cannot be
stalled. Every read, of the reference histogram or of an engine, produces one
beat. A read is issued only while the FIFO entries plus the reads in flight
are fewer than four, so a beat always finds room. With ``i_ready`` high the
reader sustains one read and one beat per cycle. The zoom regions and the
reference zoom window are not read, because no zoom shot exists yet.

4 Beats
=======

The reference job streams 32 beats of kind ``JOB_REF``, one per reference
pair, ahead of the coarse jobs of its column. While they pass, the reader
finds whether any reference count reaches ``ref_min``, which is the same as
comparing the largest count, and every coarse beat of the column carries the
result as ``no_ref``. The fields of both kinds of beat are listed below.

=================  ==================================  ==========================
Field              Coarse beat                         Reference beat
=================  ==================================  ==========================
``job.kind``       ``JOB_COARSE``                      ``JOB_REF``
``job.ch``         channel of the job                  0
``job.ctx``        context slot of the column          as coarse
``job.drop``       column dropped, section 5           as coarse
``job.no_ref``     no reference count reaches          0, the result is not known
                   ``ref_min``, or ``ref_enable`` is   yet
                   0
``job.overrun``    from the column record              as coarse
``job.col_first``  1 on every beat of channel 0        0
``job.col_last``   1 on every beat of channel          0
                   ``NUM_CH - 1``
``job.col_addr``   column address                      as coarse
``job.col_seq``    column sequence number              as coarse
``seg``            segment                             ``SEG_BINS``
``pair``           pair within the segment             reference pair, 0 to 31
``hist``           event counts of the pair, 0 in the  reference counts of bins
                   two entry segments                  ``2 pair`` and
                                                       ``2 pair + 1``
``trunc``          truncation counts, or entry counts  0
                   in the entry segments
``last``           1 on the final beat of the job      1 on pair 31
                   (``SEG_BINS`` pair 383)
=================  ==================================  ==========================

The entry segments return 0 for ``hist`` because pairs 432 and above exist
only in the truncation memory.

5 Abort
=======

An abort sets the drop flag of every column in the queue, of the column being
read and of the reads in flight. Beats already in the FIFO are marked as well,
except the one presented on ``o_beat``, which stays stable as the handshake
requires. A column whose ``i_col_done`` arrives in the cycle of the abort is
dropped too. Dropped columns are still read and cleared in full, in the same
order, and ``o_bank_done`` pulses as usual. Beats that have already left the
unit keep ``drop = 0``.

6 Budget
========

A column takes ``RELEASE_WAIT + 1 + 32 + 416 NUM_CH`` cycles from
``i_col_done`` to its ``o_bank_done`` with ``i_ready`` high and the bank
released in time. The measured figures are listed below.

==========  =====================  ===========================================
Channels    Cycles to bank done    Share of the 28,672-cycle column period
==========  =====================  ===========================================
32          13,349                 47%
8           3,365                  12%
==========  =====================  ===========================================

A column carries ``32 + 416 NUM_CH`` beats (13,344 at 32 channels). The
reference beats pass under the same credit as the coarse beats, so with
``i_ready`` high they cost no cycle beyond the 32 reference reads. The last
beat leaves two cycles after ``o_bank_done``. A stalled ``i_ready`` adds its
stall cycles one for one.

7 Verification
==============

The cocotb testbench models the two engines and the reference histogram in
Python. Each returns known data per bank, engine, channel and pair, with the
fixed read latency, and the data of a bank changes once its bank-done strobe
has been seen, as after a clear. The expected reads and beats come from that
model and from the job order above, reference beats included.

The tests are listed below. All of them passed on Verilator 5.052 with
assertions on, at 8 channels, and ``order_and_contents`` also at 32.

=====================  =======================================================
Test                   Checks
=====================  =======================================================
order_and_contents     read order and addresses, reference reads, every beat
                       of both kinds, one beat per cycle, bank-done timing,
                       cycle budget
backpressure           ``i_ready`` high 55% of cycles over two queued columns,
                       every beat in order, ``no_ref`` for ``ref_min`` 0 and
                       for a disabled reference
release_wait           no read before the bank is released
abort_mid_column       drop from the abort on, queued columns dropped, a
                       column reported in the abort cycle dropped, reads and
                       bank-done strobes unchanged
reset_mid_column       reset in mid-column silences every output, a column
                       reported in the first cycle after reset is read whole
=====================  =======================================================

The concurrent assertions check that read data returns exactly when the
reader expects it, that the FIFO never overflows and holds its output while
stalled, that the queue never takes a third column and that a column starts
only on a released bank.
