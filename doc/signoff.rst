=================================
Stilton-LB Layout and Sign-off
=================================

1 Layout build
==============

The layout build (``rtl/stl_layout.f``) is the default build at 256 member
slots and a 4,096-entry flow table, with every feature, from the same
configuration as the shipped builds. It is laid out whole on the ASAP7 PDK at
575 MHz (1,739 ps) with the stock OpenROAD-flow-scripts, the settings of
``syn/config.mk`` and the constraints of ``syn/stl_top.sdc``. The ports are
timed with the budgets of the Stilton-LB Interface Specification, section 13,
against the virtual clocks ``clk_in`` and ``clk_out``, which stand for a
neighbour on the same clock tree.

Every array over 4,096 bits is held in ``fakeregfile_128x64`` register-file
macros, one array word to one macro word (section 5).

2 Flow
======

``make pnr`` runs the steps below in order. Each step is also a make target of
its own, so a step can be rerun on the results of the steps before it.

================  ==========================================================
Target            Step
================  ==========================================================
``pnr-synth``     synthesis of the layout build at the slow corner
``pnr-flow``      floorplan, placement, clock tree, routing and final report
``pnr-activity``  power test on the RTL, replayed on the routed netlist with its activity
``pnr-report``    timing at both corners, routed nets and power (``syn/signoff.tcl``)
``pnr-check``     figures and sign-off limits (``syn/signoff.py``)
``equiv``         equivalence of the routed netlist and the RTL
================  ==========================================================

The flow's own final report gives the worst slack over both corners together
and no hold total, so ``syn/signoff.tcl`` loads the final database with its
extracted parasitics and reports the setup and hold slack of each corner
(WC at 0.63 V and 100 C, BC at 0.77 V and 25 C) on its own. It also lists up
to 20 failing endpoints per corner and check, counts the signal nets that
have no wire, and counts the hold buffers of the layout and the buffers
between each port and its first logic cell.

Before the clock tree is built, ``clk`` is ideal and carries the WC insertion
delay as its network latency, so the port paths reach registers that are
clocked about as late as they will be after the tree. Clock tree synthesis
makes every clock propagated, the virtual ones too, and a propagated clock
loses its network latency. The latencies of ``clk_in`` and ``clk_out`` are
therefore source latencies. The constraints that the flow writes after the
clock tree (``4_cts.sdc``) and at its end (``6_final.sdc``) keep both source
latencies, and ``clk`` is propagated in them without a network latency.

One constraint file serves both corners, so inputs are timed against the WC
insertion delay and outputs against the BC one at both corners. Input hold at
BC and output hold at WC are thus checked against a neighbour edge about
200 ps away from that of a real neighbour. ``syn/signoff.tcl`` therefore times
every port again at each corner with both virtual clocks at the insertion
delay of that corner (``latency_wc`` or ``latency_bc`` of the constraints), as
a constraint file per corner would.

An output must hold until 20 ps after the clock edge at the neighbour, which
is a minimum output delay of -20 ps. The hold repair of the flow works on the
placement estimate, which puts the clock tree at the output registers about
60 ps later at BC than extraction of the routed layout does, so an output
that the repair sees as met can miss hold after routing (run 15 in section
3.5). ``syn/output_hold.tcl`` therefore runs after clock tree synthesis. It
repairs hold once more with the minimum output delay lowered by a further
70 ps and then puts the constraint back, so only the outputs get the extra
padding. The sign-off checks the routed layout against the constraint itself.

``syn/signoff.py`` prints the figures of section 3 and fails when a report, a
section of one or a line in it is missing or cannot be read. It also fails
when any limit below is not met:

- no negative setup or hold slack at WC or BC,
- no negative setup or hold slack at a port with the insertion delay of the
  corner on both virtual clocks,
- no signal net without routing,
- no violation in the router's DRC report.

