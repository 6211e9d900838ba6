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
``lul_fault_manager``      results, THRESHOLD              verdicts, committed h and c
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

Each layer takes its hit into an entry register on the free clock, behind a
gate that its valid input opens directly, so the first hit after an idle spell,
after reset or in a bunch-reset cycle is never lost to a closed root gate. The
hit is judged in the next cycle. The bunch reset passes through an entry stage
of its own (``u_bunch_entry``, voted), and a committed ORBIT is held pending
beside the length in use for one cycle, so the crossing counter, the closed pointer, closes,
flushes and clears all run one cycle behind the ports. A hit therefore meets
the counter and closed pointer of the cycle in which it was presented, and the
rules of the interface specification hold unchanged. The entry stage adds one
cycle to the latency. The reset value of the bunch-reset entry is one, so the
block leaves reset as it leaves a bunch reset.

Each layer buffers up to 8 hits, every one of them with its (39,32) SECDED code.
The oldest hit sits in a head register and the others in a store of 8 entries
behind it, so the store never holds more than 7 and the slot at its write pointer
is always free. A hit that arrives behind a head is written to that slot before it
is judged, and only the write pointer waits for the acceptance compares. A hit
that arrives at an empty layer is loaded into the head register the same way and
becomes valid only if it is accepted. The wide write enables therefore depend on
the entry valid bit and on flops alone, and the acceptance compares drive a few
pointer bits.

The head register loads when the head changes. Its word is decoded where it is
read, so a single-bit error is corrected in the event. A waiting head with a
single-bit error is also written back with its corrected word, and counted then,
in the first cycle in which no hit arrives at the layer, because the write-back
shares the layer's encoder with the arriving hit. A head that leaves before its
write-back is counted as it leaves.

The match of the head against N, the next crossing to close, and its
uncorrectable flag are registered. They are formed from the head, the store
output or the arriving hit for both values N can take, and the pop and the move
of N only select, so neither a decoder nor the 8:1 read multiplexer lies on the
close path. A head that turns uncorrectable while it waits leaves the event at
once and is discarded at the next close. In the cycle in which the error appears
it still counts towards MIN_HITS, because the decode would otherwise lengthen the
close path.

Both flags are held in the voted register ``u_head_flags`` of each layer (bit 0
the match, bit 1 the uncorrectable flag), because an upset of the match would
join a hit of another crossing to an event with good parity. They are recomputed
in every cycle in which the layer holds a head or a hit arrives, and on the
refresh strobe. Their load enable therefore has no term of the close, and a
layer that is empty and receives no hit holds both flags at zero.

Under the acceptance rules a head that does not hold N lies in (N, counter]. A
head outside that range can only come from an upset, for example a multi-bit
error that forms another codeword or an upset of the newest crossing that lets a
hit in out of order. Such a head is marked stale one cycle after the compare with
the counter sees it, and the next close discards it, so that compare stays off
the pop.

The control state is voted in ``lul_tmr_reg`` instances, listed in the following
table. The occupancy of a store is the difference of its pointers.

=====================================================  =====  =============================
State                                                  Bits   Held as
=====================================================  =====  =============================
head valid, read and write pointers, flush count       11     one voted register per layer
head match and uncorrectable flags                     2      one voted register per layer
bunch-reset entry                                      1      one voted register
crossing counter, phase                                13     two voted registers
closed pointer, span                                   24     two voted registers
tracking bit                                           1      one voted register
orbit length in use and committed, started, pending    26     one voted register
=====================================================  =====  =============================

The crossing of the newest buffered hit, which the order check reads, and the
entry registers of the layers are plain registers.

Acceptance orders crossings by their distance from N modulo the orbit length. A
crossing c ranks as the pair {c < N, c}, so the window checks compare crossings
directly and need neither a subtraction nor a divider. The span, the distance
from N to the counter, is kept in its own register that follows both moves.

The closed pointer falls behind while the road builder cannot take an event. Once
the span reaches ORBIT - 8 and N does not close normally, N is closed without an
event, one crossing for each step of the counter. The span therefore never
exceeds ORBIT - 8, and hits of the next orbit never alias onto a pending
crossing. The road builder takes an event whenever one of its two event buffers
is free, and the candidate pool never holds it, because a candidate that finds
the pool full is dropped.

Under full traffic (every layer hit at every crossing, all 64 roads passing) an
orbit of up to about 2,056 crossings laps, and the default orbit of 3564
crossings never does. The write-out of such an event takes 64 roads at 8 cycles,
and the next scanned event is transferred in the cycle the last word leaves, so
the builder frees an event buffer every 512 cycles and a layer pops once every
256 crossings. The crossings between two buffered ones hold no hit and close
without an event, one a cycle. A hit enters a full 8-hit FIFO in the cycle of a
pop and leaves at the eighth pop after it, so the head is 8 x 256 = 2,048
crossings old when its event is taken, and the span peaks there. It reaches
ORBIT - 8 for an orbit of 2,056 or less. The wait for a free event buffer is the
pop period itself and adds nothing to this age. An earlier estimate of 2,190
counted it a second time (about 130 crossings). The top-level test
``lap_threshold`` (``make tests``) measured no lapped crossing at an orbit of
2,100 and four at 2,050, which brackets 2,056.

A bunch reset that arrives away from the wrap would otherwise leave the closed
pointer thousands of crossings behind the counter. The aligner then flushes its
FIFOs, counts the flushed hits as drops and restarts the closed pointer at
ORBIT - 1, so hits of the new orbit are closed without delay. The flush also
blocks a normal or lapped close in its own cycle. Every hit it removes, an
uncorrectable head included, then leaves through the drain with a flush pulse
and is counted in FLUSH alone, and LAPPED does not move.

A committed change of ORBIT restarts the counter and the closed pointer in the
same way, but its flush is neither counted nor reported as a loss. Each layer
then drops its hits in place in the cycle of the change (input ``clear_i``) by
moving its write pointer and head valid bit. A hit that arrives in that cycle
is judged as usual and, if it fits, dropped with the others. Hits still draining from an earlier out-of-phase reset are kept at the
front and leave with their flush pulses. When an out-of-phase reset falls in
the cycle of the change, the reset is taken and every removed hit is counted.

