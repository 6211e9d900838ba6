..
   ==========================================================================
   power.rst : power estimate of Lullaby-LSTM
   ==========================================================================

===============================
Lullaby-LSTM power estimate
===============================

The power of both builds is estimated on the synthesized netlist with the
activity of a gate-level run of the top-level test ``throughput``. The figures
are given by ``make power``, which runs outside CI. The routed netlist, with its
clock tree and extracted wires, is estimated in the same way by
``make power-routed-BUILD`` (section 4).

1. Targets
==========

The requirements set the limits of the following table.

====================================  ===========  ==================================
Figure                                Limit        Condition
====================================  ===========  ==================================
Energy per 32-hit road, barrel build  50 nJ        roads back to back
Idle power, either build              0.4 mW       configured and enabled, no hits,
                                                   scrubber at its reset interval
====================================  ===========  ==================================

The requirements name no corner. The figures are compared with the limits at
the typical corner (``sg13g2_stdcell`` typ, 1.20 V, 25 C, with the SRAM's typ
Liberty), because a power limit without a corner is read at nominal supply and
room temperature, as a datasheet quotes it. The slow corner (1.08 V, 125 C),
at which synthesis closes timing, is printed beside it. It draws less dynamic
power at its lower supply and about four times the leakage of the typical
corner, so neither corner bounds the other.

2. Method
=========

The test ``throughput`` (seed 21) runs on the netlist of the build with the
kit's cell models and the SRAM macro's model, without timing. The netlist takes
the place of the RTL when the testbench is compiled with ``LUL_GATE_LEVEL``. The
fault hooks of the testbench reach inside the RTL and are left out of this
build. A window monitor, bound into the testbench, dumps two windows of the run
as VCD.

2.1 Testbench settings
----------------------

The parameter load over I2C takes most of the run before the windows, and it
runs at gate level because the netlist has no back door into the parameter
banks. The power run therefore shortens the two phases of an I2C data bit from
32 to 24 cycles (SCL low) and 12 cycles (SCL high) with the plusargs
``I2C_LOW_CYCLES`` and ``I2C_HIGH_CYCLES``, which the testbench reads in the
gate-level build only. START, STOP and the bus-free time keep their 32 cycles.
The target takes a level after 4 stable cycles and drives SDA 16 cycles after
SCL falls, so the low phase leaves it 8 cycles of margin and the high phase is
three times its filter. The testbench refuses phases below 24 and 12 cycles.
This is a testbench setting for the power run only and no bus rate of the
interface.

The judged windows are taken with the plusarg ``STEADY_LINES``, which holds
the hit lines of a layer at zero while its valid bit is low, as the interface
asks of a sender. Without it the testbench drives those lines at random, as in
every other test. The idle window is therefore run a second time without the
plusarg, and its figure is printed beside the judged one and is not judged.

2.2 Windows
-----------

The windows are counted in decision words, so they fall on the same traffic
with the shorter bits. They are set as the following table shows, with the
cycles at which they open, as measured on the RTL and on the netlist.

=======  ==================================  ===============  =============  =============
Window   Opens                               Length           Barrel         End-cap
=======  ==================================  ===============  =============  =============
idle     40 cycles after the 60th word       500 cycles       cycle 191,625  cycle 207,552
roads    at the handshake of the 90th word   10 road periods  cycle 202,189  cycle 225,801
=======  ==================================  ===============  =============  =============

With the full bit length the idle window of the barrel run opened at cycle
326,825.

The idle window follows the fixed-rate roads of the test, once they have
drained. The block is configured and enabled, and the scrubber runs at its
reset interval. The monitor fails the run if a hit or an I2C edge falls into
the window. The roads window lies in the phase in which roads enter as fast as
the candidate pool takes them (words 61 to 160, of which the test measures
the rate on words 81 to 140). It holds 10 whole road periods, and the run ends
with it. The monitor also fails the run if the testbench has counted an error
when the roads window closes.

The judged run asks the testbench to hold the hit lines of layers without a
valid input steady (plusarg ``STEADY_LINES``), as the interface asks of a
sender. ``make power-BUILD`` then runs the idle window a second time with
random data on those lines, which ``make power-random-BUILD`` also runs alone,
and prints its idle power beside the judged one. The testbench of this tree
does not read ``STEADY_LINES`` yet, so both runs drive random data, their idle
dumps are equal and the summary says so.

