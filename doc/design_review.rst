..
   ==========================================================================
   design_review.rst : review findings and their coverage
   ==========================================================================

=====================
Design review results
=====================

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below is a case that broke the plan,
with its severity, the fix that the design carries and the test or run that
covers it. Test names refer to ``dv/tb/tests.list`` and run under ``make tests``,
and ``unit-NAME`` is a unit test run by ``make unit-NAME``. The list gives the
expected status of every test, and the README names those listed as known.

1. First review
===============

The findings of the first review are given in the following table.

=======  ==============================================================  ========  ===============================================================  ==============================================
Id       Failing case                                                    Severity  Fix                                                              Covering test or run
=======  ==============================================================  ========  ===============================================================  ==============================================
DR-01    Hits judged against the previous hit of their layer. A road     high      Hits are judged by age against the closed pointer and the        ``dr01_orbit_wrap``, ``unit-ingest``
         2,000 crossings later, or at the same crossing one orbit                  counter, and ordered only against the newest buffered hit.
         later, looked like a repeat and lost every hit.
DR-02    A hit written in the cycle its crossing closed stayed at the    high      Such a hit is late. Every close pops and counts heads that are   ``dr02_closing_hit``, ``unit-ingest``
         FIFO head, blocked its layer and joined an event an orbit                 closed or lie after the counter. An assertion checks that no
         later.                                                                    head holds a closed crossing.
DR-03    Record parity was checked only at the sequencer, after an       high      SECDED on FIFO entries, corrected at the head. Parity on         ``dr03_buffers``, ``upset_fifo_entry``,
         upset crossing field had blocked a layer.                                 event hits and queue records, checked where each is read.        ``upset_fifo_head``, ``upset_event``,
                                                                                                                                                    ``upset_queue``, ``unit-ingest``,
                                                                                                                                                    ``unit-road``
DR-04    An aborted road never freed its queue entry, so 16 aborts       high      An entry is freed once when its road retires, scored or          ``dr04_param_double``, ``double_fault_step``,
         filled the queue for good.                                                aborted. An assertion checks occupancy against accepted minus    ``double_fault_head``, ``upset_queue``
                                                                                   retired.
DR-05    Out-of-order retirement with a circular queue let a new         medium    A pool with a busy bit per entry and an ordered list of waiting  ``dr05_mixed_lengths``, ``unit-road``
         candidate overwrite a running road's records.                             entries. An assertion forbids writing a busy entry.
DR-06    One event register held through scan and write-out made the     medium    Two event buffers. Every drop sets the loss flag of the next     ``dr06_port_max``
         FIFOs overflow at high occupancy without a trace.                         word.
DR-07    Road entries and fields changed byte by byte, and enable        medium    Multi-byte fields staged and committed whole, taken at an event  ``dr07_retune``, ``reg_sweep`` (WINDOW and
         acted on single hits.                                                     boundary. Enable acts on whole crossings. Window and orbit       ORBIT written while enabled, both refused)
                                                                                   length change only while disabled.
DR-08    A parameter bank over 4,096 bits would have become a            high      Banks in flops, 9 rows of 7 words, a whole row a cycle. Host,    ``throughput``; ``make synth`` checks that the
         one-word-per-cycle macro, about 45,000 roads per second.                  check and scrubber use their own word multiplexer.               queue is the only macro
DR-09    A five-cycle recurrence loop put both latencies at or over      high      Unit 7's h is forwarded into the lane registers as it enters     ``latency``; ``make synth`` at 80 MHz (see the
         their targets.                                                            the result buffer, and the next step issues speculatively.       README for the slack)
DR-10    Some 25,000 flops clocked every cycle would cost 10 to 15 mW.   high      Register groups load on their enable. TMR registers load on      ``make power``, ``make power-routed``; idle
                                                                                   enable and a periodic refresh. Coarse clock gates on the         power still misses 0.4 mW (figures in the
                                                                                   engines and the road builder.                                    README)
