.. ============================================================================
.. synthesis.rst : synthesis, static timing, layout and gate-level runs
.. ============================================================================

==============================================
Synthesis, layout and gate level (IHP SG13G2)
==============================================

1 Flow
======

``bk_dtof_sensor`` is synthesized for IHP SG13G2 by the stock OpenROAD flow
scripts with the platform ``ihp-sg13g2``. One configuration
(``syn/config.mk``) and one constraint file (``syn/constraint.sdc``) serve
the synthesis of the whole design at any channel count and the layout of
every block. The channel count reaches the top level as the parameter
``NUM_CH``, and the make variable of the same name selects it.

Yosys reads the sources named in ``rtl/bk_dtof_sensor.f`` through its slang
frontend, with ``BK_SG13G2_MACROS`` defined. That list includes the core list
``rtl/bk_dtof_core.f`` with ``-f``, and ``syn/config.mk`` expands one level of
such nesting. Under that define ``bk_ram_1p`` and ``bk_ram_2p`` tile their
arrays with the SRAM macros of the kit, whose Liberty views Yosys treats as
black boxes. The flow refuses any inferred memory above 4,096 bits, so a RAM
that escapes the wrappers stops the run. Synthesis is hierarchical and keeps
every module, which gives the cell count of each unit directly. Yosys runs
with ``-noabc``, which leaves its generic ABC pass out, because with that
pass adders have been seen to become slow ripple chains in this flow. The
flow's own ABC step then maps the netlist to cells.

Static timing after synthesis is run by OpenSTA inside ``openroad`` at both
corners, before any placement. Wires carry no parasitics at this point, so
the figures are optimistic by the wire delay that layout adds.

The make targets are listed below. Every build product is written under
``build/``.

=================================  =======  ==========================================
Target                             NUM_CH   Steps
=================================  =======  ==========================================
``make synth``                     32       synthesis, timing at both corners, summary
``make -C syn synth NUM_CH=8``     8        the same at 8 channels
``make -C syn sta``                32       timing of the existing netlist
``make -C syn report``             32       summary of the existing reports
``make pnr``                       8        every block of ``syn/blocks.txt`` in turn,
                                            then the layout summary
``make -C syn pnr BLOCK=<name>``   8        one block from synthesis to routed layout,
                                            layout timing and its summary line
``make gls``                       8        gate-level runs of the 8-channel netlist
=================================  =======  ==========================================

``syn/report.py`` prints both summaries and fails on a missing report, a
missing report section or a line it cannot parse. The synthesis summary
lists cells, flops and macros per unit and, for each corner, the worst setup
and hold slack and the worst setup path into each unit. It fails when setup
is not met at either corner or when the netlist contains a latch. The layout
summary prints one line per block, with the port bits of the block counted
from its synthesized netlist, and fails on any negative setup or hold slack,
any router DRC violation or any unrouted net.

2 Corners
=========

Timing is checked at the two corners below. Yosys maps to cells with the
typical Liberty files.

=======  ==========================  ============================  ==========
Corner   Standard cells              SRAM macros                   Condition
=======  ==========================  ============================  ==========
slow     ``slow_1p08V_125C``         ``slow_1p08V_125C``           1.08 V,
                                                                   125 C
fast     ``fast_1p32V_m40C``         ``fast_1p32V_m55C``           1.32 V,
                                                                   -40 C
=======  ==========================  ============================  ==========

The kit characterises its macros at -55 C rather than -40 C for the fast
corner. Both setup and hold are reported at both corners.

3 Constraints
=============

The clock and port budgets of ``syn/constraint.sdc`` are listed below. A
layout block applies the same budgets to its own ports.

============================  ===================  ==========================
Constraint                    Value                Applies to
============================  ===================  ==========================
Clock ``clk``                 15.625 ns (64 MHz)   ``i_clk``
Setup uncertainty             0.25 ns              ``clk``
Hold uncertainty              0.05 ns              ``clk``
Input delay, maximum          4.688 ns (30 %)      every input but ``i_clk``
Input delay, minimum          0 ns                 every input but ``i_clk``
Output delay, maximum         4.688 ns (30 %)      every output
Output delay, minimum         0 ns                 every output
Driving cell                  ``sg13g2_buf_4``     every input but ``i_clk``
Output load                   10 fF                every output
============================  ===================  ==========================

The port budgets are those of the interface specification, section 1.1,
with the TDC die, the APB master and the stream sink launching and capturing
on flops clocked by ``i_clk``. The block keeps 70 % of the period at each
port, and a port-to-port path, such as the APB read data gated by
``i_penable`` and ``i_pwrite``, has 40 % of the period inside the block. The
minimum delays of 0 ns stand for a neighbouring flop that changes right after
the clock edge, so every port is also a hold check.
The setup uncertainty covers clock jitter and the skew that is unknown before
the clock tree is built. Sign-off checks hold only against 0 ns, with the
hold uncertainty of 0.05 ns and no derate or on-chip variation. The 0.2 ns of
``HOLD_SLACK_MARGIN`` in ``syn/config.mk`` is a target that the flow's hold
repair aims at, not a checked margin, and section 5.4 lists the blocks that
fall short of it.

3.1 Timing exceptions
---------------------

The SDC contains no timing exception. The one exception used in any run is
listed below with its reason.

======================================  =============================  ==========================================
Exception                               Where                          Reason
======================================  =============================  ==========================================
``set_false_path -from i_rst_n``        post-synthesis timing only     ``i_rst_n`` drives every control flop
                                        (``syn/sta.tcl``)              through one unbuffered net until the
                                                                       placer builds its buffer tree, so its
                                                                       pre-placement delay means nothing. The
                                                                       layout run times it in full.
======================================  =============================  ==========================================

4 Synthesis results
===================

Both figures were measured at revision ``59f5737`` on a shared machine of 8
cores that also ran eight layout blocks and a test run (load average about
25), by ``make synth`` in 2 h 1 min with a peak of 3.29 GB in Yosys and by
``make -C syn synth NUM_CH=8`` in 1 h 21 min with a peak of 2.06 GB.
``make -C syn synth NUM_CH=8`` was also run at revision ``1c89985``, whose
RTL differs from ``59f5737`` only in ``bk_dtof_core``, where an abort drops a
job split at the peak detector (four flops and their logic in the core glue).
It took 1 h 11 min with a peak of 2.07 GB and gave 578,390 cells and 55,755
flops, with 296 cells and 23 flops of core glue, the same 21 macros and the
same worst setup slack (+3.706 ns and +5.036 ns). The other units differ by
up to about 1,000 cells from the run at ``59f5737``, with the same flop
counts. The tables below are those of ``59f5737``. The present RTL has not
been synthesized (section 7). Cells are standard cells, macros are counted
apart, and areas are cell areas from the typical Liberty files. Neither netlist contains a
latch, and no inferred memory exceeded the limit of 4,096 bits.

4.1 Cells and macros
--------------------

The totals are listed below.

============================  ===========  ==========
Quantity                      32 channels  8 channels
============================  ===========  ==========
Standard cells                939,927      576,844
Flops                         91,355       55,751
SRAM macros                   65           21
Standard cell area (mm2)      13.22        8.00
Macro area (mm2)              16.72        4.98
Timing endpoints              94,496       56,860
============================  ===========  ==========

The cells, flops and macros of each unit are listed below, as
``syn/report.py`` prints them. ``bk_mac_arb`` holds the MAC array, and the
``core glue`` row holds only the logic of ``bk_dtof_core`` outside the
units.

================  =====  =======  ======  ======  =======  ======  ======
Unit              Inst   Cells    Flops   Macros  Cells    Flops   Macros
                         (32)     (32)    (32)    (8)      (8)     (8)
================  =====  =======  ======  ======  =======  ======  ======
``bk_mac_arb``    1      190,789  5,849   0       190,743  5,849   0
``bk_xtalk``      1      182,553  16,469  1       91,420   10,077  1
``bk_ingress``    1      152,970  11,252  0       39,382   2,972   0
``bk_host``       1      103,488  12,753  2       36,338   7,137   2
``bk_admit``      2      97,258   16,454  0       25,714   4,478   0
``bk_peak``       1      85,613   9,426   0       75,784   7,410   0
``bk_pileup``     1      52,171   8,334   0       46,511   7,278   0
``bk_range``      1      19,410   2,276   2       17,689   2,080   2
``bk_mfilt``      1      18,043   3,296   0       18,127   3,296   0
``bk_ref_hist``   1      14,531   2,350   0       14,531   2,350   0
``bk_shot_seq``   1      10,593   1,365   0       10,593   1,365   0
``bk_hist``       2      6,484    664     60      3,926    592     16
``bk_dsp_sched``  1      5,623    848     0       5,685    848     0
core glue         1      275      19      0       275      19      0
``bk_apb_slave``  1      126      0       0       126      0       0
Total                    939,927  91,355  65      576,844  55,751  21
================  =====  =======  ======  ======  =======  ======  ======

The MAC array does not depend on the channel count, and at 8 channels
``bk_mac_arb`` holds about 5,900 cells per lane for a 16 by 16 product and
its share of the sum tree. The peak detector and the pile-up unit are nearly
the same size at both channel counts, because their pipelines work on one
bin pair at a time. The ingress lanes, the context copies of ``bk_host`` and
the weight store of the canceller scale with ``NUM_CH``. The weight store
(``bk_xtalk_wstore``) is built from flops on purpose and holds 16 weights of
16 bits per channel (1.44 mm2 at 32 channels), with the weight update behind
its input register (canceller description, section 3.4).

The macros are listed below.

