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
``bk_dtof_host``    top level, core, address split between core and DMA
                    registers, interrupt OR
``bk_axil_slave``   AXI4-Lite to the single-cycle register bus, one request
                    held per channel, read before write
``bk_dma_regs``     DMA registers at 0x300 to 0x3FF, ring indices, ownership
                    counts, interrupts and counters
``bk_dma_ring``     one ring engine (descriptor read, burst split, status
                    write-back, drain), instantiated for each ring
``bk_dma_axi``      AXI4 manager port: read and write address arbitration,
                    write data order queue, response routing by ID
``bk_export``       export admission, export buffer on ``bk_ram_2p``
                    (1,024 x 64), read-ahead FIFO
``bk_dma_pkg``      widths, register offsets, descriptor and status fields
==================  ==========================================================

2 Register bus
==============

``bk_axil_slave`` holds at most one write address, one write datum and one
read address. A held write with both parts and a held read are performed on
the register bus from flops, so the core's request port sees no path from an
AXI4-Lite input. When both are ready the read goes first, and because a read
cannot be performed in two successive cycles (its address register is empty
for a cycle after each access) a waiting write is performed in the next
cycle. Responses are registered. The ready outputs are the inverted hold
flags gated by ``i_rst_n``, and the response valids are gated by it as well,
so every valid and ready output is low in the first reset cycle too.

A request is performed only while no response of its kind waits. While a
response waits, the slave can therefore hold exactly one further read, or
one further write address and datum, which it performs once the response
has been accepted.

``bk_dtof_host`` sends addresses 0x300 to 0x3FF to ``bk_dma_regs`` and every
other address to the core. The core's response and the DMA registers'
response are selected by the same address bit pattern in the request cycle.

3 Ring engine
=============

Each ring engine works on one job at a time, from its descriptor read to its
write-back response: a column of records or one channel's export. It sees the
job's first beat on its source stream together with the job's beat count
(``count + 1`` for a column, 416 for an export) and decides at once whether
to write or to drain it. The next job waits on the source stream until the
engine is idle again.

A written job goes through the steps below.

1. Descriptor read: one two-beat read at ``BASE + 16 HEAD``.
2. Descriptor check: a descriptor whose word 1 has its done bit (bit 63) set
   is an error (``ERR_SRC`` 4) and goes to step 6 with nothing written. A
   buffer shorter than the job goes to step 5 with ``short`` set and no data
   written.
3. Data: write addresses are issued while fewer than eight bursts of the ring
   are outstanding. Each burst has ``min(16, beats left, beats to the next
   4 KB boundary)`` beats. The write data come straight from the source
   stream in address order.
4. Wait until every data burst has its response.
5. Status write-back: one beat at ``BASE + 16 HEAD + 8``, then ``HEAD``
   advances when its response is ``OKAY``.
6. Drain: beats of the job not yet taken are taken and discarded. For a
   written job nothing remains.

A bus error in steps 1, 3 or 5, or a used descriptor in step 2, sets the
ring's halt flag. The done bit is checked because a failed write-back may
still have landed, and word 1 then holds a status word whose low half would
be read as a huge length. In step 3 the engine stops issuing addresses but
sends the data of every burst already addressed, and after the last
outstanding response it drains the rest of the job. A data address that the
engine has presented to the port arbiter counts as addressed. It is held
until the arbiter takes it, even when an error response arrives meanwhile,
because the handshake between engine and arbiter keeps the AXI4 rule that a
request is never withdrawn.

The record ring's source is the core's record stream. There is no second
column buffer, because the core's record buffer already holds two whole
columns and releases a column only when it is complete, so the stream never
waits on the DSP once a header has appeared. The stream is held while the
descriptor is read and whenever the bus holds write data.

4 Export buffer
===============

``bk_export`` watches the core's bank-read tap, which has no backpressure. At
the first beat of a coarse job (segment 0, pair 0, drop flag clear) it
decides whether the channel is taken, and then writes every beat of a taken
job into the buffer at one word per cycle. The decision reserves 416 words,
so a taken job always fits. The reservation is returned word by word as the
ring engine reads the buffer, and a job is taken only when at most 608 words
are reserved and the export ring owns more descriptors than there are open
exports. An export is open from its admission until the ring engine has
finished it. Up to three are open at once: the one in the ring engine, whose
words may all have been read while its last responses and write-back are
outstanding, and up to two waiting in the buffer. Their column, sequence and
channel wait in a four-entry queue for the status word.

