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
reason. The hit lines of a layer whose valid bit is low are driven at random
unless a test holds them on purpose, because the block must stay correct with
them (interface specification, section 4.2). The plusarg ``STEADY_LINES`` holds them at zero
instead, and only the power run gives it. The traffic tests are listed in the
following table.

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
``dr03_buffers``                 upsets of a FIFO crossing, two bits of an event straw and a queue
                                 record
``dr04_param_double``            a double-bit weight error aborts the road with param_error
``dr05_mixed_lengths``           roads of mixed lengths overtaking each other
``dr06_port_max``                the decision port at full rate and under long stalls
``dr07_retune``                  configuration changed between events
``bunch_reset_out_of_phase``     flush and counts of an out-of-phase bunch reset
``bank_overwrite_after_check``   host writes to a bank after and during its check
``reset_sync_upset``             upsets of the reset synchronizer
===============================  ======================================================================

The tests of the clock hierarchy, the idle state and the ingest entry stage
are listed in the following table.

===============================  ======================================================================
Test                             Checks
===============================  ======================================================================
``idle_first_hit``               32 hits in one cycle after idle, after reset and at a bunch reset
``entry_timing``                 hits judged in their own cycle at crossings, bunch resets and ORBIT
``idle_i2c``                     a register written and read back after idle at 100 and 400 kHz
``idle_scrub``                   a parameter upset in idle written back within one scrub sweep
``idle_refresh``                 a TMR copy upset in idle restored, refresh interval at SCRUB = 16
``root_gate_upset``              extra and lost edges of every root gate under traffic
``leaf_gate_upset``              lost edges of the pool's header and record gates and of an output
                                 entry gate at a write, word by word against the model
``output_witness_upset``          the output queue's witness flop flipped while a word waits unread
``weight_min``                   weights of -128 on every lane in both banks against the model
===============================  ======================================================================

The hooks of ``root_gate_upset`` name the root-gate latches of every unit. A
request for a root that a unit does not build is refused and fails the test. A
lost edge of a data root is judged word by
word: each road must give the model's word, a voted word, a word aborted with
its flag or a word with the loss flag, and no other word may appear.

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
``stuck_lane``                   the carry-save sum register of a lane's tree held for many roads
``upset_tmr``                    one copy of a TMR register, masked
``tmr_refresh``                  a copy restored by the refresh strobe
``upset_param_scrub``            a weight word corrected on read and written back
``scrub_host_write``             host writes that meet a scrubber write-back
``upset_fifo_entry``             an elastic FIFO entry
``upset_fifo_head``              the waiting head of an elastic FIFO
``upset_fifo_entry_double``      two bits of a buffered hit, discarded with FIFO_ECC, DROP_L and loss
``upset_event``                  an event buffer straw, one bit corrected and two bits discarding the
                                 event
``upset_queue``                  a candidate header, one bit corrected, and two header bits or a
                                 record bit aborting the road
``upset_output_queue``           a queued decision word
``config_parity_road``           a road-table entry upset in one copy, outvoted, and in two copies,
                                 failing its parity
``config_parity_register``       a configuration register upset in one copy, outvoted, and in two
                                 copies, failing its parity
``lapped_crossings``             crossings closed without an event
``gate_latch_upset``             clock-gate latches flipped while the clock is high
``builder_root_upset``           data and copy roots of the road builder and the pool flipped while
                                 the clock is high, every word exact
``third_pass_beside_issue``      a third pass in one slot while the other slot issues
``upset_header_event``           single and double upsets of a waiting pool header and an event buffer
``fifo_head_written_back``       two single-bit upsets of one waiting FIFO head, both corrected
``valid_flop_idle``              a MAC stage valid set in an idle cycle, road not aborted
``gate_edge_lost``               a lost edge of each slot flag gate and of the late h7 load, voted
``retire_after_input_error``     a finished road retires within its bound beside failing reloads
``threshold_head_sweep``         THRESHOLD committed at each cycle around a head with both slots busy,
                                 word exact with either decision and no vote counted
``threshold_third_pass``         THRESHOLD committed at each cycle from a head's first results to its
                                 word after a first-result upset, voted with the model's score
``straw_window_upset``           a straw, window bound or step of the road builder's window compare
                                 upset while a road's word is written out, word exact or flagged
===============================  ======================================================================

In ``retire_after_input_error`` the port is stalled until both slots hold a
finished road, and every candidate still waiting in the pool then takes a
double-bit header upset. Once the port is ready again, the word of the slot
that retires second must be taken within B = (output_depth + 1) +
(queue_depth - 1) + 2 = 22 cycles. The bound follows from sections 1, 5 and 11
of the interface specification. At most output_depth words are queued and one
is on show when the port becomes ready, every other word that can leave first
belongs to a candidate of the pool (at most queue_depth - 1 besides the road
measured, with no new event), and a ready port takes one word per cycle. Two
cycles are allowed for the retire and the queue's output register. The test
also reports the cycles from the last write of the slot's head result to the
word. In ``make tests`` the measured road left 6 cycles after the port became
ready in both builds and in both cases (3 of 9 and 8 of 14 headers failing), so
it waited only for the five words queued or on show and for none of the
failing reloads.

In ``threshold_head_sweep`` road A hits all 32 layers of a road 31 straws wide
and road B follows at a distance of 20 to 300 cycles, drawn once per run, so
that both slots are busy during the head of A. THRESHOLD is set to S + 1, where S
is the model's score of A, and a one-byte write over I2C sets it to S. Its commit
is swept one cycle at a time, from 24 cycles after the last head result of A to
24 cycles before the first, as the testbench hooks see them in three runs without
the write. Every position takes a fresh pair of roads. The word of A must carry
the model's score with either decision and without corrected or uncorrectable,
and MISMATCH, CORRECTED_FIRST, CORRECTED_SECOND and DOUBLE_FAULT must not move.
The latest commit must give the old decision and the earliest the new one, the
decision must change exactly once over the sweep, and the last commit that gives
the new decision must lie in the cycle of the last head result or the next one,
where the verdict is taken. Every commit must land in the cycle it was aimed at,
and B's event must come before A's first head result and B's word after A's last.

