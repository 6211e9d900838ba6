..
   ==========================================================================
   interface.rst : ports, formats and registers of Lullaby-LSTM
   ==========================================================================

=========================================
Lullaby-LSTM interface specification
=========================================

Lullaby-LSTM takes hits from 32 straw layers, matches them against 64 programmable
roads and scores every matched road with an 8-unit LSTM. One decision word leaves
the block for every accepted candidate. This document gives everything that is
seen at the ports and registers. The internal design is in the architecture
description.

1. Builds
=========

Both builds have the same ports and registers. They differ in the configuration
struct ``lul_pkg::lul_cfg_t``, as the following table shows.

=====================  ================  ================
Field                  Barrel            End-cap
=====================  ================  ================
``copies``             2                 1
``layers``             32                32
``roads``              64                64
``queue_depth``        16                16
``elastic_depth``      8                 8
``output_depth``       4                 4
``refresh_ticks``      256               256
=====================  ================  ================

The top level is ``lul_top #(.Cfg(lul_pkg::LulCfgBarrel))`` or
``lul_top #(.Cfg(lul_pkg::LulCfgEndcap))``. Register BUILD reads the number of
copies.

2. Ports
========

The block has one clock and one reset. Every input is sampled on the rising edge
of ``clk_i``. The ports are listed in the following table.

=======================  =====  ==================  ==============================================
Port                     Dir    Width               Function
=======================  =====  ==================  ==============================================
``clk_i``                in     1                   80 MHz clock
``rst_ni``               in     1                   asynchronous reset, active low
``bunch_reset_i``        in     1                   restarts the crossing counter at zero
``layer_valid_i``        in     32                  a hit on the layer in this cycle
``layer_hit_i``          in     32 x 32             hit of each layer (``lul_hit_t``)
``decision_valid_o``     out    1                   decision word valid
``decision_ready_i``     in     1                   link serializer takes the word
``decision_o``           out    41                  decision word (``lul_decision_t``)
``scl_i``                in     1                   I2C clock
``sda_i``                in     1                   I2C data, as seen on the bus
``sda_oe_o``             out    1                   drives SDA low when 1
``i2c_address_sel_i``    in     3                   low bits of the 7-bit I2C address
``alarm_o``              out    1                   any unmasked STATUS bit
=======================  =====  ==================  ==============================================

A hit may be presented on a layer in any cycle. The block never applies
back-pressure to hits. A layer should carry at most one hit per crossing. Further
hits of the same crossing are dropped as out of order.

The decision port follows the valid/ready rule. ``decision_o`` is held stable
while ``decision_valid_o`` is high and ``decision_ready_i`` is low, and the word is
taken in a cycle in which both are high.

3. Formats
==========

3.1 Hit
-------

A hit (``lul_hit_t``) has 32 bits, laid out in the following table.

=========  =====  ==============================================
Bits       Name   Meaning
=========  =====  ==============================================
[31:20]    cross  bunch crossing, 0 to orbit length - 1
[19:12]    straw  straw index in the layer
[11:7]     drift  drift time, 0 to 31
[6:1]      tot    time over threshold, 0 to 63
[0]        ht     high-threshold flag
=========  =====  ==============================================

3.2 Decision word
-----------------

A decision word (``lul_decision_t``) has 41 bits, laid out in the following table.

=========  ================  ========================================================
Bits       Name              Meaning
=========  ================  ========================================================
[11:0]     crossing          crossing of the event that made the candidate
[17:12]    road              road index
[23:18]    hit_count         matched layers of the road, 1 to 32
[31:24]    score             head output, 0 to 255 (zero when uncorrectable or
                             param_error is set, or input_error aborted the road)
[32]       decision          score >= THRESHOLD (zero when the score is forced to zero)
[33]       corrected         a step of the road was corrected by a vote
[34]       uncorrectable     a step of the road was a double fault
[35]       param_error       a weight word of the road had a double-bit error
[36]       input_error       a candidate header or record failed its check
[37]       loss              a hit or a candidate was dropped since the previous word
[38]       config_error      a configuration or road-table parity error is pending
[39]       bank              parameter bank used by the road
[40]       parity            makes the XOR of all 41 bits zero
=========  ================  ========================================================