The dump is opened with the idle window, because a dump opened at the start of
the run and switched off until the first window was seen to slow the whole
gate-level run about fourfold.
One dump holds both windows, and ``dv/power/vcd_window.awk`` cuts it into one
file per window.

2.3 Power analysis
------------------

OpenSTA reads the netlist with the Liberty of both corners as two scenes, the
constraints of synthesis and the dump of each window, and reports power by
unit and by flop at each corner. The energy per road is the power of the roads
window times its length over the roads in it. The register groups are summed
from the entries of single flops, whose internal power holds the power drawn
at their clock pins. ``dv/power/power.py`` prints the figures beside their limits
and fails if a window, a report or a figure is missing. A figure over its limit
is printed as missed and does not fail the run.

The netlist has ideal clocks, so no clock-tree buffer is counted, and no wire
capacitance is extracted.

3. Results
==========

The figures of ``make power`` with the clock gates of every unit, before the
empty ingest layers were quieted (section 3.1), are given in the following
table.

==============================  ============  ============  ========  ============  ============
Figure                          Barrel, typ   End-cap, typ  Limit     Barrel, slow  End-cap, slow
==============================  ============  ============  ========  ============  ============
Energy per road                 152.9 nJ      176.8 nJ      50 nJ     122.4 nJ      141.5 nJ
Idle power                      6.49 mW       6.53 mW       0.4 mW    5.23 mW       5.24 mW
of which leakage in the units   0.055 mW      0.049 mW                0.226 mW      0.202 mW
==============================  ============  ============  ========  ============  ============

Both limits are still missed, the energy per road by a factor of three and the
idle power by a factor of 16. The gating took the idle power from 75.8 mW to
6.5 mW and the energy per road from 354.6 nJ to 152.9 nJ (barrel, typical
corner, same windows). The end-cap build has no energy limit, and its figure is
printed for comparison. Note that the leakage at the slow corner alone takes
more than half of the idle limit.

The power is shared among the units at the typical corner as the following
table shows. The MAC array and activation rows hold both copies of the barrel
build.

=========================  ==========  ==========  ===========  ===========
Unit                       Barrel,     Barrel,     End-cap,     End-cap,
                           road nJ     idle uW     road nJ      idle uW
=========================  ==========  ==========  ===========  ===========
``lul_mac_array``          87.5        6.9         89.2         3.6
``lul_ingest``             14.9        4,434.1     28.9         4,442.9
``lul_activation``         12.0        1.2         12.0         0.6
``lul_param_store``        11.6        241.8       12.6         254.0
``lul_fault_manager``      10.5        142.3       11.5         141.1
``lul_road_builder``       7.6         105.4       8.0          106.0
top level                  4.5         1,175.9     8.4          1,190.9
``lul_sequencer``          3.5         219.6       4.8          222.0
``lul_candidate_queue``    0.3         40.4        0.4          40.2
``lul_i2c_target``         0.3         88.2        0.6          88.2
``lul_regfile``            0.2         21.9        0.2          22.0
``lul_output``             0.1         15.4        0.1          15.5
=========================  ==========  ==========  ===========  ===========

The energy per road is now set by the MAC arrays, whose multipliers and adder
trees switch for every product of both copies. Operand isolation of idle lanes
and of the bias row is not built. The idle power is held by the ingest and the
top level. Their largest register groups are the voted crossing counter, open
pointer and span (about 0.36 mW together), which count every crossing, and
the control state of the 32 layers (0.07 mW). Nearly half of the idle power is
switching power (2.9 of 6.5 mW), which the report does not break down by net;
the clock net to some 740 clock-gate cells and the free-running counters are
the likely share, and the clock net is estimated here without a tree.

3.1 Idle power of the ingest layers
-----------------------------------

The testbench drives random data on the hit lines while their valid inputs are
low, as the interface allows. Most of the idle power of the ingest and of the
top level was drawn by these lines. The SECDED encoders and acceptance compares
of all 32 layers switched with them, and synthesis had placed some 1,000
buffers and inverters for their fan-out in the top level. The encoders and the
head compares of an empty layer are now isolated, and its 17 clock gates sit
behind four (architecture description, section on the ingest).

The change was measured with ``make power-barrel`` (idle window) and with
``make power-reset-barrel``, whose window lies before the parameter load with
the hit lines driven the same way, on the netlists before and after the change.
The figures of the following table are at the typical corner. The other units
are the parameter store, the fault manager, the MAC arrays and the activation
units, which were not changed. The idle window before the change is that of
the unit table above.