Power is reported by OpenROAD's ``report_power`` at each corner, with the
switching activity of the power test (95% hits, one telemetry record per 64
clocks). The test runs on the RTL of the layout build, and its port trace is
replayed on the routed netlist itself (section 4), so every net name matches.
The simulator records the activity of every net of the netlist for the whole
test, configuration included, at the 1,739 ps period. Only the test's run with
the block ALONE (``test_power.test_power``) is recorded, and its second run,
with the state sync ACTIVE, is left out. ``syn/activity.py`` then
gives each net's activity to every cell pin on that net, because the activity
file is read pin by pin. It fails when more than 5% of the pins are left
without activity.

3 Results
=========

The layout build of the release RTL synthesizes as listed below with the port
timing of section 1 (slow corner, ``make pnr-synth``).

=============================  ============
Figure                         Value
=============================  ============
Cells                          429,568
Registers                      102,393
Register-file macros           194
Cell area                      114,892 um2
Setup slack, layout estimate   +11 ps
=============================  ============

The whole layout build was laid out six times, on 8 cores shared with other
jobs. Runs 1 to 4 timed every port against ``clk`` itself and differ only in
the hold repair margin (``HOLD_SLACK_MARGIN``). They were laid out from one
netlist, which synthesis gave 430,671 cells and +33 ps. Runs 5 and 6 keep the
margin of 10 ps and time the ports against virtual clocks, each from its own
synthesis. Run 5 had one virtual clock at 450 ps for every port, and run 6 has
the two virtual clocks of the Stilton-LB Interface Specification, section 13.
Each run routed every signal net and left no violation in the router's DRC
report. The table lists the slack of each run at its end, in ps, from
``syn/signoff.tcl`` where the run reached it.

=====  ======  ============  ==========  ============  ==========  ===============================
Run    Margin  WC setup      WC hold     BC setup      BC hold     Outcome
=====  ======  ============  ==========  ============  ==========  ===============================
1      0 ps    +29.95        +25.80      +606.78       -0.89       one macro write-data pin misses
                                                                   hold at BC
2      20 ps   -6.60                                               the hold chain of
                                                                   ``s_lookup_tvalid`` misses setup
3      5 ps    +14.96        +32.48      +580.84       -2.56       one macro read-address pin
                                                                   misses hold at BC
4      10 ps   +9.01         +37.20      +597.49       +3.35       every limit met
5      10 ps   +166.06       +50.19      +577.76       -60.83      outputs miss hold at BC
6      10 ps   +141.02       +38.91      +532.56       +4.48       every limit met
=====  ======  ============  ==========  ============  ==========  ===============================

In runs 1 to 4 the input ports had a minimum delay of 20 ps while the clock
reached the registers about 450 ps after the edge at the port, so every input
path was given a chain of hold buffers. Run 1 repaired hold to zero by the
estimate of the global route, and the detailed route left one path 0.89 ps
short at BC. A margin of 20 ps lengthened the input chains until one missed
setup by 6.6 ps (the flow's own final report, since the run was stopped
there). With 5 ps another macro pin missed by 2.56 ps. The margin of 10 ps of
run 4 is the setting kept in ``syn/config.mk``.

Run 5 cut the input chains to at most 5 buffers, but its single latency held
the outputs at BC to a neighbour edge at 450 ps while the tree reached the
output registers after 273 to 289 ps there. Hold repair worked on the estimate
after the clock tree, and the routed tree reached the registers about 40 ps
earlier at BC than that estimate (242 to 314 ps against 279 to 358 ps), so
ports such as ``m_event_tdata[50]`` missed hold by up to 60.83 ps (-4,903.81
ps in total). Run 6 gives the outputs the BC insertion delay and meets every
limit. With both virtual clocks at the insertion delay of each corner, its
worst port slacks are +201.34 ps (setup) and +47.37 ps (hold) at WC, and
+732.56 ps and +4.48 ps at BC.

The release constraints were laid out again to the end of global routing,
which gave exactly the standard cells of run 4. The table compares its
buffers with those of runs 5 and 6. A port buffer count takes in the buffers
that the flow puts on the ports, and the parentheses hold the number of ports
with any buffer and the longest chain.