In ``threshold_third_pass`` the first result of the head (A1 or P1) is upset in
one bit of its score, and the commit is swept from two cycles before the second
head result to the cycle the word is taken. Each word must be voted with the
model's score, and each road must add one to MISMATCH and CORRECTED_FIRST and
nothing to CORRECTED_SECOND or DOUBLE_FAULT. The earliest commit must give the
old decision and the commit in the cycle of the word the new one, with exactly
one change between, after the verdict on the first results. Every commit must
land in the cycle it was aimed at.

The tests written for code that no other test reaches (section 3) are listed
in the following table.

===============================  ======================================================================
Test                             Checks
===============================  ======================================================================
``min_hits_upset``               one upset copy of MIN_HITS is outvoted and flags nothing, roads of
                                 one and three layers give words with config_error while MIN_HITS
                                 upset to zero in two copies fails its parity, and none once it is
                                 written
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
``road``       road builder and candidate queue against the testbench's own scan, one
               and two flipped bits in event buffers and pool headers, TMR copies,
               root and gate latches flipped
``datapath``   MAC array and activation against the fixed-point model, Booth digits and
               rows against the product for all 2^18 operand pairs, one copy of a voted
               valid upset under traffic
``engine``     sequencer, sequencer slots and fault manager
``param``      parameter store, reload and scrubber
``i2c``        I2C target and register file
=============  ==================================================================

1.3 Other checks
----------------

The testbench's reference model is compared with the Python model (``make
model``) on 4,000 roads under each of eight parameter sets, two of which hold
-128 in every weight or on a sixth of the lanes of every row. The accuracy
run scores 20,000 generated roads on the barrel build and compares them with
the float model (``make accuracy``). The upset campaign draws
single-bit upsets of every flop and latch (``make upsets``, and the shorter
``make upsets-short``, section 1.5). The mutant run applies deliberate bugs to copies of the
tree and expects a test to fail for each (``make mutants``).

1.4 Mutants
-----------

The mutant table (``dv/mutants/mutants.tsv``) holds 30 deliberate one-line
faults of the RTL. Each row gives the file, the line number, the unit test
that is to catch the fault, and the text of the line before and after it.
``make mutants`` applies every row to its own copy of the committed tree,
checks that the copy still passes lint, and runs the row's unit test on the
event-driven simulator and then under Verilator. A row is killed when the test
fails, its cycle watchdog included. A copy that fails lint, a line that is not
found, an equivalence that is not proved and a run stopped by the wall-clock
limit of 900 s are not kills, and each fails the target as a survivor does.

A row is found at its line number, or by its text when edits above it have
moved the line. The text must then be unique in the file. When a change to the
RTL removes a line, its row leaves the table with a comment that gives the
reason, and ``dv/mutants/draw.py`` draws a new row in the same file from a
plan file (``dv/mutants/plan_*.txt``), so that the table keeps 30 rows. The
script picks lines with ``shuf`` from a random source made of the seed
``lullaby`` and the file name, and applies the first operator of a fixed list
that fits. New rows are appended and their numbers are never reused.

A surviving row that is proved equal to the original is listed with its
reason in ``dv/mutants/equivalent.txt``, and the run proves it again with
``dv/mutants/equiv.sh`` instead of running a test. M39 is the only such row.
It changes ``>`` to ``>=`` in the clamp of the head score, and a rounded score
of exactly 255 is clamped to 255 either way.

Every row was killed or proved equivalent. The rows of the files and unit
tests that changed last (M01, M04, M05, M21 to M26, M31, M36 to M39, M49 and
M51) were run on this tree with ``dv/mutants/run.sh``, and the other rows in one
run of ``make mutants`` (39 minutes with two jobs on the shared machine) on an
earlier tree that differs from this one in the head decision alone. Every kill
came from the event-driven simulator, on which the unit tests pass unmutated.
The first failed check of the testbench in each run is given in the following
table.

=====  ==========================  ==========  ==================================================
Row    File                        Test        First failed check of the testbench
=====  ==========================  ==========  ==================================================
M01    ``lul_mac_array.sv``        datapath    gate sums against the model
M04    ``lul_mac_array.sv``        datapath    gate sums against the model
M05    ``lul_mac_array.sv``        datapath    gate sums against the model
M11    ``lul_road_builder.sv``     road        unexpected write-out word
M12    ``lul_road_builder.sv``     road        unexpected write-out word
M13    ``lul_secded_dec.sv``       prim        decode of a clean SECDED word
M14    ``lul_output.sv``           prim        output word against the model
M18    ``lul_ingest.sv``           ingest      late-hit pulses of the closing crossing
M19    ``lul_candidate_queue.sv``  road        pool occupancy
M20    ``lul_candidate_queue.sv``  road        candidate not accepted
M21    ``lul_sequencer.sv``        engine      retired decision word
M22    ``lul_sequencer.sv``        engine      retired decision word
M23    ``lul_sequencer_slot.sv``   engine      lone road not retired, then the cycle watchdog
M24    ``lul_sequencer_slot.sv``   engine      cell state changed between read and update,
                                               then the cycle watchdog
M25    ``lul_fault_manager.sv``    engine      retired decision word
M26    ``lul_fault_manager.sv``    engine      retired decision word
M30    ``lul_fifo.sv``             prim        FIFO flags against the model
M31    ``lul_mac_array.sv``        datapath    gate sums against the model
M36    ``lul_activation.sv``       datapath    hidden value against the model
M37    ``lul_activation.sv``       datapath    head score against the model
M38    ``lul_activation.sv``       datapath    cell state against the model
M39    ``lul_activation.sv``       datapath    proved equivalent
M41    ``lul_regfile.sv``          i2c         configuration committed after the CRC
M42    ``lul_i2c_target.sv``       i2c         multi-byte register read
M44    ``lul_ingest_layer.sv``     ingest      event mask of the closing crossing
M46    ``lul_ingest_layer.sv``     ingest      corrected-flag pulses
M48    ``lul_param_store.sv``      param       error corrected after a scrubber restart
M49    ``lul_mac_array.sv``        datapath    clock roots of the MAC array woken
M50    ``lul_param_store.sv``      param       scrubber read order
M51    ``lul_activation.sv``       datapath    hidden value against the model
=====  ==========================  ==========  ==================================================

1.5 Upset campaign
------------------

