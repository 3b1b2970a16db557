.. ============================================================================
.. synthesis.rst : synthesis, static timing and layout set-up
.. ============================================================================

====================================
Synthesis and timing (IHP SG13G2)
====================================

1 Flow
======

``bk_dtof_sensor`` is synthesized for IHP SG13G2 by the stock OpenROAD flow
scripts with the platform ``ihp-sg13g2``. One configuration
(``syn/config.mk``) and one constraint file (``syn/constraint.sdc``) serve
both the full 32-channel synthesis and the 8-channel layout. The channel
count reaches the top level as the parameter ``NUM_CH``, and the make
variable of the same name selects it.

Yosys reads the sources named in ``rtl/bk_dtof_sensor.f`` through its slang
frontend, with ``BK_SG13G2_MACROS`` defined. That list includes the core list
``rtl/bk_dtof_core.f`` with ``-f``, and ``syn/config.mk`` expands one level of
such nesting. Under that define ``bk_ram_1p``
and ``bk_ram_2p`` tile their arrays with the SRAM macros of the kit, whose
Liberty views Yosys treats as black boxes. The flow refuses any inferred
memory above 4,096 bits, so a RAM that escapes the wrappers stops the run.
Synthesis is hierarchical and keeps every module, which gives the cell
count of each unit directly. Yosys runs with ``-noabc``, which leaves its
generic ABC pass out of synthesis, because with that pass adders have been
seen to become slow ripple chains in this flow. The flow's own ABC step
then maps the netlist to cells.

Static timing is run by OpenSTA inside ``openroad`` on the synthesized
netlist, at both corners, before any placement. Wires carry no parasitics
at this point, so the figures are optimistic by the wire delay that layout
adds.

The make targets are listed below. Every build product is written under
``build/syn``, in one folder per channel count.

================================  =======  ==========================================
Target                            NUM_CH   Steps
================================  =======  ==========================================
``make synth``                    32       synthesis, timing at both corners, summary
``make -C syn synth NUM_CH=8``    8        the same at 8 channels
``make -C syn sta``               32       timing of the existing netlist
``make -C syn report``            32       summary of the existing reports
``make pnr``                      8        synthesis to routed layout, layout timing,
                                           summary
================================  =======  ==========================================

The summary is printed by ``syn/report.py`` and kept in
``build/syn/reports/ihp-sg13g2/bk_dtof_sensor/ch<NUM_CH>/summary.txt``. It
lists cells, flops and macros per unit, the macro area and, for each corner,
the worst setup and hold slack, the worst path into each unit and the ten
worst paths overall, each with the module of its start and end point. A
missing report or report section makes the script fail. The synthesis
summary also fails when setup is not met at either corner or when the
netlist contains a latch.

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

The clock and port budgets of ``syn/constraint.sdc`` are listed below.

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

The TDC die, the APB master and the stream sink are each assumed to launch
and capture on flops clocked by ``i_clk`` and to use at most 70 % of the
period on their own side, which leaves 30 % outside the block at each port.
A port-to-port path, such as APB read data that depends on the address in
the same cycle, therefore has 40 % of the period inside the block. The
minimum delays of 0 ns stand for a neighbouring flop that changes right
after the clock edge, so every port is also a hold check. The setup
uncertainty covers clock jitter and the skew that is unknown before the
clock tree is built. The hold margin of 0.2 ns is added by the flow's hold
repair (``HOLD_SLACK_MARGIN``), so the constraint itself keeps only 0.05 ns.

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

4 Results
=========

The figures below were measured by ``make synth`` (``NUM_CH`` = 32) and by
``make -C syn synth NUM_CH=8`` on the units listed in ``rtl/bk_dtof_core.f``.
Cells are standard cells, the macros are counted apart, and areas are cell
areas from the typical Liberty files. Neither netlist contains a latch, and
no inferred memory exceeded the limit of 4,096 bits.