The THRESHOLD used is the value committed in the cycle in which the head's
verdict is taken, one cycle after the last head result of the road (of the third
pass when the head is voted). The decision is formed once, from the voted score,
and every pass of the head is therefore judged against the same value.

3.3 Number formats
------------------

All values are two's complement unless marked unsigned. RHE(v, s) divides an
integer v by 2^s and rounds half to even: the result is floor(v / 2^s), plus one
when the remainder is above 2^(s-1), or equal to it and floor(v / 2^s) is odd.
The formats are given in the following table. Every computation below is exact in
these formats, and RHE is the only rounding.

==============  =======  ==========  ===============================================
Quantity        Width    Fraction    Definition
==============  =======  ==========  ===============================================
x0              10       9           drift x 16
x1              10       9           tot x 8
x2              10       9           ht x 256
x3              10       9           layer x 16
h               10       9           hidden state, -512 to 511
weight, bias    8        5           parameter byte, -128 to 127
z               24       14          gate sum
i, f, o         17 uns.  16          clip(z + 32768, 0, 65536)
g               16       14          clip(z, -16384, 16384)
c               12       10          cell state, -2048 to 2047
score           8 uns.   8           head output
==============  =======  ==========  ===============================================

For gate q in (i, f, g, o) = (0, 1, 2, 3) and unit u in 0 to 7 the gate sum is

   z[q][u] = bias[q][u] x 2^9 + sum over k = 0..3 of Wx[q][u][k] x x_k
                              + sum over j = 0..7 of Wh[q][u][j] x h_j

with h the hidden state of the previous step. The state update of unit u is

   c'[u] = clip(RHE(f x c[u] x 16 + i x g, 20), -2048, 2047)

   h'[u] = clip(RHE(o x clip(c'[u], -1024, 1024), 17), -512, 511)

where i, f, g and o are the gates of unit u. The gates are exact hardsigmoid
clip(z/4 + 1/2, 0, 1) and hardtanh clip(z, -1, 1) in their formats. h and c are
zero before the first step of a road. One step is taken for each matched layer of
the road, in ascending layer order, with x from that layer's hit and x3 from its
layer number. After the last step the head computes

   zh = head_bias x 2^9 + sum over j = 0..7 of Wh_head[j] x h_j

   score = min(RHE(clip(zh + 32768, 0, 65536), 8), 255)

and the decision is score >= THRESHOLD.

4. Hit alignment
================

4.1 Crossing counter
--------------------

A crossing counter advances every second clock cycle, counts from 0 to
ORBIT - 1 and wraps. A cycle with ``bunch_reset_i`` high sets the counter to 0 at
its end. The counter then reads 0 for two cycles and 1 from the third. Reset
of the block has the same effect. The reset is in phase
when the counter was at ORBIT - 1 in that cycle. An out-of-phase reset flushes
every elastic buffer, counts each flushed hit in FLUSH and DROP_L, sets the loss
flag when a hit was flushed, and sets the closed pointer to ORBIT - 1. Hits taken in the cycle of the
reset are flushed with the others. The reset takes precedence over a close, normal
or lapped, in the same cycle, which then closes nothing. An in-phase reset only
restarts the counter, and a close in its cycle takes place. Every hit that the reset
removes, a hit whose check bits fail included, is counted in FLUSH and DROP_L
alone, so each removed hit is counted under exactly one reason. A committed change of ORBIT has the same effect
without counting and without the loss flag. After reset the counter is 0 and the closed pointer
is ORBIT - 1.

4.2 Acceptance
--------------

The distance d(a, b) is (b - a) modulo ORBIT, in 0 to ORBIT - 1. The aligner keeps
the closed pointer P, the last crossing it closed. Crossing N = P + 1 closes in the
first cycle in which d(N, counter) is at least WINDOW, no elastic buffer still
drains a flush, and the road builder can take an event or the event is discarded
(section 4.3). So with WINDOW = 1 a crossing closes once the counter has moved past it.

