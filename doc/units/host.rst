.. ============================================================================
.. host.rst : host unit
.. ============================================================================

==========================
Host unit (bk_host)
==========================

1 Design
========

``bk_host`` is the software side of the core. It holds the register file with
the shadow set and the four column contexts, raises the interrupt, counts
columns, and buffers point records until the stream can take them. It is
reached through a register bus that answers a read in the cycle after the
request, and
``bk_apb_slave`` maps APB4 onto that bus in the sensor-die variant. The
register map, the record layouts and the rules for requests that meet are
those of the interface specification, sections 4 to 8. This document gives
the behaviour that the interface specification leaves to the unit.

The unit is built from the modules below.

=================  ===========================================================
Module             Contents
=================  ===========================================================
``bk_host``        unit top, connects the two modules below
``bk_host_regs``   address decode, read mux, shadow set, live registers,
                   interrupts, column counters, contexts and commit,
                   canceller command and weight read-back
``bk_rec_buf``     two-column record buffer on one ``bk_ram_2p`` (512 x 64),
                   ready queue, output FIFO, stream handshake
``bk_apb_slave``   APB4 to register bus, instantiated by the top level
=================  ===========================================================

``bk_host`` asserts the stream rule at its record port (data and last flag
held while ``o_rec_tvalid`` waits for ``i_rec_tready``), that no record is
offered in reset, and that ``o_reg_err`` changes only in the cycle after
the address has changed.

1.1 Ports of bk_host
--------------------

The ports of ``bk_host`` are listed below. Types are those of ``bk_pkg``.

===================  =====  ====================  ============================
Port                 Dir    Type                  Description
===================  =====  ====================  ============================
``i_clk``            in     logic                 clock
``i_rst_n``          in     logic                 synchronous reset, active low
``i_reg_req``        in     logic                 register access this cycle
``i_reg_write``      in     logic                 write when high, read when low
``i_reg_addr``       in     logic [11:0]          byte address
``i_reg_wdata``      in     logic [31:0]          write data
``i_reg_strb``       in     logic [3:0]           byte strobes of a write
``o_reg_rdata``      out    logic [31:0]          read data, cycle after a read
``o_reg_err``        out    logic                 address of the previous
                                                  cycle not mapped
``o_rec_tvalid``     out    logic                 record beat valid
``i_rec_tready``     in     logic                 record beat taken
``o_rec_tdata``      out    logic [63:0]          record beat
``o_rec_tlast``      out    logic                 last beat of a column
``o_irq``            out    logic                 level interrupt
``o_ctx``            out    ctx_t [3:0]           context slots
``o_chan_ctx``       out    chan_cfg_t            channel part of the context
                            [3:0][NUM_CH-1:0]     slots
``o_ctx_cur``        out    logic [1:0]           current context
``i_col_boundary``   in     logic                 column-boundary strobe
``i_ctx_busy``       in     logic [3:0]           slots used by columns in flight
``o_enable``         out    logic                 CTRL.ENABLE pulse
``o_stop``           out    logic                 CTRL.STOP pulse
``o_abort``          out    logic                 CTRL.ABORT pulse
``o_dither_en``      out    logic                 DITHER bit 0
``o_dither_seed``    out    logic [15:0]          DITHER seed, zero given as one
``i_seq_state``      in     seq_state_e           sequencer state
``i_bank_clear``     in     logic [1:0]           banks cleared
``i_idle_cycles``    in     logic [31:0]          laser idle cycles
``i_overrun``        in     logic                 held boundary, pulse
``i_stopped``        in     logic                 idle after stop or abort, pulse
``i_port_err``       in     logic                 order or port error, pulse
``i_rec_valid``      in     logic                 record from the DSP path
``i_rec_kind``       in     rec_kind_e            START, ECHO, END or END_DROP
``i_rec_data``       in     logic [63:0]          header template or echo beat
``i_lost_valid``     in     logic                 columns lost to an abort,
                                                  pulse