DR-11    Rounding noise with 8 fraction bits on c and h put only about   medium    h and x with 9 fraction bits, c with 10, saturating at 2, gates  ``make accuracy``, ``make accuracy-endcap``
         90% of scores within 2/256.                                               exact with 14 or more fraction bits, one rounding per value.
=======  ==============================================================  ========  ===============================================================  ==============================================

Registers without protection (road-builder scan accumulators, I2C target, status
counters) stay as known weaknesses. The configuration registers are drawn in the
upset campaign like every other register.

2. Second review
================

A second review of the plan found the cases of the following table.

=======  ==============================================================  ========  ===============================================================  ==============================================
Id       Failing case                                                    Severity  Fix                                                              Covering test or run
=======  ==============================================================  ========  ===============================================================  ==============================================
SR-1     Synthesis merges the three flops of a TMR register and the      high      Keep attributes on TMR copies. Units are synthesized as their    ``make synth`` counts kept TMR copies and
         duplicated decoders, so one upset reaches every copy while                own modules, which keeps the datapath copies apart.              flops merged across copies, ``make pnr``
         every sign-off check passes.                                                                                                               checks the routed netlist against them
SR-2     A stuck lane in one barrel copy makes the two third-pass        high      Lanes numbered 4k + g. The third pass uses whichever of R_A and  ``stuck_lane`` (product register of copy 0
         results differ, so nearly every road would abort.                         R_B equals A1 or B1 when they differ.                            held for 40 roads), ``unit-engine``
SR-3     One upset in the reset synchronizer resets and disables the     high      Three release chains and a majority gate.                        ``reset_sync_upset``
         whole block without a flag.
SR-4     The host could overwrite a bank after its CRC check and         high      The bank pointer switches when the check passes. Writes go to    ``bank_overwrite_after_check``,
         before its first road, which then ran on unchecked weights.               the other bank and are refused while a road holds it.            ``unit-param``
