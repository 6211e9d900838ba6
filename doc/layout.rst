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
0.62. The two SRAM macros of the candidate pool are placed by the macro placer
with a halo of 40 um, and the placement rows are cut 40 um short of every
macro edge, so no standard cell, fill cell or rail lies in the halo. The macros
bring VDD!, VDDARRAY! and VSS! up on Metal4. A grid of Metal5 stripes (2 um
wide at a 20 um pitch) over each macro joins them to the core grid on
TopMetal1. The kit has no tap or end cap cell.

The clock tree is built by the flow and runs through the clock-gate cells of
synthesis. The flow repairs setup and hold timing after the clock tree and
after global routing, with a hold margin of 0.2 ns. Decap cells break rule M1.b of the
kit's sign-off deck, so the rows are filled with fill cells alone.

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
with the clock tree propagated and the extracted wires. A layout of the present
tree reached global routing in both builds and was stopped there, so no routed
figure of it exists.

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

The layout of the tree before the power changes was routed while the slew and
capacitance limits were reported but not checked. Both builds left slew
violations on inputs of the second SRAM macro, whose drivers and tie cells sit
outside the halo. Most of these pins are tied, but address, enable and port-A
data pins are among them. The violations are listed in the following table.
The repair before and after global routing now works to a margin of 30% on
slew and capacitance (``SLEW_MARGIN`` and ``CAP_MARGIN``), and the report fails
on any violation. No layout has been routed with these settings yet.

============================  ======================  ======================
Limit                         Barrel                  End-cap
============================  ======================  ======================
Max slew at the SRAM inputs   124 pins, up to 0.51    18 pins, up to 0.90
                              ns against 0.38 ns      ns against 0.60 ns
Max capacitance               ``B_DOUT[19]``, 0.07    none
                              pF against 0.06 pF
============================  ======================  ======================

The DRC count is that of the detailed router. The kit's KLayout deck, LVS and
an antenna check of the final layout were not run. Both corners use the one
typical extraction, so the wire delay at the slow corner is not derated.