A sender should hold a layer's hit lines steady while its valid bit is low. The
block stays correct when the lines change in those cycles, at a cost in power.

A hit is judged against the counter value of the cycle in which it is presented.
A hit with crossing c that arrives in a cycle is judged against P', which is N
when crossing N closes in that cycle and P otherwise. The hit is dropped as

- late, unless d(P', c) is between 1 and d(P', counter),
- out of order, if its layer's buffer still holds hits after this cycle and c is
  not after the crossing of the newest of them,
- overflow, if its layer's buffer is full after this cycle's pop,

in this order of precedence, and is stored otherwise. A hit that arrives in the
cycle its crossing closes is therefore late. Each layer buffers 8 hits.

4.3 Events
----------

At a close of crossing N every layer whose oldest hit holds N contributes that
hit to the event. A layer whose oldest hit lies outside (N, counter] has that
hit discarded and counted in DISCARD. At most one hit per layer leaves the buffer
at a close, so a stale hit behind another waits for the next close. Hits are
judged, buffered and counted while ENABLE is 0, and only their events are
discarded. An event with fewer matched layers than
max(MIN_HITS, 1) or that closes while ENABLE is 0 is discarded without counting and without the loss flag.
ENABLE is sampled at each close, so enabling and disabling act on whole crossings.

Every dropped or discarded hit sets the loss flag and is counted in its layer's
DROP_L and in the counter of its reason.

4.4 Lapped crossings
--------------------

The closed pointer may fall behind while the road builder cannot take events. It
never falls a whole orbit behind. Crossing N = P + 1 is closed without an event in
any cycle in which d(N, counter) is ORBIT - 8 or more and N does not close
normally. Every layer whose oldest hit holds N, or lies outside (N, counter], has
that hit discarded and counted in DISCARD and DROP_L, and the loss flag is set when
a hit was discarded. Each crossing closed this way counts LAPPED. The pointer
therefore stays ORBIT - 8 crossings behind the counter while the stall lasts, with
one lapped crossing for each step of the counter, and catches up by normal closes
once the road builder takes events again. The acceptance rules of section 4.2 hold
throughout with the pointer P so kept.

4.5 Buffer errors
-----------------

Every buffered hit, the hit waiting at the head of its buffer included, carries
SECDED check bits. A single-bit error is corrected where the hit is read. The hit
at the head of a buffer is also written back corrected while it waits, so that a
second upset of the same word is again a single-bit error. Each corrected error
is counted once in FIFO_CORRECTED, at the write-back or when the hit leaves,
whichever comes first. A hit with a double-bit error is discarded, counted in
FIFO_ECC and DROP_L, and sets the loss flag.

The two event buffers of the road builder and the candidate headers in the pool
carry SECDED check bits as well. A single-bit error in an event-buffer word or a
pool header is corrected where the word is read, without a flag and without a
counter, and the road's decision word is exactly the word of a fault-free run.
The correction of a pool header delays the start of its road by one cycle.
The outcome of a double-bit error is given in the following table.

==========================================  ===================================================
Double-bit error in                         Outcome
==========================================  ===================================================
event buffer, found by the scan             event discarded, counted in EVENT_PARITY, loss flag
crossing and mask, found by the write-out   roads still to be written aborted with input_error
hit of a matched layer, after the scan      road aborted with input_error
pool header                                 road aborted with input_error
==========================================  ===================================================

Roads aborted with input_error are counted in INPUT_ERROR. A double-bit error in
the hit of a layer that holds no hit of the event has no effect. The candidate
records in the pool keep a parity bit each (section 7).

5. Roads and candidates
=======================

A road-table entry holds a base straw (unsigned 8 bits), a slope (signed 8 bits,
in 1/16 straw per layer), a half-width (4 bits, in straws) and an enable bit. The
hit of layer l matches road r when the road is enabled and

   | straw x 16 - (base x 16 + slope x l) | <= half_width x 16.

A road becomes a candidate of the event when its matched layers number at least
max(MIN_HITS, 1) and its matched high-threshold hits at least MIN_HT. The
candidates of an event are taken in ascending road index. A hit can match several
roads, and each such road is an independent candidate. MIN_HITS and MIN_HT are
sampled when an event's scan starts. A road-table entry written while an event is
scanned or written out takes effect from the next event, so the words of an event
are always built from the entries its scan used.