=========================  ==============  ==============  ==============  ==============
Unit                       Idle window,    Idle window,    Reset window,   Reset window,
                           before, uW      after, uW       before, uW      after, uW
=========================  ==============  ==============  ==============  ==============
``lul_ingest``             4,434.1         1,948.5         4,330.8         1,882.2
top level                  1,175.9         162.5           1,173.7         163.1
``lul_sequencer``          219.6           220.0           212.8           213.5
``lul_road_builder``       105.4           106.2           105.1           105.9
``lul_i2c_target``         88.2            88.2            126.1           126.1
``lul_candidate_queue``    40.4            40.3            40.7            40.7
``lul_regfile``            21.9            21.9            23.1            23.1
``lul_output``             15.4            15.4            15.3            15.3
other units                392.2           391.9           379.0           379.1
total, typical corner      6.49 mW         3.00 mW         6.41 mW         2.95 mW
total, slow corner         5.23 mW         2.55 mW         5.12 mW         2.47 mW
=========================  ==============  ==============  ==============  ==============

The idle limit of 0.4 mW is still missed by a factor of seven. The acceptance
compares still take the hit lines of an empty layer directly, because gating
them with the valid input put the push path 1.3 ns past the clock in synthesis.
A netlist with them gated gave 2,239 uW in the reset window (ingest 1,262 uW),
so about 0.6 mW is left there for a gating that keeps the push path short. The
largest remaining register groups are the voted span, closed pointer and
crossing counter (355 uW together), which load at every crossing, the refresh
counter and the reset synchronizer (65 uW), and the record register of the
sequencer (56 uW), which stays without a gate. Every clock-gate cell that still
sees the free clock draws about 1.2 uW. The energy per road of the barrel build
fell from 152.9 nJ to 141.5 nJ at the typical corner in the same run.

The changes of the MAC array, the fault manager and the parameter store were
measured with ``make power-barrel`` alone, on the same windows (idle window at
cycle 191,625, roads window at cycle 202,189). The typical-corner figures are
compared with those of the table above in the following table.

=========================  ==========  ==============  ==========  ==========
Unit                       Road nJ,    Road nJ,        Idle uW,    Idle uW,
                           before      after           before      after
=========================  ==========  ==============  ==========  ==========
``lul_mac_array``          87.5        87.5            6.9         6.9
``lul_activation``         12.0        12.1            1.2         1.2
``lul_param_store``        11.6        11.2            241.8       193.4
``lul_fault_manager``      10.5        5.6             142.3       142.0
whole block                152.9       147.5           6,490       6,388
=========================  ==========  ==============  ==========  ==========

The MAC trees add their product rows without sign extension, each result-buffer
entry of the fault manager has a gate of its own, the scrubber timer is split
into two voted halves of which only the lower one moves, and the write-back
encoder is fed only on a single-bit error. The result-entry gates take 4.9 nJ
off the fault manager. The MAC arrays did not move. A road of 32 steps of 8
issues and a head fills nearly all of the 259 cycles of its period, so there is
little idle work to isolate, and the trees' sign change saves no measurable
energy. The remaining idle power of the fault
manager is the refresh of the committed h and c, every 64 cycles in that
netlist (80 uW), and
the next group in the parameter store is the scrubber's code register, which is
clocked at every read (20 uW). Note that the ingest moved by 91 uW with no change
of its RTL, which gives the spread between two netlists of one design.

3.2 This tree
-------------

With the carry-save lane groups of section 3.3, the runs of ``make power`` and
``make power-random-BUILD`` on this tree give the figures of the following
table (same windows, synthesized netlist).

===============  ============  ============  ==============  ============  ============
Figure           Barrel, typ   End-cap, typ  Limit           Barrel, slow  End-cap, slow
===============  ============  ============  ==============  ============  ============
Energy per road  116.5 nJ      122.8 nJ      50 nJ (barrel)  93.3 nJ       98.7 nJ
Idle power       0.831 mW      0.836 mW      0.4 mW          0.861 mW      0.840 mW
===============  ============  ============  ==============  ============  ============

Both limits are missed. The MAC arrays take 70.7 nJ of the barrel road against
their budget of 21 nJ. Of the lines of the energy budget only the ingest and
the top-level buffers are met, and the clock tree is not counted on this
netlist. The ingest
draws 0.485 mW of the idle power, of which the voted crossing counter takes
95 uW. The shared tick (83 uW) and the reset synchronizer (31 uW) come next.
The random-line figure equals the judged one for the reason given in section
2.2. The routed netlist of this tree was not measured, so the figures of
section 4 belong to an older tree.