=======================  =====================  ===================  ===================
Figure                   Release constraints    Run 5                Run 6
=======================  =====================  ===================  ===================
Standard cells           592,937                526,925              522,655
Hold buffers             82,196                 16,549               13,380
Input port buffers       7,062 (426, 28)        756 (425, 5)         426 (418, 4)
Output port buffers      205 (201, 2)           1,365 (200, 9)       226 (201, 3)
=======================  =====================  ===================  ===================

With the release constraints 55,610 hold buffers lay in the logic between
``rst`` and the registers, against 3,917 in run 6. These are not port
buffers, because they lie behind the inverters of the reset tree or behind
the first logic cell. The figures of run 6 are below (``make pnr``).

=============================  ==================================
Figure                         Run 6
=============================  ==================================
Standard cells                 522,655
Register-file macros           194
Cell area                      121,860 um2 (54,494 um2 of macros)
Core area, utilization         289,882 um2, 42.0%
Signal nets, routed            502,419 of 502,419
Router DRC violations          0
Setup slack, WC and BC         +141.02 ps and +532.56 ps
Hold slack, WC and BC          +38.91 ps and +4.48 ps
Flow run time, peak memory     16.6 minutes, 6.5 GB (detailed route)
=============================  ==================================

The power test, replayed on the routed netlist of run 6 (16,991 clocks, no
mismatch, activity on 1,908,487 pins), gives the power below. The macro
figures come from the fake macros' Liberty file, which charges each macro
about 3.1 mW whether it is accessed or not.

=================  ============  ============
Group              Power at WC   Power at BC
=================  ============  ============
Sequential         54.7 mW       88.0 mW
Combinational      4.4 mW        6.3 mW
Clock              30.0 mW       50.2 mW
Macro              625 mW        625 mW
Total              714 mW        770 mW
=================  ============  ============

An earlier RTL of this release, before the RAM wrapper wrote whole macro
words, was laid out without the macro pin setting below. Its detailed route
stopped after 50 minutes with 17,498 violations, 99% of them M4 spacing and
end-of-line faults within 1 um of a macro, so no sign-off report was written.

The faults at the macros were traced on a test layout of four
``fakeregfile_128x64`` macros joined by registered logic (3,047 cells), laid
out with the settings of ``syn/config.mk``. Every signal pin of the macro is a
24 nm square of M4 on one edge, 24 nm from the macro's own M4 supply stripes
and 76 nm from its M4 blockage. Where the router entered a pin by a via from
M5, the via's M4 enclosure and the minimum-area patch that it needed reached
the stripes or the blockage. Of the 835 macro pins of the test layout, 226
were entered by a via and 120 of these had a violation beside them, against 2
of the 609 pins entered on M4 from outside. Moving each macro so that its pins
lay midway between M5 tracks did not stop the vias.

``syn/config.mk`` therefore runs ``syn/macro_pins.tcl`` after the power grid
(``POST_PDN_TCL``). It blocks M5 and V4 along every pin edge of each macro,
72 nm to either side of the pins and clear of the M5 supply straps, so the
router enters every pin on M4 from outside the macro. With M5 alone blocked,
the router still dropped vias onto some clock pins. The table lists the
violations that the router left in each trial. Every trial ran to the end of
detailed routing on 3 cores (4 for ``stl_tel``, with a 10 um halo) shared
with other jobs.

==================  ================================================  ==========  =============
Layout              Setting                                           Violations  Routing time
==================  ================================================  ==========  =============
Test, 4 macros      none                                              319         5 min 22 s
Test, 4 macros      macros moved to put the pins between M5 tracks    69          1 min 8 s
Test, 4 macros      M5 blocked over the pin edges                     2           34 s
Test, 4 macros      ``syn/macro_pins.tcl``                            0           5 s
``stl_tel``         none                                              6,445       22 min 38 s
``stl_tel``         M5 blocked over the pin edges                     64          1 min 21 s
``stl_tel``         ``syn/macro_pins.tcl``                            0           51 s
==================  ================================================  ==========  =============

The ``stl_tel`` layout without the setting was run again for the table, from
the same netlist, and left 6,445 violations where the earlier run had left
4,482. With the setting, the ``stl_tel`` layout had every net routed and no
violation in the router's own check of the routed database, and the flow
took 5 minutes up to the end of detailed routing. The whole layout build was then laid out with
this setting, as listed above.