While no layer holds or receives a hit, every crossing closes without an event
as soon as it is due, and the span settles to WINDOW in the cycle after a step of
the counter and to WINDOW - 1 in the other. The voted tracking bit is then set,
and the closed pointer and span stop in their registers. The span is the stopped
value less the phase, and N lies that far behind the counter. The first cycle
that leaves this pattern (a hit at the ports, a flush or a change of WINDOW)
clears the bit and loads both registers with the values that they would have
held. A hit at the ports clears it a cycle before the layer judges the hit, so
the layers only ever read the registers. Only the voted crossing counter and its
phase then move in idle.

The ingest builds one data root (``u_root_gate``) and one root per TMR copy
(``g_copy_root[k].u_copy_root_gate``) from ``clk_i``. The data root opens while
an entry register or a layer holds a hit, and during reset. The copy roots open
on the same terms, on a valid input at the ports directly, while the tracking bit
is clear or about to clear, on a change of ORBIT and on the refresh strobe.
Every voted register of the ingest other than the counter, its phase and the
bunch-reset entry takes the copy roots through ``CopyClocks``. Each layer keeps
its own gates behind the roots.

The registers of a layer are clock-gated by the enables listed in the following
table. Every gate is a ``lul_clock_gate`` of its own, and gates of registers
with an asynchronous reset also open while the reset is low. The gates of the
data registers sit behind the layer gate ``u_clock_gate_layer`` on the data
root, and the copy gates of the two voted registers behind three copy gates
``u_clock_gate_copy`` on the copy roots, one per copy, which ``lul_tmr_reg``
takes with ``CopyClocks`` set. No gate is shared by two copies of a voted
register.

==================================  =====================================  ===========
Registers                           Gate opens on                          Hold mux
==================================  =====================================  ===========
entry register (free clock)         valid input or a held entry            kept
store entry k (8 per layer)         write of a hit behind the head to k    kept
head register                       head load or write-back                kept
newest crossing                     entry valid                            kept
stale mark                          head valid or entry valid              none
control state, head flags           load or refresh, per copy              kept
==================================  =====================================  ===========

The layer gate opens on a held entry or a valid head, and each copy gate also on
a flush, a clear and the refresh strobe, which covers every enable of the gates
behind them. The newest crossing loads on the push, which waits for the close,
so its gate opens on the entry valid bit instead. The stale mark reloads its own
next value on every edge and needs no hold. It is cleared in the cycle the last
head leaves and in the cycle a hit arrives at an empty layer, so a new head
never starts marked.

The hit lines may carry anything while the valid input is low, and they then
reach only the entry register's hold multiplexers. The acceptance compares read
the entry register, and they take N, N + 1 and the counter through gates opened
by its valid bit. The compares of the head and the store take them through gates
opened by the head valid bit. The isolated nets carry a keep attribute, so that
synthesis does not fold the gating into the logic behind it. Because the
acceptance compares start from the entry register instead of the input ports,
the input delay no longer lies on the path to the voted state. A hit that fits in
the cycle of a clear is not pushed, so the clear selects only the base of the
write pointer and stays off the push path.

While the block receives no hits, both roots stay closed apart from the refresh
strobe, and only the entry gates, the bunch-reset entry, the crossing counter
and its phase are clocked.

2.2 Road builder
----------------

The road builder has two event buffers. One is scanned while the candidates of
the other are written out, so the aligner stalls only when both are busy. A scan
takes 8 cycles with 4 layers of all 64 roads a cycle. The window test
``|16 straw - (16 base + slope x layer)| <= 16 half-width`` needs only adds and
compares. Each road keeps slope x 4 x group in a register that steps with the
fetch, so the compare of layer 4 x group + k adds only the straw, this register
and slope x k.

The write-out recomputes the matched layers of each passing road, four a cycle,
so the scan counters are free for the next event. The window bounds of the four
layers are loaded from the entry with the first word and move by 4 x slope a
word. The first passing road and whether another remains are found at the tally
and one word after each road is taken, so the write-out takes them from
registers. The hit count of the header is the population count of its mask.
The configuration error level is sampled with the cuts at the first compare of a
scan and travels with the pass mask and the write-out into the header of every
candidate of the event, where it is covered by the header parity.

A road-table entry arrives whole from the register file. Because the write-out
recomputes the layers from the entry, the entry of road r is taken only while no
scan runs and r is neither in the pass mask of a scanned event nor the road being
written out or still pending in the write-out. The words of an event are
therefore built from the entries its scan used. A held write stops the next scan,
so it waits at most for the rest of a scan and the write-out of the two events in
the builder, 2 x 64 x 8 + 11 = 1,035 cycles (13 us). The register file keeps the
entry until it is taken and refuses only a second road commit in that time. A
commit needs at least four bytes on the bus, 2,304 cycles at the shortest SCL
period the I2C target accepts, so each commit is taken before the next can arrive
and none is refused or lost. The longest hold seen in the unit test was 1,006
cycles.

The buffer states, the valid bits, counters and selectors of every stage, the
pass and pending masks, the sampled cuts, the sampled configuration error and
every road-table entry with its parity bit are held in ``lul_tmr_reg``. Each copy has its own clock gate inside the register,
behind the copy root of its own copy, because a missed edge of a shared gate
would drop a load in all three copies.

The builder builds its roots from the free clock: the data root ``u_root_gate``
(``root_clk``) and one root per TMR copy, ``g_copy_root[k].u_copy_root_gate``
(``copy_root_clk[k]``). The builder has work while an event buffer is not free,
the write-out is active, the emit stage is valid or the candidate port is
valid. That flag is computed for the next cycle and registered on the free clock
in three flops ``wake_q``, which carry a keep attribute. Copy root k opens on
``wake_q[k]``, an offered event, an offered table write, the refresh strobe or
reset. The data root opens on the vote of ``wake_q``, an offered event, an
offered table write or reset. An upset of one wake flop therefore closes or opens
the root of one copy for one cycle, and that copy is outvoted until its next load
or refresh.