``i_lost_count``     in     logic [1:0]           number of lost columns
``o_cnt_sel``        out    logic [5:0]           CNT_SEL
``o_cnt_clear``      out    logic                 CNT_CLEAR pulse
``i_cnt_*``          in     logic [31:0]          selected channel counters
``o_cal``            out    logic                 CTRL.CAL pulse
``o_cal_cols``       out    logic [7:0]           XT_CAL, zero given as one
``i_cal_pending``    in     logic                 calibration command not yet
                                                  taken
``i_calibrated``     in     logic                 STATUS.XT_CALIBRATED
``i_cal_busy``       in     logic                 calibration running
``i_cal_done``       in     logic                 last calibration column
                                                  processed, pulse
``o_wsel_write``     out    logic                 weight fetch, pulse
``o_wsel_ch``        out    logic [4:0]           XT_WSEL channel
``o_wsel_tap``       out    logic [3:0]           XT_WSEL tap
``i_wdata``          in     logic signed [15:0]   fetched weight, Q1.14
``i_wdata_valid``    in     logic                 ``i_wdata`` valid, level
===================  =====  ====================  ============================

1.2 Ports of bk_apb_slave
-------------------------

The APB side carries the signals of the interface specification, section
1.1. The register side carries the first seven register-bus ports above with
the opposite direction. ``i_pprot`` is not used.

2 Register bus
==============

A request is one cycle long. A write is applied at the clock edge that ends
its cycle. A read samples the registers in its request cycle, and its data
are held in flops from the next cycle until the next read request. The
error is a flop that holds, in every cycle, the decode of the address that
was on the bus in the previous cycle, whether or not that cycle carried a
request. The error of a read or a write therefore comes in the cycle after
its request, and no path runs from ``i_reg_addr`` to ``o_reg_rdata`` or
``o_reg_err``. An unmapped read returns 0 with the error. Reads have no
side effects.

The error flop is loaded in reset cycles too. An APB write whose setup
phase fell in reset is requested in the first cycle after reset, and the
flop then already holds the decode of its address, which the master has
held since the setup phase.

``bk_apb_slave`` raises ``o_reg_req`` for a read in its setup phase
(``psel & ~penable``) and for a write in its access phase
(``psel & penable``), both only while ``i_rst_n`` is high. The register bus
therefore sees exactly one request per APB transfer and none during reset,
and the answer to a read is ready in its access phase without a wait state.
``o_pready`` is low in every reset cycle. A read whose setup phase is a reset
cycle is not requested then, and its access phase, held by the low ready,
reaches the first cycle after reset. The slave requests the read in that
cycle and holds ``o_pready`` low for it (``late_read``), so the access phase
completes one cycle later with the register value. A flop records that the
previous cycle requested a read, which is what tells the two cases apart.
Every other access phase has ``o_pready`` high. ``o_pslverr`` is
``o_reg_err`` in an access phase with ``o_pready`` high, which is the decode
of the address held since the setup phase, for reads and writes alike. The
late read gets its data and error in the cycle after its request, where
``o_pready`` is high. Read data is driven only in the access phase of a
read, and write strobes are forced to zero for reads.

The done bit of ``XT_WDATA`` is masked in the cycle after an ``XT_WSEL``
write, because the canceller drops its valid level only a cycle later and an
APB read set up right after the write samples that cycle.

3 Registers
===========

The map, fields and reset values are those of the interface specification,
section 6. The host stores only the field bits of each register, so unused
bits read as zero, and byte strobes apply to every write, including the
write-one bits of ``CTRL``, ``IRQ_RAW`` and ``CNT_CLEAR``.

An address is mapped when it is one of the listed offsets, one of the 16
template words or the 8 walk words, or a channel register of a channel below
``NUM_CH``. Every
other address raises the error, including an address that is not word aligned
and the channel registers of channels ``NUM_CH`` to 31. The shadow set and
the context slots hold channel entries only for the channels of the build,
and the ``CHAN_EN`` bits of absent channels are stored but not used.