3.1 Flowlet mode and the forced scan slot
-----------------------------------------

The RTL with flowlet mode and the forced scan slot (commit 8bc596c) was laid
out once more with the constraints and settings of run 6 (run 7). Its
synthesis gave 447,690 cells, 105,957 registers and 198 register-file macros,
four more than before because the pool counter banks hold a ninth group, and
+30.8 ps by the layout estimate (``make pnr-synth``). The figures of the
routed layout are listed below (``make pnr``).

=============================  ==================================
Figure                         Run 7
=============================  ==================================
Standard cells                 544,881
Register-file macros           198
Cell area                      125,951 um2 (55,617 um2 of macros)
Core area, utilization         298,493 um2, 42.2%
Signal nets, routed            524,238 of 524,238
Router DRC violations          0
Setup slack, WC and BC         +130.05 ps and +538.13 ps
Hold slack, WC and BC          +37.60 ps and +3.38 ps
Ports at each corner's figure  setup +140.97 ps and hold +85.87 ps at WC,
                               setup +738.13 ps and hold +25.03 ps at BC
Hold buffers                   15,692
Flow run time, peak memory     37.1 minutes, 6.4 GB (detailed route)
=============================  ==================================

The power test, with its flowlet pool, replayed on the routed netlist of run 7
in 24,976 clocks without a mismatch, gives the power below.

=================  ============  ============
Group              Power at WC   Power at BC
=================  ============  ============
Sequential         56.8 mW       91.3 mW
Combinational      5.5 mW        8.1 mW
Clock              30.8 mW       51.6 mW
Macro              638 mW        638 mW
Total              731 mW        789 mW
=================  ============  ============

The routed netlist of run 7 was proved equal to the RTL (``make equiv``, 198
macros compared at their pins), and the synthesized netlist passed ``make
gates`` (reset from X, smoke replay of 6,025 clocks without a mismatch).

3.2 Connection limits
---------------------

The RTL with connection limits (commit 2713b90) was laid out twice. Its
synthesis gave 489,091 cells, 111,982 registers and 217 register-file macros,
19 of them the live count store, and +11 ps by the layout estimate (``make
pnr-synth``). Run 8 kept the constraints and settings of run 7. It met every
limit but hold at BC, where one macro address pin of the telemetry unit missed
by 3.32 ps and two telemetry registers by about 1 ps, with 11,427 hold buffers.
Its routed clock tree reached the registers after 398 to 524 ps at WC and 251
to 323 ps at BC, so run 9 took insertion delays of 460 ps and 290 ps into the
constraints and a hold margin of 20 ps. The figures of run 9 are listed below
(``make pnr``).

=============================  ==================================
Figure                         Run 9
=============================  ==================================
Standard cells                 673,655
Register-file macros           217
Cell area                      142,690 um2 (60,954 um2 of macros)
Core area, utilization         325,328 um2, 43.9%
Signal nets, routed            652,582 of 652,582
Router DRC violations          0
Setup slack, WC and BC         +104.80 ps and +554.73 ps
Hold slack, WC and BC          +52.93 ps and +10.34 ps
Ports at each corner's figure  setup +113.78 ps and hold +108.48 ps at WC,
                               setup +724.73 ps and hold +54.96 ps at BC
Hold buffers                   92,661
Clock tree at the registers    417 to 568 ps at WC, 258 to 344 ps at BC
=============================  ==================================

The power test, with its flowlet and limited pools, replayed on the routed
netlist of run 9 in 25,360 clocks without a mismatch, gives the power below.

=================  ============  ============
Group              Power at WC   Power at BC
=================  ============  ============
Sequential         59.9 mW       96.4 mW
Combinational      6.3 mW        9.1 mW
Clock              32.2 mW       53.7 mW
Macro              699 mW        699 mW
Total              798 mW        859 mW
=================  ============  ============

The synthesized netlist of run 9 passed ``make gates`` (reset from X and the
smoke replay), and the routed netlist was proved equal to the RTL (``make
equiv``, 217 macros compared at their pins).

