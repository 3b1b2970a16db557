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
frontend, with ``BK_SG13G2_MACROS`` defined. Under that define ``bk_ram_1p``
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

========================  =======  ==========================================
Target                    NUM_CH   Steps
========================  =======  ==========================================
``make synth``            32       synthesis, timing at both corners, summary
``make -C syn sta``       32       timing of the existing netlist
``make -C syn report``    32       summary of the existing reports
``make pnr``              8        synthesis to routed layout, layout timing,
                                   summary
========================  =======  ==========================================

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

The figures below were measured by ``make synth`` at ``NUM_CH`` = 32 on
the units then listed in ``rtl/bk_dtof_sensor.f``. Cells are standard
cells, the macros are counted apart, and areas are cell areas from the
typical Liberty files.

================  =========  =======  ======  ======  ===============
Unit              Instances  Cells    Flops   Macros  Cell area (um2)
================  =========  =======  ======  ======  ===============
``bk_admit``      2          90,726   16,454  0       1,686,504
``bk_ingress``    1          78,263   8,242   0       1,142,500
``bk_pileup``     1          42,196   6,311   0       729,400
``bk_host``       1          29,838   5,991   2       505,400
``bk_peak``       1          27,638   2,640   0       392,700
``bk_ref_hist``   1          12,424   2,350   0       249,000
``bk_shot_seq``   1          9,135    1,188   0       137,740
``bk_hist``       2          6,362    664     60      104,738
``bk_dsp_sched``  1          2,757    604     0       55,000
``bk_dtof_core``  1          207      9       0       2,310
``bk_apb_slave``  1          126      0       0       1,200
Total                        299,672  44,453  62      5,006,492
================  =========  =======  ======  ======  ===============

The ``bk_dtof_core`` row holds only the logic outside its units. The netlist
contains no latch. The macros are listed below.

=========================  =====  ==========
Macro                      Count  Area (um2)
=========================  =====  ==========
``RM_IHPSG13_2P_1024x32``  60     15,840,000
``RM_IHPSG13_2P_512x32``   2      301,000
Total                      62     16,141,000
=========================  =====  ==========

The standard cells take 5.01 mm2 and the macros 16.14 mm2.

The slack at each corner is listed below.

======  ================  =============  ===============  ===============
Corner  Worst setup (ns)  Setup failing  Worst hold (ns)  Hold failing
======  ================  =============  ===============  ===============
slow    3.594             0 of 47,423    -0.614           1,528 of 47,423
fast    4.999             0 of 47,423    -0.250           2,062 of 47,423
======  ================  =============  ===============  ===============

A negative hold slack before the clock tree is expected, and the layout run
repairs it. At the slow corner every failing hold check is a macro address
or data input driven straight from a flop. At the fast corner the TDC time
inputs, which go straight into the first flop of each ingress lane, fail as
well.

The worst setup path into each unit at the slow corner is listed below,
with the module of its start and end point.

================  ==========  =================================  =====================================
Unit              Slack (ns)  Start (module)                     End (module)
================  ==========  =================================  =====================================
ports             3.594       ``i_paddr[6]``                     ``o_prdata[5]``
``bk_admit``      4.810       ``o_queued[0]`` (bk_admit_fifo)    ``item_valid_r[1]`` (bk_admit_lane)
``bk_hist``       5.526       ``macro A_DOUT[12]`` (bk_ram_2p)   ``s3_word_r[10]`` (bk_hist_rmw)
``bk_host``       8.093       ``i_paddr[9]``                     ``shadow_ctx[395]`` (bk_host_regs)
``bk_peak``       8.199       ``index_r[0]`` (bk_peak_echo)      ``product_r[30]`` (bk_peak_echo)
``bk_ingress``    8.806       ``marker_shot_r[1]`` (bk_ingress)  ``gate_base_r[12]`` (bk_ingress_lane)
``bk_pileup``     9.233       ``rd_ptr_r[0]`` (bk_dsp_fifo)      ``count_bin_r[8]`` (bk_pileup_live)
``bk_dsp_sched``  9.525       ``bank_r`` (bk_ingress)            ``pair_r[3]`` (bk_dsp_reader)
``bk_shot_seq``   10.381      ``wait_r[21]`` (bk_seq_rate)       ``token_r[20]`` (bk_seq_rate)
``bk_ref_hist``   11.771      ``upd_bank_r`` (bk_ref_hist)       ``count_r[104]`` (bk_ref_hist)
``bk_dtof_core``  13.431      ``start_valid_r`` (bk_peak)        ``flight_bank_r[1]`` (bk_dtof_core)
================  ==========  =================================  =====================================

No path fails setup before placement. The worst is APB read data, which
depends on the address within the access cycle through ``bk_apb_slave``
and the read select of ``bk_host_regs``, and so has only the 40 % of the
period left between the port budgets. The worst internal path runs from
the FIFO of one admission lane through the arbitration in ``bk_admit`` to
another lane within one cycle.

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
SRAM macros             16 ``RM_IHPSG13_2P_1024x32`` and 2
                        ``RM_IHPSG13_2P_512x32`` (about 4.5 mm2), placed by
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

* ``make pnr`` has not been run, so there are no layout figures, and the
  layout summary of ``syn/report.py`` has not been exercised. Only the
  flow's floorplan step has been run with this configuration at 8
  channels. It placed the 18 macros and built the core and macro power
  grid without warnings.
* At 8 channels the netlist measured by ``make -C syn synth NUM_CH=8``
  still has 156,759 standard cells and 18 macros, about four times the
  40,000 cells at which the specification calls for a reduced size or a
  layout unit by unit. The 8-channel size alone therefore does not bring
  the layout within that bound. About 109,000 of these cells are in units
  that do not scale with ``NUM_CH`` (``bk_pileup``, ``bk_peak``,
  ``bk_host``, ``bk_ref_hist``, ``bk_shot_seq`` and ``bk_dsp_sched``).
* The crosstalk canceller, the folded MAC array, the range estimator and
  the host-attached variant were not part of the file list, so their cells
  and paths are missing from the figures above.
* The timing above is before placement and without wire parasitics.