The upset campaign forces single-bit upsets into the block under traffic, one
upset per window, in both builds. The sites are every flop and clock-gate latch
bit of the RTL, found in the elaborated netlist of each build by
``dv/upset/sites.py``. Pipeline, state and parameter registers are drawn alike,
the road table, the configuration registers and the copies of every TMR
register included. No register is left out by name. The candidate records are
an SRAM macro in the chip and are not drawn. A site is drawn with a weight equal
to its width, so every bit is equally likely, and the upset lands at a cycle
drawn between 300 and 1,200 cycles into the window's traffic. The flip is a
deposit 1 ns after a falling clock edge and holds until the design writes the
bit again. Before the windows run, the site table is checked in both
simulators (``upset_sites``) and the outcome rules below are checked on
made-up words (``upset_outcomes``).

Every word of a window is judged against the reference model. A word whose
fields other than the flags and parity equal the model's word counts as correct,
also when it carries the corrected flag of a vote, because the requirements
judge the decision that a road ends with. Such a word with loss or
config_error set, any other word with a flag and a word with bad parity count
as flagged. A word that matches no pending road by
crossing and road (for example a repeated word of an earlier road) stands for
the road left without a word. A window that is not correct is followed by
1,000 cycles of probe traffic, and by a reset and a new configuration when the
probe is not clean. The upset then takes the worse outcome of the two. A
parameter word keeps its upset until the scrubber reaches it, which can take a
whole sweep of both banks. The next window starts only when every parameter
word of both banks is a valid code word again, and a word that is still in
error after one further sweep is reported with that upset. The outcomes, from
best to worst, are given in the following table.

===========  =================================================================
Outcome      Condition
===========  =================================================================
correct      every road gave its expected word, with no flag but corrected
flagged      every road gave its word or a flagged word in its place, and at
             least one word carried a flag
missing      a road gave no word and no word came in its place
hang         the probe traffic gave no word
silent       a word without a flag differs from its expectation, or matches no
             pending road
===========  =================================================================

The campaign passes only when both criteria of the following table are met on
each build. The same criteria judge ``make upsets`` (5,000 upsets per build)
and ``make upsets-short`` (500). A chunk that does not finish, an upset without
a result line and a failed site or outcome check fail the campaign.

======================================  ============
Criterion                               Limit
======================================  ============
upsets that end correct                 at least 99%
upsets that end silent                  at most 0.2%
======================================  ============

The report (``report.txt`` in the output folder) gives the outcomes per unit
and lists every upset that did not end correct with its site, its words and
the design messages of its window. A silent upset whose unflagged word matched
no pending road is marked as such.

The full campaign of this tree (``make upsets``) gave the figures of the
following table. No upset left a road without a word or hung the block, no
silent word flipped a decision or matched no pending road, and every probe
after a bad window was clean.

======================================  ============  ============
Figure                                  Barrel        End-cap
======================================  ============  ============
upsets                                  5,000         5,000
correct                                 99.96%        99.84%
flagged                                 1             6
silent                                  1 (0.02%)     2 (0.04%)
======================================  ============  ============

The three silent upsets hit the straws (``emit_straw_q``) and the step of the
window bounds (``emit_step_q``) that the road builder holds for the window
compare of its write-out. Each word came out with one hit less and no flag.
These registers have no protection (architecture, section 2.2), and the test
``straw_window_upset`` drives such upsets on purpose and is listed as known.
The flagged upsets hit the parameter error bit of a MAC array's multiply stage
(``mul_param_error_q``, three upsets, the road aborted with param_error) and
the entry valid of an ingest layer (``entry_valid_q``, four upsets in the
end-cap build, the next word carrying the loss flag).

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
and ``make coverage`` sums them over the tests of its list and fails when a
point is never hit.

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

2.1 Results
-----------

The hits of every point in the coverage run of section 3.2 are given in the
following table, summed over the runs that passed. Every point was hit, and
``drop_fifo_ecc`` only by ``upset_fifo_entry_double``.

=============================  =======  =======  ================================================================
Point                          Barrel   End-cap  Hit by
=============================  =======  =======  ================================================================
shared_hit                     265      760      ``double_fault_head``, ``lapped_crossings``, ``bunch_reset_out_of_phase`` and 2 more
third_pass_upset               28       33       ``upset_lane_register``
reload_mid_road                2        0        ``bank_overwrite_after_check``
pool_overflow                  234      110      ``double_fault_head``, ``lapped_crossings``, ``counters_lapped`` and 1 more
cell_saturated                 1115     1807     ``bank_overwrite_after_check``, ``config_parity_register``, ``config_parity_road`` and 19 more
third_pass_beside_issue        0        15       ``third_pass_beside_issue``
retire_held                    40784    3745     ``bank_overwrite_after_check``, ``lapped_crossings``, ``upset_output_queue``
port_stall                     45254    6287     ``bank_overwrite_after_check``, ``lapped_crossings``, ``upset_output_queue`` and 2 more
flag_corrected                 111      83       ``upset_lane_register``, ``upset_output_queue``, ``third_pass_beside_issue``
flag_uncorrectable             1        31       ``double_fault_head``, ``upset_lane_register``
flag_param_error               0        30       ``dr04_param_double``
flag_input_error               1        1        ``dr03_buffers``
flag_loss                      11       9        ``counters_hits``, ``double_fault_head``, ``dr02_closing_hit`` and 6 more
flag_config_error              9        6        ``config_parity_register``, ``config_parity_road``, ``min_hits_upset``
flag_bank                      341      1280     ``bank_overwrite_after_check``, ``config_parity_register``, ``config_parity_road`` and 20 more
flag_decision                  227      696      ``bank_overwrite_after_check``, ``config_parity_register``, ``config_parity_road`` and 19 more
drop_late                      4046     0        ``counters_hits``, ``dr02_closing_hit``
drop_order                     1        0        ``counters_hits``
drop_overflow                  2        236      ``lapped_crossings``, ``dr06_port_max``
drop_discard                   6        322      ``lapped_crossings``, ``counters_lapped``
drop_flush                     1        4        ``counters_hits``, ``bunch_reset_out_of_phase``
drop_fifo_ecc                  1        1        ``upset_fifo_entry_double``
drop_lapped                    6        322      ``lapped_crossings``, ``counters_lapped``
drop_cand_overflow             234      110      ``double_fault_head``, ``lapped_crossings``, ``counters_lapped`` and 1 more
drop_event_parity              1        1        ``dr03_buffers``
bunch_reset_at_wrap            1        0        ``dr01_orbit_wrap``
bunch_reset_away_from_wrap     18       19       ``bank_overwrite_after_check``, ``config_parity_register``, ``config_parity_road`` and 20 more
refused_write                  16       0        ``bank_overwrite_after_check``
refused_shadow_bank            16       0        ``bank_overwrite_after_check``
=============================  =======  =======  ================================================================