3.3 ECN load key
----------------

The RTL with the ECN load key was laid out twice. Run 10 (commit 33a3dc6)
kept the insertion delays of run 9 and took a hold margin of 15 ps, between
the 10 ps of run 8 and the 20 ps of run 9. It met every limit with 49,410 hold
buffers, about half of the 92,661 of run 9, so the margin of 15 ps was kept.
Its routed clock tree reached the registers after 441 to 560 ps at WC and 263
to 339 ps at BC, so run 11 took insertion delays of 500 ps and 300 ps into the
constraints. Run 11 was made on the final RTL (commit 9ae5f1c), which adds the
stored valid bit of a forwarded injected write to the RTL of run 10. The
figures of both runs are listed below (``make pnr``).

=============================  ==========================  ==========================
Figure                         Run 10                      Run 11
=============================  ==========================  ==========================
Standard cells                 695,921                     703,827
Register-file macros           217                         217
Cell area                      149,592 um2                 149,952 um2
Core area, utilization         349,795 um2, 42.8%          349,795 um2, 42.9%
Signal nets, routed            675,920 of 675,920          679,492 of 679,492
Router DRC violations          0                           0
Setup slack, WC and BC         +173.32 ps, +538.26 ps      +113.09 ps, +536.00 ps
Hold slack, WC and BC          +32.17 ps, +1.19 ps         +49.18 ps, +8.19 ps
Insertion delays taken         460 ps and 290 ps           500 ps and 300 ps
Ports, setup and hold at WC    +192.95 ps, +66.66 ps       +113.09 ps, +96.67 ps
Ports, setup and hold at BC    +708.26 ps, +35.25 ps       +736.00 ps, +35.91 ps
Hold buffers                   49,410                      51,744
Clock tree at the registers    441 to 560 ps at WC,        420 to 537 ps at WC,
                               263 to 339 ps at BC         267 to 330 ps at BC
Power at WC and BC             811 mW, 881 mW              811 mW, 880 mW
=============================  ==========================  ==========================

The power of run 11 comes from the power test, with its flowlet, limited and
ECN-keyed pools, replayed on the routed netlist in 33,501 clocks without a
mismatch. The register-file macros take 699 mW of it at both corners. The
synthesized netlist of run 11 passed ``make gates`` (reset from X and the
smoke replay of 6,205 clocks). The equivalence check of its routed netlist
(``make equiv``) had not ended after 1,380 s of its 5,400 s budget when the
work on this release stopped, so run 11 is not proved equal to the RTL.

3.4 State sync
--------------

The RTL with the state sync was laid out four times with the constraints and
settings of run 11. Run 12 was made on the first RTL with the state sync
(commit 19fcfb6). Its power replay first failed, because the replay bench
left the sync ports of ``stl_top`` open, so ``s_sync_tvalid`` read X on the
netlist. The bench and the port trace now carry the sync ports, and the
replay of run 12 then had no mismatch. Runs 13 to 15 were made on the final
RTL (commit 47ee350), which adds the first-location hit of the selector, the
walk stall, the counted SYNC event losses, the walk pacing and the emitter's
stop at a role change. Run 13, at the placement density of 0.55 used so far,
ended its global route with congestion (18,211 tracks over on 13,465 gcell
edges). Run 14 took a density of 0.50 and met every limit. Run 15, at 0.46,
finished its flow with no router DRC violation and a setup slack of +80.11 ps
at WC, and was stopped in its power replay, so 0.50 was kept. A run at commit 4abdc5d was stopped in its
last step when the RTL changed. The figures of runs 12 and 14 are listed
below (``make pnr``).