4.1 Cells and macros
--------------------

The totals at both channel counts are listed below.

============================  ===========  ==========
Quantity                      32 channels  8 channels
============================  ===========  ==========
Standard cells                698,585      485,533
Flops                         73,967       45,887
SRAM macros                   63           19
Standard cell area (mm2)      10.14        6.67
Macro area (mm2)              16.41        4.68
Timing endpoints              77,012       46,904
============================  ===========  ==========

The cells and flops of each unit are listed below. The ``mac`` row combines
``bk_mfilt`` and ``bk_mac_arb`` with the ``bk_mac_array`` inside it, and the
``bk_dtof_core`` row holds only the logic outside the units.

================  =====  =======  ======  =======  ======  ===============
Unit              Inst   Cells    Flops   Cells    Flops   Macros
                         (32)     (32)    (8)      (8)     (32 / 8)
================  =====  =======  ======  =======  ======  ===============
``mac``           2      206,871  9,053   206,764  9,053   0 / 0
``bk_xtalk``      1      159,466  15,888  88,173   9,528   1 / 1
``bk_admit``      2      92,883   16,454  24,864   4,478   0 / 0
``bk_ingress``    1      66,800   8,178   17,403   2,202   0 / 0
``bk_peak``       1      50,369   4,268   50,357   4,268   0 / 0
``bk_host``       1      46,297   8,910   26,261   5,214   2 / 2
``bk_pileup``     1      42,572   6,311   41,196   6,311   0 / 0
``bk_ref_hist``   1      13,578   2,350   13,578   2,350   0 / 0
``bk_shot_seq``   1      10,005   1,276   9,912    1,276   0 / 0
``bk_hist``       2      6,626    664     3,904    592     60 / 16
``bk_dsp_sched``  1      2,790    606     2,793    606     0 / 0
``bk_dtof_core``  1      202      9       202      9       0 / 0
``bk_apb_slave``  1      126      0       126      0       0 / 0
Total                    698,585  73,967  485,533  45,887  63 / 19
================  =====  =======  ======  =======  ======  ===============

The MAC array has 32 lanes at either channel count, so ``mac`` keeps its
size, and it holds 187,551 cells of its own. ``bk_peak``, ``bk_pileup``,
``bk_ref_hist``, ``bk_shot_seq`` and ``bk_dsp_sched`` do not depend on
``NUM_CH`` either. Of the units that scale, ``bk_host`` loses 20,036 cells
and 3,696 flops from 32 to 8 channels, nearly all of them in the context
registers of ``bk_host_regs``.

The weight store of the canceller (``bk_xtalk_wstore``) is built from flops
on purpose and holds 16 weights of 16 bits per channel. It is listed below.

==============  ============  ======  =======  ===============
Channels        Weight bits   Flops   Cells    Cell area (um2)
==============  ============  ======  =======  ===============
32              8,192         8,480   79,826   1,210,000
8               2,048         2,312   10,646   219,000
==============  ============  ======  =======  ===============

The flops beyond the weight bits are one written flag per channel and the
256-bit read register. The two read ports account for most of the cells.

The macros are listed below.

=========================  ===========  ==========  ===========================
Macro                      Count (32)   Count (8)   Area (um2, 32 / 8)
=========================  ===========  ==========  ===========================
``RM_IHPSG13_2P_1024x32``  61           16          16,104,000 / 4,224,000
``RM_IHPSG13_2P_512x32``   2            3           301,000 / 452,000
Total                      63           19          16,405,000 / 4,676,000
=========================  ===========  ==========  ===========================

Besides the 60 histogram macros and the two of the record buffer, the
regressor store of the canceller takes one ``RM_IHPSG13_2P_1024x32`` at 32
channels (1,024 words of 24 bits) and one ``RM_IHPSG13_2P_512x32`` at 8
channels.

4.2 Timing
----------

The slack at each corner is listed below.

