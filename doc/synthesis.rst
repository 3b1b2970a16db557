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

The figures below were measured by ``make synth`` (``NUM_CH`` = 32) on the
units listed in ``rtl/bk_dtof_core.f``, with the zoom pass and the range
estimator, at the revision before the interpolated window placement of the
planner and the lost-column count of the sequencer (both small, in
``bk_peak_echo``, ``bk_peak_plan``, ``bk_shot_seq`` and ``bk_host_regs``).
Cells are standard cells, the macros are counted apart, and areas are cell
areas from the typical Liberty files. The netlist contains no latch, and no
inferred memory exceeded the limit of 4,096 bits. The 8-channel synthesis
has not been repeated for this release. Its last figures (485,533 cells,
45,887 flops, 19 macros) predate the MAC fanout fix and the zoom path.

4.1 Cells and macros
--------------------

The totals at 32 channels are listed below.

============================  ===========
Quantity                      32 channels
============================  ===========
Standard cells                901,545
Flops                         90,506
SRAM macros                   65
Standard cell area (mm2)      12.87
Macro area (mm2)              16.71
Timing endpoints              93,644
============================  ===========

The cells and flops of each unit are listed below. The ``mac`` row combines
``bk_mfilt`` and ``bk_mac_arb`` with the ``bk_mac_array`` inside it, and the
``core glue`` row holds only the logic outside the units.

================  =====  =======  ======  ======
Unit              Inst   Cells    Flops   Macros
================  =====  =======  ======  ======
``mac``           2      208,829  9,141   0
``bk_xtalk``      1      158,108  15,906  1
``bk_ingress``    1      147,256  11,252  0
``bk_host``       1      102,741  12,751  2
``bk_admit``      2      91,873   16,454  0
``bk_peak``       1      82,394   9,151   0
``bk_pileup``     1      52,803   8,334   0
``bk_range``      1      19,662   2,276   2
``bk_ref_hist``   1      14,531   2,350   0
``bk_shot_seq``   1      10,736   1,362   0
``bk_hist``       2      6,578    664     60
``bk_dsp_sched``  1      5,648    848     0
core glue         1      260      17      0
``bk_apb_slave``  1      126      0       0
Total                    901,545  90,506  65
================  =====  =======  ======  ======

The zoom path added about 207,000 cells to the previous release's 694,297.
Most of it is in the ingress lanes, which hold three window regions each,
in the context copies of ``bk_host`` (walk table, zoom radius and channel
offsets in every context), in the planner and zoom detection of ``bk_peak``,
in the ambient store of ``bk_pileup`` and in ``bk_range``.

The weight store of the canceller (``bk_xtalk_wstore``) is built from flops
on purpose and holds 16 weights of 16 bits per channel (8,192 bits at 32
channels). The macros are listed below.

=========================  =====  ==========
Macro                      Count  Area (um2)
=========================  =====  ==========
``RM_IHPSG13_2P_1024x32``  61     16,104,000
``RM_IHPSG13_2P_512x32``   2      301,000
``RM_IHPSG13_1P_512x64``   2      300,000
Total                      65     16,705,000
=========================  =====  ==========

Besides the 60 histogram macros and the two of the record buffer, the
regressor store of the canceller takes one ``RM_IHPSG13_2P_1024x32``, and the
echo lists of the range estimator take two ``RM_IHPSG13_1P_512x64``.

4.2 Timing
----------

The slack at each corner is listed below.

========  ======  ================  =============  ===============  ===============
Channels  Corner  Worst setup (ns)  Setup failing  Worst hold (ns)  Hold failing
========  ======  ================  =============  ===============  ===============
32        slow    +2.169            0 of 93,644    -0.623           1,680 of 93,644
32        fast    +4.369            0 of 93,644    -0.250           2,212 of 93,644
========  ======  ================  =============  ===============  ===============

A negative hold slack before the clock tree is expected, and the layout run
repairs it. The failing hold checks are macro address and data inputs driven
straight from flops (histogram engines, record buffer, regressor store and
echo lists) and, at the fast corner, the TDC time inputs that go straight
into the first flop of each ingress lane.

The worst setup path into each unit at the slow corner is listed below,
with the module of its start and end point.

================  ==========  ==================================  ======================================
Unit              Slack (ns)  Start (module)                      End (module)
================  ==========  ==================================  ======================================
ports             2.169       ``i_paddr[2]``                      ``o_prdata[8]``
``bk_xtalk``      2.454       ``macro A_DOUT[0]`` (bk_ram_2p)     ``step_err_r[7]`` (bk_xtalk_batch)
``bk_admit``      4.323       ``o_queued[1]`` (bk_admit_fifo)     ``item_valid_r[3]`` (bk_admit_lane)
``mac``           4.414       ``s1_b_r[485]`` (bk_mac_array)      ``s2_prod_r[990]`` (bk_mac_array)
``bk_range``      5.344       ``macro A_DOUT[57]`` (bk_ram_1p)    ``cand_r[518]`` (bk_range_emit)
``bk_hist``       5.491       ``macro A_DOUT[12]`` (bk_ram_2p)    ``s3_word_r[5]`` (bk_hist_rmw)
``bk_peak``       6.749       ``count_r[2]`` (bk_peak_echo)       ``group_f_r[13]`` (bk_peak_plan)
``bk_host``       6.760       ``i_paddr[2]``                      ``gate_r[997]`` (bk_host_regs)
``bk_ingress``    7.249       ``marker_shot_r[1]`` (bk_ingress)   ``region_base_r[31]`` (bk_ingress_lane)
``bk_dsp_sched``  8.910       ``beat_in[52]`` (bk_dsp_reader)     ``moment_r[22]`` (bk_dsp_ref)
``bk_pileup``     9.344       ``rd_ptr_r[0]`` (bk_dsp_fifo)       ``entry_total_r[1][16]`` (bk_pileup_live)
``bk_shot_seq``   9.419       ``o_ctx_cur[0]`` (bk_host_regs)     ``token_r[76]`` (bk_seq_rate)
``bk_ref_hist``   11.537      ``upd_bin_r[0]`` (bk_ref_hist)      ``count_r[136]`` (bk_ref_hist)
core glue         13.843      ``o_per_done`` (bk_range_emit)      ``flight_info_r[54]`` (bk_dtof_core)
================  ==========  ==================================  ======================================

The worst internal path runs from the regressor store through the error
step of the adaptation batch, and APB read data follows with the part of the
period left between the port budgets. The one-flop fanout fault of the MAC
array found in the previous release's first netlist (section 6) no longer
appears.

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

* The first synthesis of the previous release failed setup before
  placement on the enable net of ``s4_valid_r`` in ``bk_mac_array`` alone.
  The array now loads a valid and a first flop per lane from stage 3, each
  marked keep so that synthesis does not merge the copies, and the tables
  of section 4 meet setup at both corners.
* The 8-channel synthesis has not been repeated for this release.
* ``make pnr`` has not been run, so there are no layout figures, and the
  layout summary of ``syn/report.py`` has not been exercised. Only the
  flow's floorplan step has been run with this configuration at 8
  channels, before the canceller and the MAC array were added, when it
  placed 18 macros.
* At 8 channels the last netlist had 485,533 standard cells and 19 macros,
  about twelve times the 40,000 cells at which the specification calls for
  a reduced size or a layout unit by unit. Most of it is in units that do
  not scale with ``NUM_CH``, and the MAC array alone held 187,551.
* The host-attached variant is not part of ``rtl/bk_dtof_sensor.f``, so
  its DMA, AXI4-Lite slave and export are missing from the figures above.
* The timing above is before placement and without wire parasitics.