=============================  ==========================  ==========================
Figure                         Run 12                      Run 14
=============================  ==========================  ==========================
Standard cells                 714,850                     715,161
Register-file macros           237                         237
Cell area                      156,931 um2                 157,601 um2
Core area, utilization         365,261 um2, 43.0%          366,927 um2, 43.0%
Placement density              0.55                        0.50
Signal nets, routed            690,553 of 690,553          700,655 of 700,655
Router DRC violations          0                           0
Setup slack, WC and BC         +143.23 ps, +533.79 ps      +143.91 ps, +543.21 ps
Hold slack, WC and BC          +44.00 ps, +4.79 ps         +42.59 ps, +6.73 ps
Ports, setup and hold at WC    +143.23 ps, +81.50 ps       +175.87 ps, +94.16 ps
Ports, setup and hold at BC    +733.79 ps, +33.90 ps       +743.21 ps, +30.61 ps
Hold buffers                   56,405                      58,236
Clock tree at the registers    449 to 523 ps at WC,        477 to 554 ps at WC,
                               274 to 325 ps at BC         292 to 349 ps at BC
Power at WC and BC             876 mW, 945 mW              877 mW, 947 mW
Flow run time                  16.5 minutes                12.7 minutes
=============================  ==========================  ==========================

The synthesis of the final RTL gave 563,784 cells, 130,425 registers and 237
register-file macros, 18 of them the sync record queue, and +9 ps by the
layout estimate (``make pnr-synth``). The power of each run comes from the
power test at an ALONE block, with its flowlet, limited and ECN-keyed pools,
replayed on the routed netlist in 33,509 clocks without a mismatch, and the
register-file macros take 764 mW of it at both corners. The routed netlist of
run 14 was proved equal to the RTL (``make equiv``, 237 macros compared at
their pins, in about four minutes), and the synthesized netlist of the final
RTL passed ``make gates`` (reset from X and the smoke replay of 6,221 clocks).
Run 12 was not checked for equivalence.

3.5 Output hold at the specified insertion delays
-------------------------------------------------

The constraints of runs 1 to 14 gave the outputs a minimum delay of +20 ps
and the virtual clocks the insertion delays of run 10 (500 ps and 300 ps).
An output hold of 20 ps after the edge is a minimum output delay of -20 ps,
and the constraints now take the insertion delays of the Stilton-LB
Interface Specification, section 13 (520 ps and 320 ps). Against these
figures the outputs of run 14 would have missed hold at BC by about 9 ps.
The RTL was also changed, so that the restamp pass and an abandoned walk keep
the scan pacing. Three runs were made with the new constraints and the
settings of run 14.

Run 15 (commit a518374) met output hold at BC by +33.8 ps on the placement
estimate after the clock tree, and missed it by 12.37 ps after routing, on
109 of 346 outputs (worst ``m_sync_tdata[80]``). The estimate put the clock
at that output's register at 361 ps, and extraction of the routed layout at
299 ps. Run 16 was stopped in its floorplan when the RTL changed. Run 17
(commit a7fca31, the RTL of this release) adds the output hold hook of
section 2 and meets every limit. Its figures are listed below (``make pnr``).

=============================  ==========================
Figure                         Run 17
=============================  ==========================
Standard cells                 721,552
Register-file macros           237
Cell area                      157,477 um2
Core area, utilization         366,535 um2, 43.0%
Placement density              0.50
Signal nets, routed            698,945 of 698,945
Router DRC violations          0
Setup slack, WC and BC         +121.61 ps, +493.25 ps
Hold slack, WC and BC          +47.79 ps, +1.63 ps
Ports, setup and hold at WC    +121.61 ps, +94.50 ps
Ports, setup and hold at BC    +693.25 ps, +18.44 ps
Hold buffers                   55,689
Clock tree at the registers    432 to 559 ps at WC,
                               257 to 352 ps at BC
Power at WC and BC             877 mW, 946 mW
Flow run time                  12.7 minutes
=============================  ==========================

The output hold hook added 1,122 hold buffers on the paths of 300 outputs
after the clock tree. The synthesis of the RTL gave 561,809 cells and 130,427
registers, and +79 ps by the layout estimate (``make pnr-synth``). The routed
netlist of run 17 was proved equal to the RTL (``make equiv``, 237 macros
compared at their pins, in about two minutes). The power of run 17 comes from the power test
at an ALONE block replayed on the routed netlist in 33,509 clocks without a
mismatch.

4 Equivalence and gate-level tests
==================================