The buffer is one ``bk_ram_2p`` of 1,024 x 64 bits (two 1,024 x 32 macros),
written on port A and read on port B. A read is issued while the read-ahead
FIFO behind port B and the read in flight hold fewer than three words, which
hides the one-cycle read latency, so the ring engine can take one beat per
cycle.

5 Export rate
=============

Because the engine finishes one export before it reads the next descriptor,
each export occupies it for ``427 + Lr + 2 Lb`` cycles, against the bank
reader's 416. ``Lr`` is the number of cycles from the descriptor's read
address handshake to its first read beat, and ``Lb`` from a burst's last write
beat to its response. The excess of ``11 + Lr + 2 Lb`` cycles accumulates
over adjacent selected channels of a column and is absorbed by the 608 free
words of the buffer. A channel that is not selected gives the engine 416
cycles to catch up, and the gap between the coarse passes of two columns
(at least 15,000 cycles) empties the buffer.

The masks that keep up at 32 channels are listed below. The figures were
measured with a subordinate that takes every address and data beat at once
and with the record ring idle. Record bursts and wait states add their cycles.

=================================  ========================================
Mask                               Keeps up while
=================================  ========================================
all 32 channels                    ``Lr + 2 Lb`` is at most 9 cycles
no two adjacent channels (16 at    ``Lr + 2 Lb`` is at most 400 cycles
most)
=================================  ========================================

With other masks or longer latencies the engine falls behind once a run of
adjacent selected channels has built up about 600 cycles of excess. From
then on, channels are refused at their first beat, dropped whole and counted
in ``EXP_DROPS`` with an ``EXP_DROP`` event. With a fixed mask and latency
the same channels are dropped in every column.

6 Port arbiter
===============

``bk_dma_axi`` registers the read and write address channels. When both
rings request an address in one cycle the ring that was not served last is
served. Every write address pushes its ring and beat count into a four-entry
queue, and the write data channel sends the beats of the head entry from that
ring's source and marks the last one, so write data always follow the
address order across rings. Read and write responses go to the ring named by
their ID. ``bready`` and ``rready`` are high out of reset. The registered
``awvalid``, ``wvalid``, ``arvalid``, ``bready`` and ``rready`` are gated by
``i_rst_n``, because a synchronous reset would otherwise leave them high in
its first cycle.

The write data channel takes its valid and data from the ring's source
registers through a multiplexer, and ``i_axi_wready`` reaches only the
source's pop logic, so there is no combinational path from an input port to
an output port.

7 Assertions
============

The modules carry concurrent assertions on the AXI4 and AXI4-Lite handshakes
(valid held and every attribute and payload field stable until ready), on
burst length and 4 KB boundaries, on the write order queue (never pushed when
full, never popped when empty), on the export reservation (never above 1,024
words) and on the outstanding-burst counters. ``bk_dma_ring`` keeps its own
copy of the descriptor as read, and ``a_data_in_buffer`` and
``a_status_after_read`` check that data bursts go only into its buffer and
that the status word is written only after a read with ``OKAY`` and the done
flag clear.

8 Verification status
=====================

The variant's testbench in ``dv/host`` drives the whole block through an
AXI4-Lite manager and an AXI4 memory model with random backpressure and
injected error responses, and checks the landed columns and exports against
the reference model. Lint and elaboration cover the modules. The rates of
section 5 were measured in a simulation of ``bk_export``, ``bk_dma_ring``,
``bk_dma_regs`` and ``bk_dma_axi`` with a simple subordinate model, which is
not part of the repository. The variant's testbench covers the halt with
``ERR_SRC`` 4 on both rings (``test_error_used_descriptor``,
``test_error_export_used``).

8.1 Formal proofs
-----------------

Two SymbiYosys harnesses in ``formal/dma`` run in ``make formal``. Both start
from one reset cycle. The subordinate is free in every ready and in the timing
and code of every response, within the AXI4 rules: a write response only for
a burst whose data are complete, read data only for an address taken, two
beats per read. A source beat stays offered, unchanged, until it is taken,
and a job has at least one beat.

