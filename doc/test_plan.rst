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

4.1 Method
----------

Each proof instantiates one unit in a harness module (``*_formal.sv``) at
the smallest size its parameters allow. The harness drives the unit from free
inputs, constrains them to the protocol of the neighbouring unit, keeps its
own shadow state and states the properties as immediate assertions. SymbiYosys
runs the proofs with Yosys and its ``read_slang`` frontend. The RTL is read
with ``SYNTHESIS`` defined, so its own simulation assertions take no part.

``make formal`` runs every proof in ``FORMAL_PROOFS`` through ``run.sh``, which
passes a proof only when SymbiYosys ends with the status ``PASS``. A failed or
undecided proof (``FAIL``, ``UNKNOWN``), a parse error, a missing status file or
a missing tool fails the target. The tools are ``sby``, ``yosys``,
``yosys-abc``, ``yices-smt2`` and ``bitwuzla``. ``make formal-NAME`` runs one proof, and the logs are written to
``build/formal/``.

Ordered data are checked with two tracked elements. The harness picks two
arbitrary accepted words (or candidates) with a free input, counts the words
ahead of each, and asserts that each leaves when its count reaches zero, with
its own data, and that the second never leaves before the first. Because the
choice is free, the proof covers every pair of words.

Every proof is unbounded. The k-induction proofs state the induction depth,
which is also the depth of their base case.

4.2 Properties
--------------

The properties of each proof are listed in the following table. Run times were
measured in one run of ``make formal`` (308 s in all) on a shared 8-core
machine under a load average of 60 to 70, so they are upper figures.

.. list-table::
   :header-rows: 1
   :widths: 16 46 18 10 10

   * - Proof
     - Properties
     - Engine
     - Depth
     - Time
   * - ``tmr_reg``
     - An arbitrary value loaded into one copy at any cycle, as often as
       wanted, never changes ``q_o``, which always equals a plain reference
       register. Every copy that has not been hit since the last load or
       refresh holds the reference, so a refresh restores all three copies.
       A second copy may be hit once the first is clean again.
     - smtbmc yices
     - k = 20
     - 4 s
   * - ``fifo``
     - ``lul_fifo`` at depth 4: count equals accepted pushes less pops and
       never exceeds the depth, ``full_o`` and ``empty_o`` follow the count,
       and the two tracked words leave in order with their data, so nothing
       is lost or duplicated.
     - abc pdr
     - unbounded
     - 43 s
   * - ``ingest_layer``
     - The elastic FIFO of ``lul_ingest_layer`` at depth 4: a hit is taken
       exactly when none of the late, order and overflow pulses names it, a
       head leaves exactly when a flush, hit, discard or error pulse shows it,
       the count stays within the depth and the flush count within the count,
       and the two tracked hits leave in order with their decoded data, also
       on ``hit_o``.
     - smtbmc bitwuzla
     - k = 3
     - 57 s
   * - ``candidate_queue``
     - ``lul_candidate_queue`` at 8 entries: the busy entries are exactly the
       candidate being filled, the waiting ones and the ones popped and not yet
       released, and no entry is in two of these sets or twice in the waiting
       list. The occupancy equals filling plus waiting plus held. The head is
       never an entry that is held. The two tracked candidates are popped in
       the order of their acceptance, each from the entry it was written to
       and with the header it was accepted with.
     - smtbmc bitwuzla
     - k = 3
     - 43 s
   * - ``fault_manager``, ``fault_manager_endcap``
     - ``lul_fault_manager`` in each build at full size: when the two first
       results (A1 and B1, or P1 and P2) differ in any bit, the verdict
       carries the mismatch or parameter flag. When no third result repeats a first one
       (a double fault), the verdict carries the mismatch flag without the
       corrected flag. A slot's committed state changes only at its road
       start (to zero) or at a step commit of that slot, and then only to a
       value held by two agreeing results: both first results, or a first
       and a third. Agreeing first results without a parameter error are
       committed. A head verdict carries a score backed in the same way.
       A result of the slot's current generation is stored, with its written
       bit, in the buffer of its copy and pass (one buffer entry, chosen
       freely, is tracked).
     - smtbmc yices
     - k = 2
     - 103 s, 58 s

