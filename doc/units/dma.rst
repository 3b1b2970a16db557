.. ============================================================================
.. dma.rst : host-attached DMA, export and AXI4-Lite slave
.. ============================================================================

=====================================
DMA and export unit (bk_dtof_host)
=====================================

1 Design
========

The host-attached variant places an AXI4-Lite slave, two descriptor-ring
engines, a histogram export buffer and an AXI4 port arbiter around the
unchanged core. The register map, descriptor format, export beat, interrupts
and error rules are those of the interface specification, section 9. This
document gives the structure and the behaviour that the interface leaves to
the unit.

The unit is built from the modules below.

==================  ==========================================================
Module              Contents
==================  ==========================================================
``bk_dtof_host``    top level, AXI4-Lite slave, core, ``bk_dma_join`` and
                    ``bk_dma``
``bk_dma_join``     address split between core and DMA registers, read
                    data and error select by the page of the previous
                    cycle, interrupt OR
``bk_dma``          DMA subsystem: registers, export unit, both ring
                    engines and the AXI4 manager port, with the record
                    ring's job length taken from the column header
``bk_axil_slave``   AXI4-Lite to the register bus, one request held per
                    channel, read before write, one read and one write in
                    flight at most
``bk_dma_regs``     DMA registers at 0x300 to 0x3FF, ring indices, ownership
                    counts, interrupts and counters
``bk_dma_ring``     one pipelined ring engine (descriptor read ahead,
                    burst split, job queue, status write-back, drain),
                    instantiated for each ring
``bk_dma_axi``      AXI4 manager port: read and write address arbitration,
                    write data order queue, response routing by ID
``bk_export``       export admission, export buffer on ``bk_ram_2p``
                    (1,024 x 64), read-ahead FIFO
``bk_dma_pkg``      widths, register offsets, descriptor and status fields
==================  ==========================================================

1.1 DMA subsystem
-----------------

``bk_dma`` holds every DMA module and their wiring, so the top level and the
export testbench instantiate the same block. Its ports are listed below.
The AXI4 manager ports carry the names of the ``bk_dtof_host`` ports they
drive.

================  =========  ===================================================
Port              Direction  Function
================  =========  ===================================================
``i_clk``         in         clock
``i_rst_n``       in         synchronous reset, active low
``i_reg_req``     in         register request, already decoded to 0x300 to 0x3FF
``i_reg_write``   in         write request
``i_reg_addr``    in         register address
``i_reg_wdata``   in         write data
``i_reg_strb``    in         byte strobes
``o_reg_rdata``   out        read data, from flops in the cycle after a read
``o_reg_err``     out        error response, from a flop holding the decode of
                             the previous cycle's address
``i_rec_tvalid``  in         record stream from the core, one column per job
``o_rec_tready``  out        record stream ready
``i_rec_tdata``   in         record beat, the header first
``i_rec_tlast``   in         last beat of a column
``i_tap_valid``   in         bank-read tap beat valid, no backpressure
``i_tap_beat``    in         bank-read tap beat (``rd_beat_t``)
``o_axi_*``       out        AXI4 manager outputs
``i_axi_*``       in         AXI4 manager inputs
``o_irq``         out        DMA interrupt
================  =========  ===================================================

``i_rec_tlast`` is read only by the assertion that the header count matches
the last beat of each column (``a_rec_last_matches_count``).

2 Register bus
==============

``bk_axil_slave`` holds at most one write address, one write datum and one
read address. A held write with both parts and a held read are performed on
the register bus from flops, so the core's request port sees no path from an
AXI4-Lite input. The register files answer from flops in the cycle after the
request, which is the request's cycle in flight. The read data are those
sampled by the read, and the error is the decode of the previous cycle's
address, so each request in flight finds its own answer on the bus whatever
is performed in that cycle. The response is registered from that answer,
and its valid rises two cycles after the request is performed. One request
is performed per cycle, and when a read and a write are both ready the read
goes first and the write follows in the next cycle. The ready outputs are
the inverted hold flags gated by ``i_rst_n``, and the response valids are
gated by it as well, so every valid and ready output is low in the first
reset cycle too.

A request is performed only while no response of its kind waits and none of
its kind is in flight. While a response waits, the slave can therefore hold
exactly one further read, or one further write address and datum, which it
performs once the response has been accepted.

``bk_dtof_host`` sends addresses 0x300 to 0x3FF to ``bk_dma_regs`` and every
other address to the core. ``bk_dma_join`` samples the page of the bus
address in every cycle and selects the read data and the error of the
previous cycle's page, because both arrive in the cycle after the request.