Every road-table entry is held in three copies together with its parity bit, and
the parity is checked on the voted entry. An upset of one copy is outvoted, changes
no word and raises nothing, and the next refresh strobe (section 6.4) writes the
voted entry back into that copy. When the same bit is upset in two copies within
one refresh interval, the voted entry fails its parity. Such an entry is never
matched, raises the configuration error of section 7 within two cycles and keeps
it until the entry is written again.

The candidate pool holds 16 roads from acceptance until their decision words are
queued. A candidate that finds the pool full is dropped, counted in CAND_OVERFLOW
and sets the loss flag. Older candidates are never displaced. A pool entry freed
in the same cycle is not seen by that candidate.

The decision queue holds 4 words, the word shown at the port included. Two roads
are processed at a time, and a road's word can overtake that of an earlier
candidate. The order of decision words is therefore free, and words are
identified by crossing and road. Every accepted candidate gives exactly one word.

6. Parameters
=============

6.1 Layout
----------

The 425 parameters are bytes in two banks. The host writes the shadow bank
through the PARAM window of 464 bytes. Window byte a holds the following
parameter.

=================  ============================================================
Window byte a      Parameter
=================  ============================================================
56u + 4k + q       for u = 0..7, k = 0..11, q = 0..3: weight of gate q of unit u
                   on input k (k = 0..3 is x0..x3, k = 4..11 is h0..h7)
56u + 48 + q       bias of gate q of unit u
56u + 52 .. 55     unused
448 + j            head weight of h_j, j = 0..7
456                head bias
457 .. 463         unused
=================  ============================================================

Unused bytes may hold any value and enter the CRC.

6.2 Reload
----------

A reload (CONTROL.RELOAD) checks the shadow bank. It computes CRC-16/CCITT-FALSE
(polynomial 0x1021, initial value 0xFFFF, no reflection, no final XOR) over the
464 window bytes in address order and compares it with the committed CRC
register. The check takes 64 cycles at most, with BANK.CHECK set. On a match the
shadow bank becomes the active bank at once, BANK.VALID is set, and every road that
starts afterwards uses it. Roads in flight finish on the bank they started with.
On a mismatch nothing changes and STATUS.RELOAD_FAILED is set. A reload requested
while a check runs or while the shadow bank is held is refused the same way.

The former active bank is now the shadow bank. Host writes to it are refused, with
NACK and STATUS.WRITE_REFUSED, while a road still holds it (BANK.HELD) and during a
check. A road holds its bank from its start until its word is queued. A bank that passed a check can therefore never be written before or during
its use.

After reset both banks are zero, bank 0 is active and no bank is valid. ENABLE can
be set only while the active bank is valid.

6.3 Errors
----------

Parameter words carry SECDED codes. A single-bit error is corrected where the word
is read and counted in PARAM_SINGLE. A double-bit error in a word read for a road
aborts the road, which gives a word with param_error set, score and decision zero,
and counts PARAM_DOUBLE.

A scrubber reads one word at every scrub tick, walking words 0 to 57 of bank 0
and then of bank 1, both banks at all times. A word with a single-bit error is
written back corrected and counted in SCRUB_CORRECTED. A word with a double-bit
error is left as it is, counted in SCRUB_DOUBLE and sets STATUS.PARAM_DOUBLE. The
scrubber never delays a road or a host access. When the host writes a byte of a
word after the scrubber read that word and before its write-back, the write-back
is dropped and the host's byte is kept. A scrubber write-back is never refused,
because it leaves the value of the word as it was.

6.4 Scrub tick and refresh
--------------------------

One interval timer gives a scrub tick every SCRUB cycles. SCRUB takes every value
from 0 to 255 and resets to 255. SCRUB = 0 stops the scrubber, and the timer then
runs over 256 cycles. Every 256 intervals the timer also gives the refresh
strobe, which writes the voted value back into every copy of every register held
in three copies. A SCRUB written below the count of the running interval ends
that interval at once. The resulting times are given in the following table, at
80 MHz.