4.3 Abstractions
----------------

The following table lists what the harnesses leave out or replace, and why
the proofs still hold for the RTL.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Abstraction
     - Effect
   * - Clock gate held open (``lul_clock_gate_open.sv``)
     - Used by the TMR proof. Every gated copy keeps its hold multiplexer, so
       an open gate acts as the clock enable that the gate stands for. The
       gate latch itself, an extra edge from an upset latch and the glitch
       behaviour are not proved.
   * - TMR register as one register (``lul_tmr_reg_single.sv``)
     - Used by the ingest, candidate pool and fault manager proofs, which
       inject no upsets. The TMR proof shows that without upsets the voted
       output equals this register.
   * - Upsets in the TMR proof
     - Yosys ``abstract -state`` loads a free value into one copy at every
       edge where the harness raises that copy's upset signal.
   * - Record RAM of the candidate pool
     - Not in the cone of any property, so Yosys removes it. Record data are
       not checked by the proof.
   * - Window inputs of the ingest layer
     - Orbit length, open crossing, counter and close are free inputs, not the
       aligner's values. The FIFO properties hold for any of their values.
   * - SECDED decoder
     - ``$onehot`` is not supported by the frontend, so the proof script
       rewrites the one use in the decoder into the equivalent mask test on
       a copy in the proof folder.
   * - Fault manager inputs
     - Results, slot generations and road starts are free. The properties
       concern the buffers of the commit slot and the committed state, and
       do not depend on the datapath order.

4.4 Simulation checks
---------------------

Each proof also exists as concurrent SVA in a bind file, which the unit
testbench listed in the following table compiles. The FIFO, ingest and pool
bind files keep a model queue of every word instead of two tracked ones.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Bind file
     - Unit test
     - Notes
   * - ``lul_tmr_reg_sva.sv``
     - ``prim``
     - Bound into every TMR register of the test. The output check applies
       while at most one copy differs from the reference in each bit.
   * - ``lul_fifo_sva.sv``
     - ``prim``
     -
   * - ``lul_ingest_layer_sva.sv``
     - ``ingest``
     - A head word that changes without a load was deposited by the
       testbench, and that head is left out of the data check until it
       leaves.
   * - ``lul_candidate_queue_sva.sv``
     - ``road``
     - Checks the header of every popped candidate, not only of two.
   * - ``lul_fault_manager_sva.sv``
     - ``engine``
     - Reads the buffers of the commit slot through the design's own
       ``value`` and ``filled`` signals.

4.5 Checks of the harnesses
---------------------------

Each harness was run once against a fault put by hand into a copy of the RTL
or of the harness, outside the repository. The faults and their results are
given in the following table. An induction that fails counts as a failure of
``make formal``, because only ``PASS`` passes. The pool and fault manager
faults were run before the header and stored-result properties were added to
those harnesses, which only added assertions.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Proof
     - Fault
     - Result
   * - ``tmr_reg``
     - upsets allowed in a second copy while the first is still dirty
     - ``FAIL``, ``p_output``
   * - ``fifo``
     - tracked word A recorded with one bit flipped
     - ``FAIL``, ``p_data_a``
   * - ``ingest_layer``
     - store written at the read pointer instead of the write pointer
     - ``UNKNOWN``, ``p_code_b``
   * - ``candidate_queue``
     - allocation of the lowest busy entry
     - ``UNKNOWN``, ``p_disjoint``
   * - ``candidate_queue``
     - waiting list not shifted at a pop
     - ``UNKNOWN``, ``p_busy``
   * - ``fault_manager``
     - first results taken as equal once both are filled
     - ``UNKNOWN``, ``p_first_flagged``
   * - ``fault_manager``
     - double fault taken only from an unresolved third pair
     - ``UNKNOWN``, ``p_double_flagged``

