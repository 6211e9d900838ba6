..
   ==========================================================================
   test_plan.rst : tests, cover points and coverage of Lullaby-LSTM
   ==========================================================================

==============================
Lullaby-LSTM test plan
==============================

Lullaby-LSTM is checked at two levels. Unit testbenches drive one unit or a
group of units through their own ports. The top-level testbench drives the ports
of ``lul_top`` in either build and compares every decision word, counter and
register with the reference model of the testbench package. Expected values come
from that model, never from the design. Upsets are forced by the testbench.

1. Tests
========

1.1 Top-level tests
-------------------

Each line of ``dv/tb/tests.list`` names a test, a build, a seed and the expected
outcome. A test that fails and is kept in the suite is marked ``known`` with its
reason. The traffic tests are listed in the following table.

===============================  ======================================================================
Test                             Checks
===============================  ======================================================================
``single_road``                  register file and I2C, weights at 400 kHz, single roads
``i2c_min_timing``               shortest bus timing of the specification and ignored glitches
``throughput``                   back-to-back 32-hit roads against the throughput target
``latency``                      single 32-hit road against the latency target
``random_traffic``               random hits and roads with random back-pressure
``random_init``                  random traffic from a random initial state of every flop
``shared_hit``                   one straw hit matched by several roads
``queue_overflow``               a candidate burst that fills the pool, tail drop and loss flag
``saturation``                   cell states driven to their limits by extreme time over threshold
``reload_mid_road``              a reload while roads run, bank switch for later roads only
``reset_mid_traffic``            reset during traffic and a clean restart
===============================  ======================================================================

The tests of the review findings are listed in the following table.

===============================  ======================================================================
Test                             Checks
===============================  ======================================================================
``dr01_orbit_wrap``              events across the orbit wrap
``dr02_closing_hit``             a hit presented in the cycle its crossing closes
``dr03_buffers``                 upsets of a FIFO crossing, an event straw and a queue record
``dr04_param_double``            a double-bit weight error aborts the road with param_error
``dr05_mixed_lengths``           roads of mixed lengths overtaking each other
``dr06_port_max``                the decision port at full rate and under long stalls
``dr07_retune``                  configuration changed between events
``bunch_reset_out_of_phase``     flush and counts of an out-of-phase bunch reset
``bank_overwrite_after_check``   host writes to a bank after and during its check
``reset_sync_upset``             upsets of the reset synchronizer
===============================  ======================================================================

The slow-control tests are listed in the following table.

===============================  ======================================================================
Test                             Checks
===============================  ======================================================================
``reg_sweep``                    reset values, access types, reserved bits, refused writes, staging
``reg_random``                   random register writes and reads against the model
``reg_header``                   the C register header against the register table
``reg_pointer``                  NACK and cut bytes, shared staged bytes, unlatched high bytes
``i2c_corners``                  address straps, pointer handling, repeated START, glitches
``i2c_standard_mode``            configuration, weights, traffic and counters at 100 kHz
``i2c_fast_mode``                the same at 400 kHz
``counters_hits``                DROP_L, LATE, ORDER and FLUSH from real hits, CLEAR
``counter_saturation``           counters held at 0xFFFF
``counters_overflow``            stalled port, buffer overflow and dropped candidates
``counters_lapped``              lapped crossings with an orbit of 16
``param_faults``                 scrubber and read corrections of deposited parameter errors
``status_alarm``                 every STATUS bit, its mask and its clear
``reset_cut_i2c``                resets that cut I2C writes
``reset_cut_traffic``            a reset alone in traffic
===============================  ======================================================================

The fault tests force upsets from the testbench and are listed in the following
table.

===============================  ======================================================================
Test                             Checks
===============================  ======================================================================
``upset_mac``                    one upset per road in a MAC register, voted
``upset_activation``             one upset per road in an activation register, voted
``upset_result_buffer``          result buffer entries before and after their compare
``upset_third_pass``             an upset during the third pass of a step
``double_fault_step``            both first results of a step upset, road aborted
``double_fault_head``            both first results of the head upset, road aborted
``stuck_lane``                   a product register held for many roads
``upset_tmr``                    one copy of a TMR register, masked
``tmr_refresh``                  a copy restored by the refresh strobe
``upset_param_scrub``            a weight word corrected on read and written back
``scrub_host_write``             host writes that meet a scrubber write-back
``upset_fifo_entry``             an elastic FIFO entry
``upset_fifo_head``              the waiting head of an elastic FIFO
``upset_event``                  an event buffer hit
``upset_queue``                  a candidate header or record
``upset_output_queue``           a queued decision word
``config_parity_road``           a road-table entry failing its parity
``config_parity_register``       a configuration register failing its parity
``lapped_crossings``             crossings closed without an event
``gate_latch_upset``             clock-gate latches flipped while the clock is high
``third_pass_beside_issue``      a third pass in one slot while the other slot issues
===============================  ======================================================================

