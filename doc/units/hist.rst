.. ============================================================================
.. hist.rst : histogram engines, reference histogram and RAM wrappers
.. ============================================================================

===================================================
Histogram engines and reference histogram (bk_hist)
===================================================

1 Design
========

``bk_hist`` holds the histograms of one engine's ``ENG_CH`` channels. It
contains two instances of the read-modify-write memory ``bk_hist_rmw``: the
event memory, fed by ``i_upd``, and the truncation memory, fed by ``i_tr``.
Each instance has two banks, and each bank is its own ``bk_ram_2p``. Bins are
12-bit counts that saturate at 4095, packed two per 24-bit word with the even
bin in bits 11:0. Every update carries its own bank, so late events of an
ending period still reach the old bank while new events fill the other one.
The engine accepts one event update and one truncation update per cycle and
never applies backpressure.

``bk_ref_hist`` holds the 96 reference bins of both banks in flops and follows
the same release, read and clear rules (section 7).

The ports of ``bk_hist`` are listed below.

=================  ====  ======================  ====================================
Port               Dir   Type                    Description
=================  ====  ======================  ====================================
``i_acq_bank``     in    1                       bank of the running period
``i_upd_valid``    in    1                       event update
``i_upd``          in    ``hupd_t``              bank, local channel, event-layout bin
``i_tr_valid``     in    1                       truncation or entry update
``i_tr``           in    ``hupd_t``              bank, local channel,
                                                 truncation-layout bin
``i_pending``      in    2                       items of the bank still upstream
``o_released``     out   2                       bank handed to the DSP
``i_bank_done``    in    2                       DSP has finished with the bank
``o_cleared``      out   2                       bank is all zero
``o_init_done``    out   1                       init sweep finished
``i_rd_valid``     in    1                       read-and-clear request
``i_rd_bank``      in    1                       bank to read
``i_rd_ch``        in    ``ENG_CH_W``            local channel
``i_rd_pair``      in    ``PAIR_W``              pair index, 0 to 511
``o_rd_valid``     out   1                       read data valid
``o_rd_hist``      out   ``count_t`` x 2         event bins ``2 pair``, ``2 pair + 1``
``o_rd_trunc``     out   ``count_t`` x 2         truncation bins of the same pair
=================  ====  ======================  ====================================

The memory sizes follow from ``ENG_CH`` as listed below.

================  =====================  =============  =============
Memory            Words per bank         ``ENG_CH`` 16  ``ENG_CH`` 4
================  =====================  =============  =============
Event             ``ENG_CH * 432``       6,912          1,728
Truncation        ``ENG_CH * 512``       8,192          2,048
================  =====================  =============  =============

2 Addressing
============

The word address of an update is ``ch * 432 + (bin >> 1)`` in the event memory
and ``ch * 512 + (bin >> 1)`` in the truncation memory, and ``bin[0]`` selects
the half. A read of pair ``p`` uses ``ch * 432 + p`` and ``ch * 512 + p``. The
channel base ``ch * 432`` is formed as ``(ch << 8) + (ch << 7) + (ch << 5) +
(ch << 4)``, and ``ch * 512`` is a shift.

Pairs 432 to 511 exist only in the truncation memory. For them the event
memory is not accessed and ``o_rd_hist`` reads zero.

3 Update pipeline and forwarding
================================

An update presented in cycle ``t`` passes the stages below. The address adder
sits between the input port and the S1 register, so ``i_upd`` and ``i_tr``
should come from flops.

=======  ===========  ====================================================
Stage    Cycle        Action
=======  ===========  ====================================================
S1       ``t + 1``    read the word on port A of the update's bank, compare
                      bank and address with S2 and S3
S2       ``t + 2``    select the base word, saturating increment of the half
S3       ``t + 3``    write the word on port B of the update's bank
S4       ``t + 4``    holds the word written in S3 for forwarding only
=======  ===========  ====================================================