4.6 Limits
----------

The sequencer has no proof. Its retire bound needs a model of the datapath and
fault manager that returns a verdict five cycles after the last issue cycle of
every step, and a bound for a 32-layer road with third passes lies far beyond
the depth that a bounded proof of both slots reaches here. The retire limit of
4096 cycles is checked in simulation by the sequencer's own assertion.

The candidate pool is proved at 8 entries, because at 4 entries
``lul_candidate_queue.sv`` does not elaborate (the waiting-list tail is
indexed with a 4-bit slice of a 3-bit count).

The fault manager proofs take the verdict timing from the design (the commit
register and the slot generation). They do not prove that every step gets a
verdict.

The engine unit test stops on the TMR assertion ``a_copies_agree`` in the
sequencer slots before its end on the event-driven simulator, and does not
compile on Verilator (``tb_engine.sv`` leaves ``config_error`` out of a
pattern), so the fault manager bind has run only up to that point there.

The mutual exclusion of ``late_o``, ``order_o`` and ``overflow_o`` and the
window rules of the ingest layer are not proved.

5. Continuous integration
=========================

CI runs the targets of the following table, in this order. The upset campaign
of 5,000 upsets per build took about 27 of the 69 minutes of the former CI run,
and is now run outside CI by ``make upsets``. CI runs ``make upsets-short``
instead, the same flow with 500 upsets per build. The top-level tests are no
longer run on Verilator in CI. ``make coverage`` runs them there with coverage
built in, and it stays outside CI until a full run of it has passed.

==================  ===============================================================
Target              Contents
==================  ===============================================================
``lint``            Verilator ``-Wall`` and slang, both builds
``elab``            synthesis lint, latches, loops and undriven nets refused
``test``            unit tests and top-level tests on the event-driven simulator,
                    model cross-check, accuracy of the barrel build
``formal``          formal proofs of section 4
``mutants``         deliberate bugs, each to be caught by a test
``upsets-short``    500 single-bit upsets per build
==================  ===============================================================

A full run of ``make ci`` has not been timed on this tree. The times measured on
the shared machine are given in the following table. They were taken at a load
average of 40 to 75 on 8 cores with ``JOBS=2``, except ``make formal``, which
ran at a load average near 10.

==============================  ==============  ==================================================
Run                             Time            Conditions
==============================  ==============  ==================================================
``make lint``                   70 s            both builds
``make elab``                   6 s             both builds
``make formal``                 about 4 min     six proofs, one after the other
coverage model, barrel          14 min          one Verilator build, ``-j 2``
coverage model, end-cap         19 min          one Verilator build, ``-j 2``
``single_road`` under coverage  28 min          barrel model, 6.5 min of CPU time
``single_road``, both builds    6.0 min         event-driven simulator, ``JOBS=2``
``saturation``, both builds     4.7 min         event-driven simulator, ``JOBS=2``
==============================  ==============  ==================================================

6. Known failures and limits
============================

- The cover points are counted in the testbench because Verilator reports no
  covergroup coverage. The covergroup ``cg_points`` is sampled in both
  simulators, and only the event-driven simulator reports its coverage.
- Line and branch coverage is measured per source line over all instances, so a
  line run by one datapath copy covers the same line of the other copy.
- Exclusions that name functions follow the source by name, but a change of
  the ``if``-``return`` form or of a function name changes what is left out.

7. Netlist checks
=================

7.1 Method
----------

The netlists are checked by equivalence with the RTL and by top-level tests in
the event-driven simulator with the kit's cell models and no timing. The
targets are listed in the following table. They run outside CI.

