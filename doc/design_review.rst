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
covers it. Test names refer to ``dv/tb/tests.list`` and run under ``make tests``.
The status of every test is in the known-issues list of the README.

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
DR-07    Road entries and fields changed byte by byte, and enable        medium    Multi-byte fields staged and committed whole, taken at an event  ``dr07_retune``
         acted on single hits.                                                     boundary. Enable acts on whole crossings. Window and orbit
                                                                                   length change only while disabled.
DR-08    A parameter bank over 4,096 bits would have become a            high      Banks in flops, 9 rows of 7 words, a whole row a cycle. Host,    ``throughput``; ``make synth`` checks that the
         one-word-per-cycle macro, about 45,000 roads per second.                  check and scrubber use their own word multiplexer.               queue is the only macro
DR-09    A five-cycle recurrence loop put both latencies at or over      high      Unit 7's h is forwarded into the lane registers as it enters     ``latency``; ``make synth`` at 80 MHz (see the
         their targets.                                                            the result buffer, and the next step issues speculatively.       README for the slack)
DR-10    Some 25,000 flops clocked every cycle would cost 10 to 15 mW.   high      Register groups load on their enable. TMR registers load on      synthesized netlist, 67 mW after reset, so
                                                                                   enable and a periodic refresh. Coarse clock gates on the         the 0.4 mW limit is missed (power estimate);
                                                                                   engines and the road builder.                                    the routed netlist is not run
DR-11    Rounding noise with 8 fraction bits on c and h put only about   medium    h and x with 9 fraction bits, c with 10, saturating at 2, gates  ``accuracy``
         90% of scores within 2/256.                                               exact with 14 or more fraction bits, one rounding per value.
=======  ==============================================================  ========  ===============================================================  ==============================================

Registers without protection (road-builder scan accumulators, I2C target, status
counters) stay as known weaknesses. The configuration registers are left out of
the upset campaign and are covered by directed upsets.

2. Second review
================

A second review of the plan found the cases of the following table.

=======  ==============================================================  ========  ===============================================================  ==============================================
Id       Failing case                                                    Severity  Fix                                                              Covering test or run
=======  ==============================================================  ========  ===============================================================  ==============================================
SR-1     Synthesis merges the three flops of a TMR register and the      high      Keep attributes on TMR copies. Units are synthesized as their    ``make synth`` counts kept TMR copies and
         duplicated decoders, so one upset reaches every copy while                own modules, which keeps the datapath copies apart.              flops merged across copies; the routed
         every sign-off check passes.                                                                                                               netlist is not checked yet
         every sign-off check passes.
SR-2     A stuck lane in one barrel copy makes the two third-pass        high      Lanes numbered 4k + g. The third pass uses whichever of R_A and  ``stuck_lane`` (product register of copy 0
         results differ, so nearly every road would abort.                         R_B equals A1 or B1 when they differ.                            held for 40 roads), ``unit-engine``
SR-3     One upset in the reset synchronizer resets and disables the     high      Three release chains and a majority gate.                        ``reset_sync_upset``
         whole block without a flag.
SR-4     The host could overwrite a bank after its CRC check and         high      The bank pointer switches when the check passes. Writes go to    ``bank_overwrite_after_check``,
         before its first road, which then ran on unchecked weights.               the other bank and are refused while a road holds it.            ``unit-param``
SR-5     An upset gate latch of a parameter word clocks in a foreign     medium    One coarse gate per bank and a hold multiplexer on every word,   ``gate_latch_upset`` (directed flips of each
         valid codeword that both copies accept.                                   so an extra edge reloads each word's own value.                  gate latch); not in an upset campaign yet
SR-6     A bunch reset away from the wrap leaves the aligner thousands   high      Flush the FIFOs, count the flushed hits and restart the closed   ``bunch_reset_out_of_phase``, ``unit-ingest``
         of crossings behind, with overflows and late roads.                       pointer at ORBIT - 1.
=======  ==============================================================  ========  ===============================================================  ==============================================