3. Line and branch coverage
===========================

``make coverage`` runs the top-level tests listed in ``dv/coverage/tests.list``
under Verilator with line and branch coverage. The list is a subset of
``dv/tb/tests.list``, each line as it stands there, chosen so that every cover
point of section 2 is hit and each build reaches the target: the fault tests,
which reach the rare paths, on both builds, and one test for each cover point
that they miss, named in the list beside it.
The tests load their parameters and roads as in ``make tests``, so those that
are not about the load path take the testbench's back door. The unit tests are
not run, because the figures do not need them and each unit model is a compile
of its own; ``COVERAGE_UNITS`` names unit tests to add (``UNITS`` for all).

The two top-level models (one per build) are built once, side by side, and
their C++ is compiled by sub-makes that share the ``JOBS`` slots of the run,
with ``-O1`` (``COVERAGE_OPT``), which compiles the megabyte-sized files of the
models several times faster than Verilator's default ``-Os``. The tests start
when both models are built and run ``JOBS`` at a time (``TEST_JOBS``). Each
test writes its own data file, which ``dv/coverage/compact.py`` sums over
instances and parameter sets before it is kept, so that a line is covered when
any instance ran it.

The data of each build's tests is merged with ``verilator_coverage --write``,
and the figures are those that ``verilator_coverage --report summary`` prints
for the merged file, read by ``dv/coverage/report.py``. The tool sorts its
points into types and prints a figure for each. In Verilator 5.052 a ``line``
point is a block of statements, an arm of an ``if``-``else if`` chain or an
item of a ``case``, and a ``branch`` point is one of the two arms of a lone
``if``, the implied ``else`` included (seen on small modules). The ``line`` and
``branch`` figures of each build must reach 90%
(``COVERAGE_TARGET``). The run fails below it, when a figure is missing from
the summary or cannot be read, on a failed test and on a cover point never hit.
A test that fails stops before Verilator writes its data, so a failed test adds
nothing to the figures.

The outputs are written to ``build/coverage/``, as given in the following table.

==============================  ==============================================================
File                            Contents
==============================  ==============================================================
``report.txt``                  the summary of ``verilator_coverage`` for each build, and the
                                line and branch figures against the target
``cover_points.txt``            hits of every cover point per build, with the tests that hit it
``annotated/BUILD/``            sources with the count of every point, ``%000000`` where no
                                test reached it
``BUILD.dat``                   merged data of one build
``runs.log``                    builds and test results
==============================  ==============================================================

3.1 Exclusions
--------------

The exclusions sit where Verilator reads them. ``dv/coverage/coverage.vlt``, a
Verilator configuration file given to the coverage models, turns coverage off
for every file under ``dv/``: the testbenches, the reference model and the
upset hooks are not design, and without it their points would be counted with
those of ``rtl/``. It also turns coverage off for Verilator's own std package
(``verilated_std.sv``), which the testbench's classes pull in. These are the
only exclusions outside ``rtl/``.

In ``rtl/``, each assertion section, with the helper logic that only the
assertions read, is closed in ``// verilator coverage_off`` and
``// verilator coverage_on`` with a comment giving the reason. All 18 files of
``rtl/`` that hold such a section carry the pragmas. The other files have no
code that is not design (the ``$error`` of an unsupported width in the SECDED
coders is elaborated only for such a width and gives no point).

The former exclusion list, ``dv/coverage/exclude.txt``, applied by the report
script, is gone. Its other rules are not replaced, so the code they named now
counts in the figures: the constant functions of ``lul_row_csa``,
``lul_mac_array`` and ``lul_activation``, the ``if`` arm of ``if (...) return``
in functions, the functions that choose on the number of copies, the hold arms
of gated registers that only an upset gate latch reaches, the word-index guards
of the parameter store and the one-row guard of ``lul_row_csa``. The build
wrappers ``lul_barrel`` and ``lul_endcap`` give no points, since the testbench
instantiates ``lul_top``.

3.2 Results
-----------

The coverage of this tree was measured by ``make coverage`` inside the run of
``.ci/run`` of section 5.4, which also gives its time. Every run of the list
passed and all 29 cover points were hit over both builds. The figures are given
in the following table.

=======  ==================  ==================
Build    Lines of ``rtl/``   Branches
=======  ==================  ==================
Barrel   97.6% (439 of 450)  90.8% (534 of 588)
End-cap  97.1% (437 of 450)  90.7% (526 of 580)
=======  ==================  ==================

The branch figures clear the target by 4 branches in each build. The reset
arms of flops on gated roots and the lost-edge repairs of the pool and the
output queue are reached only by ``reset_mid_traffic`` and
``leaf_gate_upset``.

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
``yosys-abc``, ``yices-smt2`` and ``bitwuzla``. ``make formal-NAME`` runs one
proof, and the logs are written to ``build/formal/``.

Ordered data are checked with two tracked elements. The harness picks two
arbitrary accepted words (or candidates) with a free input, counts the words
ahead of each, and asserts that each leaves when its count reaches zero, with
its own data, and that the second never leaves before the first. Because the
choice is free, the proof covers every pair of words. The FIFO and ingest
proofs share this scoreboard (``lul_track_pair.sv``).

Every proof is unbounded. The k-induction proofs state the induction depth,
which is also the depth of their base case.

4.2 Properties
--------------