1.2 Unit tests
--------------

Every unit testbench runs on both simulators. The unit tests are listed in the
following table.

=============  ==================================================================
Test           Units
=============  ==================================================================
``prim``       FIFO, SECDED, CRC, TMR register and synchronizers
``ingest``     ingest layer and aligner
``road``       road builder and candidate queue
``datapath``   MAC array and activation against the fixed-point model
``engine``     sequencer, sequencer slots and fault manager
``param``      parameter store, reload and scrubber
``i2c``        I2C target and register file
=============  ==================================================================

1.3 Other checks
----------------

The testbench's reference model is compared with the Python model (``make
model``). The accuracy run scores 20,000 generated roads on the barrel build and
compares them with the float model (``make accuracy``). The upset campaign draws
single-bit upsets of every flop and latch (``make upsets``, and the shorter
``make upsets-short``). The mutant run applies deliberate bugs to copies of the
tree and expects a test to fail for each (``make mutants``).

2. Cover points
===============

The cover points are collected in ``dv/tb/lul_tb_cover.sv``, which the
top-level testbench instantiates. They sample the ports, the testbench's own
upsets, and a few internal signals where no port shows the event: the status
pulses gathered in ``lul_top``, the slot busy bits, the issue tag, the
fault-manager verdict, the candidate write, the cell states of the result stage
and the crossing counter's wrap. Each point is a bin of the covergroup ``cg_points`` and
is also counted by the module itself, because Verilator samples covergroups but
reports no coverage of them. The counts are written to the log of every test,
and ``make coverage`` sums them over the suite and fails when a point is never
hit.

The points are listed in the following table. Slots, passes and verdicts are
read inside the design, the rest at the ports or from the testbench.

=============================  ==============================================================
Point                          Hit when
=============================  ==============================================================
shared_hit                     two candidates of one event have a layer in common
third_pass_upset               the testbench forces an upset while a slot runs a third pass
reload_mid_road                a reload is requested while a slot is busy
pool_overflow                  a candidate finds the pool full
cell_saturated                 a computed cell state is at -2048 or 2047
third_pass_beside_issue        both slots busy, one in a third pass while the other issues
retire_held                    a finished road waits on a full decision queue
port_stall                     ``decision_valid_o`` high with ``decision_ready_i`` low
flag_corrected                 a word taken with corrected set
flag_uncorrectable             a word taken with uncorrectable set
flag_param_error               a word taken with param_error set
flag_input_error               a word taken with input_error set
flag_loss                      a word taken with loss set
flag_config_error              a word taken with config_error set
flag_bank                      a word taken with bank 1
flag_decision                  a word taken with decision set
drop_late                      a hit dropped as late
drop_order                     a hit dropped as out of order
drop_overflow                  a hit dropped on a full buffer
drop_discard                   a buffered hit discarded at a close
drop_flush                     a hit flushed by an out-of-phase bunch reset
drop_fifo_ecc                  a buffered hit lost to an uncorrectable error
drop_lapped                    a crossing closed without an event
drop_cand_overflow             a candidate dropped on a full pool
drop_event_parity              an event discarded for a parity error
bunch_reset_at_wrap            ``bunch_reset_i`` while the counter is at ORBIT - 1
bunch_reset_away_from_wrap     ``bunch_reset_i`` at any other count
refused_write                  a host write answered with NACK
refused_shadow_bank            a host write to the shadow bank refused
=============================  ==============================================================

The tests that hit each point are written by ``make coverage`` to
``build/coverage/cover_points.txt``.

3. Line and branch coverage
===========================

``make coverage`` runs every unit test and every line of ``dv/tb/tests.list``
under Verilator with line and branch coverage. Each model is built once, and
the tests run ``JOBS`` at a time. The data of each build's top-level tests is
merged with that of all unit tests, and the lines and branches of ``rtl/`` are
counted per build. A line is covered when any instance ran it. A branch is an
arm of an ``if`` or ``case``, counted over all instances. The target is 90% of
lines and 90% of branches in each build, and the run fails below it.

3.1 Exclusions
--------------

The exclusions are listed with their reasons in ``dv/coverage/exclude.txt`` and
applied by the report script, which also prints them with the figures. They are
given in the following table.

