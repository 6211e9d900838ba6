..
   ==========================================================================
   architecture.rst : internal design of Lullaby-LSTM
   ==========================================================================

=================================
Lullaby-LSTM architecture
=================================

Lullaby-LSTM runs in one clock domain at 80 MHz. Hits enter on 32 layer inputs,
are aligned on their bunch crossing, matched against 64 roads and queued as
candidates. Two road slots share one recurrent engine, whose datapath is
duplicated in the barrel build and used twice per step in the end-cap build. Every
accepted candidate leaves as one decision word. The ports, formats and registers
are specified in the interface specification. This document describes how the
block meets them.

1. Units
========

The units and their traffic are listed in the following table.

=========================  ==============================  ===========================================
Module                     Receives                        Sends
=========================  ==============================  ===========================================
``lul_ingest``             32 hit streams, bunch reset     one event per closed crossing
``lul_road_builder``       events, road table              candidate record words
``lul_candidate_queue``    candidate record words          waiting candidates, records on request
``lul_sequencer``          candidates, verdicts            issue bundles, x inputs, retired roads
``lul_param_store``        row fetches, host bytes         decoded weight rows per copy, bank state
``lul_mac_array``          issue bundles, rows, h, x       four gate sums per cycle (one per copy)
``lul_activation``         gate sums, committed c          h and c of one unit, or a head score
``lul_fault_manager``      results of both passes          verdicts, committed h and c
``lul_output``             retired roads                   decision words
``lul_regfile``            register bytes                  configuration, commands, counters
``lul_i2c_target``         I2C bus                         register bytes
=========================  ==============================  ===========================================

Units exchange packed structs from ``lul_pkg``. The build is chosen by
``lul_cfg_t``, and ``Cfg.copies`` sets the number of MAC arrays and activation
units. ``lul_barrel`` and ``lul_endcap`` are thin wrappers that fix it.

2. Front end
============

2.1 Ingest
----------

Each layer has an elastic FIFO of 8 entries of 39 bits, a hit with its (39,32)
SECDED code. The oldest hit is held decoded and corrected in a register beside
the FIFO, and its match against the next crossing to close is registered too, so
neither the decode nor the 8:1 read multiplexer lies on the close path. While that
hit waits alone, the register is reloaded from its coded word every cycle, so an
upset of the register lasts one cycle. Once a second hit has arrived, the
register is a plain copy without check bits. The crossing counter, its phase bit and the closed
pointer are held in ``lul_tmr_reg``.

Acceptance compares distances modulo the orbit length. A distance is one
subtraction and a conditional addition of the orbit length, so no divider is
needed. The bound on the span keeps every distance below one orbit.

A bunch reset that arrives away from the wrap would otherwise leave the closed
pointer thousands of crossings behind the counter. The aligner then flushes its
FIFOs, counts the flushed hits as drops and restarts the closed pointer at
ORBIT - 1, so hits of the new orbit are closed without delay.

2.2 Road builder
----------------

The road builder has two event buffers. One is scanned while the candidates of
the other are written out, so the aligner stalls only when both are busy. A scan
takes 8 cycles with 4 layers of all 64 roads a cycle. The window test
``|16 straw - (16 base + slope x layer)| <= 16 half-width`` needs only adds and
compares. A road-table entry arrives whole from the register file and is written
only between scans.

2.3 Candidate pool
------------------

The pool holds 16 entries with a busy bit each. Headers are flops. Records, 4 per
word and 8 words per entry, are in a ``lul_ram_1r1w`` of 128 x 52 bits, which maps
to two SG13G2 two-port macros. An ordered list of waiting entry numbers gives the
start order. An entry is freed when its road retires, whether it was scored or
aborted, because the two slots retire out of order.

3. Engine
=========

3.1 Lanes
---------

Lane l = 4k + g serves gate g and input k. A rotation r moves product p to lane
(p - r) mod 48. Because neighbouring lanes belong to different gates, a stuck lane
lands on another gate after a rotation, and its error can be outvoted.

3.2 Pipeline
------------

An issue bundle walks the stages of the following table. Cycle t is the cycle in
which the sequencer presents the bundle.

=======  ====================  ====================================================================
Cycle    Stage                 Work
=======  ====================  ====================================================================
t        fetch                 row read of the bank flops, per-copy SECDED decode, rotation
t+1      multiply              48 products of 8 x 10 bits
t+2      accumulate            four 13-row sums, un-rotation, hardsigmoid and hardtanh, digits of i,
                               the unit's committed c picked and recoded
t+3      cell                  f x c and i x g in one sum with the rounding constant, c saturated and
                               clipped for the hidden product, digits of o