The properties of each proof are listed in the following table. The times are
the CPU time of the prover, which ``run.sh`` prints, with the clock time in
parentheses. They were measured in the ``formal`` target of the run of
``.ci/run`` of section 5.4, beside the other CI targets on the 8-core machine,
whose load average read between 20 and 27 during the run. The twelve proofs
took 23 minutes of CPU time together.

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
     - 1 s (2 s)
   * - ``fifo``
     - ``lul_fifo`` at depth 4: count equals accepted pushes less pops and
       never exceeds the depth, ``full_o`` and ``empty_o`` follow the count,
       and the two tracked words leave in order with their data, so nothing
       is lost or duplicated.
     - abc pdr
     - unbounded
     - 10 s (17 s)
   * - ``ingest_layer``
     - The elastic FIFO of ``lul_ingest_layer`` at depth 4: the entry
       register holds each presented hit whole for the next cycle, a hit is
       taken exactly when none of the late, order and overflow pulses names
       it in that cycle, no pulse comes without a hit in the entry register, a
       head leaves exactly when a flush, hit, discard or error pulse shows it,
       the count stays within the depth and the flush count within the count,
       and the two tracked hits leave in order with their decoded data, also
       on ``hit_o``.
     - smtbmc bitwuzla
     - k = 3
     - 10 s (15 s)
   * - ``candidate_queue``
     - ``lul_candidate_queue`` at 8 entries: the busy entries are exactly the
       candidate being filled, the waiting ones and the ones popped and not yet
       released, and no entry is in two of these sets or twice in the waiting
       list. The occupancy equals filling plus waiting plus held. The head is
       never an entry that is held. The two tracked candidates are popped in
       the order of their acceptance, each from the entry it was written to
       and with the header it was accepted with. While a tracked candidate
       waits, its entry holds the code word of that header. Every waiting
       header is a clean code word (``p_clean``, stated for each entry
       because the induction closes far sooner with it).
     - smtbmc bitwuzla
     - k = 3
     - 63 s (204 s)
   * - ``fault_manager``, ``fault_manager_endcap``
     - ``lul_fault_manager`` in each build at full size: when the two first
       results (A1 and B1, or P1 and P2) differ in any bit, the verdict
       carries the mismatch or parameter flag. When no third result repeats a
       first one (a double fault), the verdict carries the mismatch flag
       without the corrected flag. A slot's committed state changes only at
       its road start (to zero) or at a step commit of that slot, and then
       only to a value held by two agreeing results: both first results, or a
       first and a third. Agreeing first results without a parameter error
       are committed. A head verdict carries a score backed in the same way,
       and its decision is set when that score is at least THRESHOLD.
       A result of the slot's current generation is stored, with its written
       bit, in the buffer of its copy and pass (one buffer entry, chosen
       freely, is tracked).
     - smtbmc yices
     - k = 2
     - 441 s (1,418 s), 68 s (225 s)
   * - ``sequencer_port``, ``sequencer_port_endcap``
     - ``lul_sequencer`` with both slots in each build, the output port
       stalled at will: a retire on show stays, unchanged, until it is taken
       (``p_retire_held``), and a release comes exactly with a taken retire.
       Every release names the entry of a slot that holds a road, so a road
       retires once, and the retire carries the road, crossing, hit count and
       configuration error of the header that slot was loaded with. A slot
       is loaded only when free or in the cycle its retire is taken, the two
       slots never hold the same entry, and ``slot_busy_o`` follows the loads
       and releases.
     - abc pdr
     - unbounded
     - 70 s (238 s), 83 s (287 s)
   * - ``sequencer_bound``, ``sequencer_bound_endcap``
     - ``lul_sequencer`` in each build, a lone road (the pool offers a
       candidate only while both slots are free), the output port ready: a
       step or head commit comes at most B cycles after the load or the
       previous commit (``p_step_bound``), the slot releases its entry at
       most B + W + 1 cycles after its last commit (``p_end_bound``) and at
       most W + 1 cycles after its head commit (``p_head_retire``), and the
       head is committed once. The load and release properties of
       ``sequencer_port`` hold here too.
     - abc pdr
     - unbounded
     - 78 s (266 s), 264 s (860 s)
   * - ``sequencer_retire``, ``sequencer_retire_endcap``
     - ``lul_sequencer`` with both slots loading in each build, the output
       port stalled at will: a slot's retire is on the port whenever the
       slot retires, and a finished road waits for at most W cycles in which
       the port is ready (``p_retire_wait``). The properties of
       ``sequencer_port`` hold here too.
     - abc pdr
     - unbounded
     - 80 s (280 s), 190 s (566 s)

4.3 Retire bound of the sequencer
---------------------------------

A loaded slot retires within N = (S + 1) B + W + 1 cycles while the output
port is ready, third passes included. S is the number of set bits of the
road's mask (at most 32), B the step bound and W the retire wait. With S = 32
this gives 1470 cycles in the barrel build and 1998 in the end-cap build. The
figures come from the architecture as follows, with C = 8 issue cycles per
chunk (one per unit), D = 5 cycles from the last issue cycle of a closing pass
to its verdict, and P first passes per step (1 in the barrel build, 2 in the
end-cap build).

- B = 2 + 2C (P + 1) + 2D, which is 44 cycles (barrel) and 60 cycles
  (end-cap). The first chunk of a road is ready 2 cycles after the load,
  when its record is registered. After a commit the next chunk is ready no
  later than the verdict, because the step gap (3 cycles) and the vote gap
  (5 cycles) end before the verdict comes 5 cycles after its chunk. Each of
  the P first passes and the third pass waits for at most one chunk of the
  other slot, since the grant alternates, and then issues for C cycles. The
  first compare and the vote each come D cycles after their chunk. A chunk
  issued ahead and squashed is cut at the verdict and adds nothing. Head
  chunks are one cycle long, so the head takes less than a step.
- W = 1. With the port ready, a retire on show is taken in its cycle, and a
  taken retire passes the turn to the other slot. A finished slot therefore
  waits only for the one cycle in which the other slot's retire is taken,
  even when that slot is reloaded at its retire with a candidate whose
  header fails parity and retires again at once.
- A road commits at most S steps and one head. Each commit comes within B of
  the previous one or of the load, and the road leaves at most W + 1 cycles
  after its head commit. An aborted road leaves at most B + W + 1 cycles
  after its last commit, which is no later.

B and W are defined once, in ``dv/formal/lul_sequencer_bound_pkg.sv``, which
the harness and the bind file import. ``sequencer_bound`` proves the commit and
retire terms with these B and W for a lone road in each build, and
``sequencer_retire`` proves W with both slots loading. The step count (at most
S step commits, each for a set bit of the mask and each layer once) is checked
in simulation only, because its proof is undecided (section 4.7). With both
slots loaded, B is checked in simulation only (section 4.5).