==========================  ==================  ===================  ======================
Figure                      Cycles              SCRUB = 255 (reset)  SCRUB = 16
==========================  ==================  ===================  ======================
Sweep of both banks         116 x SCRUB         29,580 (0.37 ms)     1,856 (23 us)
Refresh of every TMR copy   256 x SCRUB         65,280 (0.82 ms)     4,096 (51 us)
==========================  ==================  ===================  ======================

With SCRUB = 0 the refresh comes every 65,536 cycles (0.82 ms). The refresh
interval is therefore within 1 ms at every value of SCRUB, and SCRUB needs no
limit for it.

A single upset is masked by the vote or corrected by SECDED whatever the
interval. The sweep and refresh times only bound the time during which a second
upset would be neither masked nor corrected. For a parameter word that is an
upset of another of its b = 72 bits before the scrubber reaches it, and for a
TMR register an upset of the same bit in one of the two other copies before the
next refresh. For upsets that arrive independently at a rate r per bit, the
chance of such a second upset within the time T after the first is about
b x r x T for a word and 2 x r x T for a TMR bit. At the reset value of SCRUB
this chance stays below 10^-6 per single upset for rates up to
3.7 x 10^-5 upsets per bit and second in a parameter word and 6 x 10^-4 in a
TMR register, which are one upset of a given bit in 7.5 hours and in 28
minutes. The window therefore matters only at rates at which every bit of the
block is upset several times a day. A double-bit error left in a parameter word
is still detected, and aborts the roads that read it.

7. Fault flags
==============

The barrel build computes each step on two datapath copies at rotation 0. The
end-cap build computes it twice on one copy, at rotations 0 and 1. The two results
of every step and of the head (A1 and B1, or P1 and P2) are compared in full, and
equal results are committed. Different results count MISMATCH and start a third
pass from the committed state. In the barrel build both copies rerun the step at
rotation 1, giving R_A and R_B. R is R_A when R_A equals R_B, or else whichever of
the two equals A1 or B1 while the other equals neither. In the end-cap build the
third pass runs at rotation 2 and gives R. A bitwise two-of-three vote of (A1, B1,
R) or (P1, P2, R) is committed when R equals one of the other two inputs, the road
continues and its word has corrected set. The outvoted input is counted in
CORRECTED_FIRST or CORRECTED_SECOND. Otherwise the step is a double fault. It is
never voted and is counted in DOUBLE_FAULT, and the road is aborted with
uncorrectable set and score and decision zero. The head follows the same rules,
with the score as its result.

The results of a step, a head or a third pass are compared only in the cycle in
which the schedule of the road expects them. A result that a datapath copy
delivers outside that schedule, such as its last result repeated after an upset
of a valid flop, starts no compare. It is ignored, counted in no register and
never aborts a road.

CONTROL.ENABLE and THRESHOLD are held in three copies and voted. The configuration
registers ALARM_MASK, MIN_HITS, MIN_HT, WINDOW, ORBIT, CRC and SCRUB are held in
three copies together with a parity bit each, and their parity is checked on the
voted value. One upset of any of these registers or of a road-table entry is
therefore masked, raises nothing and is written back by the next refresh strobe.

The configuration error is raised while the voted value of a road-table entry or
of one of the parity-checked configuration registers fails its parity check. This
takes an upset of the same bit in two copies within one refresh interval. The
refresh then writes the failing value into every copy, and the error ends when
every failing register has been written again. A staged field is written again
when its last byte commits it. A word has config_error set when the error was
raised at the start of its event's scan or is raised when the word is queued. Each
rise of the error counts CONFIG_PARITY and sets STATUS.CONFIG_ERROR.

A road whose candidate header has a double-bit error (section 4.5) or one of
whose records fails its parity check is aborted with input_error set. A double-bit parameter error aborts the road at once, without a
third pass. Aborted roads release their pool entry like completed ones. A
single-bit error corrected in the decision queue sets corrected, and a double-bit
error there sets uncorrectable.