3 Ring engine
=============

Each ring engine is a pipeline of three parts that work on different jobs at
once: the descriptor read ahead, the job intake that sends a job's data, and
a job queue that waits for the responses and writes the status words back.
A job is a column of records or one channel's export. The engine sees a job's
first beat on its source stream together with its beat count (``count + 1``
for a column, 416 for an export) and decides at once whether to write or to
drain it.

3.1 Descriptor read ahead
-------------------------

The engine holds at most one descriptor that no job has taken yet. It reads
the descriptor at ``HEAD + n``, where ``n`` is the number of jobs in the job
queue, with one two-beat read, while the ring owns that descriptor and is not
halted. The read is issued for a job that has started and found no
descriptor, whatever ``RUN`` reads, and in the export ring also ahead of time
while ``RUN`` is 1 and ``bk_export`` holds a taken export that the engine has
not started (``o_job_waiting``). The record ring learns of a column only at
its header beat, because the core releases a column only when it is whole.

The copy read ahead is dropped when the ring halts or no longer owns the
descriptor, and when ``RUN`` is cleared unless a started job waits for it. A
read that is still on the bus then completes and its data are discarded. A
dropped descriptor is read again for the next job. A copy dropped this way
takes the error of a failed read with it, so a failed read halts the ring
only when a job uses the copy (interface specification, section 9.8).
``a_desc_read_issued`` checks that a started job with no read on the way
issues its read in the same cycle unless it is being drained, and
``a_desc_used_at_once`` that a copy that has arrived is used at once.

3.2 Job intake
--------------

A job starts while the job queue has a free entry. It is taken when ``RUN``
is 1, the ring is not halted and it owns more descriptors than there are
jobs in the queue, and it is then held until the descriptor is read. Two
things end the wait early, and the job is then drained and dropped: an error
response to an older job, which halts the ring, and a ``TAIL`` write in the
job's first cycle that takes its descriptor back. ``bk_dma_regs`` ignores
every later ``TAIL`` write that would take back a descriptor held by the
queue or the waiting job (``o_claimed``), so ``HEAD`` never passes ``TAIL``
(``a_jobs_owned``, ``a_head_owned``). The descriptor is checked as listed
below, in this order.

==========================================  ==================================
Check                                       Outcome
==========================================  ==================================
either read beat not ``OKAY``               halt, ``ERR_SRC`` 1, job drained
done bit (word 1, bit 63) set               halt, ``ERR_SRC`` 4, job drained
buffer end above 2\ :sup:`32`               halt, ``ERR_SRC`` 5, job drained
buffer shorter than the job                 job queued with ``short`` set,
                                            beats drained
none of the above                           job queued, data sent
==========================================  ==================================

The done bit is checked because a failed write-back may still have landed,
and word 1 then holds a status word whose low half would be read as a huge
length. The buffer ends at ``(address & ~7) + (length & ~7)``, and the
check is made on 30 bits of beat address, so an end of exactly 2\
:sup:`32` passes.

The busy output is set while a taken job waits for its descriptor, sends
data or sits in the job queue, while a descriptor read is on the bus, and
while ``o_job_waiting`` is high. A job refused at its first beat is drained
without setting it (``a_busy_only_running``).

Data addresses are issued while fewer than 16 writes of the ring await their
response and the ring's own write order queue has room. Each burst has
``min(16, beats left, beats to the next 4 KB boundary)`` beats, and the data
come straight from the source stream in address order. The intake is free
for the next job once the last beat of the job has been taken, without
waiting for any response.

3.3 Job queue and write-back
----------------------------

The job queue holds four jobs, from the descriptor check to the write-back
response, with the descriptor address and the fields of the status word.
Each entry counts its data bursts that await a response. Responses return in
order on the ring's ID, so a response queue of 16 entries names the job and
the kind (data or status) of every write the ring has issued.

The oldest job writes its status word once all its data have been sent and
every data burst has an ``OKAY`` response. The status address is presented
ahead of further data bursts of a younger job, but an address once presented
is held until it is taken. Only the oldest job can write back, so at most one
status write of a ring is in flight, and ``HEAD`` advances in job order when
its response is ``OKAY``.

3.4 Errors
----------