t+4      hidden                o x clip(c), rounded h written to the result buffer
t+5      compare               full compare of both buffers and commit
=======  ====================  ====================================================================

The lane inputs (x0 to x3 and h0 to h7) load unrotated into 12 registers in the
first cycle of a step, and the rotation is applied at the multiplier inputs. Unit
7's h reaches the result buffer at the end of t+4, the cycle in which unit 0 of the
same road's next step issues. That issue loads the other inputs as usual, and in
the multiply stage of its first cycle unit 7 is read from the result buffer and
loaded into its lane register for the rest of the step. The recurrence loop
therefore stays at four cycles from the issue of unit 7 to the issue of unit 0 of
the next step, and no path runs from the hidden stage into the lane registers. The next step issues
before its predecessor is compared. A mismatch squashes it by advancing the slot's
2-bit generation, and results of an older generation are dropped.

The committed c of a unit is picked in the accumulate stage, a cycle ahead of the
cell update. A commit lands at the end of t+5 and the next step's first
accumulate stage is at t+6, so the early read always sees the state it needs. A
road start or an abort can change c between the two stages, but it also advances
the generation, and the result is dropped.

Each multiplier of the cell and hidden stages adds one row per radix-4 digit of
c, i or o. The digits are formed a stage ahead from registers, so these stages
begin with the row selection. A row is added with its sign bit inverted and
without sign extension, and a constant row holds the correction and the rounding
half. The rows are summed in a carry-save tree of full adders ahead of one
Kogge-Stone adder (``lul_row_sum``), which also sums the lane groups of the
accumulate stage. The prefix levels carry a keep attribute, because synthesis
otherwise folds them into a carry chain wherever its layout estimate shows time
to spare. Rounding adds half and clears the result LSB when the dropped bits come
out zero, which gives half to even without a second carry chain.

A lone road takes one step every 11 cycles in the barrel build and every 19 in
the end-cap build. With both slots busy, each step of one slot fills the idle
cycles of the other.

3.3 Redundancy
--------------

The barrel build runs both copies on each step at rotation 0. The end-cap build
runs pass 0 at rotation 0 and pass 1 at rotation 1. The two result buffers of a
slot are compared in full in the commit cycle, never through a running flag,
because a buffer entry can be upset after it was written. Equal results are
committed to h and c held in ``lul_tmr_reg``. A difference squashes the next step
and reruns the step from the committed state as a third pass, at rotation 1 on
both copies (barrel) or at rotation 2 (end-cap). Each slot has its own buffers for
the third-pass results. The vote takes the bitwise majority of the two first
results and R. Where R_A and R_B differ, R is the one that repeats a first result,
so a permanently faulty lane in one barrel copy is outvoted on every road. A lone
road spends 15 more cycles on a voted step.

The fault manager's commit-cycle register is held in ``lul_tmr_reg``, because an
upset of its head bit alone would leave a slot waiting for a head verdict that
never comes. The result-written flags and the parameter-error flags are single
flops. An upset of one of them is either overwritten by the next result or ends
in a mismatch, a vote flagged as corrected or an aborted road with its flag.

The end-cap build cannot outvote a fault that is not moved by the rotation, such as
one in the activation unit or the final un-rotation multiplexer. Such a fault gives
the same wrong value in all three passes. This is a known weakness of the single
datapath.

3.4 Parameter store
-------------------

Each bank has 58 words of 72 bits in flops, read as a row of 7 words per cycle,
with 7 decoders for each datapath copy. The host, the CRC check and later the
scrubber share one word multiplexer and decoder of their own. A parameter word
loads only when its own write enable is high. Its hold path is a multiplexer and
never a clock gate of its own, because an upset gate latch would otherwise clock a
foreign valid codeword into the word.

A passing CRC check switches the bank pointer at once. The checked bank can then
never be written before its first use, because the host window always addresses
the other bank and refuses writes to it while a road still holds it.

4. Reset, clocks and protection
===============================

``lul_reset_sync`` has three release chains fed by ``rst_ni`` and a majority gate,
so one upset flop neither asserts nor holds the internal reset. Register groups
load only on their enable. The MAC arrays, activation units and road builder sit
behind coarse ``lul_clock_gate`` instances that close while nothing is in flight.
``lul_tmr_reg`` copies carry a keep attribute so that synthesis does not merge
them. They load on their enable and on a refresh strobe every 64 cycles.

The protection map is being completed. Built so far: SECDED on FIFO entries,
parameter words and output queue entries, parity on event hits, candidate
headers, records and road entries, TMR on the sequencer slots, the committed
state, the crossing counter and the bank pointer, and the full compare of every
step.