The RAM returns the word as it stood at the start of the S1 cycle, so the two
updates ahead of an update are not yet in the word it reads. The one in S2
during S1 writes one cycle after the read, and the one in S3 during S1 writes
in the read cycle itself. The S1 compare is registered, and S2 takes its base
word from the S3 register when the newer of the two hits, otherwise from the
S4 register when the older one hits, otherwise from the RAM. The bank bit is
part of the compare, so an update never forwards across banks, and
back-to-back hits on the same bin or on both halves of one word lose no count.
The IHP SG13G2 two-port macros have no conflict handling for a read and a
write of one address in one cycle, and the pipeline never uses the read data
in that case.

4 Port use and bank ownership
=============================

The operation on each port of each bank's RAM is chosen by the bank of the
operation, as listed below. Because late updates for the old bank arrive
until it is released, either bank can carry update traffic.

==========  ========================================================
Port        Operation, in priority order
==========  ========================================================
A           DSP read of this bank, update read (S1) of this bank
B           init sweep, update write (S3) of this bank, clear of this
            bank
==========  ========================================================

The DSP may read a bank only while it is released, and an update for a bank
arrives only while the bank is not released. The two never meet on one port,
which assertions check.

5 Release, read and clear
=========================

``o_released[b]`` is high when all of the following hold. It is combinational
from ``i_acq_bank``, ``i_pending`` and the update inputs.

* The init sweep is finished.
* ``b`` is not ``i_acq_bank``.
* ``i_pending[b]`` is low.
* No event or truncation update for ``b`` is presented in this cycle or held
  in S1 to S3 of either memory. The last write for ``b`` therefore lies in
  the cycle before ``o_released[b]`` rises, at the latest three cycles after
  the last update was presented.

A read request in cycle ``t`` reads both memories on port A in cycle ``t``,
and ``o_rd_valid``, ``o_rd_hist`` and ``o_rd_trunc`` appear in cycle
``t + 2`` (``HIST_RD_LAT``), from flops. The word is written to zero on port B
in cycle ``t + 1``. A request for the same word in cycle ``t + 1`` reads zero,
because the clear is forwarded to it. The read address adder also sits between
the ports and the RAM, so ``i_rd_*`` should come from flops.

``o_cleared[b]`` follows the rules below.

* It is low during the init sweep and high for both banks from the cycle in
  which ``o_init_done`` rises.
* After ``i_bank_done[b]`` it rises in the first cycle after a cycle with no
  read of bank ``b``. With the last read in cycle ``t`` and ``i_bank_done`` in
  ``t`` or ``t + 1``, it rises in ``t + 2``, one cycle after the last clear
  write.
* It falls in the cycle after an update for ``b`` is presented. A bank that
  becomes the acquisition bank keeps the flag until its first update,
  because it still holds only zeros (datapath specification, section 5.3).

6 Init sweep
============

After reset each ``bk_hist_rmw`` writes zero to every word of both banks on
port B, one word per cycle per RAM, the two memories in parallel. The sweep
takes ``ENG_CH * 512`` cycles (8,192 at 16 channels per engine), and
``o_init_done`` is high from the cycle ``ENG_CH * 512`` cycles after the first
cycle with ``i_rst_n`` high. No update or read may arrive before it, which is
asserted. A reset in mid-traffic drops the updates in flight and starts the
sweep again.

7 Reference histogram
=====================

``bk_ref_hist`` keeps ``count_t`` x 96 x 2 in flops, reset to zero by
``i_rst_n``. An update presented in cycle ``t`` is registered and applied in
``t + 1``, with the read, the saturating increment and the write in one cycle,
so it needs no forwarding. ``o_released[b]`` drops for an update presented in
the cycle or held in that register. A read of pair ``p`` (0 to 47) in cycle
``t`` returns bins ``2p`` and ``2p + 1`` in ``t + 2`` and clears them in
``t + 1``. ``o_cleared`` follows section 5 and is high for both banks out of
reset.