An error response to a data burst marks its job as failed, and any error
stops the ring from issuing further data addresses. Because responses come
in order, every older job has all its responses and is written back as
usual. When the failed job reaches the head of the queue it is retired as a
drop once its outstanding writes have their responses, and every younger job
is then dropped the same way. An error response to a status write retires
its job as a drop and drops every younger job too. Beats of the job in the
intake that lie behind the bursts already addressed are drained. Bursts
already addressed still send all their data.

An older job can still reach its status write after a younger job's error,
and that write can fail. The error outputs then report the second error, but
``bk_dma_regs`` keeps only the first, so ``ERR_SRC`` can describe a job after
``HEAD`` (interface specification, section 9.8).

``DESCS`` and the ``DONE`` event count a job only when its write-back is
answered ``OKAY``, together with the advance of ``HEAD``. A job retired as a
drop, including one whose status write failed, is counted once in
``DROPS``.
The addresses that a ring may still present after an error are bounded in
the interface specification, section 9.8.

The stop flag that holds back new jobs and data bursts after an error clears
once no job is in flight and the intake is idle or ends a drain. A
``RESTART`` written while a refused job drains therefore takes effect for a
job that starts in the first idle cycle after the drain, which uses the
descriptor at ``HEAD`` (interface specification, sections 9.8 and 9.9).

The two ring engines keep their own job, burst and response queues and their
own halt. An error therefore halts only its own ring. The rings share the
address arbiters and the write order queue of ``bk_dma_axi``, so the bursts
of the halted ring that are already addressed still send their beats, in
address order, before the later bursts of the other ring.

The record ring's source is the core's record stream. There is no second
column buffer, because the core's record buffer already holds two whole
columns and releases a column only when it is complete, so the stream never
waits on the DSP once a header has appeared. The stream is held while the
descriptor is read, while the job queue is full and whenever the bus holds
write data.

4 Export buffer
===============

``bk_export`` watches the core's bank-read tap, which has no backpressure. At
the first beat of a coarse job (segment 0, pair 0, drop flag clear) it
decides whether the channel is taken, and then writes every beat of a taken
job into the buffer at one word per cycle. The decision reserves 416 words,
so a taken job always fits. The reservation is returned word by word as the
ring engine reads the buffer. A job is taken only when at most 608 words are
reserved and the export ring owns more descriptors than the taken jobs that
the engine has not started plus the jobs that the engine holds
(``o_claimed``, its job queue and a job waiting for its descriptor). Because
a job that has not started still reserves all its 416 words, at most two
wait. Their column, sequence and channel wait in a four-entry queue, and the
engine takes them at the job's first beat.

The buffer is one ``bk_ram_2p`` of 1,024 x 64 bits (two 1,024 x 32 macros),
written on port A and read on port B. A read is issued while the read-ahead
FIFO behind port B and the read in flight hold fewer than three words, which
hides the one-cycle read latency, so the ring engine can take one beat per
cycle.

5 Export rate
=============

The bank reader delivers the 416 beats of a channel in 416 cycles, and
``bk_export`` takes them whole or not at all. The ring engine keeps up when
the latencies below are hidden by the pipeline. ``Lr`` is the number of
cycles from a descriptor read's address handshake to its first read beat,
and ``Lb`` from a burst's last write beat to its response.

* The descriptor of an export is read as soon as ``bk_export`` has taken it,
  while the engine still sends the channel before it. Once the engine runs
  ``Lr`` or more cycles behind the bank reader, every later read is hidden
  until a channel is dropped. A drop takes 416 cycles out of the lag, which
  leaves the engine less than ``Lr`` behind, so the read of the next taken
  channel is exposed again.
* A job needs no response before the next job starts its data. Only the
  oldest job writes back, so the status writes of a ring follow each other
  at ``Lb`` plus a few cycles at best. Against one export per 422 cycles the
  job queue of four entries keeps up while ``Lb`` is below about 415 cycles
  (derived). The outstanding limit below is lower and governs.
* Sixteen writes await their response at most. At one beat per cycle, about
  ``Lb / 16`` completed bursts, the burst being sent, one burst addressed
  ahead and one status write must fit, so the address stream never stalls
  while ``Lb`` is at most about 208 cycles.

With the latencies hidden, an export occupies the write data channel for its
416 data beats and its own status beat, and the intake leaves 5 cycles
between the last beat of one job and the first of the next (intake end,
job start, descriptor check, address to the arbiter, address on the bus).
The first export of a column also waits for its descriptor, about ``Lr + 12``
cycles. The engine therefore falls behind the bank reader by 6 cycles per
export and by ``Lr + 12`` once per column, and the 608 free words of the
buffer absorb the lag while it stays below 608 words at the start of the last
selected channel.