=========================  ===========  ==========  ==========
Macro                      Count (32)   Count (8)   Area (um2)
=========================  ===========  ==========  ==========
``RM_IHPSG13_2P_1024x32``  61           16          264,168
``RM_IHPSG13_2P_512x32``   2            3           150,650
``RM_IHPSG13_1P_512x64``   2            2           150,102
=========================  ===========  ==========  ==========

The histogram engines take the ``RM_IHPSG13_2P_1024x32`` macros, the record
buffer two ``RM_IHPSG13_2P_512x32``, the regressor store of the canceller
one ``RM_IHPSG13_2P_1024x32`` at 32 channels and one
``RM_IHPSG13_2P_512x32`` at 8, and the echo lists of the range estimator the
two ``RM_IHPSG13_1P_512x64``.

4.2 Timing
----------

The slack at each corner is listed below.

========  ======  ================  =============  ===============  ===============
Channels  Corner  Worst setup (ns)  Setup failing  Worst hold (ns)  Hold failing
========  ======  ================  =============  ===============  ===============
32        slow    +1.975            0 of 94,496    -0.622           1,683 of 94,496
32        fast    +4.281            0 of 94,496    -0.250           2,219 of 94,496
8         slow    +3.706            0 of 56,860    -0.613           908 of 56,860
8         fast    +5.036            0 of 56,860    -0.250           1,086 of 56,860
========  ======  ================  =============  ===============  ===============

A negative hold slack before the clock tree is expected, and the layout run
repairs it. The failing hold checks are macro address and data inputs driven
straight from flops (histogram engines, record buffer, regressor store and
echo lists) and, at the fast corner, the TDC time inputs that go straight
into the first flop of each ingress lane.

The worst setup path into each unit at the slow corner and 32 channels is
listed below, with the module of its start and end point.

================  ==========  ==================================  ======================================
Unit              Slack (ns)  Start (module)                      End (module)
================  ==========  ==================================  ======================================
ports             1.975       ``i_paddr[2]``                      ``o_prdata[8]``
``bk_admit``      4.708       ``o_queued[2]`` (bk_admit_fifo)     ``item_valid_r[1]`` (bk_admit_lane)
``bk_mac_arb``    4.758       ``s2_prod_r[992]`` (bk_mac_array)   ``s3_part_r[284]`` (bk_mac_array)
``bk_range``      5.274       macro ``A_DOUT[57]`` (bk_ram_1p)    ``cand_r[517]`` (bk_range_emit)
``bk_hist``       5.491       macro ``A_DOUT[12]`` (bk_ram_2p)    ``s3_word_r[5]`` (bk_hist_rmw)
``bk_xtalk``      6.317       ``wr_ch_r[4]`` (bk_xtalk_wstore)    ``word_r[1097]`` (bk_xtalk_wstore)
``bk_host``       6.473       ``i_paddr[2]``                      ``gate_r[481]`` (bk_host_regs)
``bk_peak``       7.159       ``count_r[2]`` (bk_peak_echo)       ``group_f_r[59]`` (bk_peak_plan)
``bk_mfilt``      7.163       ``tmax_par_r`` (bk_mfilt)           ``tmax_r[21]`` (bk_mfilt)
``bk_ingress``    7.612       ``marker_shot_r[1]`` (bk_ingress)   ``region_base_r[30]`` (bk_ingress_lane)
``bk_dsp_sched``  8.741       ``beat_in[52]`` (bk_dsp_reader)     ``moment_r[18]`` (bk_dsp_ref)
``bk_shot_seq``   9.096       ``o_ctx_cur[0]`` (bk_host_regs)     ``token_r[41]`` (bk_seq_rate)
``bk_pileup``     9.548       ``rd_ptr_r[0]`` (bk_dsp_fifo)       ``count_bin_r[90]`` (bk_pileup_live)
``bk_ref_hist``   11.537      ``upd_bin_r[0]`` (bk_ref_hist)      ``count_r[136]`` (bk_ref_hist)
core glue         12.678      ``energy_left_r[2]`` (bk_xtalk)     ``xt_ctx_r[0]`` (bk_dtof_core)
================  ==========  ==================================  ======================================

The worst path of the whole design is APB read data, which depends on the
address in the same cycle and so has 40 % of the period (section 3). The
canceller's worst path runs inside its weight store (+6.317 ns). At 8
channels the worst path is the same APB path (+3.706 ns), ahead of the
MAC array (+4.589 ns).

5 Layout
========

5.1 Blocks
----------

At 8 channels the netlist holds 576,844 cells, far above the 40,000 cells
past which the specification lays a design out at reduced sizes or unit by
unit. ``make pnr`` therefore lays out the blocks of ``syn/blocks.txt`` one
at a time. Each block is one unit, one submodule of a unit above 40,000
cells, or a unit with fewer MAC lanes. Each row gives the block name, its
top module, the parameters set on it and either its core utilisation or the
side of its square core. Every block uses the same ``syn/config.mk`` and
``syn/constraint.sdc`` as the synthesis. The AXI4-Lite slave and the DMA
belong to the host-attached variant and are laid out from its file list.

The blocks are listed below with the cell count of their module in the
8-channel synthesis of revision ``59f5737`` and the number of port bits of
the block. The last seven rows hold logic that sat in the unit tops and the
variant tops at that revision and has since moved into modules of its own,
which no synthesis of the flow has counted yet. Their counts are marked (a)
for an estimate from a generic Yosys mapping to the typical Liberty file,
and (b) for the own logic of the old unit top in the synthesis of
``59f5737``, which moved unchanged. ``ingress`` (c) is laid out at 4
channels since its run at 8 passed three hours (section 5.5), and its count
is that of the 8-channel module.

==================  =====================  ===================  ======  ==========  ======  =========
Block               Top module             Parameters           Core    Cells       Macros  Port bits
==================  =====================  ===================  ======  ==========  ======  =========
``apb``             ``bk_apb_slave``       none                 5 %     126         0       173
``axil``            ``bk_axil_slave``      none                 5 %     329         0       197
``xtalk_norm``      ``bk_xtalk_norm``      none                 400 um  4,493       0       1,930
``dsp``             ``bk_dsp_sched``       NUM_CH 8             600 um  5,685       0       437
``peak_nms``        ``bk_peak_nms``        none                 600 um  6,377       0       245
``xtalk_batch``     ``bk_xtalk_batch``     NUM_CH 8, LANES 32   600 um  8,366       0       2,376
``seq``             ``bk_shot_seq``        none                 600 um  10,593      0       268
``xtalk_wstore``    ``bk_xtalk_wstore``    NUM_CH 8             45 %    17,220      0       563
``admit``           ``bk_admit``           ENG_CH 4, CH_BASE 0  45 %    13,014      0       343
``ref_hist``        ``bk_ref_hist``        none                 45 %    14,531      0       53
``hist``            ``bk_hist``            ENG_CH 4             57 %    1,963       8       108
``mac``             ``bk_mac_arb``         LANES 4              45 %    14,529      0       546
``cordic``          ``bk_cordic_ln``       TAG_W 63             45 %    14,376      0       172
``pileup_live``     ``bk_pileup_live``     NUM_CH 8             45 %    17,004      0       1,091
``range``           ``bk_range``           NUM_CH 8             40 %    17,689      2       1,912
``mfilt``           ``bk_mfilt``           LANES 32             35 %    18,127      0       3,533
``xtalk_issue``     ``bk_xtalk_issue``     LANES 32             35 %    18,599      0       3,882
``peak_echo``       ``bk_peak_echo``       NUM_CH 8             45 %    31,428      0       1,731
``peak_keep``       ``bk_peak_keep``       none                 45 %    35,848      0       1,026
``host``            ``bk_host``            NUM_CH 8             40 %    36,338      2       5,821
``xtalk_stream``    ``bk_xtalk_stream``    NUM_CH 8             45 %    35,618      0       946
``ingress``         ``bk_ingress``         NUM_CH 4             45 %    39,382 (c)  0       1,314
``dma``             ``bk_dma``             NUM_CH 8             45 %    14,236      2       514
``abort_drop``      ``bk_abort_drop``      none                 100 um  24 (a)      0       16
``dma_join``        ``bk_dma_join``        none                 100 um  39 (a)      0       109
``host_taps``       ``bk_host_taps``       none                 5 %     129 (a)     0       387
``period_track``    ``bk_period_track``    none                 5 %     133 (a)     0       105
``peak_intake``     ``bk_peak_intake``     NUM_CH 8             400 um  2,131 (b)   0       1,391
``pileup_ambient``  ``bk_pileup_ambient``  NUM_CH 8             45 %    3,232 (b)   0       247
``xtalk_control``   ``bk_xtalk_control``   NUM_CH 8             700 um  7,124 (b)   0       1,856
==================  =====================  ===================  ======  ==========  ======  =========

The port bits were counted by Yosys on the RTL of revision ``59f5737`` at
the parameters of each row (``read_slang`` of the file list with the row's
top module and parameters, then ``stat`` of the top module). The cell
counts of ``axil`` and ``dma``, which the sensor-die netlist does not
contain, and of ``mac``, whose 8-channel build has 32 lanes, come from the
block's own synthesis in a layout run (``mac`` in a run of an earlier
revision, whose figures the present table keeps).
Both engines of ``bk_admit`` and ``bk_hist`` are the same module at
different channel bases, so one of each is laid out. ``cordic`` is the even
lane of the pile-up unit, whose tag is the wider of the two. ``host`` still
drives every context as outputs (5,821 port bits).