========  ======  ================  ===============  ===============  ===============
Channels  Corner  Worst setup (ns)  Setup failing    Worst hold (ns)  Hold failing
========  ======  ================  ===============  ===============  ===============
32        slow    -48.392           1,250 of 77,012  -0.611           1,595 of 77,012
32        fast    -10.041           1,159 of 77,012  -0.249           2,123 of 77,012
8         slow    -48.392           1,250 of 46,904  -0.614           827 of 46,904
8         fast    -10.041           1,159 of 46,904  -0.250           1,007 of 46,904
========  ======  ================  ===============  ===============  ===============

Every failing setup endpoint starts at the single flop ``s4_valid_r`` of
``bk_mac_array`` and ends at an output accumulator of the array (``o_lane``,
``o_sum``, ``o_tag`` or ``o_valid``). That flop drives about 3,500 cell
inputs, mostly the enables of the lane and sum accumulators. Before placement the flow has built no buffer tree for it, so the
net from the flop has a fanout of 1,952 and the inverter that ABC added has
1,594, and the two stages alone take 60.8 ns at the slow corner. The logic
between them and the accumulators takes less than 3 ns. With that flop's
paths cut, the worst path at the slow corner starts at a ``first`` bit of
``s4_ctl_r`` in the same array and fails by 3.381 ns, for the same reason.
The 8-channel netlist was also timed once after the flow's electrical
repair (``repair_design``, which inserted 2,500 buffers on 17,364 nets over
their fanout limit). Its worst setup slack at the slow corner was then
+3.240 ns, on the canceller path listed below, so no MAC path failed.
Section 6 gives the fix.

A negative hold slack before the clock tree is expected, and the layout run
repairs it. At the slow corner every failing hold check is a macro address
or data input driven straight from a flop, in ``bk_hist``, ``bk_host`` (the
record buffer) and ``bk_xtalk`` (the regressor store). At the fast corner
the TDC time inputs, which go straight into the first flop of each ingress
lane, fail as well.

The worst setup path into each unit at the slow corner is listed below,
with the module of its start and end point, at 32 channels. The last
column gives the slack of the worst path into the same unit at 8 channels.

================  ==========  =================================  =====================================  =========
Unit              Slack (ns)  Start (module)                     End (module)                           8 ch (ns)
================  ==========  =================================  =====================================  =========
``mac``           -48.392     ``s4_valid_r`` (bk_mac_array)      ``o_lane[718]`` (bk_mac_array)         -48.392
``bk_xtalk``      2.556       ``macro A_DOUT[0]`` (bk_ram_2p)    ``step_err_r[7]`` (bk_xtalk_batch)     3.240
ports             3.445       ``i_paddr[3]``                     ``o_prdata[0]``                        3.854
``bk_admit``      4.701       ``o_queued[1]`` (bk_admit_fifo)    ``item_valid_r[3]`` (bk_admit_lane)    4.947
``bk_hist``       5.503       ``macro A_DOUT[13]`` (bk_ram_2p)   ``s3_word_r[22]`` (bk_hist_rmw)        5.678
``bk_host``       7.317       ``i_paddr[8]``                     ``shadow_chan[641]`` (bk_host_regs)    8.248
``bk_ingress``    8.085       ``marker_shot_r[1]`` (bk_ingress)  ``span_base_r[14]`` (bk_ingress_lane)  9.652
``bk_peak``       8.222       ``index_r[0]`` (bk_peak_echo)      ``product_r[31]`` (bk_peak_echo)       8.222
``bk_pileup``     9.263       ``rd_ptr_r[0]`` (bk_dsp_fifo)      ``count_bin_r[1]`` (bk_pileup_live)    9.194
``bk_shot_seq``   9.571       ``o_ctx_cur[0]`` (bk_host_regs)    ``token_r[76]`` (bk_seq_rate)          9.530
``bk_dsp_sched``  9.978       ``bank_r`` (bk_ingress)            ``pair_r[6]`` (bk_dsp_reader)          10.899
``bk_ref_hist``   11.820      ``upd_bin_r[0]`` (bk_ref_hist)     ``count_r[259]`` (bk_ref_hist)         11.820
``bk_dtof_core``  13.434      ``start_valid_r`` (bk_peak)        ``flight_bank_r[1]`` (bk_dtof_core)    13.267
================  ==========  =================================  =====================================  =========