At ``PASS_MIN`` a period lasts at least 18,704 cycles at 32 channels and
6,384 at 8 (interface specification, section 7.1), of which the coarse jobs
take 13,312 and 3,328 cycles. The bank release varies by about 190 cycles,
so the gap between the coarse passes of two columns is about 5,200 cycles at
32 channels and 2,900 at 8 (derived). The buffer, at most 1,024 words,
empties in that gap while the lag of the last write-back behind the last tap
beat stays below it, which holds for every measured row below.

Beyond the outstanding limit each export needs 27 writes (26 bursts of 16
beats and the status word), and the ring completes 16 writes per ``Lb``
plus a turnaround of about 27 cycles. The turnaround is fitted to the
measured rows at ``Lb`` 240 and 256. The derived cycles per export are
listed below, for a subordinate that takes every address and data beat at
once, with the record ring idle.

====================  ====================  ==================================
``Lr`` (cycles)       ``Lb`` (cycles)       Cycles per export (derived)
====================  ====================  ==================================
up to 400             up to 208             422, the first of a column
                                            ``Lr + 12`` more
up to 400             240                   about 451
up to 400             256                   about 478
====================  ====================  ==================================

The full mask at 32 channels keeps up while ``Lr + 12 + 31 x 6`` is at most
about 608 cycles and ``Lb`` is at most about 208 cycles, which is ``Lr`` up
to about 410 cycles (derived) in a period without a zoom column. In a period
with both passes the zoom column's records are released after the last zoom
job, so they reach the bus during the first coarse jobs of the same period.
With four echoes on 32 channels the column has 129 beats and a status beat,
which take 130 cycles of the write data channel from the export ring. The
limit is then ``Lr + 12 + 31 x 6 + 130`` at most about 608 cycles, which is
``Lr`` up to about 280 cycles at ``Lb`` up to about 208 cycles (derived, not
measured, because the unit testbench has no record column on the bus).

With longer latencies channels are refused at their first beat, dropped
whole and counted in ``EXP_DROPS`` with an ``EXP_DROP`` event, and with a
fixed mask and latency the same channels are dropped in every column. The
first exports of a column run faster than the rate above while the response
queue fills, so the first refusal comes a few channels later than the rate
gives. At ``Lr`` 420 the read of each descriptor, ``Lr`` plus a few cycles,
is no longer hidden behind the 422 cycles of the export before it, so the
engine falls behind by more than 6 cycles per export.

The export testbench in ``dv/unit/export`` holds ``bk_dma`` at 32 channels
with the record stream idle. It plays every channel's coarse job back to
back on the tap and sets the read latency ``Lr`` and the response latency
``Lb`` of the memory. Its memory model answers no sooner than 4 cycles,
which stands in for the shortest latency. The results are listed below
(``make test``, ``dv/unit/export/test_export.py``). At the points marked as
keeping up, a drop fails the test. Beyond the limits, every channel must
either land or be counted in ``EXP_DROPS``.

========  ========  =========================================  ============
``Lr``    ``Lb``    Columns (test)                             Dropped
========  ========  =========================================  ============
4         4         2 (``test_export_no_drop[4]``)             0 of 64
64        64        2 (``test_export_no_drop[64]``)            0 of 64
4         208       1 (``test_export_latency_limit``)          0 of 32
400       64        1 (``test_export_latency_limit``)          0 of 32
4         240       1 (``test_export_latency_limit``)          1 of 32
420       64        1 (``test_export_latency_limit``)          1 of 32
========  ========  =========================================  ============

With equal latencies on both channels, ``test_export_latency_sweep`` measures
the drops over two columns and writes its table to
``build/export/sweep.txt``. It is a measurement, and only a broken bus rule,
a halt, a lost export or a wrong beat fails it. The results are listed below.

===================  ============  ============
``Lr`` = ``Lb``      Landed        Dropped
===================  ============  ============
16 to 224            64            0
256                  58            6
===================  ============  ============

6 Port arbiter
===============