========================  ==================================================================
Target                    Check
========================  ==================================================================
``eqcheck-synth-BUILD``   the synthesized netlist equals the RTL
``eqcheck-layout-BUILD``  the routed netlist equals the synthesized netlist, flop by flop
``eqcheck-BUILD``         both of the above, which carry the routed netlist to the RTL
``eqcheck-routed-BUILD``  the routed netlist equals the RTL, in one proof as long as the first
``gls-BUILD``             ``throughput`` on the synthesized netlist from unknown values,
                          with the control outputs known after reset
``gls-upsets-BUILD``      ``upset_tmr``, ``upset_param_scrub`` and ``gls_weight_upset`` on
                          the routed netlist, or on the synthesized one while none exists
``signoff``               all of the above, both builds
========================  ==================================================================

The proof against the RTL runs synthesis again with a reference of the RTL and
the inner stages written beside the netlist, and the new netlist is compared
byte for byte with that of ``make synth``. The proof takes the stages as hints
and counts only when the checker ends with a pass. An undecided proof fails.
The RTL reads past the end of a row of the record RAM in both builds, where it
gives x, so the netlist is allowed any value there. The check that no clock or
clear of the netlist pulses where the RTL does not is switched off, because it
stayed undecided (section 7.2), so glitches on clocks and clears are not judged.
The routed netlist is proved against the synthesized netlist with every flop
paired to the flop of the same name, which needs no stages. The routed netlist
is taken from ``ROUTED_NETLIST_BUILD``, by default ``6_final.v`` of the layout
flow.

The gate-level runs start every flop at x, with no random start state, and apply
reset as the RTL tests do. From two cycles after ``rst_ni`` rises to the end of
the test, ``decision_valid_o``, ``sda_oe_o`` and ``alarm_o`` are checked at every
falling edge, and ``decision_o`` in every cycle with ``decision_valid_o`` high.
These are the outputs of the block that carry control. The check fails on any
x or z, on fewer than 500 checked cycles, and when no word was taken. The I2C
bits are shortened as in the power runs.

An upset of the netlist forces the state net of the flop to the inverted value
until the next rising edge at the flop's own clock pin. At that edge the flop
loads what the logic computes from the upset value, so a flop on its hold path
keeps the upset until it is written, as after a real strike. The flops are found
by name in each netlist (``dv/gls/sites.py``), which also fails the run when the
netlist holds fewer TMR copy flops or datapath copy flops than the synthesized
netlist. The hooks serve upsets at once and after a load of a lane weight
register. A request that filters on pass, head or unit stops the test, because
those tags are not kept as such in a netlist. ``upset_tmr`` and
``upset_param_scrub`` are the RTL tests of section 1.1, unchanged.
``gls_weight_upset`` flips one bit of a lane weight register of datapath copy 0
right after it loads, once per road for six roads, armed 100 to 300 cycles after
the road's hits so that h is no longer zero. A flip that reaches a compare
must be voted with ``corrected`` set and MISMATCH and one CORRECTED counter up by
one, CORRECTED_FIRST in the barrel build. At least one flip must reach a
compare, and every word must match the model.

The per-copy parameter decoders are logic inside the parameter store and keep
no name of their own in a netlist, so they are covered by the equivalence proof
and not by a count.

7.2 Results
-----------

The results of the equivalence proofs are given in the following table. The
proofs ran with 3 threads at a load average of 50 to 120 on 8 cores.

=========================================  ==================  ==================
Proof                                      Barrel              End-cap
=========================================  ==================  ==================
synthesized netlist against the RTL,       undecided (exit 2)  undecided (exit 2)
with the control rule, 3600 s budget       after 3589 s        after 3591 s
synthesized netlist against the RTL,       pass after 2227 s   pass after 2200 s
without the control rule, 4800 s budget
routed netlist against the synthesized     pass after 258 s    pass after 300 s
netlist, flops paired
routed netlist against the RTL directly    not run             not run
=========================================  ==================  ==================