8 RAM wrappers
==============

``bk_ram_2p`` (two read/write ports) and ``bk_ram_1p`` have a behavioural
model for simulation and formal, and an IHP SG13G2 macro mapping selected by
the define ``BK_SG13G2_MACROS``. Both have a read latency of one cycle. A read
in a cycle where the other port writes the same address returns the old word
in the model. In the macros the result is undefined, and no user of the
wrapper depends on it. Read data holds until the next read of the port, and a
write cycle leaves it unchanged. The model asserts that both ports never write
one address in one cycle and that every address is below ``DEPTH``.

The mapping picks one macro geometry and tiles it, rows by the upper address
bits and columns by data bits. The read row select is registered with the
read, and the write mask enables only the used bits. The ``*_DLY`` inputs are
tied to 1 as the macro datasheets require, and every BIST input is tied off
inside the wrapper. The macro choice is listed below.

===============  ====================================================
Wrapper          Macro choice
===============  ====================================================
``bk_ram_2p``    RM_IHPSG13_2P_1024x32 when ``DEPTH`` > 512, else
                 RM_IHPSG13_2P_512x32
``bk_ram_1p``    RM_IHPSG13_1P_512x64 when ``WIDTH`` > 32, else
                 RM_IHPSG13_1P_1024x32
===============  ====================================================

The histogram banks and the record buffer map to macros as listed below.

========================  ============  =======================  ======
Use                       Geometry      Macros                   Count
========================  ============  =======================  ======
Event bank, 32 ch         6,912 x 24    RM_IHPSG13_2P_1024x32    7 x 1
Truncation bank, 32 ch    8,192 x 24    RM_IHPSG13_2P_1024x32    8 x 1
Event bank, 8 ch          1,728 x 24    RM_IHPSG13_2P_1024x32    2 x 1
Truncation bank, 8 ch     2,048 x 24    RM_IHPSG13_2P_1024x32    2 x 1
Record buffer             512 x 64      RM_IHPSG13_2P_512x32     1 x 2
========================  ============  =======================  ======

At 32 channels the event and truncation banks of both engines take 60 macros of
0.264 mm\ :sup:`2` each, about 15.8 mm\ :sup:`2`. The 1,024 x 32 macro leaves
8 bits of every word unused, and it is still smaller than a 1,024 x 16 macro
plus two 512 x 8 macros for the same 24-bit word.

The mapping was compiled with the macro Verilog models of the PDK (functional
mode) and run against a reference array for every geometry in the table,
random reads and writes on both ports. The mapping now keeps only the macro
shapes above, and the trimmed wrapper was compiled against the macro models
again but not rerun on its own. It has since been synthesized with the
design (``make synth``) and simulated at gate level with the kit's macro
models (``make gls``).

9 Assertions
============

The checks below are concurrent assertions in the RTL, compiled out under
``SYNTHESIS``.

=================================  ==================================================
Assertion                          Check
=================================  ==================================================
``a_upd_after_init``               no update before the init sweep ends
``a_rd_after_init``                no read before the init sweep ends
``a_rd_released``                  the DSP reads only a released bank
``a_upd_not_released``             no event update for a bank after its release
``a_tr_not_released``              no truncation update for a bank after its release
``a_done_released``                ``i_bank_done`` only for a released bank
``a_no_rd_after_done``             no read of a bank after its ``i_bank_done``
``a_upd_range``, ``a_tr_range``    channel below ``ENG_CH``, bin in its layout
``a_rd_range``                     channel below ``ENG_CH``, pair in range
``a_port_a_owner``                 update read and DSP read never share a bank
``a_port_b_owner``                 update write and clear never share a bank
``a_clear_owner``                  reference update and clear never share a bank
``a_fwd_new_source``               a forwarded word is still in S3
``a_one_writer``                   the two RAM ports never write one address
``a_no_lost_update``               formal harness property of section 10
=================================  ==================================================