A clock edge lost by the data root of the road builder discards every event the
builder holds with the loss flag, counted in EVENT_PARITY, and aborts the roads
then being written out with input_error. One lost by the data root of the
candidate pool aborts the road whose candidate word or record it carried with
input_error. One lost by the data root of the decision queue delays the word
pushed at that edge by one cycle and leaves it unchanged.

8. Register map
===============

8.1 I2C access
--------------

The target address is 0b1010 followed by ``i2c_address_sel_i`` (0x50 to 0x57).
The target works in standard and fast mode and never stretches the clock. SCL and
SDA pass a two-flop synchronizer and are sampled at 80 MHz, and a level is taken
after it has been stable for four cycles. A change of SDA while SCL is high counts
as START or STOP only after SDA has then been stable for 24 cycles (300 ns) with
SCL still high. This rejects SDA edges that arrive up to 23 cycles before the
target sees a slow falling SCL edge. The target drives SDA 8 cycles after it sees
SCL fall, which is at most 16 cycles after SCL falls at the pin, for an ACK and
for a data bit alike. The bus timing the target needs is given in clock cycles
in the following table. Fast mode (0.6 us and 1.3 us) meets it with margin.

==========================================  ==========  ==========
Figure                                      Minimum     At 80 MHz
==========================================  ==========  ==========
SCL high                                    32 cycles   0.4 us
SCL low                                     32 cycles   0.4 us
START and repeated START hold (SDA to SCL)  32 cycles   0.4 us
STOP and repeated START set-up              32 cycles   0.4 us
Data set-up before SCL rises                16 cycles   0.2 us
Data hold after SCL falls                   0 cycles    0 us
Bus free between STOP and START             32 cycles   0.4 us
==========================================  ==========  ==========

Glitches shorter than four cycles on either line are ignored.

A write is START, address with W, pointer high byte, pointer low byte, and data
bytes. Each data byte is written at the pointer, which then increments. A written byte takes effect after the target sees SCL fall at
the end of its eighth bit and before it drives the ACK. A read is
START, address with W, the two pointer bytes, repeated START, address with R, and
data bytes read from the pointer with increment, until the controller answers
NACK and sends STOP. A read without a pointer phase starts at the current pointer.
The target answers NACK to another address, and to a data byte whose write is
refused, and the pointer still increments. A START or STOP in a byte abandons that
byte.

The pointer bytes are always acknowledged, and the pointer takes its new value
with the low byte. A transfer that ends after the high byte leaves the pointer
as it was. The pointer increments once for every data byte written or sent and
wraps from 0xFFFF to 0x0000. A byte is read from the register map when its first
bit is due, so after a read that the controller ended with NACK the pointer
addresses the byte after the last one sent. A read byte cut by START or STOP has
moved the pointer too, and a written byte cut that way has not. After an address NACK the target ignores the
bus until the next START. The pointer is 0x0000 after reset.

8.2 Registers
-------------

Registers are bytes at 16-bit addresses. A write to a read-only or unmapped
address is refused, and so is a write of a value outside the range given in the
table, the range checked on the whole byte. Reads of unmapped addresses return zero. Bits outside the fields of a
register are ignored on write and read as zero. The map is given in the
following table, with reset values in brackets.