============================  ===================================  ==========================================================
Files                         Lines                                Reason
============================  ===================================  ==========================================================
``rtl/*.sv``                  under ``ifndef SYNTHESIS``           assertions and their helper logic, absent from the
                                                                   synthesized design
``rtl/lul_barrel.sv``,        all                                  build wrappers, the testbench instantiates ``lul_top``
``rtl/lul_endcap.sv``                                              directly
``rtl/prim/lul_row_sum.sv``   ``rows_at``, ``tree_levels``         constant functions, run only at elaboration
``rtl/lul_activation.sv``     ``cell_constant``,                   constant functions, run only at elaboration
                              ``hidden_constant``
``rtl/*.sv``                  the ``if`` arm of                    Verilator 5.052 never counts this arm, the ``else`` arm
                              ``if (...) return`` in a function    is kept
``rtl/lul_fault_manager.sv``  ``buffer_of``, ``latest_buffer``     choice on the number of copies, one arm per build
``rtl/lul_sequencer.sv``      ``pass_rotation``                    choice on the number of copies, one arm per build
============================  ===================================  ==========================================================

Note that the ``if``-``return`` rule rests on a small module run under Verilator
5.052, in which such an arm taken five times was counted zero times while its
``else``                         arm was counted correctly. The last two rules leave out the whole
function, so the third-pass arm of ``buffer_of`` is not counted either.

3.2 Results
-----------

``make coverage JOBS=2`` was started on the shared machine at a load average of
40 to 75 and had not finished when these figures were taken. The two top-level
models took 14 and 19 minutes to build, and ``single_road`` ran for 28 minutes
under coverage. The figures below were written by ``make coverage-report`` from
the data then on disk: the top-level tests ``i2c_min_timing`` and
``single_road``                  of each build, and the unit tests ``datapath``, ``i2c``,
``param``                        and ``prim``. The unit tests ``engine`` and ``ingest`` do not build
(section 6). They are a lower bound for the full suite, which has not been
measured.

===========  ======================  ======================  ==========
Build        Lines                   Branches                Target
===========  ======================  ======================  ==========
Barrel       1,451 of 1,487 (97.6%)  551 of 594 (92.8%)      90%, 90%
End-cap      1,464 of 1,500 (97.6%)  565 of 603 (93.7%)      90%, 90%
===========  ======================  ======================  ==========

The lines and arms not reached by that part of the suite, in both builds, are
listed in the following table. The fault and slow-control tests, which had not
run, reach some of them.

================================  ==============================================================
File                              Not reached
================================  ==============================================================
``lul_activation.sv``             the implied ``else`` of the valid register (line 240)
``lul_mac_array.sv``              the implied ``else`` of the valid and busy registers (lines
                                  182, 204, 256, 325, 356)
``lul_fault_manager.sv``          lines 146, 263 to 266, 295
``lul_ingest_layer.sv``           lines 120, 127, 226 to 235, 292 and 293
``lul_param_store.sv``            arms at lines 270 and 321
``lul_road_builder.sv``           lines 340, 379, 380, 437, 486, 732, 763, 764, 771, 772
``lul_sequencer.sv``              lines 194 to 197, arm at line 315
``lul_sequencer_slot.sv``         lines 479 to 490, 549, arms at lines 356, 401, 406, 409, 438
``lul_i2c_target.sv``             arm at line 329
``prim/lul_row_sum.sv``           ``else`` of ``(Rows > 1)`` at line 88, constant per instance
``prim/lul_tmr_reg.sv``           arm at line 56
================================  ==============================================================

The registers of the MAC array and the activation unit are clocked through
their own clock gates, so the implied ``else`` of a condition that equals the
gate enable may be unreachable. This has not been shown, and those arms are not
excluded.

The cover points were also read from the logs of the event-driven simulator,
which ran 20 of the top-level tests on the barrel build and ``single_road``,
``saturation``                   and ``third_pass_beside_issue`` on the end-cap build, all
passing. The points hit there, with the tests that hit them, are given in the
following table.

=============================  ================================================================
Point                          Hit by
=============================  ================================================================
shared_hit                     ``shared_hit``, ``bunch_reset_out_of_phase``, ``queue_overflow`` and 1 more
third_pass_upset               ``upset_third_pass``
reload_mid_road                ``bank_overwrite_after_check``
pool_overflow                  ``counters_lapped``, ``counters_overflow``, ``dr06_port_max`` and 1 more
cell_saturated                 ``bank_overwrite_after_check``, ``bunch_reset_out_of_phase``, ``config_parity_road`` and 15 more
third_pass_beside_issue        ``third_pass_beside_issue``
retire_held                    ``bank_overwrite_after_check``
port_stall                     ``bank_overwrite_after_check``, ``counters_lapped``, ``counters_overflow`` and 2 more
flag_corrected                 ``third_pass_beside_issue``, ``upset_mac``, ``upset_third_pass``
flag_uncorrectable             not hit in these runs
flag_param_error               ``dr04_param_double``
flag_input_error               ``upset_queue``
flag_loss                      ``bunch_reset_out_of_phase``, ``counters_hits``, ``counters_lapped`` and 4 more
flag_config_error              ``config_parity_road``
flag_bank                      ``bank_overwrite_after_check``, ``bunch_reset_out_of_phase``, ``config_parity_road`` and 17 more
flag_decision                  ``bank_overwrite_after_check``, ``bunch_reset_out_of_phase``, ``config_parity_road`` and 15 more
drop_late                      ``counters_hits``
drop_order                     ``counters_hits``
drop_overflow                  ``counters_overflow``, ``dr06_port_max``
drop_discard                   ``counters_lapped``
drop_flush                     ``bunch_reset_out_of_phase``, ``counters_hits``
drop_fifo_ecc                  not hit in these runs
drop_lapped                    ``counters_lapped``
drop_cand_overflow             ``counters_lapped``, ``counters_overflow``, ``dr06_port_max`` and 1 more
drop_event_parity              ``upset_event``
bunch_reset_at_wrap            ``dr01_orbit_wrap``
bunch_reset_away_from_wrap     ``bank_overwrite_after_check``, ``bunch_reset_out_of_phase``, ``config_parity_road`` and 17 more
refused_write                  ``bank_overwrite_after_check``, ``single_road``
refused_shadow_bank            ``bank_overwrite_after_check``
=============================  ================================================================

The points flag_uncorrectable and drop_fifo_ecc were not hit because the tests
meant for them (``double_fault_step``, ``double_fault_head``, ``upset_fifo_head``
and ``dr03_buffers``) were not among those run. Note that the test
``reload_mid_road``              does not hit the point reload_mid_road: no slot is busy in
the cycle of its reload request. The point is hit by
``bank_overwrite_after_check``, whose roads hold their slots while the port is
stalled.

4. Formal proofs
================

5. Continuous integration
=========================

CI runs the targets of the following table. The upset campaign of 5,000 upsets
per build took about 27 of the 69 minutes of the former CI run, and is now run
outside CI by ``make upsets``. CI runs ``make upsets-short`` instead, the same
flow with 500 upsets per build. The top-level tests are no longer run twice on
Verilator, because ``make coverage`` runs them there with coverage built in.

==================  ===============================================================
Target              Contents
==================  ===============================================================
``lint``            Verilator ``-Wall`` and slang, both builds
``elab``            synthesis lint, latches, loops and undriven nets refused
``test``            unit tests and top-level tests on the event-driven simulator,
                    model cross-check, accuracy of the barrel build
``coverage``        unit tests and top-level tests under Verilator with line and
                    branch coverage and the cover points
``formal``          formal proofs of section 4
``mutants``         deliberate bugs, each to be caught by a test
``upsets-short``    500 single-bit upsets per build
==================  ===============================================================

The proposed rule runs ``test`` and ``coverage`` side by side, because they
share no files and each runs its tests ``JOBS`` at a time:

.. code-block:: make

   ci: lint elab
   	$(MAKE) -j 2 test coverage JOBS=4
   	$(MAKE) formal mutants upsets-short

The times measured on the shared machine are given in the following table.
They were taken at a load average of 40 to 75 on 8 cores with ``JOBS=2``, so they
are far above what the machine gives when it runs CI alone. The whole of
``test``, ``coverage``, ``mutants``, ``upsets-short`` and ``formal`` has not been
timed, and whether the proposed rule stays within half an hour is not known.

==============================  ==============  ==================================================
Run                             Time            Conditions
==============================  ==============  ==================================================
``make lint``                   70 s            both builds
``make elab``                   6 s             both builds
coverage model, barrel          14 min          one Verilator build, ``-j 2``
coverage model, end-cap         19 min          one Verilator build, ``-j 2``
``single_road`` under coverage  28 min          barrel model, 6.5 min of CPU time
``single_road``, both builds    6.0 min         event-driven simulator, ``JOBS=2``
``saturation``, both builds     4.7 min         event-driven simulator, ``JOBS=2``
==============================  ==============  ==================================================

6. Known failures and limits
============================

- The unit tests ``engine`` and ``ingest`` do not build. Their file lists lack
  ``rtl/prim/lul_clock_gate.sv``, which ``lul_tmr_reg`` now instantiates, and
  ``tb_engine`` builds a candidate header without the new ``config_error``
  field. ``make coverage`` fails on them, and their units are measured through
  the top-level tests only.
- The cover points are counted in the testbench because Verilator reports no
  covergroup coverage. The covergroup ``cg_points`` is sampled in both
  simulators, and only the event-driven simulator reports its coverage.
- Line and branch coverage is measured per source line over all instances, so a
  line run by one datapath copy covers the same line of the other copy.
- Exclusions that name functions follow the source by name, but a change of
  the ``if``-``return`` form or of a function name changes what is left out.