``bk_dma_port_fv`` holds both ring engines and ``bk_dma_axi`` at their only
size, with free ring control inputs and descriptor contents.
``bk_dma_owner_fv`` holds ``bk_dma_regs``, one ring engine and
``bk_dma_axi``, with the other ring idle, and runs once for each ring.
Software there is a free sequence of register writes with every strobe set
and a ring of at most four descriptors. The harness keeps its own record of
which descriptors the ring owns (handed over when ``TAIL`` moves over them,
returned when the write-back response advances ``HEAD``) and of the done flag
of each descriptor in memory (set when the status word lands, cleared when
software rewrites word 1). The buffer address and length are free at every
read.

The tasks are listed below. Every task is an unbounded proof except the
``reach`` tasks, which show that the harness reaches the checked cases. The
times are wall times of each file run as ``make formal`` runs it (``sby -f``,
with the tasks of a file side by side) on an 8-core machine shared with other
jobs. The whole of ``dma_port`` took 19 s and ``dma_owner`` 33 s. Under a
heavy load from other jobs the same files took 96 s and 150 s.

=====================  =========================================  ============  ====
Task                   Property                                   Proof         Time
=====================  =========================================  ============  ====
``dma_port aw``        ``awvalid`` not taken stays high with ID,  abc pdr       12 s
                       address, length and every attribute
                       unchanged
``dma_port ar``        the same for ``arvalid``                   abc pdr       11 s
``dma_port w``         ``wvalid`` not taken stays high with       k-induction,   9 s
                       data, strobes and ``wlast`` unchanged      depth 4
``dma_port reach``     all three channels waiting at once, and    cover, 24     18 s
                       record and export bursts queued together   steps
``dma_owner``          a descriptor is read only inside the       k-induction,  22 s
``rec_read``,          ring bounds and only while the ring owns   depth 4       22 s
``exp_read``           it
``dma_owner``          every write goes to a descriptor that the  k-induction,  25 s
``rec_write``,         ring still owns and that was read with     depth 4       22 s
``exp_write``          ``OKAY`` and its done flag clear, either
                       into the buffer given by that read or to
                       its status word
``dma_owner reach``    a write-back in a ring of two, a job of    cover, 16     33 s
                       several bursts, a descriptor still marked  steps
                       done (record ring)
=====================  =========================================  ============  ====

Because ownership returns only with ``HEAD`` and comes back only with a
later ``TAIL`` write, and the status word sets the done flag, the write tasks
also show that no descriptor is written again before software has rewritten
word 1 and moved ``TAIL`` over it. The ``w``, read and write proofs close
with lemmas in the harnesses that tie the outstanding-burst counters, the
write order queue and the ring state to the harness's own records.

The same properties run in every simulation as concurrent assertions:
``a_awvalid_held``, ``a_arvalid_held`` and ``a_wvalid_held`` in
``bk_dma_axi``, ``a_data_in_buffer`` and ``a_status_after_read`` in
``bk_dma_ring``, and ``a_head_owned`` and ``a_indices_in_ring`` in
``bk_dma_regs`` for the descriptor at ``HEAD``.

The harness treats the cases that the interface leaves to software as
follows.

* ``TAIL`` moves only over descriptors that ``HEAD`` has passed and never onto
  ``HEAD``, as section 9.5 of the interface specification requires. If it is
  moved onto ``HEAD``, the ring owns ``SIZE - 1`` descriptors that software
  did not hand back, and only the done flag keeps the ring from writing them.
  This case is not proved.
* Software rewrites word 1 only of a descriptor the ring does not own, or of
  any descriptor while the ring is halted and not busy, which covers the
  rewrite at ``HEAD`` before ``RESTART``.
* A status write-back with an error response may or may not land.
* A buffer does not reach the last beat of the 32-bit address space. The
  interface does not say what happens there, and the ring's address counter
  wraps to 0.
* Data landing on the descriptors of the ring (a buffer that overlaps the
  ring) are not modelled.

Three faults were planted in copies of ``bk_dma_ring`` to check that the
properties can fail: the done flag ignored, a job taken while the ring owns
no descriptor, and the data phase left before every response has arrived.
Each was caught by a bounded run of the ``rec_write``, ``rec_read`` and
``w`` property respectively, at step 10, 4 and 9, and the first also by
``exp_write`` at step 10.