``bk_dma_axi`` registers the read and write address channels. When both
rings request an address in one cycle the ring that was not served last is
served. A write burst pushes its ring into a four-entry order queue in the
cycle it enters the address register, and the write data channel sends the
beats of the head entry's ring. The data of a burst are therefore offered
without waiting for its address handshake, which AXI4 requires of a manager
because a subordinate may hold ``awready`` low until it sees ``wvalid`` (AMBA
AXI and ACE Protocol Specification, section A3.3.1). A burst is taken from a
ring only while the order queue has room for it, so the queue holds at most
four bursts, the one in the address register included unless its beats have
all been sent. Each ring keeps its own queue of the bursts it has handed to
the port and marks the last beat of a burst (``o_w_last``), so write data
always follow the address order across rings. Read and write responses go
to the ring named by their ID. ``bready`` and ``rready`` are high out of
reset. The registered ``awvalid``, ``wvalid``, ``arvalid``, ``bready`` and
``rready`` are gated by ``i_rst_n``, because a synchronous reset would
otherwise leave them high in its first cycle.

The write data channel takes its valid, data and last flag from the ring
through a multiplexer, and ``i_axi_wready`` reaches only the pop logic of the
ring's queue and source, so there is no combinational path from an input
port to an output port. ``a_slice_data_queued`` checks that a write address
waiting on the bus always has its burst in the order queue or its beats
already sent, so ``wvalid`` never waits for ``awready``.

7 Assertions
============

The modules carry concurrent assertions on the AXI4 and AXI4-Lite handshakes
(valid held and every attribute and payload field stable until ready), on
burst length and 4 KB boundaries, on the write order queues (never pushed
when full, never popped when empty), on the export reservation (never above
1,024 words) and on the job, burst and response queues of the ring engine.
``bk_dma_ring`` keeps its own copy of each descriptor as read, one per job
queue entry. ``a_data_in_buffer`` checks that data bursts go only into the
buffer of the job that sends them, and ``a_status_after_read`` that a status
word is written only into a descriptor read with ``OKAY``, its done flag
clear and its buffer not past the top of memory. ``a_status_after_data``
checks that the status word of a job is written only once all its data have
been sent and answered, and ``a_status_in_order`` that write-back responses
retire the oldest job. Section 8.1 gives the proofs of these properties.

8 Verification status
=====================

The variant's testbench in ``dv/host`` drives the whole block through an
AXI4-Lite manager and an AXI4 memory model with random backpressure and
injected error responses, and checks the landed columns and exports against
the reference model. Its 28 tests of normal operation, races and single
errors run at 8 channels with a memory model that answers within a few
cycles, so they exercise the pipeline with few jobs in flight. Its 34 bus
error tests (``test_dma_error_*``) hold the responses until four columns are
in flight, counted at the ports, and then inject the error on a data burst,
a status write or a descriptor read, on one ring or on both. Eleven of them
reset the block in mid-burst after the error, four of these after a
descriptor that fails its check (a done bit still set or a buffer past the
top, on each ring), and two move ``EXP_TAIL`` back over a failed read ahead.

Besides the halt, the registers and the memory of each case, the bus error
tests check the rules of the interface specification, section 9.8, as
listed below.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Rule
     - Checked in
   * - No data write or descriptor read address after cycle 4 of a write error, and no descriptor read behind a failed one
     - the seven record cases with four columns in flight, ``_both_rings``, ``_record_long``, ``_record_beside_export``, the two export cases, ``_reset_export_data``, ``_reset_writeback``, ``_reset_export_writeback``, ``_reset_export_descriptor`` and the random tests without backpressure (``_random_0``, ``_random_1``, ``_random_both_0``)
   * - ``DESCS`` and ``DONE`` count only write-backs answered ``OKAY``
     - the seven record cases at the halt, ``_export_status_sending``, ``_reset_writeback`` and ``_reset_export_writeback`` (a failed write-back whose status word landed), ``_reset_export_data``, ``_reset_export_descriptor``, ``_reset_record_used``, ``_reset_export_top``, ``_reset_record_top`` and ``_reset_export_used`` (no ``DONE`` while the older write-backs are held), and the end of every test
   * - ``COL_DONE`` equals ``REC_DESCS`` plus ``REC_DROPS`` less the short columns
     - the end of every test, and the stop with a ring halted in ``_reset_record_top`` and ``_reset_export_used``
   * - A failed read ahead that no export uses does not halt the ring
     - ``_unused_read_answered``, ``_unused_read_on_bus``, ``_tail_back_answered``, ``_tail_back_on_bus``
   * - A reset abandons the transfers in flight and clears the halt, the error fields and the read ahead (section 9.2)
     - ``_reset_data``, ``_reset_descriptor``, ``_reset_read_ahead``, ``_reset_export_data``, ``_reset_writeback``, ``_reset_export_writeback``, ``_reset_export_descriptor``, ``_reset_record_used``, ``_reset_export_top``, ``_reset_record_top``, ``_reset_export_used``
   * - An error leaves the other ring running and counting as usual
     - ``_export_sending``, ``_record_long``, ``_record_beside_export`` (no halt, no ``ERR`` or ``DROP`` event, no drop to the end), ``_reset_record_top`` and ``_reset_export_used`` (no halt, ``ERR_SRC`` 0 and no ``ERR`` event, every job landed or counted once at the stop), and the single-ring episodes of the random tests (no halt, ``ERR_SRC`` 0)