3.3 MAC array alone
-------------------

The MAC arrays take most of the energy of a road, so they were measured alone
with ``make power-unit-mac_array``, which runs outside CI. The target
synthesizes the MAC array by itself at the slow corner (constraints
``syn/lul_unit.sdc``), with the lane and adder-tree modules kept, so that their
cells can be counted. A small testbench issues the steps of 16 roads of the
accuracy generator with the trained weights (``dv/tests/cases/weights.hex``),
two slots in turn, 8 issues a step and one for the head, as the sequencer does
under full traffic. The lane inputs of every step come from the fixed-point
model of the cell (``dv/power/lul_mac_operands.py``). The run covers 3,229
cycles with 3,224 issues after 32 bundles of warm-up. It runs on the RTL and
on the netlist, and the target fails unless both give the same sums. OpenSTA
then reads the dump at the typical corner, and the figures are given per issue,
which is one product per lane. Note that a lane of the unit netlist is not
optimized across its module border as it is in the netlist of the whole block.

The tree before the change formed a full product in every lane, registered the
48 products and summed each lane group of 12 in the next stage. The variants of
the following table were measured, each with the same target on a copy of the
RTL. Only the last was built. The third keeps a sum and a carry word of 19 bits
for each lane, the last reduces the rows of a whole lane group to one pair of
words before the register.

=========================================  ==========  ==========  ==========  ==========
Variant                                    Lane, pJ    Tree, pJ    Unit, pJ    Unit slack
=========================================  ==========  ==========  ==========  ==========
Product by synthesis (before)              2.754       4.376       184.0       +2.64 ns
Booth rows, product added in the lane      2.670       4.419       180.1       +0.83 ns
Booth rows, carry-save words per lane      2.61        6.83        186.9       +1.43 ns
Booth rows, carry-save words per tree      1.06        15.2        142.3       +1.39 ns
=========================================  ==========  ==========  ==========  ==========

A lane is counted with its registers: the weight register and, before the
change, the product register. A tree is counted with everything between the
lane registers and the gate sum that is not in a lane, which after the change
takes the carry-save tree of the lane group, its register of two words and the
final adder. The unit column is the whole MAC array of one copy, the stage
registers and rotation included. The slack is that of the unit netlist at the
slow corner without wires.

Before the change, the registers of a lane took 1.75 pJ of its 2.75 pJ, and
the 864 product flops alone 52 pJ of the 184 pJ of an issue, because they load
in nearly every cycle under full traffic. Booth rows of the held activation take
the multiplier from 1.00 to 0.90 pJ, but carry-save registers per lane add more
flops than they save adders. Reducing a whole lane group to two words before the
register leaves 192 register bits where there were 864 and takes the unit from
184.0 to 142.3 pJ per issue (23%), so that change was built. The full adders
move from the accumulate stage into the multiply stage. To keep their time, the
12 lane inputs are recoded from their registers, the late h7 select acts on
digits, and the lane shifts of the rotation are held once per input. A first
form with one set of shifts and the select ahead of the recoding missed the
clock in the unit netlist by 0.32 ns. The built form meets it with 1.39 ns to
spare. A per-lane conversion of the weights to sign and
magnitude was not measured and is not built.

For the two copies of the barrel build, 257 issues a road give 94.6 nJ before
and 73.1 nJ after, on these unit netlists. Synthesis of the whole barrel build
gives a worst slack of +0.050 ns by its layout estimate (+0.001 ns before). In
its netlist view no endpoint of a MAC array fails, but 26 endpoints of the
sequencer and the parameter store miss by up to 0.655 ns (15 by up to 0.018 ns
before), on paths from the candidate queue and the parameter port whose RTL
did not change. On this tree ``make synth`` gives +0.031 ns (barrel) and
+0.006 ns (end-cap) by the layout estimate. In the netlist view 3 endpoints of
the barrel build miss by up to 0.045 ns and 38 of the end-cap build by up to
0.391 ns, all in the ingest, the sequencer and the parameter store. Section 3.2
gives the power of the whole block after the change.

Operand isolation of the stages of the activation unit was not built. Those
stages take their operands from registers that hold while their valid is low,
and the unit drew 12.0 nJ of a road and 1.2 uW in idle for both copies (section
3). No unit run of the activation unit was made.

4. Routed netlist
=================