SR-5     An upset gate latch of a parameter word clocks in a foreign     medium    One coarse gate per bank and a hold multiplexer on every word,   ``gate_latch_upset`` (directed flips of each
         valid codeword that both copies accept.                                   so an extra edge reloads each word's own value.                  gate latch), ``make upsets``
SR-6     A bunch reset away from the wrap leaves the aligner thousands   high      Flush the FIFOs, count the flushed hits and restart the closed   ``bunch_reset_out_of_phase``, ``unit-ingest``
         of crossings behind, with overflows and late roads.                       pointer at ORBIT - 1.
=======  ==============================================================  ========  ===============================================================  ==============================================

3. Third review
================

A third review covered the changes made to the plan since the second review
and found the cases of the following table. TR-1 is settled in the interface
specification (section 4.4) and TR-7 in ``lul_tmr_reg``, whose load wins over the
refresh and whose assertion checks every load. The rules of TR-3, TR-5, TR-6 and
TR-11 are in the interface specification, and the reference model of the
testbench follows them. Every fix of the table is built. The ingest lets a
bunch reset win over a close (TR-3) and holds the head flags in a
``lul_tmr_reg`` (TR-4). ALARM_MASK is replaced by zero while it fails its parity
(TR-5). The road builder takes a new entry only while no scan runs and no
scanned event still writes that road out (TR-6), and opens its gate on its
inputs and voted stage state (TR-9). Every TMR copy has its own clock gate
(TR-8). Every pass of the end-cap build loads its own lane registers (TR-10).
The configuration error is sampled with the cuts and carried in the candidate
header to the word (TR-11).

Every covering test of the table passes on both builds on the event-driven
simulator (``make tests``). The threshold of TR-2 was first derived as about
2,190 crossings, which counted the wait for the second event buffer on top of
the pop period it belongs to. Derived again, it is 2,056 crossings
(architecture, section on lapped crossings), and ``lap_threshold`` counts no
lapped crossing at ORBIT = 2,100 and some at 2,000. A probe at 2,050 counted
four.

=======  ==============================================================  ========  ===============================================================  ==============================================
Id       Failing case                                                    Severity  Fix                                                              Covering test or run
=======  ==============================================================  ========  ===============================================================  ==============================================
TR-1     Interface 4.4 says the pointer catches up one crossing a        low       Keep the rule and state that the pointer stays ORBIT - 8         ``unit-ingest`` (ORBIT = 40, a stall of 200
         cycle, but its rule closes N only while d(N, counter) is                  behind, with one lapped crossing for each counter step while     cycles, every close and LAPPED against the
         ORBIT - 8 or more. One lapped close leaves ORBIT - 9 until                the stall lasts.                                                 model of the rule, the pointer held ORBIT - 8
         the counter moves, so the pointer keeps pace and never                                                                                     behind)
         catches up. ORBIT = 1,000 and a stall 200 cycles past the lap
         point give LAPPED = 100 by the rule and 200 by the text, with
         different discards and events afterwards.
TR-2     The lap estimate leaves out the wait of the second event        low       Derive the threshold from the pop period and the FIFO depth,     ``lap_threshold`` (every layer hit at every
         buffer. With every layer hit at each crossing and all 64                  2,056 crossings, and measure it. The wait for the second         crossing, all 64 roads passing, ORBIT = 2,100
         roads passing, a layer pops every 512 cycles, so its head is              buffer is part of the 512-cycle pop period, so the finding       and then 2,000, LAPPED zero only at 2,100)
         8 x 256 = 2,048 crossings old at its close. That event then               counted it twice, and its 2,190 was not kept.
         waits some 260 cycles for the other write-out, 130 crossings
         more. The span peaks near 2,180, so an orbit up to about
         2,190 laps, where the plan gives 2,060.
TR-3     An out-of-phase bunch reset comes in a cycle in which N is      low       The reset takes precedence and closes nothing. Every hit it      ``bunch_reset_while_lapping`` (reset in the
         closed by the lap rule, and the head of layer 2 holds N. The              removes, the head included, is counted in FLUSH alone. The       cycle of a normal close at WINDOW = 1 and 4,
         lap close counts the hit in DISCARD and N in LAPPED, while the            interface states one reason for every removed hit.               and in and after the cycle of a lapped close
         reset counts the hit in FLUSH. The plan sets no precedence, so                                                                             at ORBIT = 160 with a double-bit head error,
         the hit can be counted twice, which breaks the DROP_L sum of                                                                               counters against the model), with an assertion
         interface 8.2, and LAPPED may or may not move. A head that                                                                                 in ``unit-ingest`` that the DROP_L increments
         turned uncorrectable meets FIFO_ECC the same way.                                                                                          of a cycle equal those of the six reason
                                                                                                                                                    counters
TR-4     The registered match of a head with N lies outside the voted    medium    In the cycle after a close, off the close path, compare the      ``upset_head_match`` (one copy of the match
         state. Layer 5 holds a hit of N + 3 at its head, and an upset             decoded crossing of every hit that left with N. On a difference  and uncorrectable flags of layer 5 flipped
         sets its match in the cycle before N closes. The hit joins                spoil the event's parity, so the event is discarded with         with the head at N + 1 to N + 6, WINDOW = 7)
         event N with good parity and is popped. The candidates of N               ``event_parity_o`` and loss. Holding both flags in the layer's
         gain a layer from another crossing, those of N + 3 lose it,               ``lul_tmr_reg`` also serves.
         and no flag or counter is raised.
TR-5     ALARM_MASK = 0x00 and an upset sets its bit 5. The              low       Use a mask of zero while ALARM_MASK fails its parity.            ``config_upset_alarm`` (ALARM_MASK at 0x00
         configuration error rises and sets STATUS.CONFIG_ERROR, but                                                                                with each bit flipped, and at 0x20 with bit 0
         that bit is now masked, so ``alarm_o`` stays low. The upset                                                                                flipped, ``alarm_o`` rises every time)
         hides itself until a word carries config_error or the host
         reads STATUS.
TR-6     The write-out recomputes a road's layers from the table entry,  medium    Take a new entry of road r only while no scan runs and r is in   ``road_write_during_writeout`` (road 7
         and a new entry is taken between scans, which includes the                no pass or pending mask, so the write-out of an event always     rewritten behind 7 passing roads, commit swept
         write-out of the last event. Event E is scanned and road 9                uses the entry its scan used.                                    from 8 cycles before the close to 120 after
         passes with 10 layers. While road 3 of E is written out, the                                                                               it, words checked against the model)
         builder takes a new entry of road 9 with another base. Road 9
         of E is then written with the layers of the new window, which
         can be none (hit_count 0), and its word differs from the
         model, which uses the old entry for E.
TR-7     ``lul_tmr_reg`` loads on its enable and on the refresh strobe,  medium    A load takes precedence, and the refresh writes the voted value  ``refresh_collision`` (CONTROL, THRESHOLD and
         and the plan does not say which value wins when both come in              only in cycles without a load. An assertion on every             ROAD_r committed in each of the 64 cycles
         one cycle. The host writes THRESHOLD = 0x40 in a refresh                  ``lul_tmr_reg`` checks that a load in a refresh cycle stores     around the refresh strobe and read back)
         cycle. If the refresh takes the voted old value, the write is             the new value.
         acknowledged and lost, and every later word is decided at
         0x80. Pointers, busy bits and the bank pointer meet the same
         case once every 64 cycles.
TR-8     The road builder's 594 TMR flops stay on the free clock. At     high      Give each TMR copy its own clock gate, open on its load or the   idle window of the power estimate with the
         the 3.5 uW per clocked flop of the power estimate they draw               refresh strobe, with the hold multiplexers kept, in the road     road builder and ingest listed, ``make synth``
         about 2.1 mW while the block is idle, five times the 0.4 mW               builder and the ingest as the power estimate proposes for the    check that no gate is shared by two copies,
         limit. The voted ingest state, some 1,200 flops that the plan             sequencer. No gate is then shared by two copies, and an extra    ``tmr_gate_upset`` (gate latch of one copy of
         puts behind no gate, adds about 4.2 mW.                                   edge from an upset gate latch reloads one copy's own value.      the crossing counter, the pool busy bits and
                                                                                                                                                    each slot's control state, words exact)
TR-9     The builder's gate opens on a busy flop that the plan does not  medium    Open the gate on the OR of the voted busy and valid bits of the  ``gate_enable_upset`` (one copy of the
         list among the voted state. An upset clears it for one cycle              stages, never on a flop of its own.                              builder's busy state, then its gate latch,
         of a write-out, and the gated registers miss one edge while                                                                                flipped in each of the 80 cycles from the
         the voted word counter advances. The window bounds fall a word                                                                             close, 5 candidates)
         behind, and the rest of the road is written with the layers of
         the wrong window and good parity. The scan in the other buffer
         loses the same edge for all 64 roads.
TR-10    End-cap. The 12 lane registers load once per step and serve     medium    Load the lane registers again in the first cycle of pass 1,      ``upset_lane_register`` (each of the 228 pairs
         both passes, and the rotation acts only at the multiplier                 from the committed h, which holds the previous step by then,     of lane register and step cycle once, with a
         inputs. An upset of x0 in the cycle after the load, before                and from the record register. One upset then reaches one pass    drawn bit, every road correct or flagged, both
         unit 0's product is registered, reaches all 16 issues alike.              only.                                                            builds)
         P1 = P2, the wrong h and c are committed and the score changes
         without a flag. One cycle in 19 of every lane register is
         exposed.
TR-11    MIN_HITS = 8, and an upset of bit 3 makes it 0 and raises the   medium    Sample the configuration error with the cuts at the start of     ``config_upset_in_flight`` (MIN_HITS 8 to 0
         configuration error. Events scanned next pass roads of 1 to 7             each scan and carry it in the candidate header. A word sets      and to 12, MIN_HT 0 to 2, written again while
         layers into the pool. The host sees the alarm and writes                  config_error when the carried bit or the level at queuing is     the words wait behind a stalled port)
         MIN_HITS = 8, which ends the error. The words of those                    set.
         candidates are queued later with config_error clear, so words
         built on the upset value leave unflagged.
=======  ==============================================================  ========  ===============================================================  ==============================================

4. Review of the power change
=============================

The change to a clock hierarchy, a quiet idle and a lower-energy datapath
(architecture, section 6) was reviewed by one reviewer who had the
requirements, the power estimate, the architecture and interface descriptions
and the change. The findings are given in the following table.

=======  ==============================================================  ========  ===============================================================  ==============================================
Id       Failing case                                                    Severity  Fix                                                              Covering test or run
=======  ==============================================================  ========  ===============================================================  ==============================================
P-1      Entry registers behind a root gate enabled a cycle ahead.       critical  One entry gate per layer on the free clock, opened directly by   ``idle_first_hit`` (every layer in the first
         After a long idle all 32 layers present one road's hits for               its ``layer_valid_i`` bit.                                       cycle after 10,000 idle cycles, after reset
         one cycle, the root is closed, and the hits vanish without a                                                                               and in a bunch-reset cycle)
         count or a word. The same holds after reset and at an empty
         layer in a bunch-reset cycle.
P-2      An entry register judges its hit a cycle late. With WINDOW = 1  high      The hit is judged against the counter and closed pointer of its  ``entry_timing`` (WINDOW = 1, hits in their
         a hit presented in the second cycle of its crossing is dropped            own cycle and registered with its verdict. Closes, flushes and   own and the next crossing, an out-of-phase
         as late, a hit of the next crossing is stored, a hit in an                clears are delayed by the same stage.                            bunch reset and an ORBIT commit),
         out-of-phase bunch-reset cycle is counted late instead of                                                                                  ``unit-ingest``
         flushed, and one in an ORBIT-commit cycle sets the loss flag.
P-3      Idle cannot reach 0.4 mW while the voted crossing counter,      high      Closed pointer and span implicit while nothing is pending. The   ``make power-routed-BUILD``, idle window with
         closed pointer and span move every crossing (355 uW                       interface asks senders to hold hit lines steady while valid is   steady and with random hit lines
         synthesized) beside 55 uW of leakage, and on the routed                   low. Idle is measured that way and the random-line figure is
         netlist the input and hold buffers of randomly toggling hit               printed beside it.
         lines draw about 4 mW.
P-4      Per road, the routed units that the change leaves alone         high      A routed energy budget per unit that sums to 50 nJ               ``make power-routed-BUILD``, roads window,
         (parameter store 37.7, activation 14.8, fault manager 10.3,               (architecture, section 6.5), with work on the parameter fetch    each unit against its budget
         road builder 7.3, sequencer 4.0 nJ) exceed 50 nJ before the               path, the clock tree under traffic and the activation as well
         MAC arrays, clock tree and ingest are counted.                            as the MAC arrays. A miss is listed with its split.
P-5      Sign-magnitude weight storage cannot hold -128. A weight of     high      Weights stay in two's complement in the banks. A per-lane        ``weight_min`` (-128 on every lane, both
         0x80 reads as -0, both copies agree, and the score is silently            conversion only where a measurement shows that it pays.          builds), ``make model`` (a set with -128)
         wrong.
=======  ==============================================================  ========  ===============================================================  ==============================================

On this tree ``idle_first_hit``, ``entry_timing``, ``unit-ingest`` and
``weight_min`` pass in both builds (``make tests``, ``make unit-ingest``) and
``make model`` passes its set with -128. The runs named for P-3 and P-4 need a
power run on the routed netlist of this tree, which was not made. On the
synthesized netlist (``make power``) the barrel build takes 116.5 nJ per road
and the unit split misses the budget in every unit but the ingest and the top
level, so P-4 stays open as a miss listed in the README.

The reviewer also noted that every legal SCRUB value sweeps both banks within
0.37 ms, and that longer scrub and refresh intervals widen the window for a
second upset without changing the outcome of a single upset. The interface
specification states both intervals and the reasoning.

5. Review of the protection change
==================================

The change that forms the decision once in the head verdict, triplicates the
road table and the guarded configuration fields, and adds lost-edge witnesses
to the road builder, the candidate pool and the output queue (architecture,
sections 2.2, 2.3, 3.5 and 4) was reviewed by one reviewer who had the
requirements, the architecture and interface descriptions and the change. The
findings are given in the following table.

=======  ==============================================================  ========  ===============================================================  ==============================================
Id       Failing case                                                    Severity  Fix                                                              Covering test or run
=======  ==============================================================  ========  ===============================================================  ==============================================
PC-1     The pool's witness sits on the data root, but the headers take  high      A witness behind the header gate and a field of the twin. A      ``leaf_gate_upset`` (header gate held closed
         the gate ``u_clock_gate_header`` behind it. Its latch loses               lost acceptance rewrites the header from a shadow (66 flops on   at the first acceptance of three roads, both
         the edge of an acceptance, and the entry keeps the header of              a root of its own) and holds the head back for that cycle. The   builds)
         its last candidate with a valid code. The road runs under that            gate clocks one witness and the shadow root 66 flops per
         old crossing and road, so a word of an earlier candidate                  acceptance, and the twin grows by 3 bits in each copy.
         leaves a second time without a flag and the candidate's own
         word is lost without the loss flag.