4.4 Abstractions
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
     - Used by the ingest, candidate pool, fault manager and sequencer
       proofs, which inject no upsets. The TMR proof shows that without
       upsets the voted output equals this register.
   * - Upsets in the TMR proof
     - Yosys ``abstract -state`` loads a free value into one copy at every
       edge where the harness raises that copy's upset signal.
   * - Record RAM of the candidate pool
     - Not in the cone of any property, so Yosys removes it. Record data are
       not checked by the proof.
   * - Header upsets of the candidate pool
     - None are injected, so a head never has a single or double error in the
       proof. The rewrite of a head with a single error and the wrong parity
       of a double error are checked by the unit test ``road`` and the
       top-level upset tests only.
   * - Window inputs of the ingest layer
     - Orbit length, open crossing, counter and close are free inputs, not the
       aligner's values. The FIFO properties hold for any of their values.
   * - SECDED decoder
     - ``$onehot`` is not supported by the frontend, so the proof script
       rewrites the one use in the decoder into the equivalent mask test on
       a copy in the proof folder.
   * - Fault manager inputs
     - Results, slot generations, road starts, due verdicts and THRESHOLD
       are free. The properties concern the buffers of the commit slot, the
       committed state and the head verdict, and do not depend on the
       datapath order.
   * - Datapath and fault manager of the sequencer
     - A verdict comes 5 cycles after the last issue cycle of a closing pass
       (pass 0 in the barrel build, pass 1 in the end-cap build, or a third
       pass), for that slot and with that head bit, when the slot still has
       the generation of that issue. A free input drops a due verdict, and
       another gives a verdict for a free slot in a cycle in which none is
       due, as a repeated result would. ``verdict_due_o`` must name exactly
       the due verdicts.
       Mismatch, parameter error, score and decision are free, and the
       corrected flag only follows a third pass without mismatch. A
       mismatch after a first compare therefore asks for a third pass and a
       mismatch after a third pass is a double fault.
   * - Candidate pool of the sequencer
     - The head is valid while the model has waiting candidates, which arrive
       at most one every 8 cycles while waiting and held entries number fewer
       than 16. The offered entry is never one a slot holds. The header,
       including its parity, is free. In the bound proofs a candidate is
       offered only while both slots are free.
   * - Records of the sequencer
     - Only the parity bit of each record is free, the data bits are zero.
       Record data reach ``x_o`` alone, and the layer of a step comes from
       the sequencer's own read tag.

4.5 Simulation checks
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
     - Checks the header of every popped candidate, not only of two. A head
       with a double error is left out of the header check, and a head with
       a single error must be held back for the cycle of its rewrite.
       ``p_clean`` has no counterpart, because the unit test flips header
       bits on purpose.
   * - ``lul_fault_manager_sva.sv``
     - ``engine``
     - Reads the buffers of the commit slot through the design's own
       ``value`` and ``filled`` signals.
   * - ``lul_sequencer_sva.sv``
     - ``engine``
     - Both slots loaded, with the real fault manager and the testbench's
       faults. Checks every layer instead of one, and also that each verdict
       follows a closing issue of its slot by 5 cycles. The bound counters
       skip the cycles in which the port holds a retire back.

The engine unit test passes with both bind files on both simulators with seed
1 (2374 checks on the event-driven simulator, 2370 on Verilator), and on the
event-driven simulator with seeds 2 and 3. With the due verdicts, the retire
turn and the closing results repeated in idle cycles (fault kind 16), it passes
with seed 1 on the event-driven simulator (2402 checks, 7 and 12 repeated
results in the two builds) and on Verilator (2393 checks, 7 and 9 repeated
results). On the event-driven simulator it fails with 15 errors when the fault
manager and the slots take every verdict as before. With B set
to 10 in a copy of ``lul_sequencer_sva.sv``, ``p_step_bound`` fails on the
event-driven simulator, which shows that the bind is active.

4.6 Checks of the harnesses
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
   * - ``sequencer_port``
     - retire port given to slot 1 whenever slot 1 retires
     - ``FAIL``, ``p_retire_held``
   * - ``sequencer_bound``
     - step bound B lowered to 20 in the harness
     - ``FAIL``, ``p_step_bound``
   * - ``sequencer_retire``
     - retire turn kept on a slot whose retire was taken
     - ``FAIL``, ``p_retire_wait`` at step 20

The mutant rows of section 1.4 that lie in a proved unit were also run
against that unit's proof, each in its own copy of the tree, with
``dv/formal/run.sh``. The results are given in the following table. ``FAIL``
names the first failed assertion. ``UNKNOWN`` is an induction that failed
after the base case had passed, which fails ``make formal`` as well but gives
no trace. A ``PASS`` means that the proof does not cover the fault, which the
row's unit test catches.

=====  ====================  ============  ========================================================
Row    Proof                 Result        Notes
=====  ====================  ============  ========================================================
M30    ``fifo``              ``FAIL``      ``p_full``
M44    ``ingest_layer``      ``UNKNOWN``   ``p_flags`` in the induction, base case of depth 3 passed
M46    ``ingest_layer``      ``FAIL``      ``p_count`` in the base case
M19    ``candidate_queue``   ``FAIL``      ``p_busy``
M20    ``candidate_queue``   ``FAIL``      ``p_busy``
M22    ``sequencer_port``    ``FAIL``      ``p_retire_held``
M21    ``sequencer_port``    ``PASS``      the load asks for no record read, the road still
                                           retires within the bounds, and the layers it steps
                                           are proved only by ``sequencer_layers``, which is
                                           undecided (section 4.7)
M21    ``sequencer_bound``   ``PASS``      as above
M23    ``sequencer_port``    ``PASS``      the step count is proved only by ``sequencer_layers``
M23    ``sequencer_bound``   ``PASS``      as above
M25    ``fault_manager``     ``PASS``      the first results are cleared at a mismatch, so the
                                           third pass finds none to agree with and ends as a
                                           double fault, which the properties allow
M26    ``fault_manager``     ``UNKNOWN``   ``p_double_flagged`` and ``p_head_backed`` in the
                                           induction, base case of depth 2 passed