The event buffers and the pipeline data sit behind the coarse
gate ``u_clock_gate``, which takes the data root. It opens on an offered event,
an offered table write, an event buffer that is not free or a valid emit stage,
which are inputs or voted state. A stage that is valid owns a buffer, and the
emit stage runs one cycle after the buffer is freed, so every load of a gated
register falls in a cycle in which the gate is open. The gate therefore never
drops an edge that the voted counters take, and an upset of one copy of the
state is outvoted before it reaches the enable. Every gated register keeps its
load enable as a hold multiplexer, so an extra edge from an upset gate latch
changes nothing. With the block enabled and no event, both roots stay closed and
the copy roots open only for the refresh strobe.

A witness flop ``witness_q`` behind the coarse gate toggles on every edge it
passes, and a twin in ``lul_tmr_reg`` on the copy roots follows it. They differ
for one cycle after an edge that the data root or the coarse gate lost
(``edge_lost``), and in that cycle every event buffer that is not free is marked
in a voted bit of its own (``buffer_lost_q``), cleared by its next fill. A
marked event, and any event tallied in the cycle of the loss, has the event
error at its result, so it is discarded with the loss flag and counted in
EVENT_PARITY. A road written out of a marked buffer takes the header fault of
a double-bit crossing error. The candidates in the write-out, emit and
candidate stages at the loss are marked in a voted bit (``cand_lost_q``) until
the last word of the road at the candidate port has left, and a road that
leaves in the cycle of the loss is marked by ``edge_lost`` itself. A marked
header leaves with the parity that fails over its fields as sent, so the
sequencer aborts the road with the input error. The copy roots also open on
``edge_lost``.

Each event buffer holds the event with SECDED check bits in two kinds of code
word. Every hit (straw, drift, ToT, HT and its parity bit, 21 bits) has a
(39,32) Hsiao code shortened to 28 bits, and the crossing and the mask (44 bits)
share a (72,64) code shortened to 52 bits, 948 flops per buffer. The crossing
and mask of both buffers are decoded continuously. The four hits of the group
being scanned and the four of the word being written out pass their own
decoders behind the group multiplexers, so the read paths hold one (39,32)
decoder and no 64-bit decoder behind a multiplexer. A single-bit error is
corrected where the word is read, without a flag, and the stored word is not
rewritten. A double-bit error in a hit leaves the stored bits and makes its
parity wrong, so the parity checks that follow act as the following table gives.

=========================  ====================================  ============================================
Data                       Checked                               Outcome of a failure
=========================  ====================================  ============================================
Hit in an event buffer     every scan cycle, for its group,      single error corrected; double error or
                           SECDED                                parity error: event discarded,
                                                                 ``event_parity_o``, ``loss_o``
Crossing and mask bits     every scan cycle, SECDED              single error corrected; double error: event
                                                                 discarded, ``event_parity_o``, ``loss_o``
Crossing and mask bits     every write-out word, SECDED          single error corrected; double error: header
                                                                 parity made wrong, road aborted with the
                                                                 input error in the sequencer
Hit in an event buffer     every write-out word, SECDED          single error corrected; double error: record
                                                                 parity wrong, road aborted with the input
                                                                 error in the sequencer
Road-table entry           continuously, TMR with the parity     one copy: outvoted, written back at the
                           checked on the voted entry            refresh; same bit in two copies: entry
                                                                 never matched, ``road_error_o`` high until
                                                                 the entry is written again
=========================  ====================================  ============================================

A hit that arrives with a wrong parity is stored with it and discarded by the
scan as before. A record's parity is carried over from its hit's corrected parity
and not regenerated. The header parity is assembled from carried bits as well:
the crossing's bit is formed from the corrected crossing as it is taken, the
road's from the voted road register and the mask's from a bit accumulated beside
the mask. An upset of the write-out registers that hold these fields therefore
fails the header check in the sequencer. When a crossing and mask word has a
double-bit error during the write-out, the parity is instead made wrong for the
fields as sent, because a flipped carried bit would cancel an error that also
lies in the crossing.

A road-table entry that fails its parity is skipped by the compare, removed from
the pass mask at the tally and not written out if it fails by the first word of
its write-out. ``road_error_o`` is the OR of the checks of the voted entries,
so it follows a failing vote at once, also while the clock gates are closed.
The refresh writes a failing entry into all three copies, so the error stays
until the entry is written again. ``road_parity_o`` pulses once for every event scanned
while an entry fails.

The per-road hit and high-threshold counters, the per-road shift registers, the
write-out window bounds and the straws, high-threshold bits and mask bits of the
group being compared or written out have no protection. An upset there changes
the layers of one candidate without a flag.

2.3 Candidate pool
------------------

The pool holds 16 entries with a busy bit each. Headers are flops. Records, 4 per
word and 8 words per entry, are in a ``lul_ram_1r1w`` of 128 x 52 bits, which maps
to two SG13G2 two-port macros. An ordered list of waiting entry numbers gives the
start order. An entry is freed when its road retires, whether it was scored or
aborted, because the two slots retire out of order.

The busy bits, the entry being filled and the waiting list are held in
``lul_tmr_reg``. The waiting list holds 16 entry numbers and a count, with the
head at position 0. A pop moves every entry down by one, and an acceptance is
written behind the last entry that stays, so the head needs no read pointer.
Headers and records carry the parity made by the road builder and are checked
by the sequencer where it reads them. A failed header retires the road at once
with the input error, and a failed record aborts it.

Each header (58 bits with its parity) is stored with the check bits of a
(72,64) Hsiao code shortened to 66 bits, encoded at the acceptance. Every entry
forms its syndrome beside its flops, and the head multiplexer, which the
waiting list drives late in the cycle, passes the stored header with no decoder
behind it. A decoder behind the multiplexer put the path from the waiting list
to the slot's pending mask 1.34 ns past the clock in the synthesized netlist
without repair, and the correction alone behind it 1.07 ns. Hsiao columns have
odd weight, so an odd syndrome marks a single-bit error and an even one other
than zero a double-bit error.

A head with a single-bit error is held back for one cycle (``head_o.valid``
low), in which a decoder and an encoder behind the multiplexer rewrite its word
corrected, and it is offered in the next cycle as it was written, without a
flag. An entry that is not at the head keeps its error until it reaches the
head. A double-bit error leaves the stored bits and makes the parity wrong over
them, formed beside the entry, so the sequencer retires the road with the input
error. The records keep their parity.