The write-one bits of ``CTRL`` act in the cycle after the access phase.
``o_enable``, ``o_stop``, ``o_abort`` and ``o_cal`` are one-cycle pulses in
that cycle, and the commit is pending from that cycle. ``o_cnt_clear`` is
likewise a registered pulse in the cycle after the ``CNT_CLEAR`` write, so
that no path runs from the register bus to the counters. The counter units
keep one cycle of increments and restart from them, so a counter read sees
the clear act at the end of its write. ``CTRL`` bits 0 to 2 and
``CNT_CLEAR`` read as zero.

``OVERRUNS``, ``COL_DROPS``, ``COL_DONE`` and ``REC_ERRS`` are 32-bit counters
that stop at ``0xFFFFFFFF``. They are cleared only by reset. ``COL_DROPS``
adds the record buffer's drops and ``i_lost_count`` at ``i_lost_valid``,
which is the number of columns the sequencer ends without a zoom pass after
an abort. Both can arrive in one cycle and then add together. ``LASER_IDLE`` and the
per-channel counters are read straight from their inputs, which are
registered upstream.

``STATUS`` is assembled as follows.

=========  ==================================================================
Bits       Source
=========  ==================================================================
2:0        ``i_seq_state``
5:4        ``i_bank_clear``
11:8       ``i_ctx_busy`` with the bit of the current context set
13:12      current context
16         ``i_seq_state`` is not ``SEQ_INIT``
17         ``i_calibrated``
18         ``i_cal_busy``
=========  ==================================================================

3.1 Canceller registers
-----------------------

``CTRL.CAL`` reads ``o_cal | i_cal_pending``. The canceller must raise
``i_cal_pending`` in the cycle after the ``o_cal`` pulse and hold it until it
takes the command, so the bit reads 1 without a gap from the cycle after the
write. A second ``CAL`` write while one is pending gives a second pulse, and
whether it starts a second calibration is left to the canceller.
``o_cal_cols`` is the ``XT_CAL`` field, with zero given as one, and is latched
by the canceller with the ``o_cal`` pulse.