The first proof against the RTL ended undecided in both builds at the control
rule, because ``crc_q[0]`` of the parameter store had no partner in the
reference. That flop is one of 74 that synthesis keeps inverted. The second
proof compared 44 outputs, 616 pins of the two RAM macros and the inputs of
every flop, with the registers free and an x of the RTL allowed any value. Each
proof was run in the folder of ``eqcheck-synth-BUILD`` with its job file, in
two steps (synthesis, then the checker) rather than as one make call. The paired
proofs of the routed netlists compared 113,304 points (barrel) and 107,520
(end-cap). The routed netlists lack 3 and 2 flops of the synthesized ones, which
nothing reads (in the barrel build ``u_records.g_macro.read_row_q`` and bits 17
and 33 of ``emit_high_q`` of the road builder). The checker lists them as
one-sided and they change no output. Every TMR copy flop (4,446 in each build)
and every flop of both datapath copies is kept in the routed netlists.

The gate-level runs are given in the following table. Every run was four-state
from x, with the kit's cell models and no timing.

======================  ===========  ===================================================  =========
Run                     Netlist      Result                                               Time
======================  ===========  ===================================================  =========
``throughput`` barrel   synthesized  passed, 313,143 roads per s, control outputs known   9.7 min
                                     in 343,856 cycles, 160 words, the first after
                                     175,969 cycles
``throughput`` end-cap  synthesized  passed, 157,664 roads per s, control outputs known   12.3 min
                                     in 385,376 cycles, 160 words, the first after
                                     176,243 cycles
``upset_tmr`` barrel    synthesized  passed, 15 upsets of TMR copies in 9 roads masked,   38 min
                                     no flag or count
``upset_param_scrub``   synthesized  passed, barrel, single-bit error corrected on read,  40 min
                                     written back by the scrubber, double-bit error
                                     counted by the scrubber
``gls_weight_upset``    synthesized  passed, barrel, 5 of 6 upsets reached a compare and  55 min
                                     were voted with CORRECTED_FIRST, the sixth changed
                                     no product
three upset tests       routed       passed, barrel, by ``make gls-upsets-barrel``,       47 min
                                     the same outcomes as on the synthesized netlist
``upset_tmr`` end-cap   routed       passed, 15 upsets of TMR copies in 9 roads masked    30 min
======================  ===========  ===================================================  =========

In both builds the control outputs were unknown before reset and known in
every cycle after it. The upset runs on the synthesized netlist were started by
hand with the commands of ``gls-upsets-barrel``, before the routed netlist
existed. On the routed barrel netlist the three tests ran as one call of the
target, and the weight upsets reached a compare in the same 5 of 6 roads. An earlier form of ``gls_weight_upset`` that armed the upset at the
start of the road also passed, with 3 of 6 upsets reaching a compare, because
the h lanes multiply by zero in the first step.

7.3 Limits
----------

- The proofs against the RTL pass with the control rule off and with x of the
  RTL allowed any value. Glitches on clocks and clears are therefore checked by
  neither proof, and the reason the rule stayed undecided at ``crc_q[0]`` was
  not found.
- The routed netlist is proved against the RTL through the synthesized netlist.
  A direct proof (``eqcheck-routed-BUILD``) was not run, because the proof
  against the RTL takes over half an hour on this machine.
- The gate-level runs have no timing. One traffic test per build was run from
  x, so the check of the control outputs covers that test's reset and traffic
  alone.
- The upset hooks of the netlist serve upsets at once and after a load of a
  lane weight register. Upsets that the RTL tests time by pass, head or unit,
  reset-synchronizer upsets and gate-latch upsets have no netlist hook and stop
  a test that asks for them.
- The per-copy parameter decoders are not counted in the netlists, because
  they keep no name of their own.
- On the routed end-cap netlist only ``upset_tmr`` was run to the end. Its runs
  of ``upset_param_scrub`` and ``gls_weight_upset`` were stopped to give the
  barrel runs the machine, and no upset test ran on the synthesized end-cap
  netlist.
