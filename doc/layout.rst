..
   ==========================================================================
   layout.rst : layout of both builds on IHP SG13G2
   ==========================================================================

=============================
Lullaby-LSTM layout
=============================

Each build is laid out as one flat block from its synthesized netlist. The
design is small enough for a single run of the OpenROAD flow scripts, so it is
not split into units, and the netlist of synthesis is taken as it is, with its
clock gates, TMR copies and both datapath copies. ``make pnr`` lays out both
builds one after the other and ``make pnr-BUILD`` lays out one. The run is
unattended and outside CI.

1. Floorplan
============

The die is sized for a core utilization of 50% and a placement density of
0.62. The two SRAM macros of the candidate pool are placed side by side at the
foot of the core, 100 um apart, with their pins on the upper edge facing the
core (``pnr/macro_place.tcl``). The macro placer had stacked them with their
pin edges facing each other, so the pins of one lay in the halo of the other.
Each macro has a halo of 40 um, and the placement rows are cut 40 um short of
every macro edge, so no standard cell, fill cell or rail lies in the halo. The macros
bring VDD!, VDDARRAY! and VSS! up on Metal4. A grid of Metal5 stripes (2 um
wide at a 20 um pitch) over each macro joins them to the core grid on
TopMetal1. The kit has no tap or end cap cell.

After global placement, every tied input of the macros is cut from its
constant tree and given a tie cell of its own, and every read output with a
load drives one buffer (``sg13g2_buf_4``) that alone drives the net beyond. Both
sit 45 um from the pin, just outside the halo, and are kept from later repairs
(``pnr/macro_pins.tcl``). Synthesis drives the tied pins through trees of
buffers that timing-driven placement turns into trees of buffers and
inverters across the die, whose routed slews broke the limits of the macro
inputs.

The clock tree is built by the flow and runs through the clock-gate cells of
synthesis. The flow repairs setup and hold timing after the clock tree and
after global routing, with a setup margin of 0.4 ns and a hold margin of
0.35 ns, which section 4 explains.
Decap cells break rule M1.b of the kit's sign-off deck, so the rows are filled
with fill cells alone.

2. Checks
=========

``pnr/report.py`` reads the results of a run and fails if one of the checks
in the following table is missed or cannot be read.

==========================  ======================================================  =====================
Check                       Source                                                  Pass
==========================  ======================================================  =====================
Router DRC violations       detailed router metrics                                 0
Nets without wires          routed DEF, nets of two or more pins                    0
Setup and hold slack        OpenSTA on the routed netlist and its SPEF,             >= 0 ns
                            slow and fast corners, propagated clocks
Port delays                 ``syn/lul.sdc``                                         min and max on every
                                                                                    port but ``clk_i``
Macros                      routed DEF                                              2 placed, no cell in
                                                                                    the halo
Macro power grid            routed DEF, special nets                                every supply pin on
                                                                                    its net, Metal5
                                                                                    stripes of VDD and
                                                                                    VSS over each macro
TMR copy flops              routed netlist against the counts of synthesis          none lost
Datapath copy flops         routed netlist against the register record of           equal per copy
                            synthesis
Maximum slew, capacitance   OpenSTA on the routed netlist, both corners, the        no violation,
and fanout                  limits of the cell and macro libraries                  fanout slack >= 0
==========================  ======================================================  =====================

The slow corner is 1.08 V and 125 C, the fast corner 1.32 V and -40 C (SRAM
-55 C). The wires are extracted once with the kit's typical rules, and the same
SPEF is read at both corners.

3. Results
==========

The figures of the layouts of the tree before the last power changes (the
quieted ingest layers and the gated result entries of the fault manager) are
given in the following table. The slacks are the worst of every path group,
with the clock tree propagated and the extracted wires. The limits and slacks
of the routed layouts of tree e3af51d are given in section 4.

======================================  ==============  ==============  ==============
Figure                                  Barrel          End-cap         Pass
======================================  ==============  ==============  ==============
Router DRC violations                   0               0               0
Nets without wires                      0               0               0
Setup slack, slow corner                +0.184 ns       +0.289 ns       >= 0 ns
Hold slack, slow corner                 +0.156 ns       +0.141 ns       >= 0 ns
Setup slack, fast corner                +5.091 ns       +5.205 ns       >= 0 ns
Hold slack, fast corner                 +0.061 ns       +0.068 ns       >= 0 ns
Standard cells, fill excluded           400,088         357,657
Fill cells                              1,110,941       966,266
Clock-gate cells                        740             730
Clock buffers and inverters             11,482          6,430
Flops                                   36,805          34,888
TMR copy flops, routed and synthesized  4,446 / 4,446   4,446 / 4,446   none lost
Datapath copy flops, copy 0 and copy 1  1,544 / 1,544   1,558 / none    as synthesized
Cell area, fill excluded                5.36 mm2        4.93 mm2
Die area                                9.73 mm2        8.82 mm2
Utilization                             58.5%           59.6%
Cells inside a macro halo               0               0               0
Run time of the flow                    106 min         100 min
======================================  ==============  ==============  ==============