The two read-ahead cases clear ``EXP_RUN`` once the failed read has been
answered and while it is still on the bus, and the two ``_tail_back`` cases
move ``EXP_TAIL`` back onto the descriptor at the same two points. The ring
beside an error is checked against
the model and for zero drops, not against a second run without the error.
The memory's delay line applies a change between zero and a nonzero latency
only once no burst of that direction is open.
``test_dma_error_record_beside_export`` switches it on in the cycle after a
last write beat and off while write responses wait in the line, and it hangs
with a delay line that switches at once.

The export testbench in ``dv/unit/export`` holds ``bk_dma`` at 32 channels,
with a player of back-to-back coarse jobs on the tap and an AXI4 memory whose
read and response latencies are set per test. The player draws its counts from
a hash of seed, column, channel and pair, which the test computes again for
every expected export beat, so no expected value comes from the RTL. Each
landed export is checked beat by beat with its status word, and nothing may be
written past its buffer. Besides the rates of section 5 it checks the AXI4
burst rules and the measured latencies.

The buffer ending exactly at 2\ :sup:`32`, the halts with ``ERR_SRC`` 4 and 5
(also for a short buffer), the done bit checked ahead of the top of memory and
the restart are covered on both rings by the variant's testbench
(``test_top_of_space_record``, ``test_top_of_space_export``), which also hits
the cover point ``c_export_halt_top``. A ring whose descriptors run past
2\ :sup:`32` (``BASE`` at 2\ :sup:`32` - 32, five descriptors, three of them
at the bottom of the address space) is covered on each ring in turn by
``test_ring_wrap_record`` and ``test_ring_wrap_export``. They check that the
descriptor reads and status write-backs go to the wrapped addresses in ring
order while the ring passes the top twice, that no error or drop follows, and
that the buffers equal the model. The testbench memory is sparse in 4 KB
pages and spans the whole address space, so both ends are real memory. Lint and elaboration cover the modules.
The variant's testbench covers the halt with ``ERR_SRC`` 4 on both rings
(``test_error_used_descriptor``, ``test_error_export_used``). At 8 channels
every burst of a record column is addressed before its first response
returns, so the drain of a record column still being sent after an error is
reached only on the export ring. The races of the ring
engine are covered by ``test_run_cleared_read_waiting``,
``test_tail_back_read_waiting``, ``test_tail_back_take_cycle``,
``test_ring_moved_during_drain``, ``test_export_run_cleared_waiting``,
``test_tail_past_head`` and ``test_ring_geometry_busy``, besides the
assertions of section 3. ``test_irq_clear_event_cycle`` covers a W1C of
``REC_DONE`` in the cycle of its event and the byte lanes of the W1C and W1
bits, and ``test_reset_first_cycle`` the gated outputs of sections 2 and 6 in
the first reset cycle.

8.1 Formal proofs
-----------------

Three SymbiYosys harnesses in ``formal/dma`` prove the rings and the port in
``make formal``, and a fourth the DMA counters (see below). All three start
from one reset cycle. The subordinate is free in every ready and in the timing
and code of every response, within the AXI4 rules: a write response only for a
burst whose address and last data beat have both been taken, read data only
for an address taken, two beats per read. Write data may be taken ahead of
their address. A source beat stays offered, unchanged, until it is taken, and
a job has at least one beat. Whether a further job waits behind the current
one is free.