=====  ====================  ============  ========================================================

4.7 Limits
----------

The bound of section 4.3 is proved for a lone road only. Two runs were
stopped undecided and are not in ``FORMAL_PROOFS``. The same bound with both
slots free to load (``make formal-sequencer_bound_two``) had no result after
more than 6 minutes of CPU time (100 minutes of clock time). The lone road
closes in 93 s, so the interleaving of the two slots is what keeps this run
open. The step count of a lone road in the barrel build (``make
formal-sequencer_layers``) had no result after 13.5 minutes of CPU time (97
minutes of clock time). The step bound of interleaved roads and the step
count are therefore covered by the argument of section 4.3 and the
simulation check alone. The retire wait W is proved with both slots loading
(``sequencer_retire``).

The candidate pool is proved at 8 entries, because at 4 entries
``lul_candidate_queue.sv`` does not elaborate (the waiting-list tail is
indexed with a 4-bit slice of a 3-bit count).

The fault manager proofs take the verdict timing from the design (the commit
register and the slot generation). They do not prove that every step gets a
verdict. The sequencer proofs assume that timing for the fault manager.

The mutual exclusion of ``late_o``, ``order_o`` and ``overflow_o`` and the
window rules of the ingest layer are not proved.

5. Continuous integration
=========================

5.1 Layout
----------

CI runs ``.ci/run`` in a fresh clone. The script installs the Debian packages
that CI calls (``make``, ``g++``, ``git``, ``perl`` and ``coreutils``) when one
is missing, checks that every other tool is on the path, builds a new Python
environment with the packages of the accuracy flow and runs ``make ci``. A
missing tool, a failed install or a failed target fails the run. The run needs
nothing from ``HOME``.

``make ci`` runs the targets of the following table side by side, each with a
fixed number of jobs, and writes the log of each to ``build/ci/``. A target that
fails prints the end of its log. At the end the wall and CPU seconds of every
target are printed, followed by the count of passed and failed targets.

==================  ========================================================  ====================
Target              Contents                                                  Jobs
==================  ========================================================  ====================
``lint``            Verilator ``-Wall`` and slang, both builds                1 per build
``elab``            synthesis lint, latches, loops and undriven nets refused  1 per build
``test``            unit tests and top-level tests on the event-driven        8 tests at once,
                    simulator, model cross-check, accuracy of the barrel      Verilator with 2
                    build
``coverage``        line, branch and cover-point coverage of section 3        4 compile jobs over
                                                                              both models, then
                                                                              4 tests at once
``formal``          formal proofs of section 4                                1 per proof
``mutants``         deliberate bugs, each run on the test that catches it     2
==================  ========================================================  ====================

The jobs add up to more than the 8 cores while the short targets run, so that
the cores stay busy when only the tests and coverage are left. The unit tests
and the formal proofs are make prerequisites, and they share the 8 job slots of
``make ci`` (``CI_SLOTS``) with the targets, so they run in parallel once the
short targets have given their slots back. A compile job of a top-level
Verilator model takes up to 1 GB, so coverage keeps to 4 compile jobs beside
the other targets. ``upsets-short`` (500 upsets per build) is not in the
default list because it does not fit in the half hour beside the others
(section 5.4). ``CI_TARGETS`` in the environment chooses the targets, for
example ``CI_TARGETS="lint elab test coverage formal mutants upsets-short"``.

5.2 Test order
--------------

``dv/tb/run_tests.sh`` starts the top-level tests longest first, in the order
of the CPU seconds in ``dv/tb/test_times.txt``, so that no long test is left
running alone at the end. Every run writes the wall and CPU seconds of its tests
in the same form to ``build/tb/LABEL/times.txt``, and the file of a full run of
``make tests`` on an idle machine is to be copied to ``dv/tb/test_times.txt``.
Lines of ``tests.list`` missing from the file start first, in the order of the
list. No such run has been made yet, so the file is not in the repository and
the tests start in the order of the list, which begins with the long basic
tests. A test that runs longer than
``TEST_TIMEOUT`` (5,400 s) fails. Under Verilator both builds of the testbench
are compiled at the same time, because most of a Verilator build runs on one
core.

5.3 Where the time goes
-----------------------

The event-driven simulator compiles the testbench at every run. The cost of the
compile was measured as a run that stops at time zero, against whole tests, as
given in the following table.

==========================================  =============  ==========================
Run                                         CPU time       Load average
==========================================  =============  ==========================
testbench compile, either build             1.5 to 1.9 s   30 to 60
testbench compile with the upset sites      2.8 s          60
site table of one build (Yosys and slang)   28 s           60
``latency``, barrel                         69 to 94 s     55 to 60
``latency``, barrel                         125 s          about 100
``i2c_min_timing``, either build            89 to 93 s     about 100
==========================================  =============  ==========================

The compile is about 2% of a top-level test, so sharing one compile among the
tests would save about 4 CPU minutes over the whole list. The simulator has a
batch mode that does this, but it reports nothing until its last run has
finished, so it is not used. The upset campaign compiles once per chunk for the
same reason. Running the simulator on one thread, or with its run-time checks
off, changed the CPU time of ``latency`` by less than the spread between
repeated runs. Note that the CPU time of a test grows with the load of the
machine, so the figures above are upper figures.

A large part of a top-level test is the bring-up before the first road. In
``latency`` the first road is scored at cycle 299,263 of 506,960, and
``i2c_min_timing`` runs 393,580 cycles.

5.4 Times
---------

``.ci/run`` ran in a fresh clone of commit 88a4cee with an empty HOME, on a
machine with 8 cores (Intel Xeon at 2.00 GHz) and no other work. The commits
after it change documents only. All six targets passed. The wall and CPU time
of each target, as ``make ci`` prints them, are given in the following table.
The whole run is the time of ``.ci/run``, with the Python environment.

=============  ===========  ===========  ==============================================
Target         Wall time    CPU time     Most of the time
=============  ===========  ===========  ==============================================
``lint``       65 s         48 s         Verilator and slang, both builds
``elab``       6 s          6 s          the synthesis lint, both builds
``test``       3,952 s      19,344 s     unit tests, 189 top-level runs, the model
                                         cross-check and the accuracy run