In both builds the worst setup path at the slow corner ends in the scrub code
register of the parameter store (``scrub_code_q``), and the worst hold paths
lie at the fast corner. The flow
removed three flops without load from the barrel build (``read_row_q`` of the
candidate pool and two bits of ``emit_high_q`` in the road builder), none of
them a TMR or datapath copy.

Both runs shared the machine with other work at a load average of about 60 on
8 cores, with 3 threads each. The barrel run was stopped by the kernel for
lack of memory during global placement and resumed from the stage before, so
its time is the sum of its stage times. The end-cap time is the wall time of
``make pnr-endcap`` for the flow alone. The peak memory of a stage was 2.9 GB.

4. Limits
=========

The repair before and after global routing works to a margin of 30% on slew
and capacitance (``SLEW_MARGIN`` and ``CAP_MARGIN``), because the routed wires
to the second SRAM macro add load that the estimate before routing does not
see. The tightest limits are the slew limits of the SRAM inputs (0.38 ns at
the fast corner and 0.60 ns at the slow corner) and the fanout limit of 8 of the
cell library. The report fails on any violation at either corner.

The hold margin of 0.35 ns is set for the data inputs (``A_DIN``) of the second
macro, whose drivers sit outside the halo. With a margin of 0.2 ns the barrel
layout of tree e3af51d lost 0.25 ns of hold slack there between the estimate of
global routing and the sign-off timing, and ended at -0.049 ns at the fast
corner.

The routed layouts of tree e3af51d gave the figures in the following table. The
barrel layout is that of ``make pnr-barrel PNR_CORES=3``, whose stages from the
clock tree on were run again at the margin of 0.35 ns, then timed and checked
as the target does. The end-cap figures come from ``make pnr-endcap
PNR_CORES=2``, whose clock tree stage ran at a hold margin of 0.2 ns and whose
global routing ran at 0.35 ns.

================================  ==============  ==============  ==============
Figure                            Barrel          End-cap         Pass
================================  ==============  ==============  ==============
Max slew violations               0               0               0
Max capacitance violations        0               0               0
Worst fanout slack                0               0               >= 0
Router DRC violations             0               0               0
Setup slack, slow corner          +0.251 ns       +0.426 ns       >= 0 ns
Hold slack, slow corner           +0.320 ns       +0.362 ns       >= 0 ns
Setup slack, fast corner          +4.909 ns       +5.013 ns       >= 0 ns
Hold slack, fast corner           +0.084 ns       +0.216 ns       >= 0 ns
Standard cells, fill excluded     426,874         375,490
Utilization                       58.9%           59.1%
================================  ==============  ==============  ==============

A fanout slack of 0 means that the most heavily loaded nets drive exactly 8
pins. The whole barrel flow took 31 min on 3 threads (at the margin of 0.2 ns)
and its stages from the clock tree on took 13 min on 2 threads. The end-cap flow
took 18 min on 2 threads. The peak memory of a stage was 3.8 GB. The sign-off
timing of a build took 10 to 12 min and up to 8.2 GB.

The DRC count is that of the detailed router. The kit's KLayout deck, LVS and
an antenna check of the final layout were not run. Both corners use the one
typical extraction, so the wire delay at the slow corner is not derated.

The setup margin of 0.4 ns is set for the scrub code register of the
parameter store (``scrub_code_q``), whose path met timing at the estimates of
placement and global routing and missed it by 0.297 ns (barrel) and 0.372 ns
(end-cap) in the routed layouts of the tree before the macro hooks.

The layouts of the present RTL ran with the scripts of ``pnr/`` at commit
b2eb44c. The flow of ``make pnr`` ran on 2 threads per build, the two builds
side by side on a machine shared with CI, resumed from macro placement, and the
sign-off timing and ``pnr/report.py`` then ran as the target runs them. The pin
script ``pnr/macro_pins.tcl`` was changed after that commit (commit 298fb8f,
which finds the place beside a macro pin in one procedure), and that change was
not laid out. The layouts pass every check of the report and give the figures
in the following table.

================================  ==============  ==============  ==============
Figure                            Barrel          End-cap         Pass
================================  ==============  ==============  ==============
Max slew violations               0               0               0
Max capacitance violations        0               0               0
Worst fanout slack                0               0               >= 0
Router DRC violations             0               0               0
Nets without wires                0               0               0
Setup slack, slow corner          +0.744 ns       +0.005 ns       >= 0 ns
Hold slack, slow corner           +0.168 ns       +0.314 ns       >= 0 ns
Setup slack, fast corner          +5.236 ns       +5.032 ns       >= 0 ns
Hold slack, fast corner           +0.191 ns       +0.183 ns       >= 0 ns
Standard cells, fill excluded     454,051         398,649
Die area                          10.88 mm2       9.95 mm2
Utilization                       59.6%           59.4%
Tied macro pins, own tie cells    508             524
Macro read outputs buffered       52              52
TMR copy flops, routed            9,231 of 9,231  9,162 of 9,162  none lost
Datapath copy flops, per copy     977 / 977       979 / none      as synthesized
Flow from macro placement on      30 min          28 min
================================  ==============  ==============  ==============

The end-cap setup slack at the slow corner is met by 5 ps. The peak memory of
a stage was 4.1 GB. No ECO or metal change was made, and no script for one is
in the tree.