The unit tops ``bk_xtalk``, ``bk_peak`` and ``bk_pileup`` and the tops
``bk_dtof_core``, ``bk_dtof_sensor`` and ``bk_dtof_host`` now only
instantiate and connect, so every cell of either variant lies in a block or
in an identical copy of one. The copies that are not laid out are listed
below with the block that covers their logic.

===================================================  ============  ============================
Logic not laid out                                   Cells (8 ch)  Covered by block
===================================================  ============  ============================
Second admission engine (``CH_BASE`` 16)             12,700        ``admit`` (``CH_BASE`` 0)
Second histogram engine                              1,963         ``hist``
Odd log lane of the pile-up unit                     11,899        ``cordic`` (even lane)
MAC lanes 5 to 32, the difference of the two sizes   176,214       ``mac`` (4 lanes)
===================================================  ============  ============================

The sum of the blocks and their copies against the 8-channel netlist of
``59f5737`` is given below, with the unit figures of section 4.1. The MAC
array is counted at its 32 lanes, which the ``mac`` block and the copies
above make up. The own logic of the old tops (7,124, 2,131, 3,232 and 275
cells) is counted in the rows that now hold it.

=========================================  =======
Part                                       Cells
=========================================  =======
Canceller blocks (``xtalk_*``)             91,420
Peak detector blocks (``peak_*``)          75,784
Pile-up blocks and the odd lane            46,511
MAC array, 32 lanes                        190,743
``ingress``                                39,382
``host``                                   36,338
``admit`` and the second engine            25,714
``mfilt``                                  18,127
``range``                                  17,689
``ref_hist``                               14,531
``seq``                                    10,593
``dsp``                                    5,685
``hist`` and the second engine             3,926
Core glue blocks                           275
``apb``                                    126
Sum                                        576,844
8-channel netlist, section 4.1             576,844
=========================================  =======

The present RTL has not been synthesized with the flow since these modules
were split off, so the sum for the present revision is still to be
measured.

5.2 Paths left untimed by the split
-----------------------------------

A block's ports are timed by the port budgets of section 3, as if every
neighbour were a flop on the same clock that takes 30 % of the period. The
split leaves the following untimed.

* Paths between blocks. A combinational path that leaves one block and
  enters another is checked as two halves, each against its own budget, so a
  path that uses more than the budget on one side and less on the other is
  neither passed nor failed. The sum of the two halves can reach 140 % of the
  period.
* Wire delay and clock skew between blocks. Each block builds its own clock
  tree, so the skew between the launch flop of one block and the capture
  flop of another is not known.
* Hold between blocks. Each block is checked against a 0 ns minimum delay
  at its ports, which covers a neighbour that changes right after the edge,
  but not a neighbour whose clock arrives later.
* The logic listed in section 5.1 as left out.

5.3 Layout settings
-------------------

The settings that only the layout uses are listed below.

======================  ===================================================
Setting                 Value
======================  ===================================================
Core                    utilisation or side from ``syn/blocks.txt``,
                        20 um inside the die
SRAM macros             placed by the flow, or by a script in ``hist``
                        and ``range``, with the Liberty views of all
                        three corners and the GDS of the kit
Macro power             Metal5 stripes over each macro pick up its Metal4
                        ``VDD!``, ``VDDARRAY!`` and ``VSS!`` bars and meet
                        the TopMetal1 core stripes (``syn/pdn.tcl``)
Pin spacing             one routing track, because several blocks carry
                        2,000 to 6,000 port bits (5.1)
Hold repair margin      0.2 ns, a target of the repair, not checked, and
                        0 ns in the repair after detailed routing (0.1 ns
                        in ``range``)
Hold buffer limit       the resizer's 20 % of the block's instances, 100 %
                        in ``axil``, ``xtalk_batch``, ``host_taps``,
                        ``pileup_ambient``, ``peak_intake``, ``mfilt``
                        and ``xtalk_issue`` (``syn/repair_limits.tcl``)
Fill                    ``sg13g2_fill_1`` and ``sg13g2_fill_2`` only,
                        because the decap cells break rule M1.b of the
                        kit's DRC deck
======================  ===================================================

A row of ``syn/blocks.txt`` may carry flow settings of that block alone in a
fifth field, and ``syn/config.mk`` applies them after its own. Twenty
blocks have one.

* ``axil``, ``dma`` and ``dma_join`` (``FILELIST=bk_dtof_host.f``). They
  belong to the host-attached variant, so they read its file list.
* ``axil``, ``xtalk_batch``, ``host_taps``, ``pileup_ambient`` and
  ``peak_intake`` (``MAX_BUFFER_PERCENT=100``). Their inputs reach flops or
  outputs through little logic (the AXI4-Lite slave registers its channels
  directly, the batch registers the RAM word and the weights of each update,
  and ``host_taps`` is gates from port to port), so each input bit needs
  several hold buffers. With the resizer's default limit of 20 % of the
  instances, clock tree synthesis stopped at that limit in each of them
  (section 5.5). ``syn/repair_limits.tcl``
  passes the row's limit to the hold repair before clock tree synthesis and
  before global routing. The sign-off check is still a hold slack of 0 ns or
  more.
* ``hist`` (``CORE_ASPECT_RATIO=0.39`` and ``MACRO_PLACEMENT_TCL``, at a
  utilisation of 57 %). Every pin of the IHP SG13G2 SRAM macros lies on one
  long edge, on Metal2, and the macros block Metal2 to Metal4.
  ``syn/hist_macros.tcl`` places each of the four banks in one column, the
  first macro along the bottom of the core with its pins up (MX) and the
  second along the top with its pins down (R0), 40 um from the core edge.
  The pins of all eight macros then face one channel of 355 um, and the two
  macros of a bank, which share their address and data nets, face each
  other across it. The core is 3,107 um by 1,206 um, so that the four
  columns fit side by side with gaps of about 95 um.
* ``range`` (``MACRO_PLACEMENT_TCL``). ``syn/centre_macros.tcl`` stacks the
  macros at the centre of the core, 20 um apart, the lower half with their
  pins down and the upper half with their pins up. Every die edge is then
  free for block pins, with at least 100 um of cells between the edge and
  the macros (section 5.5).
* ``host`` (``MACRO_PLACEMENT_TCL`` and ``PRE_IO_PLACEMENT_TCL``).
  ``syn/edge_macros.tcl`` sets the macros side by side along the bottom of
  the core, 10 um above it and 84 um apart, with their pins up, and
  ``syn/pins_off_bottom.tcl`` keeps the block pins off the bottom edge, so
  no port net crosses a macro (section 5.5). The Metal1 rails of the rows
  between the macros meet the grid only through the TopMetal1 stripes over
  that gap, which repeat every 75.6 um for each supply, so the gap is wide
  enough to hold a stripe of each.
* ``peak_echo``, ``xtalk_control``, ``xtalk_batch`` and every block of
  40 % or 45 % without a clean run (``FASTROUTE_TCL``, and a core of
  700 um in ``xtalk_control``). The platform's global routing script
  derates Metal2 to Metal5 by 5 %. ``syn/fastroute_pins.tcl`` derates
  Metal2 by 50 %, Metal3 by 30 % and Metal4 and Metal5 by 10 %, so that the
  global router leaves Metal2 and Metal3 to pin access and plans more wire
  on Metal4 and Metal5. The first three detailed routing passes of
  ``peak_echo`` then left 22,127, 10,395 and 9,840 violations, against
  43,242, 25,984 and 23,263 without it (section 5.5).
* The same blocks at 45 % (``PLACE_DENSITY=0.55``), and ``host``,
  ``range``, ``mfilt`` and ``xtalk_issue`` (``PLACE_DENSITY=0.50``, with
  the last two at 35 %). The platform places cells at a density of 0.65,
  so a block at 45 % packs its cells into about two thirds of its core.
  The violations of the first detailed routing pass of ``host``,
  ``xtalk_issue`` and ``peak_echo`` (22,000 to 59,000, nearly all Metal2
  spacing and shorts) lay between the pins of such packed cells, so these
  blocks spread them further. ``mfilt`` and ``xtalk_issue`` carry 3,533 and
  3,882 port bits, and their lower utilisation also lengthens the edges.
* ``axil`` (``PRE_IO_PLACEMENT_TCL``). ``syn/pins_apart.tcl`` spaces its
  197 pins by two routing tracks, because with one track its clock wire
  left two Metal2 spacing violations against the pins beside ``i_clk``.
