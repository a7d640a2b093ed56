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

The layout build of the release RTL synthesizes as listed below (slow corner,
``make pnr-synth``).

=============================  ============
Figure                         Value
=============================  ============
Cells                          430,671
Registers                      102,393
Register-file macros           194
Cell area                      115,040 um2
Setup slack, layout estimate   +33 ps
=============================  ============

The whole layout build was laid out four times from that netlist, on 8 cores
shared with other jobs. The runs differ only in the hold repair margin
(``HOLD_SLACK_MARGIN``). Each routed every signal net and left no violation in
the router's DRC report. The table lists the slack of each run at its end, in
ps, from ``syn/signoff.tcl`` where the run reached it.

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
=====  ======  ============  ==========  ============  ==========  ===============================

The input ports have a minimum delay of 20 ps while the clock reaches the
registers about 450 ps after the edge at the port, so every input path is
given a chain of hold buffers. Run 1 repaired hold to zero by the estimate of
the global route, and the detailed route left one path 0.89 ps short at BC. A
margin of 20 ps lengthened the input chains until one missed setup by 6.6 ps
(the flow's own final report, since the run was stopped there). With 5 ps
another macro pin missed by 2.56 ps. The setting kept in ``syn/config.mk`` is
the margin of 10 ps of run 4, whose figures are below (``make pnr``).

=============================  ==================================
Figure                         Run 4
=============================  ==================================
Standard cells                 592,937
Register-file macros           194
Cell area                      127,305 um2 (54,494 um2 of macros)
Core area, utilization         290,231 um2, 43.9%
Signal nets, routed            571,013 of 571,013
Router DRC violations          0
Setup slack, WC and BC         +9.01 ps and +597.49 ps
Hold slack, WC and BC          +37.20 ps and +3.35 ps
Flow run time, peak memory     30.7 minutes, 6.8 GB (detailed route)
=============================  ==================================

The power test, replayed on the routed netlist of run 4 (16,991 clocks, no
mismatch, activity on 2,046,091 pins), gives
the power below. The macro figures come from the fake macros' Liberty file,
which charges each macro about 3.1 mW whether it is accessed or not.

=================  ============  ============
Group              Power at WC   Power at BC
=================  ============  ============
Sequential         54.7 mW       87.9 mW
Combinational      4.7 mW        6.6 mW
Clock              29.1 mW       48.6 mW
Macro              625 mW        625 mW
Total              714 mW        768 mW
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

4 Equivalence and gate-level tests
==================================

``make equiv`` proves the routed netlist equal to the RTL of the layout
build. The reference is the flat RTL with the macros as black boxes, compared
at their pins, and the synthesis stages guide the search. Only a proof passes,
and a run that ends without an answer fails. ``EQ_NETLIST`` selects another
netlist. The routed netlist of run 1 in section 3 was proved equal in about
7 minutes, and that of run 4, whose figures section 3 gives, in about 6
minutes.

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

The reset and smoke results were measured on the synthesized netlist of the
release RTL, and the power replay on the routed netlist of run 4.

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