==================  ================  ======  ==================================================================
Address             Name              Access  Contents
==================  ================  ======  ==================================================================
0x0000              ID                RO      0x4C
0x0001              VERSION           RO      0x01
0x0002              BUILD             RO      datapath copies
0x0003              unmapped          --
0x0004              CONTROL           RW      [0] ENABLE [0], [1] RELOAD (write 1, reads 0), [2] CLEAR (write 1, reads 0), refused whole if it sets ENABLE while BANK.VALID is 0, and then starts no reload or clear and sets no STATUS bit
0x0005              STATUS            W1C     sticky bits, see below [0]
0x0006              BANK              RO      [0] ACTIVE, [1] VALID, [2] CHECK, [3] HELD
0x0007              ALARM_MASK        RW      a 1 masks the STATUS bit of the same position [0x00]
0x0008              THRESHOLD         RW      decision threshold [0x80]
0x0009              MIN_HITS          RW      1 to 32 [8]
0x000A              MIN_HT            RW      0 to 32 [0]
0x000B              WINDOW            RW      1 to 7 [1], refused while enabled
0x000C              ORBIT_LO          RW      ORBIT[7:0], staged [0xEC]
0x000D              ORBIT_HI          RW      ORBIT[11:8] in [3:0], commits ORBIT [0x0D], refused while enabled or if ORBIT < 16
0x000E              CRC_LO            RW      expected CRC [7:0], staged [0x00]
0x000F              CRC_HI            RW      expected CRC [15:8], commits the CRC [0x00]
0x0010              SCRUB             RW      scrub interval in cycles, 0 stops the scrubber (section 6.4) [255]
0x0011 to 0x00FF    unmapped          --
0x0100 + 2l         DROP_L            RO      hits of layer l dropped or discarded, l = 0..31
0x0140              LATE              RO      hits dropped as late
0x0142              ORDER             RO      hits dropped as out of order
0x0144              OVERFLOW          RO      hits dropped on a full buffer
0x0146              DISCARD           RO      buffered hits discarded at a close
0x0148              FLUSH             RO      hits flushed by an out-of-phase bunch reset
0x014A              FIFO_ECC          RO      buffered hits lost to an uncorrectable error
0x014C              FIFO_CORRECTED    RO      buffered hits with a corrected single-bit error
0x014E              LAPPED            RO      crossings closed without an event (section 4.4)
0x0150              CANDIDATES        RO      candidates accepted into the pool
0x0152              CAND_OVERFLOW     RO      candidates dropped on a full pool
0x0154              EVENT_PARITY      RO      events discarded for a buffer error
0x0156              ROADS_DONE        RO      roads retired with a score
0x0158              ROADS_ABORTED     RO      roads retired without a score
0x015A              MISMATCH          RO      steps or heads whose first two results differed
0x015C              PARAM_DOUBLE      RO      double-bit parameter errors on a read
0x015E              PARAM_SINGLE      RO      corrected parameter errors on a read
0x0160              INPUT_ERROR       RO      header or record errors
0x0162              DECISIONS         RO      decision words taken at the port
0x0164              CORRECTED_FIRST   RO      voted steps or heads that outvoted A1 or P1
0x0166              CORRECTED_SECOND  RO      voted steps or heads that outvoted B1 or P2
0x0168              DOUBLE_FAULT      RO      third passes that could not be voted
0x016A              SCRUB_CORRECTED   RO      parameter words read by the scrubber with a single-bit error
0x016C              SCRUB_DOUBLE      RO      double-bit errors found by the scrubber, counted on every pass over the word
0x016E              CONFIG_PARITY     RO      rises of the configuration error
0x0170 to 0x03FF    unmapped          --
0x0400 + 4r + b     ROAD_r            RW      b = 0 base, 1 slope, 2 half-width [3:0], 3 enable [0]; staged, the write of b = 3 commits [0]
0x0500 to 0x07FF    unmapped          --
0x0800 + a          PARAM             RW      byte a of the shadow bank, a = 0..463
0x09D0 to 0xFFFF    unmapped          --
==================  ================  ======  ==================================================================

Multi-byte fields are staged and take effect whole when their last byte is
written. Reads of a staged field return the committed value. A staged byte keeps
the last value written to it, from reset the reset value of the field, and is not
cleared by a commit. A write of the last byte alone therefore commits the field
with the staged bytes, and a refused last byte commits nothing. The staged bytes
b = 0 to 2 of the road table are shared by all roads, so the write of b = 3 of
road r commits road r from the last bytes written at b = 0, 1 and 2 of any road.
A road commit is refused while the previous committed entry has not yet been
taken by the road builder, which takes it between scans. ROAD_r reads the entry
the road builder holds.

A write to CONTROL with RELOAD set starts a reload. A reload that cannot start is
not refused on the bus and is reported in STATUS.RELOAD_FAILED. WINDOW and ORBIT_HI are refused while ENABLE is
1, whatever the value. Reads and writes of PARAM address the shadow bank, and
writes to it are refused as section 6.2 gives.