``make power-routed-BUILD`` repeats the method of section 2 on the netlist of
``make pnr-BUILD`` (``6_final.v``), which it does not lay out again. The test,
seed, plusargs and windows are those of the synthesized netlist. The method
differs in three points:

- The routed netlist is flat and holds the clock tree, the hold and repair
  buffers and the tie cells of the layout. Fill cells and antenna diodes are
  left out of it.
- The power analysis reads the SPEF of the layout at both corners and times
  the clocks as propagated, so the clock-tree cells and the wire capacitance
  of every net are counted. The SPEF comes from the one typical extraction.
- The units are summed from the cells of the flat netlist by their names. The
  cells of the clock tree carry no unit and are given in a row of their own.

``dv/power/power.py`` also prints how many pins took their activity from the
dump, as the analysis reports it.

The figures of both builds are given in the following table beside those of
their synthesized netlists. Every pin of the routed netlist took its activity
from the dump in both windows.

==============================  ============  ============  ============  ============  ========
Figure                          Barrel,       Barrel,       End-cap,      End-cap,      Limit
                                routed        synthesized   routed        synthesized
==============================  ============  ============  ============  ============  ========
Energy per road, typ            272.4 nJ      152.9 nJ      354.4 nJ      176.8 nJ      50 nJ (barrel)
Idle power, typ                 21.84 mW      6.49 mW       23.27 mW      6.53 mW       0.4 mW
Energy per road, slow           220.1 nJ      122.4 nJ      285.7 nJ      141.5 nJ
Idle power, slow                17.67 mW      5.23 mW       18.78 mW      5.24 mW
==============================  ============  ============  ============  ============  ========

The share of the units of the barrel build at the typical corner is given in
the following table.
The row of the layout's own buffers holds the input, repair and hold buffers
that the flow placed at the top level of the flat netlist (about 4,800
cells), whose unit cannot be told from their names.

=============================  ==========  ==========
Unit                           Road nJ     Idle uW
=============================  ==========  ==========
``lul_mac_array``              109.1       7.1
``lul_param_store``            37.7        260.5
clock tree                     36.7        5,199.5
layout buffers and top level   27.2        8,373.1
``lul_ingest``                 24.5        7,367.6
``lul_activation``             14.8        1.1
``lul_fault_manager``          10.3        145.3
``lul_road_builder``           7.3         103.1
``lul_sequencer``              4.0         217.0
other units                    0.8         164.4
=============================  ==========  ==========

The routed netlist takes 1.8 times the energy per road and 3.4 times the idle
power of the synthesized one. The clock tree alone draws 5.2 mW in idle, which
the ideal clocks of the synthesized netlist did not count. The input buffers
and the hold buffers at the top level draw about 4 mW in idle. The testbench
drives random data on the hit inputs of layers that are not valid, and the
synthesized netlist counted the switching of the input nets, which no cell
drives, nowhere. With its wires the ingest rises from 4.4 to 7.4 mW in idle,
and per road the parameter store rises from 11.6 to 37.7 nJ and the MAC
arrays from 87.5 to 109.1 nJ. Both limits are missed further than on the
synthesized netlist.

The end-cap figures are those of ``make power-routed-endcap`` (24 minutes of
wall time). The gate-level run of the barrel figures used the netlist written
from the layout after global routing, because it was started while the router
ran, and the later steps of the target were run one by one. That netlist
differs from ``6_final.v`` only by 40 antenna diodes, and the power analysis
read ``6_final.v``, its SPEF and its constraints.

5. Clock gating checks
======================

``make synth`` fails if one clock gate drives flops of two copies of a TMR
register, or if a TMR copy sits behind no gate. The gate of every copy bit is
taken from the register record of synthesis. That every copy keeps its hold
multiplexer is not read from the netlist. It is checked in simulation, where
the tests ``tmr_gate_upset`` and ``gate_latch_upset`` give copies and gated
groups an extra edge and expect every word to stay right.

6. Run time
===========

The run of ``make power`` on this tree took 23 minutes of wall time for both
builds at once, at a load average of about 15 on 8 cores: synthesis 2 minutes,
the gate-level runs 9 minutes, cutting the dumps 2 minutes and the power
analysis of both windows at both corners 9 minutes. The dumps of the roads
window take about 1.4 GB (barrel) and 2.0 GB (end-cap).

``make power-reset-BUILD`` runs the same flow on a single 500-cycle window that
opens 1,000 cycles after the start of the test, before the parameters are
loaded, and ends the run there.