The ring engines in all three harnesses have a response queue of 4 entries
(``OUT_DEPTH``) in place of 16, which keeps the induction small. Every other
size is that of the product, including the job queue of four entries.
``bk_dma_port_fv`` and ``bk_dma_wback_fv`` share one environment,
``bk_dma_pair_fv``, which holds both ring engines and ``bk_dma_axi`` with free
ring control inputs and descriptor contents, the subordinate with its
bookkeeping and assumptions, and the lemmas on the queues of the rings and the
port. Both rings can therefore write at once in either harness. The free
inputs are typed in ``bk_dma_fv_pkg``, and every harness takes its reset cycle
from ``bk_dma_reset_fv``.
``bk_dma_owner_fv`` holds ``bk_dma_regs``, one ring engine and ``bk_dma_axi``,
with the other ring idle, and runs once for each ring. Software there is a
free sequence of register writes with every strobe set and a ring of at most
four descriptors. The harness keeps its own record of which descriptors the
ring owns (handed over when ``TAIL`` moves over them, returned when a
write-back response advances ``HEAD``), of the done flag of each descriptor in
memory (set when the status word lands, cleared when software rewrites word
1), and of each descriptor as last read. The buffer address and length are
free at every read, including buffers that end above 2\ :sup:`32`.

``bk_dma_wback_fv`` keeps its own record of each ring's jobs, from the cycle
in which a job takes its descriptor to the cycle in which it retires. For
each job it holds the descriptor address, the beats not yet addressed in a
data burst, the data bursts still owed a response, whether a data response
was an error, and whether the status word has been addressed. A data burst
is counted against the newest job and a status write against the oldest,
and the assertions check both. The harness also keeps each ring's writes
awaiting a response in address order, so that every response is matched to
its burst. The harness takes four things from the ring itself: the cycle in
which a job takes its descriptor, whether the job's buffer is short, the
cycle in which a job is dropped, and which burst is a status write. The
content of the status word is not checked here.

The tasks are listed below. Every task is an unbounded proof except the
``reach`` tasks, which show that the harness reaches the checked cases. The
times of ``dma_port`` and ``dma_owner`` are wall times of each file run as
``make formal`` runs it (``sby -f``, with the tasks of a file side by side) on
an 8-core machine shared with other jobs, under a load average near 28. A
later run of both files under a lighter load took 21 s for ``dma_port`` and
39 s for ``dma_owner``. These times predate the harnesses' subordinate that
may take write data ahead of their address. With it every DMA task has been
run on its own with ``sby -f``, as ``scripts/formal.sh`` calls it, and passed.
The ``dma_wback`` times are from a run of the whole of ``make formal`` at
revision ``3d5cdf3``, four tasks at a time under a load average near 8, in
which all 23 tasks passed.

=====================  =========================================  ============  =====
Task                   Property                                   Proof         Time
=====================  =========================================  ============  =====
``dma_port aw``        ``awvalid`` not taken stays high with ID,  abc pdr        8 s
                       address, length and every attribute
                       unchanged
``dma_port ar``        the same for ``arvalid``                   abc pdr        7 s
``dma_port w``         ``wvalid`` not taken stays high with       k-induction,  27 s
                       data, strobes and ``wlast`` unchanged      depth 1
``dma_port reach``     all three channels waiting at once,        cover, 24     19 s
                       record and export bursts queued together,  steps
                       and a burst's data complete ahead of its
                       address
``dma_owner``          a descriptor is read only inside the       k-induction,  104 s
``rec_read``,          ring bounds and only while the ring owns   depth 1       100 s
``exp_read``           it
``dma_owner``          every write goes to a descriptor that the  k-induction,  110 s
``rec_write``,         ring still owns and that was last read     depth 1       112 s
``exp_write``          with ``OKAY``, its done flag clear and
                       its buffer ending at or below the top of
                       memory, either into that buffer or to
                       its status word
``dma_owner reach``    a write-back in a ring of two, a job of    cover, 20     112 s
                       several bursts, a descriptor still marked  steps
                       done, a buffer past the top of memory, a
                       write-back during the next job's data
                       (record ring)
``dma_wback data``     a status write goes to the descriptor of   k-induction,  42 s
                       the oldest job, once, and only after       depth 1
                       every data burst of that job has been
                       addressed with all its beats and answered
                       ``OKAY``, a data burst stays within the
                       beats of the newest job, and
                       ``a_status_after_data``, both rings
``dma_wback order``    a status response retires the oldest job,  k-induction,  34 s
                       whose status write it answers, only an     depth 1
                       ``OKAY`` one advances ``HEAD``, a job is
                       dropped only with no data response owed
                       and no status write, and
                       ``a_status_in_order``, both rings
``dma_wback reach``    a status write during the next job's       cover, 30     41 s
                       data, status writes of both rings          steps
                       awaiting their responses, a status
                       response while the next job owes data
                       responses, an error response to a status
                       write, a job dropped after an error on
                       its own data
