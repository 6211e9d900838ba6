..
   ==========================================================================
   power.rst : power estimate of Lullaby-LSTM
   ==========================================================================

===============================
Lullaby-LSTM power estimate
===============================

The power of both builds is estimated on the synthesized netlist with the
activity of a gate-level run of the top-level test ``throughput``. The figures
are given by ``make power``, which runs outside CI. The routed netlist, its clock
tree and its wires come later with the layout and are not estimated here.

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

The figures of ``make power`` on this tree are given in the following table.
The designers' clock gating of the units is not in this tree.

==============================  ============  ============  ========  ============  ============
Figure                          Barrel, typ   End-cap, typ  Limit     Barrel, slow  End-cap, slow
==============================  ============  ============  ========  ============  ============
Energy per road                 354.6 nJ      591.3 nJ      50 nJ     287.3 nJ      480.7 nJ
Idle power                      75.81 mW      74.27 mW      0.4 mW    61.81 mW      60.55 mW
of which leakage                0.055 mW      0.048 mW                0.227 mW      0.198 mW
==============================  ============  ============  ========  ============  ============

Both limits are missed by far. The end-cap build has no energy limit, and its
figure is printed for comparison. Note that the leakage at the slow corner
alone takes more than half of the idle limit.

The power is shared among the units at the typical corner as the following
table shows. The MAC array and activation rows hold both copies of the barrel
build.

=========================  ==========  ==========  ===========  ===========
Unit                       Barrel,     Barrel,     End-cap,     End-cap,
                           road nJ     idle uW     road nJ      idle uW
=========================  ==========  ==========  ===========  ===========
``lul_ingest``             177.7       54,702.6    354.0        54,852.2
``lul_fault_manager``      26.4        7,088.5     38.9         5,425.5
``lul_regfile``            18.7        5,760.0     37.1         5,760.0
``lul_candidate_queue``    14.7        4,049.2     28.8         4,021.4
``lul_param_store``        15.2        1,324.3     19.1         1,334.4
top level                  6.1         1,168.0     9.8          1,162.4
``lul_output``             3.0         928.7       6.0          927.0
``lul_i2c_target``         1.5         454.4       3.0          454.5
``lul_sequencer``          3.4         220.3       4.8          219.6
``lul_road_builder``       7.9         108.9       8.3          109.9
``lul_mac_array``          68.1        6.9         69.7         3.6
``lul_activation``         11.9        1.2         11.8         0.6
=========================  ==========  ==========  ===========  ===========

Nearly all of the idle power is the internal power of flops that see every
clock edge and hold their value through a multiplexer. The FIFO entries of the
ingest layers (``g_layer[*].u_layer.storage_q``, 9,984 flops) alone draw
42.8 mW of the barrel build's 75.8 mW, followed by the fault manager's slot
buffers (``step_q``, 6.3 mW), the ingest head codes (``head_code_q``,
5.8 mW), the candidate headers (``header_q``, 4.0 mW) and the event counters
(``count_q``, 3.9 mW). The TMR copies behind their own gates cost little. The
whole road builder, whose TMR flops were estimated at about 2.1 mW on the free
clock, now draws 0.11 mW. The MAC arrays and activation units sit behind their
coarse gates while idle and take 80 nJ of the barrel energy per road, and the
ingest takes half of it because its FIFO entries see every clock.

4. Clock gating checks
======================

``make synth`` fails if one clock gate drives flops of two copies of a TMR
register, or if a TMR copy sits behind no gate. The gate of every copy bit is
taken from the register record of synthesis. That every copy keeps its hold
multiplexer is not read from the netlist. It is checked in simulation, where
the tests ``tmr_gate_upset`` and ``gate_latch_upset`` give copies and gated
groups an extra edge and expect every word to stay right.

5. Run time
===========

The run of ``make power`` on this tree took the wall times of the following
table. Both builds ran at once on the shared machine, whose load average stood
between 57 and 80 on its 8 cores throughout.

=====================================================  ============  ============
Step                                                   Barrel        End-cap
=====================================================  ============  ============
Synthesis with its checks                              7 min         7 min
Gate-level run to the end of the roads window          25 min        29 min
Cutting the dump into windows                          5 min         7 min
Power analysis of both windows at both corners         25 min        25 min
``make power``, both builds at once                    64 min        64 min
=====================================================  ============  ============

The dumps of the idle and roads windows take 0.19 GB and 1.4 GB (barrel) and
0.18 GB and 2.0 GB (end-cap). Reading the roads dump takes most of the power
analysis. A barrel run without a dump and with a 16-cycle high phase took
6 minutes (2 min 19 s of CPU time) at a load average near 25, so the run time
above is set mostly by the load.

``make power-reset-BUILD`` runs the same flow on a single 500-cycle window that
opens 1,000 cycles after the start of the test, before the parameters are
loaded, and ends the run there.