Counters have 16 bits, with the low byte at the even address. They saturate at
0xFFFF. Reading the low byte latches the high byte, which the next read of the odd
address returns. The latch holds one byte for one read, and a low-byte read of any
counter replaces it. A read of an odd address of another counter, or without a latched
high byte, returns the current high byte. CONTROL.CLEAR zeroes every counter, and
a clear in the same cycle as an increment leaves zero. DROP_L counts every hit of
layer l that LATE, ORDER, OVERFLOW, DISCARD, FLUSH or FIFO_ECC counts, so their sum
over the layers equals the sum of those six counters. A counter can grow by up to
32 in one cycle. Writes to counters are refused.

The STATUS bits are set by the events of the following table and cleared by
writing a one.

=====  ==================  ==========================================================
Bit    Name                Set by
=====  ==================  ==========================================================
0      RELOAD_FAILED       a reload that failed or was refused
1      WRITE_REFUSED       a refused write to the shadow bank
2      PARAM_DOUBLE        a double-bit parameter error on a read or by the scrubber
3      UNCORRECTABLE       a road retired with the uncorrectable flag
4      INPUT_ERROR         a header or record error
5      CONFIG_ERROR        a rise of the configuration error (section 7)
6      CAND_OVERFLOW       a candidate dropped on a full pool
7      HIT_DROPPED         any hit dropped or discarded
=====  ==================  ==========================================================

A bit that is set in the cycle in which a one is written to it stays set. Because
CONFIG_ERROR is set by the rise of the error, it can be cleared while the error is
still raised, and it is set again only by the next rise. ``alarm_o`` is the OR of
STATUS bits whose ALARM_MASK bit is zero. While the voted ALARM_MASK fails its
parity check a mask of zero is used, so an upset of the mask in two copies cannot
hide the error it raises. An upset of one copy of the mask is outvoted.

9. Reset
========

While ``rst_ni`` is low, and until the second rising edge of ``clk_i`` after it
rises, the block is in reset. During reset hits are ignored, ``decision_valid_o``, ``sda_oe_o`` and
``alarm_o`` are low, and no I2C byte is acknowledged. A transfer cut by reset
leaves no partial write. After reset every register holds its reset value, the
block is disabled and both parameter banks are zero and not valid. A hit or an I2C
START presented at the third rising edge of ``clk_i`` after ``rst_ni`` rises is
taken normally.

10. Latency and throughput
==========================

Latency runs from the cycle in which the last hit of a road is presented at the
layer inputs to the first cycle of ``decision_valid_o`` for that road, with
WINDOW = 1, ``decision_ready_i`` high and no other traffic. The targets of the
requirements are given in the following table.

======================================  ==============  ==============
Figure                                  Barrel          End-cap
======================================  ==============  ==============
Single 32-hit road latency              416 cycles      672 cycles
Back-to-back 32-hit roads, no overflow  300,000 per s   150,000 per s
======================================  ==============  ==============

The road builder takes at most one event every 8 cycles and writes out one
candidate every 8 cycles, so events that come faster wait to close (section 4.2).

11. Requests that meet
======================

The outcome of requests that meet on one resource is fixed as follows.

- A hit written in the cycle its crossing closes is late.
- A road-table entry committed while an event is scanned or written out is used
  from the next event.
- An out-of-phase bunch reset in the cycle of a close wins, and the crossing is
  not closed.
- A host write to the shadow bank during a check, or while a road holds the shadow
  bank, is refused.
- A reload changes the bank only for roads that start after the check passed.
- A candidate that meets a full pool is dropped, even when an entry is freed in
  the same cycle.
- When the decision queue is full, a finished road waits and holds its pool entry
  while the other road goes on. Words of two roads that finish together leave in
  either order.
- A counter clear in the same cycle as an increment leaves zero.
- A host write to a parameter word after the scrubber read it and before its
  write-back keeps the host's byte, and the write-back is dropped.
- A crossing that reaches the lap distance of section 4.4 in the cycle the road
  builder takes an event closes normally.
- A loss that occurs in the cycle a word is queued is reported by the next word.