``make equiv`` proves the routed netlist equal to the RTL of the layout
build. The reference is the flat RTL with the macros as black boxes, compared
at their pins, and the synthesis stages guide the search. Only a proof passes,
and a run that ends without an answer fails. ``EQ_NETLIST`` selects another
netlist. The routed netlists of runs 1, 4, 5 and 6 in section 3 were each
proved equal, in 5 to 7 minutes.

``make gates`` runs two top-level tests on the synthesized netlist of the
layout build, with the kit's RVT cell models (without timing) and the macro
model ``dv/macros/fakeregfile_128x64.v``. Every register starts at X.

The reset test runs on the netlist itself. Only the handshake inputs and the
bus transfers of the test are driven, so every other input stays X. The test
reads BUILD to find the sweep bound, 2^max(BKT_W, SLOT_W) + 64 clocks
(Stilton-LB Interface Specification, section 11), and reads STATUS.INIT_DONE
once the three readies of the sweep have risen. The smoke test runs on the RTL
of the layout build from X, checked by the model, while every port is written
to a trace at each clock edge. The trace is then replayed on the netlist by
``dv/gates/stl_replay_tb.sv``, which compares every output bit that the RTL
run knew, and each data word while its valid was high. The power test is
replayed the same way for its activity. The table gives the results on the
synthesized netlist of the current RTL.

==================  ========================================================  =========================
Test                Check                                                     Result
==================  ========================================================  =========================
``test_reset_x``    every ready, valid and response output of the AXI4-Lite   passed, 641 clocks, the
                    port and every ``tvalid`` and ``tready`` is known and     sweep readies high from
                    low in a reset of 4 clocks, then known in each clock      clock 512 of 576
                    until 64 clocks past the sweep bound, the bus readies
                    are high from the first clock, ``s_lookup_tready``,
                    ``s_tel_tready`` and ``s_sync_tready`` rise within the
                    bound, and no decision, event or sync record leaves
``test_smoke``      both smoke tests on the RTL, then the replay              6,221 clocks, no mismatch
``test_power``      the power test on the RTL, then the replay                16,991 clocks, no mismatch
==================  ========================================================  =========================

The reset and smoke results were measured on the synthesized netlist of the
current RTL with the constraints of section 1, and the power replay on the
routed netlist of run 6.

5 RAM macros
============

``stl_ram_1r1w`` maps each array over 4,096 bits to a grid of
``fakeregfile_128x64`` macros. Each macro word holds one array word, padded
with zeros, and every write covers the whole macro word under a full mask. The
wrapper captures the read data in the clock after each read and gives the
captured word until the next read. A read of the word written at the same
edge takes the write data from a bypass register. The wrapper therefore needs
no more of the macro than a registered read one clock after ``ren_in`` and a
write of whole words.

The simulation model ``dv/macros/fakeregfile_128x64.v`` was checked against
the macro's Liberty file (``lib/NLDM/fakeregfile_128x64.lib`` of the ASAP7
platform). The table below lists what was compared.

========================  =======================================  ================
Item                      Liberty file                             Model
========================  =======================================  ================
``rclk``, ``wclk``        clock inputs                             same
``ren_in``, ``wen_in``    inputs, set up to ``rclk`` and ``wclk``  same
``raddr_in``              7 bits, read address                     same
``waddr_in``              7 bits, write address on ``wclk``        same
``wdata_in``              64 bits, write data on ``wclk``          same
``wmask_in``              64 bits, written on ``wclk``             bit write mask
``rdata_out``             64 bits, rising edge of ``rclk``         registered read
Read latency              output arc from the ``rclk`` edge        one clock
========================  =======================================  ================

The Liberty file says nothing of the output while ``ren_in`` is low, of a read
and a write of one word at the same edge, or of the meaning of the mask. The
model turns its output X after a clock without a read and returns X in the
written bits of a colliding read. The platform's own behavioural model of the
macro has other pins (one address and ``ce_in``) and also drives X when it is
not read. The RAM unit tests compare the wrapper with the behavioural array
through this model, so a wrapper that relied on a held output would fail them.