The pool builds its roots from the free clock: the data root ``u_root_gate``
(``root_clk``) for the two leaf gates and one root per TMR copy,
``g_copy_root[k].u_copy_root_gate`` (``copy_root_clk[k]``). A pop, a record
read and a release all name a busy entry, so the pool has work while a busy bit
is set. That flag is computed for the next cycle and registered on the free
clock in three flops ``wake_q`` with a keep attribute. Copy root k opens on
``wake_q[k]``, a candidate word, the refresh strobe or reset, and the data root
on the vote of ``wake_q``, a candidate word or reset. The first word of a
candidate arrives without warning and opens the roots directly.

The headers sit behind ``u_clock_gate_header``, which opens on an acceptance, a
head rewrite or a header repair, and the record RAM behind ``u_clock_gate_records``, which opens
on a record write or read. Both take the data root. The headers keep their
write enable as a hold multiplexer. With no candidate in flight neither root
opens except the copy roots for the refresh strobe.

A witness flop ``witness_q`` on the data root toggles on every header or record
load, and one behind each leaf gate (``header_witness_q``,
``records_witness_q``) toggles on every load through that gate. A twin in
``lul_tmr_reg`` on the copy roots follows all three and notes whether the load
wrote a candidate word, accepted a candidate or read a record. A witness
differs from the twin for one cycle after an edge that its gate or the data
root lost. A lost record write leaves a word of an earlier candidate in the
entry being filled, which is then marked in a voted bit (``entry_lost_q``)
until its next allocation. A marked header, and the header of the entry named
by the fill register in the cycle of the loss, fails its parity at the head,
so the sequencer aborts the road with the input error. A lost read leaves the
record word of the read before at the port, and every record of it is sent
with its parity bit inverted, so the road is aborted in the same way.

Every acceptance also loads the header code word into a shadow
(``header_shadow_q``, 66 flops) behind a root of its own,
``u_header_shadow_gate``. A lost acceptance would leave the header of the
entry's last candidate, which names another crossing and road. The header is
therefore written again from the shadow in the next cycle, and again until the
witness agrees, while that entry is held back if it is at the head. A lost edge
of the data root at an acceptance also marks the entry, because its last record
word is lost too. The twin loads in the cycle after an acceptance or repair as
well, so its note of them lasts one cycle. A lost rewrite of a corrected head
needs nothing, because the head still fails its code and is rewritten again.
The copy roots also open on the loss.

The macro's read data arrives late in the cycle, so the sequencer registers the
record it selects before the parity check and the slot logic see it. The first
step of every road waits one cycle more for this, while later records are
fetched during the step before. The read tags of both stages are held in
``lul_tmr_reg``.

