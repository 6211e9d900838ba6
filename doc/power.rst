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

2. Method
=========

The test ``throughput`` (seed 21) runs on the netlist of the build with the
kit's cell models and the SRAM macro's model, without timing. The netlist takes
the place of the RTL when the testbench is compiled with ``LUL_GATE_LEVEL``. The
fault hooks of the testbench reach inside the RTL and are left out of this
build. A window monitor, bound into the testbench, dumps two windows of the run
as VCD.

- The idle window opens 40 cycles after the 60th decision word, when the
  fixed-rate roads of the test have drained, and lasts 500 cycles. The block is
  configured and enabled, and the scrubber, once built, runs at its reset
  interval. The
  monitor fails the run if a hit or an I2C edge falls into the window.
- The roads window runs from the 90th to the 120th decision word, inside the
  phase in which roads enter as fast as the candidate pool takes them. It holds
  30 whole road periods, and the run ends with it.

OpenSTA reads the netlist with the slow-corner Liberty (1.08 V, 125 C), the
constraints of synthesis and the dump of each window, and reports power by unit
and by flop. The energy per road is the power of the roads window times its
length over the 30 roads in it. The share of a unit's flops is their internal,
switching and leakage power, which holds the power drawn at the clock pins.
``dv/power/power.py`` prints the figures beside their limits and fails if a
window, a report or a figure is missing. A figure over its limit is printed as
missed and does not fail the run.

The netlist has ideal clocks, so no clock-tree buffer is counted, and its wires
are estimated by fan-out, not extracted.

3. Run time
===========

The parameter load through I2C takes some 300,000 of the 360,000 cycles up to
the end of the roads window, and it runs at gate level because the netlist has
no back door into the parameter banks. On the netlist alone the simulator took
about 3 minutes of CPU time for the 330,000 cycles up to the idle window.
Recording the activity slows the whole run, even while no window is open, and a
dump opened late in the run did not start within 10 minutes, so the dump is
opened in the first nanosecond and switched on for each window. The windows
were then cut to 500 idle cycles and 30 roads, which keeps each dump of the
roads window near a gigabyte.

With the dump open, the run of each build had not reached the idle window after
11 minutes of CPU time (40 minutes on the shared machine), against about
3 minutes without it, and was stopped. ``make power`` therefore did not finish on this tree
within the time available, and no figure of the two windows above exists yet.
The figures of section 4 come from ``make power-reset-barrel`` and
``make power-reset-endcap``, which run the same flow on one window shortly
after reset and end the run with it.

4. Results
==========

The figures of this section were measured by ``make power-reset-BUILD`` on a
500-cycle window that opens 1,000 cycles after the start of the test
``throughput``, in the netlist of each build, with the same cell models,
OpenSTA script and reader as ``make power``.
The block has left reset, its parameters are not loaded, it is not enabled, and
the first I2C transfer of the test is under way. The scrubber is not built in
this tree. This window stands in for the idle window of section 2 because it is
clocked the same way: every register group that loads on an enable sees every
clock edge, and the coarse gates are closed. The whole-design power of
the window is given in the following table.

==========================  ============  ============  ==========
Figure                      Barrel        End-cap       Limit
==========================  ============  ============  ==========
Power after reset           67.3 mW       65.9 mW       0.4 mW
of which flops              64.0 mW       62.6 mW
of which leakage            0.21 mW       0.19 mW
Energy per road, at least   218 nJ        424 nJ        50 nJ
==========================  ============  ============  ==========

Both figures miss their limits by far. The energy per road was not measured.
The bound in the table is the power after reset times the road period of the
back-to-back phase of the test (259 cycles in the barrel build and 515 in the
end-cap build, measured on the RTL). It holds because a road adds activity to
every register that is clocked after reset and opens the coarse clock gates.
Note that the leakage at the slow corner (125 C) alone takes half of the idle
limit.

The power after reset is shared among the units as the following table shows.
The MAC array and activation rows hold both copies of the barrel build.

=======================  ===========  ===========  ===========  ===========
Unit                     Barrel, uW   in flops     End-cap, uW  in flops
=======================  ===========  ===========  ===========  ===========
``lul_ingest``           44,434       42,047       44,367       42,047
``lul_fault_manager``    9,101        9,083        7,753        7,736
``lul_regfile``          4,348        4,344        4,348        4,344
``lul_candidate_queue``  3,661        3,658        3,660        3,658
``lul_sequencer``        3,172        3,160        3,172        3,160
top level                897          56           926          56
``lul_output``           695          694          695          694
``lul_param_store``      562          533          558          533
``lul_i2c_target``       378          377          378          377
``lul_road_builder``     43           9            44           9
``lul_mac_array``        26           7            14           3
``lul_activation``       3            0            2            0
=======================  ===========  ===========  ===========  ===========

Nearly all of it is the internal power of flops that are clocked every cycle
and hold their value through a multiplexer, some 3.5 uW per flop. The parameter
banks, the MAC arrays, the activation units and the road builder sit behind
their coarse gates and cost little.

5. Clock gating
===============

Synthesis's automatic clock gating was tried on a copy of the flow
(``SYNTH_CLOCK_GATING=1``), with parameter words, FIFO entries and TMR copies
excepted so that they keep their hold multiplexers. It inserted no gate. Its
report counts 1,577 register bits with an enable that is late or untimed, 2
bits in sets too small for a gate and 2,145 kept bits, which are the TMR
copies. No power figure of a gated netlist exists for that reason. The netlist
misses the clock in the cell update and other paths, which makes many enables
late, so the attempt should be repeated once timing closes. If automatic gating
is kept in the flow, ``make synth`` checks from the register record of
synthesis that no parameter word, FIFO entry or TMR copy sits behind an added
gate and that no gate is shared by two copies of a TMR register, and fails on
a breach.

The register groups of the following table are clocked every cycle through a
hold multiplexer. The figures are those of the barrel build.

=========================================  ========================  =======  ==========  ===============================================
Register group                             Unit                      Flops    Power, uW   Proposed gate
=========================================  ========================  =======  ==========  ===============================================
``g_layer[*].u_layer.u_fifo.storage_q``    ``lul_ingest``            9,984    34,664      one gate per layer FIFO, open on a write, hold
                                                                                          multiplexers kept
``step_q``                                 ``lul_fault_manager``     1,408    4,889       one gate per slot buffer, open on its write
``g_layer[*].u_layer.head_q``              ``lul_ingest``            1,024    3,555       the layer FIFO's gate, open on a write or pop
``header_q``                               ``lul_candidate_queue``   912      3,166       one gate for the headers, open on a write
``count_q``                                ``lul_regfile``           816      2,833       one gate per counter group, open on an event
``g_committed[*].u_c.copy_q``, ``u_h``     ``lul_fault_manager``     1,056    3,666       one gate per TMR copy, open on load or
                                                                                          refresh, hold multiplexers kept
``g_layer[*].u_layer.newest_q``            ``lul_ingest``            384      1,333       the layer FIFO's gate
``g_slot[*].u_slot.*.copy_q``              ``lul_sequencer``         870      3,021       one gate per TMR copy, open on load or
                                                                                          refresh, hold multiplexers kept
``u_queue.storage_q``                      ``lul_output``            192      667         one gate for the queue, open on a write, hold
                                                                                          multiplexers kept
=========================================  ========================  =======  ==========  ===============================================

The FIFO entries alone draw half of the power after reset. Gating every group
of the table leaves some 6 mW in the other flops and 3 mW in logic and
leakage, so the idle limit also needs the smaller groups gated and should be
checked against the corner at which it is specified.