``coverage``   3,547 s      5,577 s      the coverage models and the runs of the list
``formal``     1,438 s      1,365 s      12 proofs
``mutants``    1,593 s      1,235 s      30 mutant runs
whole run      3,977 s      460 min      the targets run side by side
=============  ===========  ===========  ==============================================

The run misses the half hour of the requirements. The event-driven top-level
tests are most of the CPU time, so they run eight at once and fill the machine
after the other targets have ended. No target is dropped to meet the half hour.

The full campaign of ``make upsets`` (5,000 upsets per build) stays outside CI.
On this tree it took 1,691 s with 6 jobs and 24 chunks per build
(``UPSET_JOBS=6 UPSET_CHUNKS=24``), on a machine shared with two layouts. Each
window also waits for the scrubber to repair the parameter words, which about
doubles the simulated cycles of a window that hit a parameter word.

6. Known failures and limits
============================

- ``root_gate_upset`` is listed as known in both builds. A lost edge of the
  register file's data root drops the counter increments of that edge, so
  CANDIDATES ends one below the number of words taken and the final counter
  check fails. Every word of the lost-edge cases is judged correct or flagged.
- ``straw_window_upset`` is listed as known in both builds. A straw that the
  road builder holds only for the window compare, a window bound or the step of
  the bounds takes a single-bit upset while a road's word is written out. The hits it
  moves out of the window are dropped with a consistent mask parity, so the
  road's word comes out with fewer hits, at times with another score and
  decision, and no flag. The upset campaign found the straw case in the barrel
  build (upset 1006, ``emit_straw_q`` bit 20, hits 30 for 31).
- The cover points are counted in the testbench as well as in the covergroup
  ``cg_points``. The summary of ``verilator_coverage`` gives the covergroup per
  build, where a point that only the other build reaches counts as missed, so
  ``make coverage`` judges the counts of the logs over both builds and prints
  the covergroup figure beside them.
- Line and branch coverage is measured per source line over all instances, so a
  line run by one datapath copy covers the same line of the other copy.
- The coverage pragmas of ``rtl/`` are comments that Verilator reads. A new
  assertion section placed outside them counts as design until its own pragmas
  are added.
- A test that stops on an error writes no coverage data, so a failed run
  adds nothing to the figures.
- CI runs the unit tests and 136 of the 187 top-level runs on the
  event-driven simulator only. ``make units`` and ``make tests-vl`` run them
  under Verilator outside CI.

7. Netlist checks
=================

7.1 Method
----------

The netlists are checked by equivalence with the RTL and by top-level tests in
the event-driven simulator with the kit's cell models and no timing. The
targets are listed in the following table. They run outside CI.

==============================  =====================================================================
Target                          Check
==============================  =====================================================================
``equivalence-synth-BUILD``     the synthesized netlist equals the RTL
``equivalence-layout-BUILD``    the routed netlist equals the synthesized netlist, flop by flop
``equivalence-BUILD``           both of the above, which carry the routed netlist to the RTL
``equivalence-routed-BUILD``    the routed netlist equals the RTL, in one proof as long as the first
``gls-BUILD``                   ``throughput`` on the synthesized netlist from unknown values,
                                with the control outputs known after reset
``gls-upsets-BUILD``            ``upset_tmr``, ``upset_param_scrub`` and ``gls_weight_upset`` on
                                the routed netlist, or on the synthesized one while none exists
``signoff``                     all of the above, both builds
==============================  =====================================================================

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

The netlist checks of this tree ran on the synthesized netlists and on the
routed netlists of the layouts in the layout document (section 4), with the
results of the following table. The proofs ran with 3 threads (against the
RTL) and 2 threads (routed against synthesized) beside the layouts and CI.

=========================================  ==================  ==================
Check                                      Barrel              End-cap
=========================================  ==================  ==================
synthesized netlist against the RTL,       pass after 427 s    pass after 231 s
without the control rule, 4800 s budget
routed netlist against the synthesized     pass after 21 s     pass after 22 s
netlist, flops paired
routed netlist against the RTL directly    not run             not run
``throughput`` on the synthesized          passed, 313,143     passed, 157,664
netlist from x                             roads per s         roads per s
``upset_tmr`` on the routed netlist        passed              passed
``upset_param_scrub`` on the routed        passed              passed
netlist
``gls_weight_upset`` on the routed         passed, 4 of 6      passed, 3 of 6
netlist                                    upsets voted        upsets voted
=========================================  ==================  ==================

The proofs against the RTL compared 44 outputs, 616 pins of the two RAM macros
and the inputs of every flop, with the registers free and an x of the RTL
allowed any value. The paired barrel proof compared 126,408 points of the
routed netlist, which lacks 2 flops of the synthesized one that nothing reads.
``throughput`` found the control outputs unknown before reset and known after
it (343,856 cycles barrel, 385,376 end-cap). ``upset_tmr`` masked 16 upsets of
TMR copies in each build without a flag or count. In ``upset_param_scrub`` the
single-bit error was corrected on read and written back by the scrubber, and
the double-bit error was counted by it. In ``gls_weight_upset`` the upsets
that reached a compare were voted with CORRECTED_FIRST, and the others changed
no product. Each gate-level run took one to two minutes. On an earlier tree
the proof against the RTL with the control rule on ended undecided after an
hour in both builds, at ``crc_q[0]`` of the parameter store, one of 74 flops
that synthesis keeps inverted, which then has no partner in the reference.

7.3 Limits
----------

- The proofs against the RTL pass with the control rule off and with x of the
  RTL allowed any value. Glitches on clocks and clears are therefore checked by
  neither proof, and the reason the rule stayed undecided at ``crc_q[0]`` was
  not found.
- The routed netlist is proved against the RTL through the synthesized netlist.
  A direct proof (``equivalence-routed-BUILD``) was not run.
- The gate-level runs have no timing. One traffic test per build was run from
  x, so the check of the control outputs covers that test's reset and traffic
  alone.
- The upset hooks of the netlist serve upsets at once and after a load of a
  lane weight register. Upsets that the RTL tests time by pass, head or unit,
  reset-synchronizer upsets and gate-latch upsets have no netlist hook and stop
  a test that asks for them.
- The per-copy parameter decoders are not counted in the netlists, because
  they keep no name of their own.
- No upset test ran on the synthesized netlists of this tree.