A write to ``XT_WSEL`` stores the field bits and gives an ``o_wsel_write``
pulse in the next cycle with the stored channel and tap on ``o_wsel_ch`` and
``o_wsel_tap``, which hold until the next write. ``XT_WDATA`` holds no state
in the host. It reads ``{i_wdata_valid, 15'b0, i_wdata}``, which is the weight
register of the canceller. The canceller clears ``i_wdata_valid`` at the edge
after the pulse and sets it with the weight when the fetch is done, and a
further pulse restarts the fetch. Bit 31 therefore reads 0 from the second
cycle after the write until the fetch of the last selection is done. The
canceller also returns zero for a channel at or above ``NUM_CH``.

4 Commits and contexts
======================

The four context slots are flops. Reset loads every slot with the reset
values and makes slot 0 current. A commit is taken in a cycle in which
``CTRL.COMMIT`` is pending, at least one slot is free, and either
``i_col_boundary`` is high or ``i_seq_state`` is ``SEQ_IDLE``. A slot is free
when it is neither current nor marked in ``i_ctx_busy``. The pending bit
clears at the edge that ends that cycle, whatever the outcome.

A taken commit is applied when both shot counts of the clamped shadow set are
at least ``PASS_MIN``. The lowest free slot then receives the clamped shadow
set, ``o_ctx_cur`` points to it from the next cycle and the ``COMMIT``
interrupt is raised in the same edge. Otherwise the commit is refused. No
slot is written, ``o_ctx_cur`` stays and ``COMMIT_ERR`` is raised in place of
``COMMIT``. ``PASS_MIN`` is ``pass_min(NUM_CH)`` of ``bk_pkg``, 84 at 32
channels and 29 at 8, and reads from the register of that name. An
elaboration check stops the build when the reset shot counts are below it.

The copy uses the shadow words as they stand at the start of the cycle, so a
shadow write in the strobe cycle goes to the next commit. A ``CTRL.COMMIT``
write in the strobe cycle sets the pending bit at the end of that cycle and
is applied at the next boundary. A ``CTRL.COMMIT`` write in the cycle in
which a commit is applied or refused leaves the bit pending for the next
boundary. The check of the shot counts reads the same shadow words as the
copy. A slot
is written only while it is free, so ``o_ctx`` of a busy or current slot
never changes.

The clamps of the interface specification, section 6.2, are applied on the
way into the slot. They are listed below with the value used for each case.

==================  ===============================  =========================
Field               Written value                    Value in the context
==================  ===============================  =========================
coarse, zoom        0                                1, then refused
columns             0, above 64                      1, 64
G                   above 4                          4
quantum             0                                1
dead                above 512                        512
hist_start          below the clamped dead           the clamped dead
pre_len             7                                6
guard               above ``64 - 2^pre_len``         ``64 - 2^pre_len``, with
                                                     the clamped pre_len
radius              0                                1
zradius             0                                1
gate start, end     above 703                        703
xt_range            above 32                         32
xt_mu               0, above ``0xFFF0``              1, ``0xFFF0``
xt_eps              0                                1
==================  ===============================  =========================

The template and walk words are copied entry by entry, entry ``2n`` from bits
15:0 of word ``n`` and entry ``2n + 1`` from bits 31:16, and the walk entries
and channel offsets keep their sign. The channel entries, with the offset
taken from bits 31:16 of ``CHn_SKEW``, go to ``o_chan_ctx`` of the same slot
in the same edge.

5 Interrupts
============

``IRQ_RAW`` collects the events of the interface specification, section 6.3,
one cycle after they occur. A write of ones clears the bits whose byte lane is
enabled (bits 7:0 in lane 0, bit 8 in lane 1), and an event in the same cycle
keeps its bit set. ``IRQ_EN`` holds bits 8:0 under the same strobes. ``o_irq`` is the
OR of ``IRQ_RAW & IRQ_EN`` from flops. The sources are listed below.

=============  ==============================================================
Bit            Source
=============  ==============================================================
COL_READY      END of a kept column
COL_DROP       START with no free slot, END_DROP of a kept column, START
               inside a kept column, the 129th ECHO of a kept column, or
               ``i_lost_valid``
OVERRUN        ``i_overrun``, also counted in ``OVERRUNS``
STOPPED        ``i_stopped``
PORT_ERR       ``i_port_err``
COMMIT         commit applied
REC_ERR        record-stream protocol error, also counted in ``REC_ERRS``
CAL_DONE       ``i_cal_done``
COMMIT_ERR     commit refused for a shot count below ``PASS_MIN``
=============  ==============================================================

6 Record buffer
===============

6.1 Columns in
--------------

The DSP path sends the records of one column at a time, at most one per
cycle and never stalled. A column is START, up to 128 ECHO records and then
END or END_DROP. The buffer has two slots of 256 words, and a slot holds the
header at word 0 and echo ``n`` at word ``n + 1``.

At START the header template is held in flops and the lower free slot is
taken. When neither slot is free, the column is dropped. It counts once in
``COL_DROPS``, and its records up to its END or END_DROP are ignored. Each
ECHO of a kept column is written at the next word. At END the header is
written to word 0 with its count field (bits 55:48) set to the number of
echoes, and the column joins the ready queue. At END_DROP the slot is
released at once and the column counts as a drop.

A START inside an open column, an ECHO, END or END_DROP outside any column,
and the 129th ECHO of a column break the record protocol. Each such record
counts once in ``REC_ERRS`` and raises ``REC_ERR``, and the buffer recovers
as follows:

* A START inside an open kept column drops that column whole. Its slot is
  released, it counts once in ``COL_DROPS`` and raises ``COL_DROP``. The START
  is then taken as a new column in the same cycle and may take the released
  slot, so it is kept.
* A START inside a column that was dropped at its own START or by its 129th
  ECHO counts nothing further in ``COL_DROPS``. The new column is kept when a
  slot is free and dropped otherwise.
* An ECHO, END or END_DROP outside any column is ignored.
* The 129th ECHO of a kept column drops it whole, as a START inside it
  would. The column stays open as a dropped column, so its later ECHO
  records are ignored and its END or END_DROP closes it without a count.
* The 129th ECHO of a column dropped at its own START counts only in
  ``REC_ERRS``.

Echoes are counted in dropped columns too, and the count stops one past 128,
so each column counts an echo overflow at most once.

A protocol error never touches a column that is queued or leaving the
stream, so a column that has started to leave is always completed.

A slot is free again in the cycle in which the last beat of its column is
accepted on the stream. A START in that same cycle may take it, so the
column is kept.

6.2 Columns out
---------------

Columns leave in the order of their END records. The reader fetches one word
per cycle from the head of the ready queue into a three-entry output FIFO, and
it issues a read only when the FIFO, counting the read in flight, has room.
The stream therefore carries one beat per cycle while ``i_rec_tready`` is high,
also across column boundaries, and ``o_rec_tdata`` and ``o_rec_tlast`` come
from FIFO flops, stable while a beat waits. The header of a column appears on
the stream three cycles after its END record when the FIFO is empty.
``o_rec_tlast`` marks the last echo, or the header of a column without echoes.
``COL_DONE`` counts a column when its last beat is accepted.

6.3 Requests that meet
----------------------

The outcomes that the unit adds to the interface specification, section 8,
are listed below.

===================================================  =========================
Case                                                 Outcome
===================================================  =========================
START in the cycle the last beat of a full buffer    Slot reused, column kept
is accepted
END_DROP of a column already dropped at START        Counted once
START inside a column dropped by its 129th ECHO      Counted once, new column
                                                     kept
COMMIT pending, boundary strobe and idle state       One commit
together
``CTRL.COMMIT`` write in the cycle a commit is       Stays pending, next
applied or refused                                   boundary commits again
START inside a kept column while the other slot is   Open column dropped, new
held                                                 column kept in its slot
===================================================  =========================

7 Reset
=======

Reset clears every control flop of the unit, loads the shadow set and all four
slots with the reset values, and empties the buffer, so columns in flight are
lost without being counted. ``o_rec_tvalid`` and ``o_pready`` are gated with
``i_rst_n`` and are low in every reset cycle, including the first. RAM
contents are not cleared, because no word is read before it is written.

8 Assertions
============

The assertions of the unit are listed below. They are compiled unless
``SYNTHESIS`` is defined.

==========================  ==================================================
Module                      Property
==========================  ==================================================
``bk_apb_slave``            penable only with psel, setup followed by access,
                            address, direction, data and strobes stable from
                            setup to access, address and direction of a
                            completing access those of the previous cycle,
                            a late read answered in the next cycle on the
                            same address, controls known
``bk_host_regs``            commit only into a free slot, busy slot (both
                            parts) unchanged in the next cycle, a refused
                            commit writes no slot, keeps the current one and
                            clears the pending bit, both shot counts of every
                            slot at least ``PASS_MIN``, reset shot counts at
                            least ``PASS_MIN`` (elaboration),
                            ``i_wdata_valid`` low in the cycle after the fetch
                            pulse, request and address known
``bk_rec_buf``              beat and last held while stalled, beat known when
                            valid, every protocol error counted, a START
                            inside a kept column drops it and is kept, at most
                            128 echoes in a kept column, the 129th drops it,
                            filling and queued slots owned, slot
                            count covers the filling and queued columns,
                            released slot owned, every held slot owned by the
                            filling, a queued or the leaving column, one drop
                            per cycle, FIFO never overfilled, every beat from
                            the oldest column that ended whole (its header
                            with the echo count, then its echoes in order,
                            last on the final one), a column owed exactly
                            when it found a slot and ended within the echo
                            limit
==========================  ==================================================

Protocol errors are recovered, so they are covers rather than assertions
(START inside a kept column, ECHO or END outside a column, 129th ECHO of a
kept column), and a fault injection test runs with every assertion on.

9 Verification
==============

The unit testbench (``dv/unit/host``) runs ``bk_apb_slave`` and ``bk_host``
together under cocotb on Verilator with assertions on. APB transfers come from
the cocotbext-apb master, or from a cycle-exact driver where a transfer must
meet another event in its access phase. The stream is taken by the
cocotbext-axi sink with random backpressure. Register expectations come from
a field model written from the register tables, and stream expectations from
a cycle model of the buffer rules above, which decides drops from the
handshakes seen on the ports, including the protocol-error rules. A stand-in
for the weight register of the canceller follows the rules of the canceller
unit document, with a weight computed from the channel and tap and a chosen
fetch latency. A stand-in for the counter units shows an increment one
cycle after the cycle it is set for, and in a cycle with ``o_cnt_clear``
high it restarts every counter from the increment set for that cycle, as
the units do. The counter reads expected around a clear follow the clear
rule of the interface specification, section 8. The tests are listed below.
They run at ``NUM_CH = 32``, and the 19 marked 8 also at ``NUM_CH = 8``. All
53 runs (``test_host`` and ``test_host_8ch`` of
``dv/unit/host/test_host.py``) passed with assertions on at revision
``9936ae6``. The expected ``PASS_MIN`` is computed in the testbench from the
formula of the interface specification, section 7.1.

==========================  ====================================================
Test                        Checks
==========================  ====================================================
reset_values (8)            every register, every context slot with both
                            templates, the walk table, zoom radius and channel
                            offsets, and the outputs after reset
register_strobes (8)        300 random writes with random strobes, read back
unmapped_addresses (8)      PSLVERR on gaps, unaligned and absent channels,
                            writes to them ignored
counters_and_commands (8)   command pulses, CNT_SEL, counter reads, DITHER,
                            STATUS
commit_at_boundary (8)      clamps, shadow write and COMMIT write in the strobe
                            cycle, COMMIT written the cycle before the strobe
commit_waits_for_slot       no free slot at a boundary, one slot freed, idle
                            commit with and without a free slot
commit_refused (8)          coarse or zoom one below ``PASS_MIN``, zero shots,
                            no slot written, COMMIT reads 0, COMMIT_ERR and
                            o_irq, bit 8 clear and enable under byte strobe 1,
                            refusal while idle, a short commit waiting for a
                            slot, SHOTS and COMMIT written in the strobe cycle
commit_at_minimum (8)       both passes at ``PASS_MIN`` applied at a boundary
                            and while idle, one shot less on either refused
low_clamps (8)              zero in every field with a lower clamp commits as
                            the clamped value, COLUMNS of 64, 65, 127 and 1, a
                            zero DITHER seed and zero XT_CAL counting as 1
irq_w1c (8)                 W1C with a same-cycle event, strobes, IRQ_EN, o_irq
column_full (8)             128 echoes at one beat per cycle, empty column
back_to_back                24 columns of 0 to 128 echoes, backpressure
drop_when_full              third column dropped whole, later columns kept
start_on_release            START in the cycle the last beat is taken
end_drop                    END_DROP release and drop counts
lost_columns (8)            lost-column pulses of one and two columns, a pulse
                            in every cycle around an END_DROP including the
                            same cycle, COL_DROPS and COL_DROP
stall_then_backpressure     ready low over five columns, three dropped whole,
                            then 30% backpressure from mid-column
random_columns              60 random columns with drops and END_DROP
protocol_fault (8)          START inside an open column while another column
                            leaves, END, ECHO and END_DROP outside a column,
                            START inside a column dropped for space, 129th ECHO
                            of a kept and of a dropped column, next columns
                            whole, COL_DROPS, REC_ERRS, interrupts
random_faults               60 random columns, a fifth losing their end and
                            half of the next ones their start, stray records
                            between columns, backpressure
kept_column_faults          129th ECHO of a kept column followed by a START
                            inside it, at once, later or in the cycle a slot
                            is released, or by END_DROP, the 129th ECHO itself
                            in that cycle, a START inside a kept column in that
                            cycle, 700 echoes, one queued or leaving column
dropped_column_faults       column dropped at its START with 0, 4, 128, 131 or
                            700 echoes, then a START inside it with both slots
                            held, after a slot is freed or in the cycle it is
                            freed, its 129th ECHO in that cycle, or END_DROP,
                            one leaving or queued and one queued column
stray_records               ECHO, END and END_DROP right after an END, spaced
                            and right before a START, with one and two slots
                            held and in the cycle a slot is released
xt_context (8)              XT_CTRL, XT_STEP, XT_ALIGN and template words with
                            strobes, clamps and commit into a slot
zoom_fields (8)             PEAK zoom radius with its clamp, signed walk
                            entries and channel offsets with strobes and
                            read-back, commit into a slot, a busy slot left
                            unchanged
cal_handshake (8)           XT_CAL, CTRL.CAL pulse, read without a gap while
                            pending, STATUS bits 17 and 18, CAL_DONE
weight_readback (8)         fetch for random channels and taps, bit 31 clear on
                            the first read after a write, strobes, absent
                            channels, a second write restarting the fetch
reset_midstream             reset under traffic, a write and a read whose setup
                            phase is the last reset cycle (one wait state), a
                            read set up in the first cycle after reset, then
                            clean columns
first_cycle_write           write in the first cycle after reset
first_cycle_read            read set up in the first cycle after reset returns
                            the register without a wait state, one set up in
                            reset or held through a reset after one wait state
first_cycle_unmapped        unmapped write and read set up in the last reset
                            cycle after a mapped read, PSLVERR with ready (the
                            read after one wait state, data 0), next read
                            without error
read_after_write (8)        read set up right after a write's access phase
                            returns the written value, reads in a row
unmapped_read_error (8)     PSLVERR and data 0 in the access phase of an
                            unmapped read only, next read without error
counter_clear_timing (8)    ``o_cnt_clear`` in the cycle after the access
                            phase of every ``CNT_CLEAR`` write with bit 0 and
                            strobe 0 set and in no other cycle, and for each
                            of the six counters a clear swept over seven
                            cycles around an increment, read right after the
                            clear and later
==========================  ====================================================

``kept_column_faults``, ``dropped_column_faults`` and ``stray_records`` hold
the oldest column behind a stream that is not ready, or let it leave at 15%
ready so that the fault falls between its first and its last beat. After
each fault they compare ``COL_DROPS``, ``REC_ERRS`` and the ``COL_DROP`` and
``REC_ERR`` bits of ``IRQ_RAW`` with the cycle model, and every held column
must then leave whole and unchanged, ahead of the columns that follow the
fault.

The saturation of the 32-bit counters is not simulated, because it needs
2^32 events. It is proved instead for ``OVERRUNS``, ``COL_DROPS`` (two or more
drops in one cycle included), ``COL_DONE`` and ``REC_ERRS`` on
``bk_host_regs`` with every input free (``formal/host/host_count.sby``,
verification specification, section 3.6).

The SymbiYosys proof in ``formal/recbuf`` (``recbuf.sby``, task ``prove``)
shows that a column leaves the record buffer whole or not at all. It runs
``bk_rec_buf`` with its parameter ``ECHO_MAX`` at 3 instead of 128, on a
RAM model (``bk_ram_2p_fv.sv``) that stores words 0 to 3 of each slot and
fails on any other address. The record stream and ``i_tready`` are free,
protocol errors included. Each record carries its
column number and echo index in its data. Every beat on the stream must then
belong to the oldest column whose END was taken (``o_col_ready``), the header
first with the echo count in bits 55:48, then echoes 1 to the count in order,
with ``o_tlast`` on the final beat only. A column is owed exactly when it
found a slot at its START (fewer than two columns owed after that cycle's
last beat) and its END came after at most ``ECHO_MAX`` echoes. A column that
is dropped is never owed, so none of its beats can pass, and a column that
has started to leave is completed before any other. The proof is unbounded,
by k-induction at depth 4. Its lemmas place every FIFO entry, the read in
flight and the reader's next word in the owed columns, and hold the RAM words
of the open and the queued columns. The ``cover`` task reaches a column of
two echoes leaving whole, an END while another column is owed, a drop with
two columns owed and a START in the cycle a column completes, within 14
cycles. Both tasks together take under a minute. The same properties run in
every simulation as ``a_column_beat``, ``a_column_ends_whole``,
``a_column_kept`` and ``a_column_ready_at_end`` in ``bk_rec_buf``, from an
observer that keeps each column as its records give it.