10 Verification
===============

The unit testbench in ``dv/unit/hist`` drives ``bk_hist`` (at ``ENG_CH`` 16
and 4) and ``bk_ref_hist`` one cycle at a time with assertions on. Every
output is checked in every cycle against count arrays kept in Python and
against the release and cleared rules of section 5, with a pipeline of three
cycles in the engine and one in the reference histogram. The tests are listed
below.

==========================  ======================================================
Test                        Stimulus
==========================  ======================================================
``test_init_sweep``         sweep length, flags, every pair of both banks reads 0
``test_random_swaps``       four swaps (eight for the reference histogram), hot
                            words and same-bin runs, late updates to the old bank
                            interleaved with the new one on the same words,
                            ``i_pending`` held and dropped together with a last
                            update, full read and clear under traffic,
                            ``i_bank_done`` 0 to 2 cycles after the last read
``test_saturation``         6,300 back-to-back hits on both halves of one word
                            (one pair of bins for the reference histogram)
``test_reset_mid_traffic``  reset with updates in flight, then an update and a
                            read in the first cycle the unit accepts them
``test_no_lost_update``     the formal harness below, 40 random runs of 400
                            cycles, every read word compared
==========================  ======================================================

The formal harness ``formal/hist/bk_hist_fv.sv`` wraps ``bk_hist_rmw`` with
2-bit bins, so saturation at 3 is reached in a few cycles. A watched word is
chosen while in reset. A reference count of its two halves starts at zero
after the init sweep, adds one per accepted update with saturation and returns
to zero when the word is read. Whenever the word is read, the data two cycles
later must equal the reference count. Reads are constrained only to a bank
with nothing in flight and no update in the same cycle, which allows more
interleavings than the release rule. Updates to both banks and all words are
free. The same property is the concurrent assertion ``a_no_lost_update`` in
the Verilator run above.

11 Results and limits
=====================

The runs and their results are listed below. The simulation runs belong to
``make test`` and the proofs to ``make formal``. The macro mapping and the
elaboration with it were run outside the make targets.

=============================================  ===========================================
Run                                            Result
=============================================  ===========================================
``pytest dv/unit/hist/test_hist.py``           4 of 4 pass (engine at 16 and 4 channels,
                                               reference histogram, harness run)
``sby -f formal/hist/hist.sby``                PASS, abc pdr, unbounded, 2 words per bank
``sby -f formal/hist/hist_bmc.sby``            PASS, abc bmc3, 4 words per bank, depth 25
Macro mapping, PDK macro models                every geometry of section 8 matches a
                                               reference array
Yosys elaboration, ``ENG_CH`` 16 and 4         no latch and no ``check`` finding, with
                                               the behavioural RAM and with the macro
                                               mapping (30 and 8 macros per engine)
=============================================  ===========================================

Three faults were planted in copies of ``bk_hist_rmw`` to check that the
checks can fail: the older forwarding source removed, the bank dropped from
the newer compare, and the clear forwarding removed. Each was caught by the
harness run and by the 4-word BMC (at step 13 or 14), and the first two also
by ``test_random_swaps``.

The limits known at this point are listed below.

* The S2 path starts at the macro read (7.4 ns clock to output for the
  1,024 x 32 two-port macro at the slow corner) and passes the row and bank
  multiplexers, the forwarding select and the 12-bit saturating increment
  before the S3 register. It has not been timed.
* ``o_released`` is combinational from ``i_pending`` and the update inputs,
  and the read and update address adders sit in front of the RAM ports. The
  path from the DSP reader's pair adder through the event address adder to
  the macro inputs is the longest of these and has not been timed.
* The formal proof covers ``bk_hist_rmw`` with its own environment. The
  release and cleared logic of ``bk_hist`` is checked by simulation only.