PC-2     The record RAM takes the gate ``u_clock_gate_records`` behind   high      A witness behind the records gate and a field of the twin. A     ``leaf_gate_upset`` (records gate held closed
         the same root. A lost edge of a word write leaves the record              lost write marks the entry as the data-root witness does, and a  at the first word write, barrel build)
         word of an earlier candidate with good parity, and the road's             lost read inverts the record parity. One flop is clocked per
         score changes without a flag (barrel, score 201 for 183).                 record write or read.
PC-3     Every output entry has its gate ``u_clock_gate_entry`` behind   high      Every entry stores the lap bit of the write pointer behind its   ``leaf_gate_upset`` (entry gate at the write
         the data root, which the witness does not see. A lost edge of             own gate. A stale lap at the entry pushed last is repaired from  pointer held closed at a push, both builds)
         a push leaves the entry's word of an earlier lap, which has a             the shadow as a lost data-root edge is. One flop per entry,
         valid code. That word is sent twice without a flag, and the               one clocked per push, and no twin, because the voted pointer
         pushed word is lost without the loss flag.                                predicts the lap.
PC-4     The output witness is a single flop. An upset of it while a     medium    A voted bit notes a head that was valid and not taken in the     ``output_witness_upset`` (witness flipped
         word waits at the port with ``decision_ready_i`` low raises               cycle before. Such a head is neither held back nor rewritten     while one word waits at a stalled port, both
         ``push_lost`` and ``head_repair``, so ``decision_valid_o``                on a mismatch, because a lost push is never shown before its     builds)
         drops for one cycle before the word is taken. This breaks the             repair.
         valid/ready rule of the decision port (interface, section 2).
=======  ==============================================================  ========  ===============================================================  ==============================================

No fault was found in the single decision of the head verdict, for a THRESHOLD
write in any cycle of a head, in its third pass or in the verdict cycle. No
fault was found in the triplicated road table and guarded fields for one upset
of a copy, a write in a refresh cycle or a write of another field after an
upset. The road builder's witness sees its coarse gate and root together, and
no case was found there in which a lost edge leaves a road unflagged.
