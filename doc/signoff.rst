=================================
Stilton-LB Layout and Sign-off
=================================

1 Layout build
==============

The layout build (``rtl/stl_layout.f``) is the default build at 256 member
slots and a 4,096-entry flow table, with every feature, from the same
configuration as the shipped builds. It is laid out whole on the ASAP7 PDK at
575 MHz (1,739 ps) with the stock OpenROAD-flow-scripts, the settings of
``syn/config.mk`` and the constraints of ``syn/stl_top.sdc``. Every input and
output port has a maximum delay of 20% of the period and a minimum delay of
20 ps against ``clk``.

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
to 20 failing endpoints per corner and check, and counts the signal nets that
have no wire.

``syn/signoff.py`` prints the figures of section 3 and fails when a report, a
section of one or a line in it is missing or cannot be read. It also fails
when any limit below is not met:

- no negative setup or hold slack at WC or BC,
- no signal net without routing,
- no violation in the router's DRC report.

Power is reported by OpenROAD's ``report_power`` at each corner, with the
switching activity of the power test (95% hits, one telemetry record per 64
clocks). The test runs on the RTL of the layout build, and its port trace is
replayed on the routed netlist itself (section 4), so every net name matches.
The simulator records the activity of every net of the netlist for the whole
test, configuration included, at the 1,739 ps period. ``syn/activity.py`` then
gives each net's activity to every cell pin on that net, because the activity
file is read pin by pin. It fails when more than 5% of the pins are left
without activity.

3 Results
=========

The layout build of the current RTL synthesizes as listed below (slow
corner, ``make pnr-synth``).

=============================  ============
Figure                         Value
=============================  ============
Cells                          414,974
Registers                      94,018
Register-file macros           194
Cell area                      111,929 um2
Setup slack, layout estimate   +12 ps
=============================  ============

The whole layout build was laid out once, from the RTL before the RAM wrapper
wrote whole macro words (409,814 cells and 167 macros after synthesis), on 8
cores shared with other jobs. The table lists each stage of that run with its
run time, peak memory and the worst slack over both corners at its end.

==================  ============  ===========  ============  ===========
Stage               Run time      Peak memory  Setup slack   Hold slack
==================  ============  ===========  ============  ===========
Floorplan, macros   1 min 24 s    2.6 GB       +36.5 ps      -22.4 ps
Global placement    4 min 35 s    3.5 GB       -281.3 ps     -24.3 ps
Resizing, detail    5 min 26 s    2.7 GB
Clock tree          18 min 49 s   4.6 GB       +0.4 ps       +0.01 ps
Global route        7 min 42 s    4.8 GB       +68.2 ps      +4.9 ps
Detailed route      50 min 52 s   7.4 GB
Fill, final report  58 s          3.0 GB
==================  ============  ===========  ============  ===========

The run took 90 minutes in the flow, after one minute of synthesis, and ended
with an error. The router stopped after six rounds, because its count of
violations no longer fell, and left 17,498 violations, nearly all of them
spacing and end-of-line faults on M4. Of these, 99% lie within 1 um of a
macro, at the M4 pins on the macro edge, and the arrays with most macros (the
source map of the command engine, the telemetry source map and the flow-table
ways) have most of them. The final report then found 1,837 places where nets
touch the metal of other nets, kept no extracted parasitics and stopped, so no
sign-off report was written. A layout of ``stl_tel`` alone from the current
RTL (72,092 cells, 68 macros) with a macro halo of 10 um ended the same way in
17 minutes, with 4,482 violations left, 99% of them at a macro, and 300
touching nets. The layout was therefore not split unit by unit, since the
units that hold macros meet the same fault. No sign-off timing, DRC, power or
equivalence figure of a routed layout exists yet.

The final database of that run was timed per corner with parasitics
estimated from the global route, since none were extracted. Every one of its
490,325 signal nets has a wire. The slack was as follows.

======  ============  ===========
Corner  Setup slack   Hold slack
======  ============  ===========
WC      +63.5 ps      +42.8 ps
BC      +549.0 ps     +5.1 ps
======  ============  ===========

No path failed by this estimate. The closest setup paths run from ``rst`` to
the AXI4-Lite read address register, and the closest hold paths end on the
write data pins of macros.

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
took 5 minutes up to the end of detailed routing. The whole layout build has
not been laid out with this setting, so the figures above for it stand until
``make pnr`` is run again.

The power test, replayed on the synthesized netlist of the current RTL
(16,991 clocks, no mismatch, activity on 1,749,344 pins), gives the power
below at WC. The netlist has no clock tree and no wires yet, so the figures
stand only until the routed layout replaces them. The macro figures come from the fake macros' Liberty
file, which charges each macro about 3.1 mW whether it is accessed or not.

=================  ============
Group              Power at WC
=================  ============
Sequential         51.8 mW
Combinational      2.5 mW
Macro              625 mW
Total              680 mW
=================  ============

4 Equivalence and gate-level tests
==================================

``make equiv`` proves the routed netlist equal to the RTL of the layout
build. The reference is the flat RTL with the macros as black boxes, compared
at their pins, and the synthesis stages guide the search. Only a proof passes,
and a run that ends without an answer fails. ``EQ_NETLIST`` selects another
netlist. The synthesized netlist of the current RTL was proved equal in 26
minutes with a peak of 10 GB. The routed netlist of the whole-layout run in
section 3, whose synthesis left no stages, gave no answer after 30 minutes
(no proof and no difference), so no routed netlist has been proved yet.

``make gates`` runs two top-level tests on the synthesized netlist of the
layout build, with the kit's RVT cell models (without timing) and the macro
model ``dv/macros/fakeregfile_128x64.v``. Every register starts at X.

The reset test runs on the netlist itself. The smoke test runs on the RTL of
the layout build from X, checked by the model, while every port is written to
a trace at each clock edge. The trace is then replayed on the netlist by
``dv/gates/stl_replay_tb.sv``, which compares every output bit that the RTL
run knew, and each data word while its valid was high. The power test is
replayed the same way for its activity. The table gives the results on the
synthesized netlist of the current RTL.

==================  ========================================================  =========================
Test                Check                                                     Result
==================  ========================================================  =========================
``test_reset_x``    every ready, valid and response output of the AXI4-Lite   passed
                    port and every ``tvalid`` and ``tready`` is known during
                    a reset of 4 clocks and in each of the 64 clocks after
``test_smoke``      both smoke tests on the RTL, then the replay              6,025 clocks, no mismatch
``test_power``      the power test on the RTL, then the replay                16,991 clocks, no mismatch
==================  ========================================================  =========================

The smoke test now places its pool of slots 256 to 319 at slot 0 in a build
of 256 slots. The results above were measured when it placed the pool at slot
128 instead, and ``make gates`` has not been run since that change.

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
