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

=======  ====================  =============================================================
Cycle    Stage                 Work
=======  ====================  =============================================================
t        fetch                 row read of the bank flops, per-copy SECDED decode, rotation
t+1      issue                 48 products of 8 x 10 bits
t+2      multiply              un-rotation, four 12-term sums and the bias
t+3      accumulate            gates, cell update with the committed c
t+4      activation            hidden output, written to the result buffer
t+5      compare               full compare of both buffers and commit
=======  ====================  =============================================================

The lane inputs (x0 to x3 and h0 to h7) load unrotated into 12 registers in the
first cycle of a step, and the rotation is applied at the multiplier inputs, so
the forwarding path carries no rotation multiplexer. Unit 7's h is passed
from the activation stage into the lane registers in the cycle in which it is
written to the result buffer, so the recurrence loop is four cycles from the issue
of unit 7 to the issue of unit 0 of the same road's next step. The next step
issues before its predecessor is compared. A mismatch squashes it by advancing the
slot's 2-bit generation, and results of an older generation are dropped.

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

The end-cap build cannot outvote a fault that is not moved by the rotation, such as
one in the activation unit or the final un-rotation multiplexer. Such a fault gives
the same wrong value in all three passes. This is a known weakness of the single
datapath.

3.4 Parameter store
-------------------

Each bank has 58 words of 72 bits in flops, read as a row of 7 words per cycle,
with 7 decoders for each datapath copy. The host and the CRC check share one word
multiplexer and decoder, and the host wins. The scrubber has a multiplexer,
decoder and encoder of its own, so it never takes a cycle from a fetch, the host
or the check. A parameter word loads only when its own write enable is high. Its
hold path is a multiplexer and never a clock gate of its own, because an upset
gate latch would otherwise clock a foreign valid codeword into the word. Each bank
has one coarse clock gate, which opens for any write to the bank.

A passing CRC check switches the bank pointer at once. The checked bank can then
never be written before its first use, because the host window always addresses
the other bank and refuses writes to it while a road still holds it. The bank
pointer, the valid flag and the check state (running flag, issue flag and word
counter) are held in ``lul_tmr_reg``. The CRC, its expected value and the check's
double-error flag are plain flops, because an upset there can only fail a check.

The scrubber reads one word every SCRUB cycles and registers the word's
corrected code. It writes the code back in the next cycle. The banks have one
write port, so a write-back waits for a cycle in which the host writes no other
word, and the next read waits with it. A host write to the same word in the read
cycle or in the write-back cycle drops the write-back, because the host merged its
byte into data that its own decoder had corrected. The read and write addresses,
the pending flag and the timer are held in ``lul_tmr_reg``. The corrected word is
held as a code word, so an upset of that register writes back a single-bit error
that the next pass corrects, never a different valid word. SCRUB_CORRECTED
counts at the read, also when the write-back is dropped.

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

5. Slow control
===============

5.1 I2C target
--------------

SCL and SDA pass ``lul_sync`` and a filter that takes a level after four equal
samples. START and STOP are confirmed only after SDA has been stable for 24
cycles with SCL high, so an SDA change that overtakes a slow falling SCL edge is
not taken as a condition. A byte engine shifts on the filtered rising edge and
moves to the ACK bit on the falling edge after the eighth bit. Every data byte
becomes one request to the register file, with the pointer incremented at the
request. SDA changes 8 cycles after the filtered falling edge and only once the
register file has answered, which it does within four cycles, so the answer never
adds a wait. The target keeps no state across a reset, and a byte reaches the
register file only when all eight bits are in.

5.2 Register file
-----------------

The register file answers one byte request at a time, in the next cycle, or four
cycles after the request for the parameter window, which goes through the
parameter store's port.
Status pulses from the units are registered before the counters, because the
ingest event vectors arrive late in the cycle. CONTROL.CLEAR is delayed by the
same stage, so a clear still meets the increments of its own cycle. Each of the
56 counters has its own saturating adder. The high byte of a counter is latched
with the counter's number when the low byte is read.

CONTROL.ENABLE and THRESHOLD sit in one ``lul_tmr_reg``, refreshed every 64
cycles. ALARM_MASK, MIN_HITS, MIN_HT, WINDOW, ORBIT, CRC and SCRUB carry one
even-parity bit each. A write stores the parity of its own field only, so a
failing field keeps the error until it is written again. The configuration error
is registered from the OR of the failing fields and the road builder's
``road_error`` level, and its rise is registered once more, so that CLEAR meets it
like any other increment. The level goes to the output stage, which sets
config_error in every word queued while it is high.

The staged low bytes of ORBIT and CRC and the staged road bytes are plain
registers without parity. An upset there is committed with the next write of the
last byte and then carries a good parity. A road entry is written whole with its
parity bit and held until the road builder takes it between scans.