* ``range``, ``dma`` and ``xtalk_issue`` (``POST_DETAIL_ROUTE_TCL``).
  ``syn/post_route_repair.tcl`` runs at the end of detailed routing, in the
  same process. It extracts the routed block with the platform's RCX rules,
  as the final report does, and when a setup or hold slack is negative it
  repairs both on those parasitics, legalizes the placement and routes again
  every net whose pins, cells or cell positions changed. A second pass
  extracts the result and repeats the repair if a slack is still negative,
  and the final report measures the block after it. The flow clears the
  margins of the earlier repairs before detailed routing, so this repair
  aims at 0 ns unless the row sets ``POST_ROUTE_HOLD_MARGIN``. ``range``
  sets 0.1 ns, because at 0 ns it ended at -0.010 ns once the repaired nets
  were routed again (the repair estimates its new nets from global routes).
  The repair after global routing works on estimated wires.
  The hold time of an SRAM data pin falls at the slow corner from about
  0.9 ns to 0.4 ns as its data slew grows (the kit's Liberty views), and the
  routed wires of ``range`` and ``dma`` gave sharper edges at data pins fed
  straight from flops than the estimate, so both lost their margin there.
  ``xtalk_issue`` lost 0.124 ns of setup in the same step (section 5.5).

The flow itself stops on any unrouted net. The routed block is then timed by
``syn/sta.tcl`` with its extracted parasitics and propagated clocks at both
corners, with no exception, and ``syn/report.py`` fails the block on any
negative setup or hold slack, any router DRC violation or any unrouted net.
The macro grid is defined for the orientations R0, R180, MX and MY, in which
the supply bars stay vertical under the Metal5 stripes. A macro turned by
90 degrees would get no grid.

5.4 Layout results
------------------

The figures are those printed by ``make -C syn pnr-report BLOCK=<name>``.
Cells exclude fill cells, and the cell area is the sum of the cell
footprints. Wall time, CPU time (user and system) and peak memory were
measured by ``/usr/bin/time -v`` around ``make -C syn pnr BLOCK=<name>``,
and the peak memory is that of the largest single process of the run, which
was the detailed router in every block.

The blocks were run in four groups, each on a clean clone of its revision.

* ``apb``, ``xtalk_norm`` and ``peak_nms`` at revision ``804df9c`` with
  ``NUM_CORES=3``, three blocks at a time, and ``apb`` alone with
  ``NUM_CORES=1``.
* ``dsp`` and ``seq`` at revision ``4566c6a``, in which each unit takes only
  the context fields it reads, with ``NUM_CORES=2``, side by side.
* ``axil``, ``hist`` and the attempts of section 5.5 at revision
  ``59f5737`` with ``NUM_CORES=2``, eight or nine blocks side by side under
  ``nice -n 10``, on a machine that also ran both syntheses of section 4, a
  gate-level run and test runs (load average 22 to 34). Runs of these blocks
  started at revision ``5d5f2cc`` were stopped before they finished, apart
  from the first attempts at ``hist`` and ``range`` of section 5.5.
* ``peak_keep`` and ``xtalk_stream`` at revision ``2fddd17``,
  ``abort_drop``, ``dma_join`` and ``period_track`` at ``b2e97cb``, and
  ``host_taps`` and ``apb`` at ``243c5ec``, and ``pileup_ambient`` at
  ``0c66a71``, three blocks at a time with
  ``NUM_CORES`` of 3, 2 and 2, on a machine that otherwise ran only lint,
  elaboration, unit tests and single top-level tests under ``nice -n 10``
  (load average 6 to 17). No synthesis, full test run or gate-level build
  ran beside them.
* ``ingress`` (at 4 channels) and the other blocks of this group at revision
  ``d4342aa``, and the blocks whose files changed after it at the revision
  named in their row, in the same way: three blocks at a time with
  ``NUM_CORES`` of 3, 2 and 2, each on a clean clone of its revision, beside
  only lint, elaboration, unit tests and single top-level test files under
  ``nice -n 10`` (load average 7 to 11).
* ``peak_intake`` and the other blocks of the next round at revision
  ``3e4ed1a``, ``71f3f92`` or ``6dae1bf`` as their rows say, with at most
  7 cores in use by three runs (``NUM_CORES`` of 3 or 2 each), beside only
  lint, unit tests, single top-level tests and single proof tasks under
  ``nice -n 10``. ``71f3f92`` changes only the rows of unfinished blocks
  and of ``axil`` against ``3e4ed1a``, and ``6dae1bf`` only
  ``bk_dma_regs`` against ``71f3f92``.
* ``xtalk_batch`` at ``e19a936``, ``dma`` at ``29f913b`` and
  ``xtalk_issue`` at ``5d5ef15``, three blocks at a time with ``NUM_CORES``
  of 2 or 3, at most 7 cores in all, beside only unit tests, lint and two
  short runs of the repair step of section 5.3 (one on ``apb``, one on a
  copy of the routed ``range``). Their times are the sums of the step logs,
  as for the rows from ``seq`` at ``1ed11ff`` on. ``range`` at ``9e7e969``
  ran alone with ``NUM_CORES=7`` from detailed routing on, on the global
  routing of its run at ``29f913b``, whose steps read nothing that changed
  between the two revisions. Its times are those of its run at
  ``29f913b`` up to global routing plus the steps from detailed routing on.

The results are listed below. Slack is in ns, times are in hours and
minutes, and memory is in MB.

==================  ===========  ======  ========  ==========  =========  ==========  =========  ===  ========  ====  ====  ======
Block               Revision     Cells   Cell um2  Slow setup  Slow hold  Fast setup  Fast hold  DRC  Unrouted  Wall  CPU   Memory
==================  ===========  ======  ========  ==========  =========  ==========  =========  ===  ========  ====  ====  ======
``apb``             ``804df9c``  245     2,740     +3.520      +0.566     +5.000      +0.207     0    0         0:02  0:01  591
``xtalk_norm``      ``804df9c``  8,296   122,882   +4.968      +0.539     +8.376      +0.187     0    0         1:53  1:12  1,099
``peak_nms``        ``804df9c``  8,952   151,688   +5.244      +0.452     +8.500      +0.170     0    0         1:45  1:05  1,146
``dsp``             ``4566c6a``  7,974   120,525   +2.252      +0.422     +7.391      +0.161     0    0         1:08  1:02  964
``seq``             ``4566c6a``  12,693  183,986   +0.493      +0.481     +6.637      +0.162     0    0         1:29  1:29  1,045
``axil``            ``59f5737``  956     15,578    +3.633      +0.555     +5.025      +0.199     0    0         0:46  0:27  739
``hist``            ``59f5737``  5,241   61,768    +2.232      +0.002     +4.442      +0.053     0    0         2:17  1:25  1,278
``peak_keep``       ``2fddd17``  39,329  496,881   +0.446      +0.422     +6.574      +0.138     0    0         1:34  2:45  1,964
``abort_drop``      ``b2e97cb``  54      742       +4.714      +0.544     +5.473      +0.196     0    0         0:08  0:08  591
``dma_join``        ``b2e97cb``  223     2,629     +3.165      +0.596     +4.839      +0.210     0    0         0:09  0:09  604
``period_track``    ``b2e97cb``  273     3,623     +4.015      +0.577     +5.181      +0.206     0    0         0:01  0:02  625
``xtalk_stream``    ``2fddd17``  32,862  417,945   +1.371      +0.480     +4.214      +0.160     0    0         1:24  2:32  1,760
``host_taps``       ``243c5ec``  774     8,192     +4.157      +0.872     +5.241      +0.343     0    0         0:01  0:02  649
``apb``             ``243c5ec``  245     2,740     +3.520      +0.566     +5.000      +0.207     0    0         0:01  0:01  610
``pileup_ambient``  ``0c66a71``  4,740   81,748    +3.869      +0.551     +5.121      +0.191     0    0         0:11  0:21  808
``ingress``         ``d4342aa``  23,382  322,282   +1.981      +0.535     +7.156      +0.186     0    0         1:10  2:37  1,654
``apb``             ``36f9b3a``  265     3,046     +2.931      +0.565     +4.742      +0.216     0    0         0:01  0:01  611
``peak_nms``        ``d4342aa``  8,952   151,687   +5.244      +0.452     +8.500      +0.170     0    0         0:27  0:55  1,134
``dma_join``        ``36f9b3a``  230     2,767     +4.175      +0.852     +5.243      +0.335     0    0         0:09  0:12  619
``xtalk_norm``      ``d4342aa``  8,296   122,882   +4.968      +0.539     +8.376      +0.187     0    0         0:25  0:55  1,077
``peak_intake``     ``3e4ed1a``  5,467   91,623    +1.049      +0.512     +3.983      +0.180     0    0         0:32  0:45  844
``axil``            ``71f3f92``  936     15,442    +3.300      +0.521     +4.899      +0.192     0    0         0:05  0:07  662
``seq``             ``3e4ed1a``  12,772  185,366   +0.498      +0.477     +5.135      +0.166     0    0         0:58  1:31  1,046
``admit``           ``71f3f92``  16,388  276,296   +2.492      +0.527     +9.000      +0.184     0    0         0:47  1:23  1,208
``cordic``          ``71f3f92``  18,940  308,221   +3.992      +0.501     +7.952      +0.175     0    0         0:40  1:14  1,195
``host``            ``71f3f92``  56,321  lost      +0.518      +0.046     +4.602      +0.034     0    0         1:47  lost  lost
``peak_echo``       ``594cb40``  40,399  553,261   +3.139      +0.433     +8.391      +0.153     0    0         0:54  2:23  2,239
``mfilt``           ``594cb40``  30,356  492,991   +0.442      +0.440     +6.518      +0.162     0    0         0:47  1:28  1,724
``xtalk_wstore``    ``594cb40``  23,386  346,902   +4.633      +0.527     +8.327      +0.185     0    0         0:40  1:16  1,431
``pileup_live``     ``594cb40``  24,389  391,693   +0.663      +0.466     +6.765      +0.171     0    0         0:29  0:55  1,414
``ref_hist``        ``594cb40``  17,939  303,887   +2.440      +0.521     +4.536      +0.184     0    0         0:41  1:20  1,370
``mac``             ``594cb40``  16,427  209,268   +2.953      +0.276     +4.751      +0.115     0    0         0:31  0:59  1,170
``xtalk_control``   ``594cb40``  11,129  149,318   +0.535      +0.514     +4.045      +0.182     0    0         0:34  1:01  1,056
``seq``             ``1ed11ff``  12,661  184,089   +0.522      +0.503     +5.352      +0.179     0    0         1:01  1:50  1,061
``xtalk_control``   ``2153434``  11,217  152,304   +1.110      +0.509     +4.163      +0.179     0    0         1:04  1:58  1,116
``admit``           ``58d6b67``  16,649  278,770   +2.142      +0.520     +8.730      +0.177     0    0         0:59  1:54  1,252
``peak_intake``     ``58d6b67``  5,434   91,299    +1.932      +0.515     +4.362      +0.181     0    0         0:37  1:09  1,109
``ingress``         ``58d6b67``  23,646  323,366   +1.634      +0.529     +6.985      +0.182     0    0         2:21  4:35  1,515
``host``            ``5bd938f``  56,244  837,714   +0.837      +0.074     +3.974      +0.045     0    0         1:20  4:37  3,341
``admit``           ``5bd938f``  16,781  282,088   +2.019      +0.535     +8.635      +0.187     0    0         1:56  1:56  983
``dma``             ``2ab009e``  21,767  350,011   +0.456      -0.284     +4.060      -0.052     0    0         0:44  2:29  1,704
``ingress``         ``5bd938f``  22,752  317,821   +1.751      +0.428     +5.545      +0.159     0    0         2:40  5:05  1,742
``xtalk_batch``     ``e19a936``  13,002  211,848   +3.249      +0.534     +7.734      +0.189     0    0         0:59  1:51  1,106
``xtalk_issue``     ``5d5ef15``  31,462  496,520   +0.217      +0.528     +4.027      +0.182     0    0         1:28  3:54  2,351
``dma``             ``29f913b``  21,773  350,108   +0.456      +0.003     +4.060      +0.063     0    0         1:36  3:03  1,632
``range``           ``9e7e969``  25,409  362,330   +0.179      +0.064     +4.264      +0.048     0    0         0:41  3:04  2,252
==================  ===========  ======  ========  ==========  =========  ==========  =========  ===  ========  ====  ====  ======

The run of ``host`` (its seventh attempt, section 5.5) ran from start to end
on 3 cores in 1 h 47 min. Its figures were read from the report of
``make -C syn pnr-report`` when it ended, and the machine was then shut down
before its cell area, its time file and its log were kept, so those columns
read "lost". The eleven blocks at revision ``594cb40`` ran three at a
time with ``NUM_CORES`` of 3, 2 and 2, and nothing else ran beside them but
single tests and reading. Four of them finished with a negative slack and
are listed in section 5.5.

The rows from ``seq`` at ``1ed11ff`` on ran three at a time with ``NUM_CORES`` of 4, 3, 2 or 1, at
most 7 cores in all, beside only single tests, lint and elaboration under
``nice``. Their wall time, CPU time and memory are the sums and the peak of
the step logs that the flow writes (``logs/.../block_<name>``), not
``/usr/bin/time`` around ``make``, and leave out the final timing of
``syn/sta.tcl``, which takes under a minute. The run of ``ingress`` at
``58d6b67`` was stopped in its GDS merge and taken up again from there.

With 437 port bits, against 4,173 before revision ``4566c6a``, the pins of
``dsp`` no longer fill the edges of its 640 um die, and it routed with no
violation. ``seq`` (268 port bits, 3,932 before) closes setup at the slow
corner with +0.498 ns. The smallest setup margin of the routed blocks is
that of ``mfilt``, +0.442 ns at the slow corner.
``hist`` keeps the smallest hold margin, +0.002 ns at the slow corner, from
the last flop of its read-modify-write pipeline to the write data of a
macro. Its worst setup path runs from port to port (``i_tr`` to
``o_released``, +2.232 ns). The run of ``xtalk_batch`` at revision ``804df9c`` that was
still in detailed routing was stopped once its setup miss was known.

The machine ran simulations and an 8-channel synthesis at the same time,
with a load average of about 30 on its 8 cores, so the wall times are
several times what the blocks would take alone. In ``peak_nms`` pin access,
which the flow runs once before global routing and again in the detailed
router, took about 15 minutes each time, and each of the first three passes
of the detailed router took about 16 minutes. Every block grows well past
its synthesis cell count, by one buffer on every port and by hold buffers on
the inputs that reach a flop through little logic (959 in ``xtalk_norm`` and
1,380 in ``peak_nms``), because each port has a minimum delay of 0 ns and
hold repair aims at a margin of 0.2 ns. The synchronous reset ``i_rst_n`` is
one of those inputs, so every flop with a reset is a hold endpoint. The
clock tree step of ``ref_hist``, whose ports hold only 53 bits, added 2,224
hold buffers for that reason.

The repair does not reach its target of 0.2 ns everywhere, and sign-off
takes hold slack only against 0 ns (section 3). The blocks whose run that
counts at the present revision (section 5.6) has less than 0.2 ns of hold
slack at either corner are listed below, in ns. Of the other clean blocks,
``apb``, ``dma_join``, ``period_track`` and ``host_taps`` have at least
0.206 ns at both corners.

==================  ===========  =========  =========
Block               Revision     Slow hold  Fast hold
==================  ===========  =========  =========
``hist``            ``59f5737``  +0.002     +0.053
``dma``             ``29f913b``  +0.003     +0.063
``range``           ``9e7e969``  +0.064     +0.048
``host``            ``5bd938f``  +0.074     +0.045
``mac``             ``594cb40``  +0.276     +0.115
``peak_keep``       ``2fddd17``  +0.422     +0.138
``peak_echo``       ``594cb40``  +0.433     +0.153
``ingress``         ``5bd938f``  +0.428     +0.159
``xtalk_stream``    ``2fddd17``  +0.480     +0.160
``dsp``             ``4566c6a``  +0.422     +0.161
``mfilt``           ``594cb40``  +0.440     +0.162
``peak_nms``        ``d4342aa``  +0.452     +0.170
``pileup_live``     ``594cb40``  +0.466     +0.171
``cordic``          ``71f3f92``  +0.501     +0.175
``seq``             ``1ed11ff``  +0.503     +0.179
``xtalk_control``   ``2153434``  +0.509     +0.179
``peak_intake``     ``58d6b67``  +0.515     +0.181
``xtalk_issue``     ``5d5ef15``  +0.528     +0.182
``ref_hist``        ``594cb40``  +0.521     +0.184
``xtalk_wstore``    ``594cb40``  +0.527     +0.185
``admit``           ``5bd938f``  +0.535     +0.187
``xtalk_norm``      ``d4342aa``  +0.539     +0.187
``xtalk_batch``     ``e19a936``  +0.534     +0.189
``pileup_ambient``  ``0c66a71``  +0.551     +0.191
``axil``            ``71f3f92``  +0.521     +0.192
``abort_drop``      ``b2e97cb``  +0.544     +0.196
==================  ===========  =========  =========

5.5 Failed runs and second attempts
-----------------------------------

At its first RTL ``xtalk_batch`` did not meet setup. After global routing
and timing repair its worst setup slack at the slow corner was -0.217 ns on
15 endpoints, all of them bits of ``o_wr_word``. The worst path started at
``i_mod_word`` and ran through the tap select, the 19-bit sum of weight and
update and the saturation to ``o_wr_word``, about 30 cells in all, a path
from port to port with only 40 % of the period under the port budgets. The
timing repair upsized 268 cells and added 330 buffers without closing it,
and a second attempt without port buffers was worse (-0.547 ns).

The path was then moved in the RTL (revision ``5c747c5``). The batch now
drives the update as registered outputs, and ``bk_xtalk_wstore`` registers
them and forms the sum and its saturation from flop to flop, with
read-after-write forwarding (canceller description, section 3.4). Neither
block has a path from port to port. The batch block of the new RTL has
2,376 port bits instead of 2,567, and every one of its inputs reaches a flop
through little logic, so the hold repair before clock tree synthesis needs
about two buffers for each of its 1,190 failing endpoints. The first run of the new RTL stopped there
at the resizer's buffer limit after 2,259 hold buffers, and the second, with
the limit raised to 100 % (section 5.3), inserted 2,345 hold buffers and
passed clock tree synthesis and global routing with a worst setup slack of
+0.08 ns.

The first run of ``xtalk_wstore`` at its first RTL stopped in clock tree
synthesis, where the hold repair reached the buffer limit of the resizer.
Every bit of its write word then reached the weight flops of all eight
channels through the write enable select alone. The second, with a hold
margin of 0.1 ns, ended in detailed routing with 3,342 violations at pass 4.
At the new RTL the write word comes from the store's own input register, and
the run at the common margin of 0.2 ns passed clock tree synthesis and
global routing with no setup or hold failure.

The first run of ``hist`` (40 % of a square core of 2,316 um) did not get
through global routing. The macro placer stacked four macros in a column at
the left edge and put the other four in two rows beside it, with 80 um
channels between them. The pin edges of the three macros of the bottom row
faced a channel closed above by the second row, whose only exits were the
gaps of 80 um and 100 um between the columns, and two macros of the left
column faced each other across an 80 um channel. Global placement already
estimated 20 % of the routing tiles as overflowed. The global router ran
three rounds of 30 congestion iterations, dropping the clock rules of two
nets, without removing the overflow, and the run was stopped. The second
attempt places the macros as described in section 5.3, and it closed
(section 5.4). The RTL of ``bk_hist`` and the other flow settings did not
change between the two attempts.

The first run of ``range`` at revision ``5d5f2cc`` stopped in global
routing with 8,838 overflowed tracks left after 30 congestion iterations
(Metal2 4,737, Metal3 2,543, Metal4 1,214, Metal5 344). The macro placer
put its two macros at the top and bottom edges of the core, pins facing
inwards, and the pin placer then put 691 of the 1,914 block pins between a
macro and the die edge. The nets of those pins, nearly all of them bits of
``i_chan_ctx`` and ``i_ctx``, can reach the cells only around the macro or
across it on Metal5, and 87 % of the overflow lies over the two macros. The
second attempt stacks the macros at the centre of the core
(``syn/centre_macros.tcl``), the lower one with its pins down and the upper
one with its pins up, so that every die edge is free for pins and the macro
pins face the cells. It passed global routing with no overflow and a worst
setup slack of -0.00 ns after timing repair.

The first run of ``axil`` stopped in clock tree synthesis at the resizer's
buffer limit, and the second, with the limit raised to 100 %, closed
(section 5.4).

The first run of ``host`` (40 % utilisation, 5,821 port bits, the two
macros of the record buffer placed by the flow) stopped in global routing
with 10,623 overflowed tracks (Metal2 2,196, Metal3 1,432, Metal4 5,366,
Metal5 1,629) at an average usage of 24 %, so the overflow is local. Where
it lies was not examined. Like ``range``, the block carries thousands of
context port bits and two macros, so its second attempt stacks the macros
at the core centre as ``range`` does (``syn/blocks.txt``).

Three more runs of ``host`` followed at revision ``2fddd17`` and later, in
the round of section 5.4 that ran three blocks at a time, each with
``NUM_CORES=2``.

* With the macros stacked at the centre and 40 % utilisation, global
  routing ended with 158 overflowed tracks (Metal2 1, Metal3 21, Metal4
  47, Metal5 89). The overflow lay over the two ends of the macro stack,
  where the port nets of the left and right halves of the core cross the
  macros and only Metal5 is free.
* At 30 % the overflow grew to 2,085 tracks (Metal4 902, Metal5 846), in
  the same place, because the longer edges put more port nets across the
  stack.
* With the macros side by side along the bottom of the core, pins up
  (``syn/edge_macros.tcl``), and no block pin on the bottom edge
  (``syn/pins_off_bottom.tcl``), global routing ended with no overflow, but
  the worst setup slack after its timing repair was -1.084 ns at the slow
  corner, from ``i_reg_addr[10]`` to ``o_reg_rdata[14]``. The register read
  is a path from port to port with 40 % of the period under the port
  budgets, and the pin placer now put the address and read-data pins far
  apart, so the read mux drove long wires through weak cells (slews of
  2.3 ns). The run was stopped in detailed routing, because detailed
  routing does not repair setup.

Filling the unit views inside the host, so that only the context fields that
the units read leave it, would not remove pins. Every field of ``ctx_t``
and ``chan_cfg_t`` is read by at least one unit, and several are read by
more than one, so the views add up to 1,047 bits per context and 67 per
channel against 947 and 47. At 8 channels the context ports would grow from
5,292 to 6,332 bits. The register read was therefore taken out of the
cycle of the request: the register files return read data from flops in the
cycle after it (interface sections 4 and 9.3). The sixth attempt, with that
RTL and the floorplan of the fifth, passed global routing with no overflow
and +0.029 ns of setup slack. Its worst path then ran from ``i_reg_addr``
through the address decode to ``o_reg_err``, the error of a write, which was
still given in the cycle of the request. The resizer had put three hold
delay cells (2.1 ns) on the address nets of that path, because the same
address bits reach flops through short paths as well. The error line now
also comes from a flop, which holds the decode of the address of the
previous cycle, and the sixth attempt was stopped in detailed routing. The
seventh attempt has not been made.

The first run of ``xtalk_issue`` at ``d4342aa`` passed global routing with
-0.023 ns of setup slack at the slow corner, from ``i_range`` through the
range decode and the select buffer tree of the regressor window to a bit of
``o_mac_b``. Four hold delay cells lay on that path, inserted for the
shorter paths from ``i_x`` through the same multiplexers. The detailed
router left 58,760 and then 38,009 violations after its first two passes,
nearly all on Metal2, at about one hour a pass on two cores, so the run was
stopped after 2 h to let smaller blocks finish in the same round.
``peak_echo`` was stopped for the same reason after 2 h 15 min, in its
fourth detailed routing pass. Its first three passes left 43,242, 25,984
and 23,263 violations, again nearly all Metal2 spacing and shorts, while
global routing had put only 4 % of the Metal4 and Metal5 tracks to use. The
platform's global routing script derates every layer by only 5 %, so the
global router plans Metal2 and Metal3 as if pin access took none of their
tracks.

The second run of ``xtalk_control`` converged to a few hundred violations in
six detailed routing passes and then stayed between 330 and 164 for eight
more, as the first had stayed near 78. The violations left were Metal2 and
Metal3 shorts and spacing between port nets (``i_wstore_rd_word``,
``o_ram_a_addr``) and the buffers behind them. The block has 1,856 port
bits on a core of 490 um, one pin every 1.1 um of edge, so its row now sets
a core of 700 um and the derated global routing of ``peak_echo``. That run
has not been made.

The first runs of ``host_taps``, which holds only gates from port to port,
``pileup_ambient`` and ``peak_intake`` stopped in clock tree synthesis at
the resizer's buffer limit, after 104, 778 and 846 hold buffers. Their rows
now raise the limit to 100 % (section 5.3), and ``host_taps`` then closed.
A try with 300 % was refused by the resizer, whose limit is 100 %.

A further round ran at revision ``223dc77`` with ``NUM_CORES=2``, twelve
blocks side by side at ``nice -n 5`` to ``nice -n 19``, on a machine that
also ran test runs, a 32-channel synthesis and a gate-level build (load
average 25 to 60), and alone for its last 20 minutes. The run of
``ingress`` at that revision was stopped in global placement and the block
started again at revision ``7fe8978``, in which its lanes take the context
from registers. Every run was stopped before it finished, after about
3 h 35 min. The furthest step of each block and the worst setup slack that
the flow reported after its last finished step are listed below, in ns.

================  ========================  ==============================
Block             Furthest step             Worst setup slack
================  ========================  ==============================
``xtalk_batch``   detailed routing          +0.08 after global routing
``xtalk_wstore``  detailed routing          +3.79 after global routing
``pileup_live``   detailed routing          +0.15 after global routing
``peak_keep``     detailed routing          +0.02 after global routing
``dma``           detailed routing          -0.03 after global routing
``range``         global routing            +0.22 after clock tree
``xtalk_stream``  global routing            +2.00 after clock tree
``peak_echo``     global routing            +3.45 after clock tree
``mfilt``         global routing            +0.31 after clock tree
``xtalk_issue``   global routing            +0.04 after clock tree
``ingress``       global routing            +0.65 after clock tree
``ref_hist``      global routing            +2.59 after clock tree
``host``          global placement          none
================  ========================  ==============================

``admit``, ``mac`` and ``cordic`` were queued behind these and not started.
The ``dma`` run predates the fixes of its write port and stop flag
(``doc/design_review.rst``, section 10, rows 6 and 7).

The eighth run of ``host`` routed with no violation, and then the power-grid
check of the final report found the VSS rails of the fill cells between its
two macros unconnected (PSM-0069). The macros stood 20 um apart, and the
Metal1 rails of the rows in that gap meet the grid only through the
TopMetal1 stripes over it, of which it held one of VDD and none of VSS. At
84 um (section 5.3) ``check_power_grid`` on the floorplan passed for both
nets. The ninth run, with that gap, and the second runs of ``dma`` and
``range``, with the hold buffer limit raised to 100 %, were stopped when the
counter clear was registered, which changed the files of ``host``,
``ingress`` and ``admit``. The rows of ``dma`` and ``range`` were set back to
the settings of their runs at ``594cb40``, which section 5.6 gives for them.

The third run of ``dma`` repaired hold to 0.4 ns with the buffer limit
raised and still missed hold by -0.284 ns at the slow corner and -0.052 ns
at the fast corner, nearly as its first run did. All six failing endpoints
are data pins of the first export buffer macro (``A_DIN[0]`` to
``A_DIN[7]`` of ``u_export/u_buf``), each driven by a flop of the export
tap (``tap_hist_r``) with no logic between. The repair before routing
reached its margin on these paths, so the loss appears only with the
routed wires and clock tree at the macro.

Runs of ``dma``, ``range`` and ``xtalk_batch`` at ``9020530`` gave the same
figures as their last attempts, and their reports were read.

* ``range`` missed hold on 16 endpoints at the slow corner and 13 at the
  fast, all data pins of one echo list macro
  (``u_list/g_row[0].g_col[0]``, one on ``g_col[1]``), each driven
  straight from a bit of ``pending_r``. ``dma`` missed it on its six export
  buffer pins as before. The SRAM Liberty views set the hold time of a data
  pin from the data slew, about 0.9 ns for a sharp edge and 0.4 ns for a
  slow one at the slow corner, so the repair after global routing, which
  saw slower edges on its estimated wires, stopped short. Both blocks now
  repair again on the extracted wires after detailed routing (section 5.3).
  ``dma`` closed with that repair at 0 ns. ``range`` ended at -0.010 ns
  slow and -0.003 ns fast, after its second pass had routed 9 nets again
  without a third extraction, so its row now sets a margin of 0.1 ns.
  A copy of the routed ``range``, loaded in a new process, could not be
  routed again, because the detailed router refused the patch shapes of the
  existing wires as non-orthogonal (DRT-1010), so the step runs inside the
  detailed routing step, where it routed a probe on ``apb`` with 47 added
  hold buffers to 0 violations.
* ``xtalk_batch`` missed setup on five endpoints, all bits of the weight
  update, from ``i_mac_lane`` through two hold delay cells, the incrementer
  of the rounding ``(g x + 2^14) >>> 15`` and two more delay cells to the
  update register. The inputs arrive at 30 % of the period, and the same
  input bits reach the register through short paths as well, so hold repair
  put its delay cells on the long path too. The global routing estimate
  gave +0.00 ns and the routed wires -1.900 ns. The batch now registers
  ``x >>> 15`` and bit 14 and adds them behind the flops, the rounding bit
  of ``y`` goes into the carry of the following difference, and the step
  factors of a sample are selected a stage ahead of the product (canceller
  description, section 3.4). Results and latency are unchanged, and the
  next run closed with +3.249 ns.
* ``xtalk_issue`` runs the repair after detailed routing as well. Its run
  at ``5d5ef15``, with the RTL of its earlier attempts, reached -0.124 ns
  at the slow corner after routing, and the repair took it to +0.217 ns
  with three nets routed again.

The attempts are listed below. The revisions marked as not recorded were
runs of the branch that made the change, before it was merged.

==================  =======  ===========  ======================  ==========================
Block               Attempt  Revision     Change                  Result
==================  =======  ===========  ======================  ==========================
``xtalk_batch``     1        ``804df9c``  none                    slow setup -0.217 ns
                                                                  after global routing,
                                                                  stopped in detailed
                                                                  routing
``xtalk_batch``     2        ``1c059e6``  port buffers left out   slow setup -0.547 ns
                                                                  after global routing,
                                                                  stopped
``xtalk_batch``     3        not          update registered,      flow stopped in clock
                             recorded     sum in the store        tree synthesis at the
                                                                  buffer limit
``xtalk_batch``     4        ``59f5737``  buffer limit 100 %      setup +0.08 ns after
                                                                  global routing, in
                                                                  detailed routing when
                                                                  the runs ended
``xtalk_wstore``    1        ``804df9c``  none                    flow stopped in clock
                                                                  tree synthesis
``xtalk_wstore``    2        ``f1316b1``  hold margin 0.1 ns      no setup or hold failure
                                                                  after global routing,
                                                                  run ended in detailed
                                                                  routing with 3,342
                                                                  violations at pass 4
``xtalk_wstore``    3        ``59f5737``  update registered,      no setup or hold failure
                                          sum in the store,       after global routing,
                                          margin 0.2 ns           in detailed routing when
                                                                  the runs ended
``hist``            1        not          none                    global routing did not
                             recorded                             converge, stopped
``hist``            2        ``59f5737``  macros in two rows      closed
                                          facing one channel,
                                          57 %, aspect 0.39
``range``           1        ``5d5f2cc``  none                    global routing ended
                                                                  with 8,838 overflowed
                                                                  tracks, flow stopped
``range``           2        ``59f5737``  macros stacked at the   no overflow, setup
                                          core centre             -0.00 ns after global
                                                                  routing, in detailed
                                                                  routing when the runs
                                                                  ended
``axil``            1        not          none                    flow stopped in clock
                             recorded                             tree synthesis at the
                                                                  buffer limit
``axil``            2        ``59f5737``  buffer limit 100 %      closed
``axil``            3        ``36f9b3a``  read data and error     setup +3.585 ns and hold
                                          from flops              +0.188 ns, 2 Metal2
                                                                  spacing violations at
                                                                  the die edge between
                                                                  the ``i_clk`` pin and
                                                                  its two neighbours
``axil``            4        ``71f3f92``  pins two tracks apart   closed
``host``            1        ``59f5737``  none                    global routing ended
                                                                  with 10,623 overflowed
                                                                  tracks, flow stopped
``host``            2        ``223dc77``  macros stacked at the   stopped in global
                                          core centre             placement
``xtalk_batch``     5        ``223dc77``  none                    setup +0.08 ns after
                                                                  global routing, stopped
                                                                  in detailed routing
``xtalk_wstore``    4        ``223dc77``  none                    setup +3.79 ns after
                                                                  global routing, stopped
                                                                  in detailed routing
``range``           3        ``223dc77``  none                    setup +0.22 ns after
                                                                  clock tree synthesis,
                                                                  stopped in global
                                                                  routing
``ingress``         1        ``59f5737``  none                    setup -0.06 ns after
                                                                  global routing, from
                                                                  ``i_chan_ctx`` to
                                                                  ``region_base_r``,
                                                                  stopped in detailed
                                                                  routing
``ingress``         2        ``7fe8978``  context registered      setup +0.65 ns after
                                          in the trigger cycle    clock tree synthesis,
                                                                  stopped in global
                                                                  routing
``ingress``         3        ``2fddd17``  none                    setup +0.08 ns after
                                                                  global routing, 8,543
                                                                  violations after 5
                                                                  detailed routing
                                                                  passes, stopped after
                                                                  3 h 25 min
``ingress``         4        ``d4342aa``  4 channels              closed
``host``            3        ``2fddd17``  none                    global routing ended
                                                                  with 158 overflowed
                                                                  tracks, flow stopped
``host``            4        ``67090e2``  30 %                    global routing ended
                                                                  with 2,085 overflowed
                                                                  tracks, flow stopped
``host``            5        ``660efbb``  macros along the        no overflow, setup
                                          bottom, no pins on      -1.084 ns after global
                                          that edge, 40 %         routing, stopped
``host``            6        ``02b75d6``  read data from flops    no overflow, setup
                                          in the cycle after      +0.029 ns after global
                                          the request             routing from
                                                                  ``i_reg_addr`` to
                                                                  ``o_reg_err``, stopped
                                                                  in detailed routing
                                                                  when the error line
                                                                  was registered too
``host_taps``       1        ``b2e97cb``  none                    flow stopped in clock
                                                                  tree synthesis at the
                                                                  buffer limit
``host_taps``       2        ``243c5ec``  buffer limit 100 %      closed
``pileup_ambient``  1        ``243c5ec``  none                    flow stopped in clock
                                                                  tree synthesis at the
                                                                  buffer limit
``pileup_ambient``  2        ``0c66a71``  buffer limit 100 %      closed
``peak_intake``     1        ``243c5ec``  none                    flow stopped in clock
                                                                  tree synthesis at the
                                                                  buffer limit
``peak_intake``     2        ``3e4ed1a``  buffer limit 100 %      closed
``xtalk_control``   1        ``149c415``  none                    setup +0.28 ns after
                                                                  global routing, 78
                                                                  violations after 23
                                                                  detailed routing
                                                                  passes, stopped
``xtalk_control``   2        ``d4342aa``  none                    setup +0.283 ns after
                                                                  global routing, 164
                                                                  violations after 14
                                                                  detailed routing
                                                                  passes, stopped
``peak_echo``       1        ``d4342aa``  none                    setup +2.340 ns after
                                                                  global routing, 23,263
                                                                  violations after 3
                                                                  detailed routing
                                                                  passes, stopped after
                                                                  2 h 15 min
``peak_echo``       2        ``47844d9``  Metal2 and Metal3       setup +2.322 ns after
                                          derated for global      global routing, 9,840
                                          routing                 violations after 3
                                                                  detailed routing
                                                                  passes, stopped after
                                                                  1 h 20 min when the
                                                                  round ended
``xtalk_issue``     1        ``d4342aa``  none                    setup -0.023 ns after
                                                                  global routing from
                                                                  ``i_range`` to
                                                                  ``o_mac_b``, 38,009
                                                                  violations after 2
                                                                  detailed routing
                                                                  passes, stopped after
                                                                  2 h
``host``            7        ``71f3f92``  derated global          closed
                                          routing, density 0.50,
                                          error line registered
``mfilt``           1        ``71f3f92``  35 %, derated global    flow stopped in clock
                                          routing, density 0.50   tree synthesis at the
                                                                  buffer limit after
                                                                  5,085 hold buffers
``mfilt``           2        ``594cb40``  buffer limit 100 %      closed
``xtalk_issue``     2        ``71f3f92``  35 %, derated global    flow stopped in clock
                                          routing, density 0.50   tree synthesis at the
                                                                  buffer limit after
                                                                  4,898 hold buffers
``xtalk_issue``     3        ``594cb40``  buffer limit 100 %      routed, 0 DRC, slow
                                                                  setup -0.124 ns
``peak_echo``       3        ``594cb40``  density 0.55            closed
``range``           4        ``594cb40``  derated global          routed, 0 DRC, hold
                                          routing, density 0.50   -0.135 ns slow and
                                                                  -0.038 ns fast
``dma``             1        ``594cb40``  derated global          routed, 0 DRC, hold
                                          routing, density 0.55   -0.298 ns slow and
                                                                  -0.058 ns fast
``xtalk_batch``     6        ``594cb40``  derated global          routed, 0 DRC, slow
                                          routing                 setup -1.900 ns
``xtalk_control``   3        ``594cb40``  700 um core, derated    closed
                                          global routing
``host``            8        ``2153434``  none                    routed, 0 DRC, final
                                                                  report stopped on its
                                                                  power-grid check
                                                                  (PSM-0069)
``ingress``         5        ``58d6b67``  none                    closed
``host``            9        ``a3b0e4d``  macros 84 um apart      no overflow, no setup
                                                                  or hold failure after
                                                                  global routing, stopped
                                                                  in detailed routing
``dma``             2        ``a3b0e4d``  buffer limit 100 %      stopped in detailed
                                                                  routing
``range``           5        ``a3b0e4d``  buffer limit 100 %      stopped in global
                                                                  routing
``host``            10       ``5bd938f``  counter clear           closed
                                          registered
``dma``             3        ``2ab009e``  hold margin 0.4 ns,     routed, 0 DRC, hold
                                          buffer limit 100 %      -0.284 ns slow and
                                                                  -0.052 ns fast
``ingress``         6        ``5bd938f``  counter clear           closed
                                          registered
``xtalk_batch``     7        ``e19a936``  rounding and step       closed
                                          select off the input
                                          ports
``xtalk_issue``     4        ``5d5ef15``  timing repair after     closed
                                          detailed routing
``dma``             4        ``29f913b``  timing repair after     closed
                                          detailed routing
``range``           6        ``29f913b``  timing repair after     routed, 0 DRC, hold
                                          detailed routing        -0.010 ns slow and
                                                                  -0.003 ns fast
``range``           7        ``9e7e969``  hold margin 0.1 ns      closed
                                          after detailed routing
==================  =======  ===========  ======================  ==========================

5.6 State of every block
------------------------

A run counts for a later revision only while the files that the block reads
are unchanged. ``make -C syn block-diff BLOCK=<name> REV=<revision>`` lists
those files with slang (the top module of the row and everything it reads,
packages included) and prints ``git diff --stat`` of them, of the flow files
and of any script the row names, between the revision of the run and the
present one, and it says so when the row itself has changed. The state of
every block at the present revision is listed below, from that target run for
every row against the revision of its run. Two kinds of change that it
prints leave the netlist as it was. ``syn/constraint.sdc`` has changed in
its comments alone since every run before ``5bd938f``, and the change to
``rtl/seq/bk_shot_seq.sv`` since ``1ed11ff`` lies wholly inside its
``ifndef SYNTHESIS`` assertion block. ``dsp`` also lists ``syn/config.mk``,
whose change applies only to rows with a fifth field, and the new
``syn/repair_limits.tcl``, which such rows call.

==================  ===========  ==========================================  ==============================
Block               Run          Changes since the run                       State
==================  ===========  ==========================================  ==============================
``apb``             ``36f9b3a``  comments of the SDC                         routed clean
``axil``            ``71f3f92``  comments of the SDC                         routed clean
``abort_drop``      ``b2e97cb``  comments of the SDC                         routed clean
``dma_join``        ``36f9b3a``  comments of the SDC                         routed clean
``period_track``    ``b2e97cb``  comments of the SDC                         routed clean
``host_taps``       ``243c5ec``  comments of the SDC                         routed clean
``pileup_ambient``  ``0c66a71``  comments of the SDC                         routed clean
``dsp``             ``4566c6a``  comments of the SDC, ``syn/config.mk``      routed clean
                                 and ``syn/repair_limits.tcl``
``xtalk_norm``      ``d4342aa``  comments of the SDC                         routed clean
``peak_nms``        ``d4342aa``  comments of the SDC                         routed clean
``hist``            ``59f5737``  comments of the SDC                         routed clean
``peak_keep``       ``2fddd17``  comments of the SDC                         routed clean
``xtalk_stream``    ``2fddd17``  comments of the SDC                         routed clean
``cordic``          ``71f3f92``  comments of the SDC                         routed clean
``seq``             ``1ed11ff``  assertions of ``bk_shot_seq``               routed clean
``xtalk_control``   ``2153434``  comments of the SDC                         routed clean
``peak_intake``     ``58d6b67``  comments of the SDC                         routed clean
``xtalk_wstore``    ``594cb40``  comments of the SDC                         routed clean
``pileup_live``     ``594cb40``  comments of the SDC                         routed clean
``peak_echo``       ``594cb40``  comments of the SDC                         routed clean
``mfilt``           ``594cb40``  comments of the SDC                         routed clean
``ref_hist``        ``594cb40``  comments of the SDC                         routed clean
``mac``             ``594cb40``  comments of the SDC                         routed clean
``admit``           ``5bd938f``  none                                        routed clean
``host``            ``5bd938f``  none                                        routed clean
``ingress``         ``5bd938f``  none                                        routed clean at 4 channels
``xtalk_batch``     ``e19a936``  none                                        routed clean
``xtalk_issue``     ``5d5ef15``  ``syn/post_route_repair.tcl`` (b)             routed clean
``dma``             ``29f913b``  ``syn/post_route_repair.tcl`` (b)             routed clean
``range``           ``9e7e969``  none                                        routed clean
==================  ===========  ==========================================  ==============================

All 30 blocks have a clean run that counts for the present revision. The
change to ``syn/post_route_repair.tcl`` marked (b) only reads
``POST_ROUTE_HOLD_MARGIN``, which the rows of ``dma`` and ``xtalk_issue``
do not set, so their flow is the one of their runs.

6 Gate-level runs
=================

``make gls`` simulates the 8-channel netlist written by synthesis
(``1_2_yosys.v``) and synthesizes it first when it is missing. The SRAM
macros are simulated by the kit's own models, read from the PDK for the
macros that the netlist instantiates. Their functional form is used
(``FUNCTIONAL`` defined), because the timing form takes its delayed inputs
from specify blocks, which neither simulator runs here.

The runs are listed below.

=====================  =========  ==============================================
Testbench              Tool       Check
=====================  =========  ==============================================
``tb_gls_reset.sv``    Icarus     Reset from unknown state, with the kit's cell
                                  models and ``-gno-specify``. From the third
                                  reset cycle on, ``o_laser_trig``,
                                  ``o_column``, ``o_pready``, ``o_pslverr``,
                                  ``o_axis_tvalid``, ``o_axis_tlast`` and
                                  ``o_irq`` must be known in every cycle, and
                                  ``o_pready`` must be low. After 400 idle
                                  cycles two APB reads must return the reset
                                  values of ``ID`` and ``DITHER``.
``gls_top.py``         Verilator  One top-level test, with the cells replaced
                                  by their Liberty functions and the units kept
                                  as modules. The testbench and environment of
                                  ``dv/top`` run ``test_quiet_scene`` at 8
                                  channels, compare every beat of every column
                                  with the reference model and, at the end, the
                                  counters of every channel and the canceller
                                  weights.
=====================  =========  ==============================================

The netlist names the instances of a generate block with escaped
identifiers, so ``gls_top.py`` rewrites the testbench's monitor paths into
the admission engines before it builds. Its file name keeps it out of the
CI suite, which has no netlist. ``bk_gls_tests.py`` runs the test of
``dv/top`` unchanged and records how many columns and beats it compared.

Yosys converts the netlist for Verilator with the typical Liberty file and
keeps the unit modules. Only the testbench top is public, as in the RTL
builds. Verilation runs on one thread, the C++ model is compiled by two jobs
at ``-O1``, and every process of the build is limited to 10 GB of address
space (``GLS_MEM_GB``), because other jobs share the machine. A converted
netlist newer than the synthesized one, and a Verilator model whose sources
have not changed, are reused by the next run.

Both runs are zero-delay. Verilator simulates two states, so unknown values
are checked only by the Icarus run.

6.1 Results
-----------

The results on the 8-channel netlist of section 4 (revision ``59f5737``),
with the kit's SRAM models, are listed below, from ``make gls``. The netlist
conversion reads the kit's macro model files as black boxes, because Yosys
cannot parse their real-valued timing, and Verilator builds the core models.
The reset check was also run on the netlist of revision ``1c89985``
(section 4) by the Icarus commands of ``make gls`` alone, and passed its 450
checks. The top-level test was not run on that netlist. The netlist of the
present RTL has not been simulated.

=====================  =======================================================
Check                  Result
=====================  =======================================================
Control outputs        pass, 450 checks. Every control output, with
                       ``o_axis_tlast``, is known from the third reset cycle
                       on, ``o_pready`` is low in reset, and both APB reads
                       return their reset values.
Top-level test         pass. ``test_quiet_scene`` ran 3 columns, and all 24
                       beats (3 headers and 21 echo records) were equal to the
                       model, as were the counters and weights read at the
                       end. No target was missed and no echo was reported on
                       a channel without a target.
=====================  =======================================================

The run times at ``59f5737`` are listed below. The run built everything on
a machine of 8 cores beside eight layout blocks and a test run (load average
about 24), and ``/usr/bin/time -v`` gave a peak of 6.16 GB for the whole
``make gls``.

==================================  ============
Step                                Wall time
==================================  ============
Icarus compile and reset run        4 min 57 s
Netlist conversion (Yosys)          6 min 58 s
Verilation, C++ build and test      43 min 10 s
Whole ``make gls``                  55 min 8 s
==================================  ============

7 Status
========

The following checks have not been run or do not yet pass.

* The gate-level top-level test covers ``test_quiet_scene`` only, on the
  netlist of revision ``59f5737`` (section 6.1). The present RTL has not been
  synthesized at 32 or 8 channels or simulated at gate level. The last
  netlists are of ``59f5737`` (both channel counts) and ``1c89985`` (8
  channels), and the README's known issue 23 lists what the present RTL
  changes since.
* Every block passes layout at its present files (section 5.6), but the
  runs are of several revisions, and ``make pnr`` has not been run whole.
* Hold is signed off against 0 ns only, and 26 of the 30 blocks have less
  than the repair's target of 0.2 ns at one corner or both (section 5.4).
* The MAC array holds about 5,900 cells per lane, which is the main reason
  the 8-channel netlist is far above 40,000 cells and why its block runs at
  4 lanes.
* The host-attached variant ``bk_dtof_host`` has never been synthesized or
  timed. ``make synth`` reads only ``rtl/bk_dtof_sensor.f``, so no netlist,
  cell count or static timing exists for ``bk_dtof_host`` at 32 channels,
  and its DMA, export and AXI4-Lite slave are missing from the figures of
  section 4. Its AXI4-Lite slave, ``dma_join`` and DMA are laid out as
  blocks at 8 channels (section 5.1).