The record register (13 flops) sits behind ``u_clock_gate_record``, which opens on
the voted read tag of the cycle before. The enable is a register, so the
candidate load path (waiting list to the slot's pending mask) stays off it. The
slot state, headers and records are ``lul_tmr_reg`` instances.

A retire on show stays until the output stage takes it, and a taken retire
passes the turn to the other slot. A slot that is reloaded in its retire cycle
with a candidate whose header fails its check retires again at once, and the
turn keeps it from holding back the other slot's finished road. With both slots
busy, a finished road therefore waits for at most one cycle in which the output
stage is ready. The bound is proved for both builds (``sequencer_retire`` in the
test plan).

3. Engine
=========

3.1 Lanes
---------

Lane l = 4k + g serves gate g and input k. A rotation r moves product p to lane
(p - r) mod 48. Because neighbouring lanes belong to different gates, a stuck lane
lands on another gate after a rotation, and its error can be outvoted.

A lane does not resolve its product. Each of the 12 lane inputs is recoded from
its register into five radix-4 Booth digits (``lul_booth_digits``), and the late
h7 beside them, and the digits are rotated onto the lanes. A lane selects one
row of 0, 1 or 2 times its weight per digit (``lul_booth_rows``), inverted for a
negative digit. The activation is held for the whole step, so the digits stand
still and only the weight switches the rows from one issue to the next. The late
h7 select acts on digits, so no recoding follows it in the multiply stage. The weights stay in two's complement, so a
weight of -128 needs no special case. Each row enters its tree with its sign bit
inverted and without sign extension, and one more row holds the +1 of the
negative digits. The rows of a lane add up to the product plus 2^(9+2j) for
every digit j, and the bias row of each tree takes the sum of these constants
over its 12 lanes back. The upper columns of a tree therefore follow the sign of
the bias alone. The unit test compares the digits and rows of every pair of
weight and activation (2^18 pairs) with their product.

The 72 rows of a lane group are reduced to two words in carry-save form within
the multiply stage, and the register ahead of the accumulate stage holds these
two words per tree (``csa_pair_q``) in place of 12 products. The accumulate stage
sums them with the bias row in its prefix adder. A tree's register holds 48 bits
where the products took 216, which gives most of the saving in energy (power
estimate, section 3.3). A stuck bit of that register reaches one tree, which a
rotation moves onto another gate like a stuck lane.

3.2 Pipeline
------------

An issue bundle walks the stages of the following table. Cycle t is the cycle in
which the sequencer presents the bundle.

=======  ====================  ====================================================================
Cycle    Stage                 Work
=======  ====================  ====================================================================
t        fetch                 row read of the bank flops, per-copy SECDED decode, rotation
t+1      multiply              Booth rows of 48 lanes, each tree's 72 rows reduced to two words
t+2      accumulate            two words and the bias summed per tree, un-rotation, hardsigmoid
                               and hardtanh, digits of i, the unit's committed c picked and recoded
t+3      cell                  f x c and i x g in one sum with the rounding constant, c saturated and
                               clipped for the hidden product, digits of o
t+4      hidden                o x clip(c), rounded h written to the result buffer
t+5      compare               full compare of both buffers and commit
=======  ====================  ====================================================================

The lane inputs (x0 to x3 and h0 to h7) load unrotated into 12 registers in the
first cycle of every pass, and the rotation is applied at the multiplier inputs.
The rotation is held for a pass, so its lane shifts load with the lane registers,
one set of four per input. A single set drove all 120 selects, and synthesis
buffered that net into a chain of about 5 ns.
Pass 0 of a running road takes h from the result buffer of the previous step. Pass
1 of the end-cap build reads x again from the slot's record register and h from
the committed state, which holds the previous step by then. An upset of a lane
register therefore reaches one pass only and is found by the compare.

Unit 7's h reaches the result buffer at the end of t+4, the cycle in which unit 0
of the same road's next step issues. That issue loads the other inputs as usual,
and in the multiply stage of its first cycle unit 7 is read from the result
buffer and loaded into its lane register for the rest of the step. The recurrence loop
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
half. The rows are summed in a carry-save tree of full adders (``lul_row_csa``)
ahead of one Kogge-Stone adder (``lul_row_sum``). The lane groups of the MAC
array use the same tree in the multiply stage and the same adder in the
accumulate stage. The prefix levels carry a keep attribute, because synthesis
otherwise folds them into a carry chain wherever its layout estimate shows time
to spare. Rounding adds half and clears the result LSB when the dropped bits come
out zero, which gives half to even without a second carry chain.

A lone road takes one step every 11 cycles in the barrel build and every 19 in
the end-cap build. With both slots busy, each step of one slot fills the idle
cycles of the other.

Each MAC array and activation unit builds its own roots from the free clock. A
data root (``u_root_gate``) feeds the stage gates of the following table, and
three copy roots (``g_copy_root[k].u_copy_root_gate``) feed one copy each of the
voted valids. The groups keep their load condition as a hold multiplexer.

===============================  ========================================  ==========================
Group                            Gate opens on                             Gate instance
===============================  ========================================  ==========================
Multiply stage (weights, tag)    an issue                                  ``u_clock_gate_multiply``
Lane registers and lane shifts   the first issue of a pass, the late h7    ``u_clock_gate_lanes``
Accumulate stage (words, bias)   multiply valid                            ``u_clock_gate_sum``
Sum registers (gates, digits)    accumulate valid                          ``u_clock_gate_out``
Digits of the committed c        the sums announcement                     ``u_clock_gate_digits``
Cell and hidden stage            sums valid                                ``u_clock_gate_result``
===============================  ========================================  ==========================

The roots open on the terms of the following table. Every term is an input or a
voted register of the unit, so no wake flop of its own is needed. Reset opens
every root, so that the gate latches behind it hold a known value from the first
falling edge.

=========================  ======================================  ==================================
Unit                       Data root opens on                      Copy roots open on
=========================  ======================================  ==================================
``lul_mac_array``          an issue, multiply or accumulate valid  an issue, any stage valid, refresh
``lul_activation``         the sums announcement, sums valid       sums valid, result valid, refresh
=========================  ======================================  ==================================

The stage valids of the MAC array (``mul_valid_q``, ``sum_valid_q``,
``out_valid_q``), its late h7 load (``late_hidden_q``) and the result valid of
the activation unit open clock gates and roots, so they are held in
``lul_tmr_reg`` (``u_stage_valid`` and ``u_result_valid``), each copy behind its
copy root and a gate of its own. They load while a bundle is in flight and on
the refresh strobe. An upset of one copy changes neither a gate nor a result, in
either build, and is written over at the next load or refresh. The tags and data
registers of the stages are single registers. They belong to one copy (barrel)
or to the pass under way (end-cap), so an upset there gives a wrong result of
that copy or pass only, which the compare of the step finds. The lane registers
and lane shifts load again at the first issue of every pass, so such an upset
cannot reach the third pass.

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

The head result of a pass is its score alone, compared and voted like a step.
The decision bit is formed behind the vote, in the verdict of the head, by one
8-bit compare of the voted score with the voted THRESHOLD from the register file.
A decision per pass would let a THRESHOLD write that lands between two passes of
a head look like an upset. A head verdict with a double fault or a parameter
error gives score and decision zero.

Each result buffer of a slot has its own clock gate (``u_clock_gate_buffer``),
opened by a result for that slot and buffer. Behind it each unit entry has a
second gate (``g_entry[u].u_clock_gate_entry``), so a result clocks the 22 flops
of its entry and not the whole step. The head entry sits on the buffer gate.
Every entry keeps its write condition as a hold multiplexer, so an extra edge
from an upset gate latch reloads the entry with its own value and never with the
result of another unit or slot. An extra edge of the buffer gate reaches only
entries written in that cycle, and they load the same result again at the clock
edge. The written and parameter-error flags of a slot are held in one
``lul_tmr_reg`` (``g_slot_flags[s].u_flags``), whose copies each have a gate of
their own. It loads on any result or road start of the slot and on any commit
cycle. This enable leaves out the generation compare of the verdict, which lies
on the path from the commit register to the slot state, and a load that the
compare refuses writes the voted flags back. The assertion
``flags_loaded_on_touch`` checks that the flags load whenever they change. A lost
edge of one copy's gate leaves one copy stale, and the vote hides it until the
next load rewrites that copy.

The enables of the buffer and entry gates come from the result valid and tag of
one copy. The entry write condition and the written flag are formed from the same
accepted result as the buffer gate enable, so an upset of the copy's result valid
or tag can never clock an entry without setting its flag, or set a flag without
its entry. It drops, repeats or misplaces a result of that copy. A dropped
first-pass result leaves its buffer unfilled, the step is rerun and the vote takes
the other first result. A misplaced unit is found the same way. In the barrel
build a dropped third-pass result of one copy is covered by the third result of
the other copy. A dropped third-pass result in the end-cap build needs a second
upset in the same step, because the third pass only follows a mismatch, and it
ends in a double fault. An upset of the gate latches themselves gives extra edges
only, which the hold multiplexers absorb.

The valids of a copy's pipeline are voted (section 3.2), so one upset of a valid
flop does not repeat a result. Two upsets of one valid bit in different copies
before its next load or refresh send the last bundle through again with its held
tag. A repeat of unit 0 to 6 rewrites its entry with the same value. A repeat of
unit 7 of the last pass, or of a head, also triggers a commit cycle that no step
owes. Each slot of the sequencer reports in ``verdict_due_o`` the cycles in which
a verdict is due, from its voted verdict timer, and the fault manager takes a
commit cycle only when the slot it names has one due. Any other commit cycle is
ignored and not counted. It clears no flags and commits nothing, and the slot
reads a verdict only in a due cycle, so the road goes on. A due verdict that
does not come still aborts the road as lost state.

The fault manager's commit-cycle register is held in ``lul_tmr_reg``, because an
upset of its head bit alone would leave a slot waiting for a head verdict that
never comes.

The fault manager, the sequencer and each slot of the sequencer take their
clocks from root gates of their own on the free clock. In the fault manager
the result buffers that each datapath copy writes have a data root of their own
(``g_data_root[k].u_root_gate``), so a lost edge of one root leaves one copy's
result stale, which the compare finds. With one root for both, a lost edge in
the cycle in which both results arrive would leave both buffers stale and equal.
The sequencer's data root (``u_root_gate``) feeds its record gate. The slots hold no register outside
``lul_tmr_reg`` and have no data root. One root per TMR copy
(``g_copy_root[k].u_copy_root_gate``) feeds copy k of every ``lul_tmr_reg`` of
the unit. Every root opens directly on the refresh strobe and in reset, and on
the terms of the following table. A term known a cycle ahead is registered in
three wake flops (``wake_q``) on the free clock. Copy root k takes flop k and the
data root their vote, so one upset reaches one copy only.

======================  =====================================  ================================
Unit                    Opened directly by                     Registered wake term
======================  =====================================  ================================
``lul_fault_manager``   a result of either copy, a road start  a commit cycle in the next cycle
``lul_sequencer``       a waiting candidate                    a slot busy or a candidate taken
``lul_sequencer_slot``  a load of the slot                     the slot busy or loaded
======================  =====================================  ================================

The assertion ``copy_roots_open_on_load`` of each unit checks that the voted wake
term or a direct term is high whenever a ``lul_tmr_reg`` of the unit loads.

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

The scrubber reads one word at every scrub tick of the top level and registers
the word's corrected code. It writes the code back in the next cycle. The banks
have one write port, so a write-back waits for a cycle in which the host writes
no other word, and a tick that meets the wait is kept in a due flag and read in
the next cycle. A host write to the same word in the read cycle or in the
write-back cycle drops the write-back, because the host merged its byte into data
that its own decoder had corrected. The read and write addresses, the pending
flag and the due flag are held in one ``lul_tmr_reg``, which loads only at a tick
and in the cycles of a write-back. The corrected word is held as a code word, so
an upset of that register writes back a single-bit error that the next pass
corrects, never a different valid word. SCRUB_CORRECTED counts at the read, also
when the write-back is dropped.

The write-back encoder is fed the decoded word only when it has a
single-bit error, and zero otherwise, so it does not switch on the clean reads
of every interval. The bank pointer and the valid flag share one ``lul_tmr_reg``,
because they load together at a passing check.

Besides the two bank gates, the store has the clock gates of the following
table. Each gated register keeps its enable in its own block, so an extra edge
from an upset gate latch reloads the value it holds. The gates with an
asynchronous reset behind them also open while the reset is asserted. The pulse
gate opens on the fetch valid instead of the fetch decoder outputs, to keep the
SECDED decode off the enable path.

==========================  ==============================================  ==========================================
Gate                        Registers                                       Opened by
==========================  ==============================================  ==========================================
``u_clock_gate_port``       port result, host byte and response registers   host request, check read, port result
                                                                            valid, host response valid
``u_clock_gate_crc``        CRC, expected CRC, double-error flag            reload request, check result
``u_clock_gate_scrub``      corrected code word                             scrubber read
``u_clock_gate_pulse``      reload, fetch and scrubber status pulses        any pulse, reload request, check result,
                                                                            fetch valid, scrubber read
==========================  ==============================================  ==========================================

These gates and the two bank gates sit behind the root gate ``u_root_gate``,
which opens for the union of their enables: a host request, a check read, a port
result or host response, a reload request, a fetch, a scrub tick or a kept one, a
pending write-back and a status pulse. The three ``lul_tmr_reg`` of the store take
their copy clocks from the roots ``g_copy_root[k].u_copy_root_gate``, which open
for a load of the scrubber or check state and for the refresh. Every root also
opens while the reset is asserted.

3.5 Output
----------

A retired road is formatted into its decision word, encoded with the (72,64)
SECDED code and written to a queue of 4 entries. The loss pulses of the ingest,
the road builder and the pool arrive late in the cycle, so they are registered on
entry, and every source is delayed by one cycle alike. A word therefore reports
every loss up to the cycle before it is queued. The configuration error flag of a
word is the OR of the level in the cycle the word is queued and the bit that the
retire record carries from the scan of its event. The head word is decoded at
the port. A corrected error sets its corrected flag, an uncorrectable one its
uncorrectable flag, and the parity bit is formed again. The read and write
pointers, each with a wrap bit, and the sticky loss flag are held in one
``lul_tmr_reg`` of 7 bits, and the registered loss pulse in another of 1 bit,
which loads while the pulse or its registered value is high. Every queue entry
has its own clock gate (``g_entry[e].u_clock_gate_entry``), opened by a push to
that entry, and keeps its hold multiplexer, so that an extra edge from an upset
gate latch reloads the entry's own code word rather than the word being pushed.
The entry gates sit behind the root gate ``u_root_gate``, which opens for a
retire request or a repair. The ``lul_tmr_reg`` instances take their copy clocks
from the three roots ``g_copy_root[k].u_copy_root_gate``, which open for a
retire request, a word in the queue, a loss pulse or its registered value, a
repair, the refresh and reset.

Every push also loads the code word into a shadow register (72 flops) behind a
root of its own, ``u_shadow_root_gate``, which opens for a retire request. A
witness flop behind the data root toggles on every push, and a twin in
``lul_tmr_reg`` on the copy roots follows it and notes the push. They differ
for one cycle after a push whose edge the data root lost, and in that
cycle the entry of that push is written again from the shadow. Every entry
also stores the lap bit of the write pointer behind its own gate, and a lap at
the entry pushed last that differs from the voted pointer starts the same
repair, so a lost edge of an entry gate is repaired as one of the data root
is. The lap flops reset to 1, the lap named by the pointer before the first
push. A lost edge of the shadow root leaves the shadow stale, which is read
only after a lost push. When the repaired entry is at the head, the word is held back
for that cycle, so the word leaves one cycle late and unchanged. A voted bit
(``u_head_shown``) is set while the head was valid and not taken in the cycle
before. A lost push is repaired before its word is shown, so a mismatch with
this bit set comes from an upset witness and neither holds back nor rewrites
the head.

4. Reset, clocks and protection
===============================

``lul_reset_sync`` has three release chains fed by ``rst_ni`` and a majority gate,
so one upset flop neither asserts nor holds the internal reset. Register groups
load only on their enable. The MAC arrays, activation units, road builder and
candidate pool sit behind ``lul_clock_gate`` roots that close while nothing is
in flight (the MAC arrays and activation units build their own, section 3.2),
and the engine's stage registers and result buffers have gates of their own.
``lul_tmr_reg`` copies carry a keep attribute so that synthesis does not merge
them. They load on their enable and on the refresh strobe. A load
in a refresh cycle stores the new value, because the refresh writes the voted
value only in cycles without a load.

An upset of a root gate's latch can hold it closed across one rising edge, so
every data register behind that root misses the edge while the voted control
state goes on. The fault manager has a data root per datapath copy (section
3.3). The road builder, the candidate pool and the output queue each keep a
witness flop behind the data root and a voted twin on the copy roots, whose
difference marks the edge as lost (sections 2.2, 2.3 and 3.5).

The top level holds the shared tick on the free clock. An interval timer of
eight bits ends an interval every SCRUB cycles, or every 256 cycles while SCRUB
is 0, and gives the scrubber its tick. A second counter of eight bits counts the
intervals and gives the refresh strobe at the end of every 256th. Both are plain
counters, because an upset of them only moves a tick or a refresh.

The protection map is built as the architecture gives it. SECDED covers the
FIFO entries and the waiting FIFO heads, the event buffers, the candidate
headers, the parameter words and the output queue entries. Parity covers
candidate records and the words the road builder sends. The road-table entries
and the parity-guarded configuration registers are held in ``lul_tmr_reg``
together with their parity bits, and the parity is checked on the voted value.
The control state of every unit is held in ``lul_tmr_reg``, with the committed
state, the slot headers and records, the bank pointer, ENABLE and THRESHOLD. Every step is
compared in full. The scrubber walks both parameter banks.

Some registers carry no protection, because an upset there is rare and its effect
bounded, or ends in a flag: the road builder's per-road hit counters, shift
registers and write-out window bounds, the entry register and the crossing of the
newest hit of each layer, the register file's staged bytes, counters and status,
the I2C target, and the port and CRC registers of the parameter store. They are
drawn in the upset campaign like every other flop.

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

Only the synchronizers and the filters run on the free clock. The edge
registers, the START and STOP detector and the two gates below sit behind the
root gate ``u_root_gate``, which opens while a filtered line differs from its
edge register, while a condition is being timed, for a request or a response and
while an SDA change is pending. The first filtered edge of a transfer therefore
opens the root in the cycle in which the edge registers take it, as they did on
the free clock. The byte engine, the pointer, the request and the transmit byte
sit behind ``u_clock_gate_engine``, which opens on START, STOP, a filtered SCL
edge, a request or a response. The SDA driver sits behind
``u_clock_gate_driver``, which opens on START, STOP, a falling SCL edge or a
pending drive. Outside a transfer all three gates are closed.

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

CONTROL.ENABLE and THRESHOLD sit in one ``lul_tmr_reg`` (``u_voted``),
refreshed by the strobe. ALARM_MASK, MIN_HITS, MIN_HT, WINDOW, ORBIT, CRC and
SCRUB carry one even-parity bit each and sit with these bits in a second
``lul_tmr_reg`` (``u_guarded``), refreshed by the same strobe. The parity is
checked on the voted value, so one upset copy is outvoted and written back at
the refresh, and a field fails only when the same bit is upset in two copies
within one refresh interval. A write stores the parity of its own field only,
and the refresh stores the failing value in every copy, so a failing field
keeps the error until it is written again. The configuration error
is registered from the OR of the failing fields and the road builder's
``road_error`` level, and its rise is registered once more, so that CLEAR meets it
like any other increment. The level goes to the road builder, which samples it at
every scan, and to the output stage, which sets config_error in every word queued
while it is high.

The staged low bytes of ORBIT and CRC and the staged road bytes are plain
registers without parity. An upset there is committed with the next write of the
last byte and then carries a good parity. A road entry is written whole with its
parity bit and held until the road builder takes it between scans.

``alarm_o`` is the OR of the STATUS bits that ALARM_MASK leaves unmasked. While
ALARM_MASK fails its parity, a mask of zero is used, because an upset of the mask
could otherwise mask the STATUS.CONFIG_ERROR bit that its own parity error sets.
A read of ALARM_MASK still returns the stored value.

The gates of the following table sit behind the root gate ``u_root_gate``, which
opens for a request and the cycles that finish it, a status pulse coming in or
held, a status level that differs from its register and a change of the
configuration error. An increment pulse opens it in its own cycle and, held in
the status register, in the next, in which it is counted, so no pulse is lost. The
copies of ``u_voted`` and ``u_guarded`` take their clocks from the roots
``g_copy_root[k].u_copy_root_gate``, which open for any request and for the
refresh, and each copy has its own gate inside the register that opens on an
accepted write of the register and on the refresh. In idle only the root cells see every clock edge, and the copy roots
open for the refresh. The 56 counters share one gate per source
unit rather than one each, to keep the number of gate cells clocked in idle
small. The registers sit behind the clock gates of the following table and keep
their enables in their own blocks. Every gate also opens while
the reset is asserted.

===============================  =======================================  ============================================
Gate                             Registers                                Opened by
===============================  =======================================  ============================================
``u_clock_gate_counter``         the counters of one source, 6 instances  any increment of the group, the registered
                                 (ingest, pool, engine, parameter store,  CLEAR
                                 output, configuration)
``u_clock_gate_status``          registered status pulses                 a status pulse coming in or held, a level
                                                                          that differs from its register
``u_clock_gate_stage``           staged ORBIT, CRC and road bytes         an accepted write of a staged byte
``u_clock_gate_error``           configuration error, its rise, STATUS    a change of the error, its rise, a STATUS bit
                                                                          set or a STATUS write
``u_clock_gate_access``          response, counter high-byte latch,       a request, a response, a pending parameter
                                 parameter request, road write, RELOAD,   request or answer, a pending road write,
                                 CLEAR                                    RELOAD or CLEAR
===============================  =======================================  ============================================


6. Clocks and power
===================

The energy limits of the requirements (50 nJ per barrel road, 0.4 mW idle, on
the routed netlist) leave no room for a clock tree that toggles while the block
waits. The clock is therefore distributed in two levels. The free-running clock
``clk_i`` drives a few dozen sinks, and every other register sits behind a root
gate of its unit, so the routed tree behind a closed root stands still.

6.1 Free clock
--------------

Only the registers of the following table see every edge of ``clk_i``.

==================================  ==================================================
Registers                           Reason
==================================  ==================================================
Reset synchronizer                  must run while the block is in reset
I2C synchronizers and filters       must see every bus change
Crossing counter and its phase      voted, the time base of the ingest
Entry register of each layer        behind a gate opened by its own ``layer_valid_i``
Shared tick                         paces the scrubber and the TMR refresh
Wake registers                      the registered wake terms of the root gates
Root gates                          data roots and three copy roots per unit
==================================  ==================================================

6.2 Root gates
--------------

Each unit builds its roots from ``clk_i`` with ``lul_clock_gate``. The data root
(``u_root_gate``) clocks the unit's leaf gates and unprotected registers. Three
copy roots (``g_copy_root[k].u_copy_root_gate``) clock the copies of the unit's
``lul_tmr_reg`` instances through their copy-clock inputs, one root per copy, so
one upset gate latch reaches one copy only. Each datapath copy's MAC array and
activation unit have roots of their own. The leaf gates keep their enables and
every gated register keeps its hold multiplexer, so an extra edge from any gate
reloads the register's own value.

A root opens while its unit has work: an input valid, an operation under way, a
pending host access, a scrub or refresh tick, or reset. A wake term that is
known a cycle ahead is registered on the free clock. Where a registered wake
term opens the copy roots it is held in three flops, and copy k's root takes
flop k, never a shared flop. The data root takes their vote. A term that cannot
be known ahead, such as a hit on a layer input, drives its gate directly. A root
that opens too often costs power only. A root that stays closed must never cost
a load that no check catches, which is why every wake term of a copy root is
voted or triplicated.

Every gated clock is formed from ``clk_i`` by logic alone, through one to three
gates in a row (root, leaf and, for the result-buffer entries, entry gate). Each
gate latch is closed while its input clock is high, so an enable that a register
changes at an edge reaches the gated clock at the next edge only. A block behind
any gate therefore samples the values that the registers of the same edge held
before it, under the scheduling rules of the language. The synthesis lint takes
the gate as a black box and then reports registers that clock a block reading
registers of the same edge. With the latch visible it reports none (Team
tools, section 2).

6.3 Shared tick
---------------

One interval timer in ``lul_top`` pulses the scrub tick every SCRUB cycles, and a
second counter pulses the TMR refresh strobe every 256 scrub ticks. The
scrubber takes one word per tick and has no timer of its own. Both counters are
plain registers, because an upset moves one tick and nothing else. In idle the
parameter store therefore opens for one cycle at each scrub tick and the copy
roots for one cycle at each refresh, a few hundred times per millisecond at the
reset value of SCRUB. The interface specification (section 6.4) gives the reset
values, the times of a sweep and of a refresh, and why a second upset within
them is acceptable.

6.4 Ingest entry stage
----------------------

A root enabled one cycle ahead would lose the hits of the first cycle after an
idle spell, because no register knows they are coming. Each layer therefore
has an entry register on the free clock behind a gate opened directly by its
``layer_valid_i`` bit. The hit is judged against the counter and the closed
pointer of the cycle in which it is presented, and the verdict is registered
with it. Closes, flushes and clears reach the layers one cycle later by the
same stage, so the acceptance rules of the interface specification (section 4)
are unchanged. While no layer holds a hit and no event is pending, only the
voted crossing counter moves. The closed pointer and span are then implicit,
marked by one voted tracking bit, and are loaded again with the first hit.
Hit lines that change while their valid is low reach only the inputs of the
entry registers, which is why the interface asks senders to hold them steady.

6.5 Energy budget
-----------------

Under traffic every root is open, so the energy per road comes from the
datapath. The routed energy of a barrel road is budgeted by unit in the
following table, which sums to the limit of 50 nJ. The measured routed figures
of the tree before the root gates are given beside it. The power estimate
document gives the figures of the current tree and ``make power-routed-BUILD``
prints each unit against its budget.

==========================  ==========  ==============================  ==========================================
Unit                        Budget      Routed, before the root gates   Basis of the budget
==========================  ==========  ==============================  ==========================================
MAC arrays, both copies     21.0 nJ     109.1 nJ                        24,672 products at 0.85 pJ with trees
Parameter store             6.0 nJ      37.7 nJ                         514 row decodes at 11.7 pJ
Clock tree                  6.0 nJ      36.7 nJ                         open roots only, 256 cycles per road
Activation, both copies     4.0 nJ      14.8 nJ
Layout buffers, top level   4.0 nJ      27.2 nJ
Ingest                      3.0 nJ      24.5 nJ                         32 hits and one event
Fault manager               3.0 nJ      10.3 nJ
Road builder and pool       2.0 nJ      7.3 nJ
Sequencer, output, control  1.0 nJ      4.0 nJ
Sum                         50.0 nJ     271.6 nJ
==========================  ==========  ==============================  ==========================================

The MAC array budget assumes that only the weight operand switches within a
step. The activation is held for the whole step, so its Booth recoding is done
once per step and each lane adds shifted copies of the weight. Weights stay in
two's complement in the banks, because an 8-bit sign-magnitude code has no
-128. The parameter store budget assumes that each copy's row multiplexer and
decoders sit beside its lanes and that the row bus holds still when no issue
reads.