=====================  =========================================  ============  =====

A fourth harness, ``bk_dma_count_fv`` (``dma_count.sby``), proves the
saturation of ``REC_DROPS``, ``EXP_DROPS``, ``REC_DESCS`` and ``EXP_DESCS`` on
``bk_dma_regs`` alone, with every input free except that a ring reports at
most two drops in a cycle (verification specification, section 3.6).

The ``data`` and ``order`` tasks of ``dma_wback`` were also run once with the
product's response queue of 16 entries, by adding ``-G OQ_DEPTH=16`` to their
``read_slang`` lines. Both passed, ``data`` in 13 min 25 s and ``order`` in
32 min 45 s, each on its own under a load average between 7 and 12. These runs are
kept out of ``make formal`` because of their run time.

Because ownership returns only with ``HEAD`` and comes back only with a later
``TAIL`` write, and the status word sets the done flag, the write tasks of
``dma_owner`` also show that no descriptor is written again before software
has rewritten word 1 and moved ``TAIL`` over it, and that no buffer past the
top of memory is written at all. The proofs close with lemmas in the
harnesses. They tie the ring's burst queue, response queue and job queue to
the arbiter and to the subordinate's bookkeeping, the beats that the source
still owes to the queued data bursts, the descriptor read ahead to ``HEAD``
plus the jobs in flight, and every queued job to the descriptor it was read
from. The write-back harness adds lemmas that tie its job record and its list
of writes to the ring's job and response queues. Beats of a job that were
never addressed are beats drained after an error, and a lemma keeps them to
the newest job of a stopped ring, which also holds a failed job or is dropping
the rest, so that job is never written back.

The same properties run in every simulation as concurrent assertions:
``a_awvalid_held``, ``a_arvalid_held`` and ``a_wvalid_held`` in
``bk_dma_axi``, ``a_read_owned``, ``a_data_in_buffer`` and
``a_status_after_read``, ``a_status_after_data`` and ``a_status_in_order`` in
``bk_dma_ring``, and ``a_head_owned`` and ``a_indices_in_ring`` in
``bk_dma_regs`` for the descriptor at ``HEAD``.
``a_read_owned`` leaves out the read for a job that has already started,
whose ownership was checked when the read was issued, because a ``TAIL``
write in the job's first cycle can still take the descriptor back (section
9.5 of the interface specification). The job is then drained and the read,
if it is on the bus, is discarded.

The harness treats the cases that the interface leaves to software as
follows.

* ``TAIL`` moves only forward, over descriptors that ``HEAD`` has passed and
  never onto ``HEAD``. A backward move is not proved. ``bk_dma_regs``
  ignores one that would take back a descriptor held by a job
  (``a_jobs_owned`` and ``a_head_owned`` in simulation), and a lemma shows
  that a forward move is never ignored, because a waiting job holds a
  descriptor that the ring owns.
* Software rewrites word 1 only of a descriptor the ring does not own, or of
  any descriptor while the ring is halted and not busy, which covers the
  rewrite at ``HEAD`` before ``RESTART``.
* A status write-back with an error response may or may not land.
* Data landing on the descriptors of the ring (a buffer that overlaps the
  ring) are not modelled.

Three faults were planted in copies of ``bk_dma_ring`` to check that the
properties can fail: the done flag ignored, the top-of-memory check left out,
and a descriptor read ahead without checking that the ring owns it. A bounded
run of the record ring's harness without lemmas caught each, the first two
with the write property at step 11 and the third with the read property at
step 4.

Five further faults were planted for the write-back properties. They are
deliberate test bugs, each applied to a copy of ``bk_dma_ring`` and run for
20 steps in ``bk_dma_wback_fv`` without lemmas, and none is in the product.
The table below lists them with the assertion that failed first.

==============================================  =========  =================  ====
Planted fault                                   Task       Failed assertion   Step
==============================================  =========  =================  ====
A job retires with data responses still owed    ``data``   status after data  7
(``job_pend_r`` left out of ``ret_ready``)
The same fault                                  ``order``  drop only when     11
                                                           quiet
A job marked as sent when it takes its          ``data``   status after data  10
descriptor
Status word addressed to the newest job's       ``data``   status after data  13
descriptor
``HEAD`` advanced by an error response to a     ``order``  ``HEAD`` advance   9
status write
A response to a one-beat data burst taken as    ``order``  ``HEAD`` advance   9
a status response
==============================================  =========  =================  ====