Apart from the MAC array, the worst internal path runs from the regressor
store through the error step of the adaptation batch, and APB read data
follows with the 40 % of the period left between the port budgets. At 8
channels the worst path into ``bk_host`` runs from ``i_axis_tready`` to a
drop counter of ``bk_host_regs`` instead.

5 Layout set-up
===============

``make pnr`` runs the same configuration and SDC with ``NUM_CH`` = 8 through
the flow's ``finish`` target. The flow itself stops on any unrouted net.
The routed layout is then timed with its extracted parasitics and
propagated clocks at both corners, with no exception, and the layout fails
on any negative setup or hold slack or any router DRC violation.

The settings that only the layout uses are listed below.

======================  ===================================================
Setting                 Value
======================  ===================================================
Core                    40 % utilisation, square, 20 um inside the die
SRAM macros             16 ``RM_IHPSG13_2P_1024x32`` and 3
                        ``RM_IHPSG13_2P_512x32`` (about 4.7 mm2), placed by
                        the flow
Macro power             Metal5 stripes over each macro pick up its Metal4
                        ``VDD!``, ``VDDARRAY!`` and ``VSS!`` bars and meet
                        the TopMetal1 core stripes (``syn/pdn.tcl``)
Hold repair margin      0.2 ns
Fill                    ``sg13g2_fill_1`` and ``sg13g2_fill_2`` only,
                        because the decap cells break rule M1.b of the
                        kit's DRC deck
======================  ===================================================

The utilisation is low because the macros and their halos take most of the
core. The macro grid is defined for the orientations R0, R180, MX and MY,
in which the supply bars stay vertical under the Metal5 stripes. A macro
turned by 90 degrees would get no grid.

6 Status
========

The following checks have not been run or do not yet pass.

* Setup failed before placement at both channel counts in the first
  synthesis, on the enable net of ``s4_valid_r`` in ``bk_mac_array`` alone
  (section 4.2). The array now loads a valid and a first flop per lane from
  stage 3, each marked keep so that synthesis does not merge the copies.
  ``make synth`` on the changed RTL at 32 channels gave 694,297 cells and
  74,040 flops, a worst setup slack of +1.927 ns (slow) and +4.910 ns (fast)
  with no failing endpoint, and hold of -0.611 ns and -0.249 ns before the
  clock tree. Its worst path runs from the canceller's rate store into the
  error step of the adaptation batch, and the worst MAC path (+4.392 ns)
  is now a multiplier. The tables of section 4 are from the first
  synthesis, and the 8-channel synthesis has not been repeated.
* ``make pnr`` has not been run, so there are no layout figures, and the
  layout summary of ``syn/report.py`` has not been exercised. Only the
  flow's floorplan step has been run with this configuration at 8
  channels, before the canceller and the MAC array were added, when it
  placed 18 macros.
* At 8 channels the netlist has 485,533 standard cells and 19 macros, about
  twelve times the 40,000 cells at which the specification calls for a
  reduced size or a layout unit by unit. About 325,000 of these cells are
  in units that do not scale with ``NUM_CH`` (``mac``, ``bk_peak``,
  ``bk_pileup``, ``bk_ref_hist``, ``bk_shot_seq`` and ``bk_dsp_sched``),
  and the MAC array alone holds 187,551.
* The range estimator and the host-attached variant are not part of
  ``rtl/bk_dtof_sensor.f``, so their cells and paths are missing from the
  figures above.
* The timing above is before placement and without wire parasitics.
