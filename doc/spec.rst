Allemande-MXP specification
===========================

Allemande-MXP sits between two OTU4 SerDes gearboxes and one ODU switch port.
In the transmit direction it takes up to 80 lower-order ODUs from an AXI4-Stream,
maps them by GMP into one ODU4, adds OTU4 overhead and RS(255,239) FEC, and
sends the same ODU4 on both lines. In the receive direction it frames,
descrambles and decodes both lines, demaps every LO ODU from both, selects one
copy per tributary and paces each tributary back out on the egress AXI4-Stream
at its own rate.

The block has one job: keep 80 services intact and independent through one
line. Every rule below serves that aim, and where a rule could be read two ways
we take the reading in which no context loses a byte because of another
context's traffic, failure or reconfiguration.

The reference for the frame and the monitoring rules is ITU-T G.709 and the
article "Understanding OTN: frame structure, multiplexing, monitoring and
protection" (sections 3 to 10). Byte positions, codes and the multiframe and slot
order that those documents leave open are fixed here, and the design claims
conformance to G.709 only where the documents fix the detail.

Clock and reset
---------------

Everything runs on one clock, ``clk``, at 450 MHz. There is one active-low
asynchronous reset, ``rst_n``. It is released through a two-stage synchronizer
inside the top, so every flop leaves reset on the same clock edge.

Reset clears all control state. Frame alignment, multiframe alignment, bank
acceptance, buffer pointers, counters, tables and timers start again as after
power-up. No port accepts a transfer while the logic behind it is in reset:
``ing_tready``, the AXI4-Lite ready signals and the line transmit valid are low,
and line receive data is ignored. The block has a single clock domain, so a
reset of that domain is a reset of the whole block. RAM contents are never
trusted after reset: every state row held in RAM is guarded by a valid bit in
flops.

A line delivers 436.75 M beats/s, so a port has a valid beat in about 97% of
cycles. The remaining cycles absorb frequency offset. Every datapath moves one
256-bit word per cycle.

Frame map
---------

We follow the reference documents for the frame: 4 rows by 4,080 columns, OTU
and ODU overhead in columns 1 to 7, OPU overhead in column 8, payload in columns
9 to 3,824 and FEC in columns 3,825 to 4,080.

Words and lanes
~~~~~~~~~~~~~~~

* Bytes go out MSB first. Byte 0 of a word sits in bits [255:248], and bit 255
  is first on the line.
* A lane is a 64-bit quarter of a word. Lane 0 is bits [255:192].
* An OTU4 frame is 16,320 bytes, exactly 510 beats. Row r (0 to 3) starts at
  byte 4080r, so rows 1 and 3 start at byte 16 of beats 127 and 382.
* An ODU frame (the ODU4 and every LO ODU) is 4 rows of 3,824 bytes, exactly
  478 words. Rows start at word 0 lane 0, word 119 lane 2, word 239 lane 0 and
  word 358 lane 2. The overhead of a row (columns 1 to 8) is exactly one lane.
* The OPU payload, columns 9 to 3,824 in row order, is 15,264 bytes, exactly 477
  words per frame.

Every boundary in both frames is a multiple of 8 bytes, so all packing and
unpacking is lane shifting.

Overhead lane
~~~~~~~~~~~~~

Byte k of an overhead lane is column k+1.

===  ===========================  ==========  ======  ==========  ======  =======================  ===============
row  columns 1 to 3                column 4    col 5   col 6       col 7   column 7 bits            column 8
===  ===========================  ==========  ======  ==========  ======  =======================  ===============
1    FAS F6 F6 28                 MFAS        SM TTI  SM BIP-8    SM      BEI/BIAE[7:4] BDI[3]     JC1
                                                                          IAE[2]
2    PM, TCM1, TCM2 TTI           TCM3 TTI    TCM4    TCM5        TCM6                             JC2
3    PM, TCM1, TCM2 BIP-8         TCM3 BIP-8  TCM4    TCM5        TCM6                             JC3
4    PM, TCM1, TCM2 status        TCM3        TCM4    TCM5        TCM6                             multiframe byte
===  ===========================  ==========  ======  ==========  ======  =======================  ===============

Rows 2 to 4 hold one byte kind per row for the seven levels, PM in column 1 and
TCMi in column 1+i.

* A status byte is BEI[7:4], BDI[3] and STAT[2:0] with the G.709 STAT codes
  (000 no source TC, 001 in use, 010 IAE, 101 LCK, 110 OCI, 111 AIS).
* The SM byte carries BEI in bits 7:4, where the value 1011 means BIAE, BDI in
  bit 3 and IAE in bit 2.
* TTI is 64 bytes (SAPI bytes 0 to 15, DAPI 16 to 31, operator 32 to 63). Byte
  MFAS mod 64 is sent in each frame.
* BIP-8 of every level (SM, PM, TCMi) is the bit-interleaved parity over columns
  8 to 3,824 of all four rows of frame N, carried in frame N+1. BEI is the count
  of mismatching BIP bits, 0 to 8. A received BEI of 9 to 15 counts as 0.
* In a LO ODU, row 1 columns 5 to 7 are zero and columns 1 to 4 carry its own
  FAS and MFAS.
* Maintenance signals use the G.709 patterns: AIS all-ones, OCI 0x66 and LCK
  0x55, over the whole ODU frame except row 1 columns 1 to 7.
* The multiframe byte of the ODU4 (row 4, column 8) carries in bit 7 the table
  bank that governs the next multiframe and in bits 6:0 the multiframe index,
  0 to 79.

Scrambler and FEC
~~~~~~~~~~~~~~~~~

The scrambler is the G.709 frame-synchronous 1+x+x^3+x^12+x^16 generator. It is
set to all-ones at the first bit of the MFAS byte and covers everything but the
FAS, FEC included. Its keystream is therefore the same in every frame.

FEC is the G.709 16-way byte interleave. Column c of a row belongs to codeword
(c-1) mod 16, and the codeword's symbols are in column order, the first being
the highest-degree coefficient. Each row carries 16 codewords of 239 data and 16
parity symbols, over GF(2^8) with polynomial 0x11d and generator roots alpha^0
to alpha^15. Byte k of any beat belongs to codeword k mod 16, so a beat carries
two symbols of each codeword. At the split beats 127 and 382 the first 16 bytes
end the previous row and the last 16 start the next.

Multiplexing
------------

GMP into the ODU4
~~~~~~~~~~~~~~~~~

* The ODU4 has 80 tributary slots, word-interleaved over an 80-frame OPU
  multiframe. Payload word w (0 to 476) of the frame with multiframe index f has
  slot (477f + w) mod 80, so every slot gets exactly 477 words per multiframe.
* A tributary of n slots owns P = 477n positions per multiframe, in slot order.
* Cm counts 32-byte LO ODU words. Position j (1 to P) carries data when
  (j * Cm) mod P < Cm. The rule is evaluated incrementally, one word per cycle,
  so data is spread evenly. Stuff positions carry all-zero words.
* The Cm sent in multiframe i governs multiframe i+1. JC1 is Cm[15:8], JC2 is
  Cm[7:0] and JC3 is the CRC-8 (x^8+x^3+x^2+1, zero seed, MSB first) over JC1
  and JC2. They are sent in column 8 of rows 1 to 3 of the frame whose
  multiframe index equals the tributary's lowest slot.
* The CRC gives each of the 24 single-bit errors of JC1 to JC3 its own
  non-zero syndrome, and no two-bit error gives one of them. The receiver
  therefore corrects a single-bit error in any of the three bytes and counts
  the JC as corrected. Any other non-zero syndrome, or a Cm > P after
  correction, is a JC error. Note that 324 of the 2,024 three-bit errors give
  a single-bit syndrome and are corrected to a wrong Cm.
* A JC is never corrected when any of its three bytes came from an OTU4 row
  that the FEC decoder flagged (section Line receive), with or without
  FEC bypass. Such a JC is taken only with a zero syndrome, and any other
  syndrome is a JC error. We do this because an uncorrectable codeword leaves
  a random byte error, and 16 of the 255 byte errors have a single-bit
  syndrome of another byte.
* A context whose JC for multiframe i is in error, or was not stored by a good
  frame, has no Cm for multiframe i+1. The port delivers none of its words in
  that multiframe, as after a port failure, and the previous Cm never decodes
  a multiframe. Only a JC error is counted, and a JC that no good frame stored
  counts nothing.
* The check is made when the demapper scans its stored JC after frame 79
  (section Mapper and demapper), so the outcome is counted there, up to 80
  frames after the errored frame. Only a JC that a good frame stored is
  checked, and only while the port is locked and not failed. A flagged FEC
  row does not exclude the JC, it only stops its correction.

Nominal Cm per ODU4 multiframe:

=========  =====  ==========
client     slots  nominal Cm
=========  =====  ==========
ODU0       1      454.00
ODU1       2      911.82
ODU2       8      3662.65
ODU2e      8      3794.84
ODU3       31     14712.68
ODUflex    n      from its configured rate
=========  =====  ==========

AMP second stage
~~~~~~~~~~~~~~~~

An ODU2 or ODU3 direct tributary is a carrier in a bank when at least one
enabled context of that bank has SUB set and names it as PARENT. The ODU4 sees
the carrier as an ordinary GMP tributary, and am_amp builds the carrier's LO
frames from the words of its sub-tributaries. Only one AMP stage exists, so an
ODU2 inside an ODU3 is always a leaf and a carrier is never a sub-tributary.

Carrier frame:

* A carrier frame is a LO ODU frame of 478 words. Row 1 columns 1 to 4 carry
  the carrier's own FAS and MFAS, and columns 5 to 7 are zero. The PM and TCM
  bytes leave am_amp as zeros, and the transmit outer tap of the overhead
  engine sources them like those of any direct context.
* A carrier has S slots, 16 for an ODU3 and 4 for an ODU2. Its multiframe
  index is f = MFAS mod S, so a carrier multiframe is S frames.
* Payload word w (0 to 476) of carrier frame f belongs to carrier slot
  (477f + w) mod S. Every slot gets 477 words per carrier multiframe.
* Column 8 of rows 1 to 3 (JC1 to JC3) carries in bits 1:0 the JC of the
  sub-tributary whose FIRST_SLOT equals f in the bank announced for the next
  carrier multiframe. Bits 7:2 are zero, and all three bytes are zero when no
  sub-tributary starts at slot f.
* Column 8 of row 4 is the carrier multiframe byte. Bit 7 is the bank
  announced for the next carrier multiframe and bits 6:0 are f.

Sub-tributary positions:

* A sub-tributary of n carrier slots owns 477n positions per carrier
  multiframe. They are numbered from 0 in the order they are sent, starting
  with the first payload word of frame 0.
* Positions 0 to F-1 are fixed stuff, position F is NJO, position F+1 is PJO
  and the rest carry data.
* JC 00 makes NJO stuff and PJO data. JC 01 makes both data, and JC 11 makes
  both stuff. JC 10 is never sent and reads as 00.
* The JC sent in carrier multiframe i governs multiframe i+1. Every stuff word
  is all zeros.

======  =======  =========  ===  =========  ===============  ==================
client  carrier  slots      F    positions  words per MF     needs per MF
                                            (11, 00, 01)
======  =======  =========  ===  =========  ===============  ==================
ODU1    ODU3     1 of 16    2    477        473, 474, 475    473.98
ODU2    ODU3     4 of 16    3    1908       1903, 1904,      1903.93
                                            1905
ODU1    ODU2     1 of 4     0    477        475, 476, 477    475.99
======  =======  =========  ===  =========  ===============  ==================

An ODU2 in an ODU3 takes an aligned group of 4 carrier slots (4g to 4g+3),
because its buffer pages are split that way.

Justification:

* am_amp decides the JC of a sub-tributary in the carrier frame whose index is
  its FIRST_SLOT, one multiframe ahead, from the sub-tributary's ingress buffer
  fill. The target T is half its page share: 18 words for an ODU1 in an ODU3,
  76 for an ODU2 in an ODU3 and 20 for an ODU1 in an ODU2. JC is 01 when the
  fill is at least T+2, 11 when it is at most T-2, and 00 otherwise.
* The carrier runs at its nominal rate (below), so a client within 100 ppm of
  nominal needs at most one justification per multiframe and is carried
  without loss.
* A newly enabled sub-tributary, or one that joins a carrier at a switch, is
  sent as ODU-AIS at its positions until its fill reaches T. It then reads
  words and sends AIS in their place until the first frame start, and carries
  data from that word on. Its fill starts from zero, because its ingress words
  are dropped until its carrier carries it (see Carrier tables). A sub-tributary whose ingress has stopped (GMX_CFG)
  is sent as ODU-AIS with its own frame counter. A data position whose
  buffer is empty carries an all-ones word. This also covers a read that
  misses because the sub-tributary was flushed at a table flip after its
  position was decided. The fill word is not shown to the transmit tap.
* A sub-tributary that waits as ODU-AIS never drains its buffer. It has data
  positions in every carrier frame, so it leaves AIS at one of them, and a
  drain at a fixed stuff or justification position after a burst that lifts
  the fill past T would discard word 0 of its first frame.

Carrier rate:

* A carrier holds no buffer pages. The mapper keeps a virtual fill for it, a
  fixed-point count that rises by CM_NOMINAL at each ODU4 multiframe start and
  falls by one for each carrier word taken. The ordinary Cm loop runs on the
  count left just before each rise, in place of a buffer fill, with the same
  target of 10n words. The count rests at the target while the context is not
  a carrier or is sent as ODU-AIS.
* A switch that changes the CM_NOMINAL or SLOT_COUNT of a context that is a
  carrier in the new bank restarts its count at the ODU4 flip, in the first
  cycle of the new bank. A carrier in data then starts from 10n words of the
  new entry plus the new CM_NOMINAL, as in its first multiframe in data, and
  any other carrier rests at the new target. Either way the Cm loop sees the
  new target at that multiframe start.
* In the announce multiframe before such a flip, the Cm for the first
  multiframe of the new bank is formed from the new entry with no fill error,
  as for ODU-AIS, so only the fraction carry moves it from the new
  CM_NOMINAL. Any other change of the entry, and a carrier whose entry is the
  same in both banks, keeps the count across the flip.
* The carrier's Cm therefore stays within one word of its nominal value in
  every multiframe once settled, and from the first multiframe of the new bank
  after a change of rate (14712 or 14713 for an ODU3, 3662 or 3663 for an
  ODU2). The carrier is never sent as ODU-AIS for ingress silence.

Maintenance signals on a carrier:

* AIS, OCI or LCK sent by command on a carrier replaces whole carrier frames
  (see the transmit rewrite of the LO overhead engine). Underneath, am_amp
  goes on deciding JC and positions and reading sub-tributary words, and the
  words placed under the pattern are lost.
* The first carrier frame after the signal therefore carries JC, NJO and PJO
  exactly as the carrier's justification for that multiframe says, including
  a JC that was decided and sent while the pattern covered it. A receiver
  that lost that JC takes no words of the sub-tributary in that multiframe.

Carrier tables:

* A sub-tributary entry has SUB set, PARENT the carrier's context, KIND ODU1
  or ODU2, CARRIER_SLOTS the mask of its carrier slots, SLOT_COUNT their number
  and FIRST_SLOT the lowest of them. CM_NOMINAL is its nominal rate in words
  per ODU4 multiframe, as for a direct context. A sub-tributary has no entry in
  the ODU4 slot table.
* Each carrier keeps its own bank in force and its own announced bank. At each
  carrier multiframe start the bank in force takes the announced value, and the
  announced bank takes the ODU4 transmit bank in force. A carrier therefore
  follows an ODU4 table switch one or two carrier multiframes after it, and
  every frame of the multiframe before its flip announces the new bank.
* Sub-tributary entries are read in the carrier's own bank. Adding, removing
  or re-slotting a sub-tributary leaves the carrier's own entry as it is, so
  the carrier and its other sub-tributaries continue without a gap.
* A sub-tributary is sound in a bank when it is enabled, has SUB set and is
  not faulty there. It is carried unchanged across a switch when it is sound
  in both banks under the same PARENT and neither its own entry nor its
  parent's differs between them. The fields compared are those on which both
  tributary buffers flush a context at the flip: ENABLE, KIND, SUB, PARENT,
  SLOT_COUNT and FIRST_SLOT of the sub-tributary and of its parent, and the
  parent's ODU4 slots and carrier role. The sub-tributary's CARRIER_SLOTS is
  compared as well, although it can change alone only in an entry that
  breaks the slot rule below. CM_NOMINAL is not compared, so a carrier whose
  only change is CM_NOMINAL keeps its sub-tributaries running.
* For each bank, the carrier sweep of am_amp sets a change flag on every sound
  sub-tributary that is not carried unchanged. A sub-tributary therefore has
  the change flag in a bank exactly when it is sound there and either the
  tributary buffers flush it at the flip or it is not a sound sub-tributary of
  the same parent in the other bank. A parent's change reaches its
  sub-tributaries on the sweep after its own, and the slot table is compared
  by a sweep of its own, one slot per cycle. The flags therefore follow a
  context write within twice the context count plus 2 cycles (162 in the full
  build) and a slot write within twice the ODU4 slot count plus the context
  count plus 2 cycles (242), long before the flip, because an ODU4 switch is
  announced for a whole multiframe.
* A sub-tributary with the change flag in the old bank leaves its carrier at
  the ODU4 flip. It has been made direct, moved to another carrier, removed or
  made faulty, or it keeps its parent and is flushed (re-slotted, or under a
  carrier that moves or changes). The ingress buffer gives it its new ring, or
  takes its ring away, at the ODU4 flip, while its old carrier keeps the old
  bank one or two carrier multiframes longer. While a carrier's bank in force
  is not the ODU4 transmit bank in force, the mux therefore carries only the
  sub-tributaries that are carried unchanged. A leaving sub-tributary's
  carrier slots carry all-zero words, the JC bytes of its FIRST_SLOT are zero,
  the carrier's multiframe start leaves its state alone and no word of its
  ring is read. From the cycle after the mapper's flip no read is made for it,
  and a data position decided before the flip but taken after it carries an
  all-ones word, as for a miss.
* The ingress buffer gives a new or flushed sub-tributary its ring at the
  ODU4 flip, one or two carrier multiframes before its carrier takes the bank
  that holds it. Nothing reads that ring in between, so the words that its
  client sends are taken and dropped in front of the buffer, with no count
  and no event, until its carrier carries it. A carrier carries a
  sub-tributary of a bank once its own bank in force is that bank, and before
  that only when the sub-tributary is carried unchanged. For each ODU4 bank,
  the carrier sweep also sets a drop flag on every sub-tributary entry that is
  not faulty and that its carrier does not carry yet, and am_top drops the
  ingress words of a context with the drop flag in the transmit bank in
  force. A sub-tributary whose parent has no carrier state entry has the drop
  flag as well.
* The drop flag of the bank in force clears at most the context count plus 2
  cycles (82 in the full build) after the carrier takes the bank. The
  sub-tributary still waits as ODU-AIS then, so the words dropped in those
  cycles all come before its first data frame.
* A sub-tributary with the change flag in the new bank joins its carrier. It
  has been added, moved from another carrier or from a direct context, or is
  no longer faulty, or it keeps its parent and is flushed. At the carrier
  multiframe start where the carrier takes the new bank, the mux puts it back
  to waiting as ODU-AIS, whatever mode it had in its earlier life, and each
  demux hunts its LO frame afresh when its carrier takes that bank on the
  port. During the lag its slots in the old frame format carry zeros, so no
  word of its new stream is placed there and lost.
* Moving a carrier to other ODU4 slots, or a change of its ENABLE, KIND, SUB,
  PARENT, SLOT_COUNT or FIRST_SLOT or of its carrier role, moves every
  sub-tributary whose PARENT it is, although their entries are unchanged.
  Their buffer pages are taken from the carrier's slots, so each one is
  flushed in both tributary buffers at the flip, its pacer restarts as for a
  re-slotted direct context, and it leaves and joins the carrier as above. A
  change of the carrier's CM_NOMINAL alone flushes none of them.
* A context that is a carrier in either bank takes one of 20 carrier state
  entries. One bank holds at most 10 carriers, so 20 always suffice while
  software follows the management rules.
* Before it rewrites the old bank, software must wait until every carrier of
  the new bank shows the new bank in TX_BANK of CARRIER_STATUS, and also on
  each port where the carrier is locked. Until then the mux, or the demux of
  that port, tells the sub-tributaries that are carried unchanged from the
  others by comparing both banks. A rewrite before then, even with identical
  entries, stops the mux and the demux from carrying a rewritten
  sub-tributary for up to one carrier sweep, and once both banks agree a
  sub-tributary of a changed carrier can lose its restart. A context that is
  a carrier only in the old bank keeps showing that bank until the old bank
  is rewritten, and does not hold up the rewrite.
* A carrier that is not locked on a port delivers nothing there and does not
  hold up the rewrite, although it keeps showing the bank it had. Until the
  far end's carrier takes the new bank it keeps its old format at its new
  rate, and 2 of its multiframes take about 98 us for a carrier that keeps its
  kind, 390 us for an ODU3 made an ODU2 and 24 us for an ODU2 made an ODU3.
  The check of the ports must be made at least that long after both ports show
  the new ODU4 bank, because a carrier that locks sooner can still accept the
  old bank from an announcement sent before the far end's carrier followed
  the switch.
* Software must not give two sub-tributaries of one carrier the same carrier
  slot, and CARRIER_SLOTS must hold exactly the slots that FIRST_SLOT and KIND
  give. The block does not check either rule.
* A carrier whose KIND differs between its bank in force and the announced
  bank takes the new bank only at a carrier multiframe start where MFAS mod
  16 = 0, at the mux and at each demux, so the first multiframe in the new
  format is whole. An ODU2 that becomes an ODU3 announces the new bank only
  from its multiframe start at MFAS mod 16 = 12, so it still announces for
  one whole multiframe, and it flips 4 to 20 ODU2 frames after the ODU4 flip.
* At a flip that changes the carrier's kind, a sub-tributary of the new bank
  whose JC could not be sent in the old format takes JC 00 for the first
  multiframe of the new bank, at the mux and at each demux. These are the
  sub-tributaries at FIRST_SLOT 4 or above when an ODU2 becomes an ODU3.

Faulty sub-tributary entries:

An enabled entry with SUB set is faulty in a bank when one of these holds in
that bank:

* PARENT is at or above the context count;
* the parent's ENABLE is clear;
* the parent is not a direct ODU2 or ODU3 (it has SUB set, or another KIND);
* KIND and FIRST_SLOT do not fit the parent. An ODU1 needs FIRST_SLOT below 4
  in an ODU2 and below 16 in an ODU3, and an ODU2 is placed only in an ODU3,
  at FIRST_SLOT 0, 4, 8 or 12.

We give such an entry no buffer pages and never carry it, so that the error
stays with the faulty context:

* At the flip both tributary buffers leave a faulty sub-tributary without a
  ring and not ready until a later flip brings a correct entry. Its words are
  dropped like those of any context without pages, and its reads miss.
* A faulty entry makes its PARENT a carrier, in the buffers and in the AMP
  unit alike, only where the parent is an enabled, direct ODU2 or ODU3, as a
  correct entry would. Any other direct context that it names keeps its own
  ring, the mapper maps it by GMP as its own tributary, and the demapper
  passes its words to the egress buffer, not to a demux.
* The AMP mux never places a faulty sub-tributary and never reads it from the
  ingress buffer. Where it names a carrier that it does not fit, its
  CARRIER_SLOTS carry all-zero words, and the JC bytes of its FIRST_SLOT are
  zero, as for slots that no sub-tributary owns.
* A demux never emits a faulty sub-tributary, and egress sends no word of it.
* The AMP unit checks each entry against its parent on its carrier sweep,
  which visits one context per cycle. A write to the idle bank therefore
  takes effect in the AMP unit at most the context count plus 2 cycles later
  (82 in the full build), and in the change flags within the delays given
  under Carrier tables. A carrier takes a bank into force only at a carrier
  multiframe start after the ODU4 switch, which is always later than that. A
  new carrier takes its state entry only after that many cycles have passed
  without a context write, so that tables loaded into the bank in force at
  start-up are checked before the mux decides the carrier's first words.
* No counter and no IRQ_STATUS bit shows a faulty entry.

Receive demux (one per port):

* The demapper passes each carrier's words, with its LO frame starts and its
  context server failure, to the demux of the same port instead of the egress
  buffer.
* The carrier is in multiframe after 2 consecutive frames whose MFAS is the
  previous value plus one, and out of multiframe after 5 consecutive frames
  that break the sequence. While in multiframe the expected MFAS runs free.
* A carrier frame is good when the carrier has no server failure, is in
  multiframe, has bits 6:0 of its multiframe byte equal to f, and carries no
  AIS, OCI or LCK in its PM STAT. The announced bank is accepted after 3
  consecutive good frames agree on bit 7, and it takes force at the next
  carrier multiframe start (for a change of kind, the next one at MFAS mod
  16 = 0).
* A carrier failure or loss of multiframe withdraws the accepted bank. The
  demux then delivers no words of that carrier until 3 good frames have
  accepted a bank and that bank is in force.
* A carrier whose PM STAT shows AIS, OCI or LCK has failed on that port. Its
  accepted bank is withdrawn as on any other failure, because the transmitter
  may switch tables while the signal lasts.
* JC is the bitwise majority of the three copies, with 10 read as 00. It is
  taken only from good frames and applies to the sub-tributary whose
  FIRST_SLOT equals f in the bank that bit 7 of the same frame announces. The
  accepted bank cannot be used for this, because a new announce is accepted
  only at its third frame, and the JC of frames 0 and 1 of that multiframe
  already belongs to the new bank. A sub-tributary for which no good JC
  arrived delivers no words in the next multiframe. A JC whose three copies
  differ sets the AMP event bit.
* The two frames that bring a carrier into multiframe are not good frames
  when they arrive, but the third frame confirms their MFAS. Each of them
  whose own checks passed (no server failure, bits 6:0 of its multiframe byte
  equal to its f, no AIS, OCI or LCK) gives its JC after row 4 of the third
  frame, in the bank it announced, when it belongs to the same carrier
  multiframe as the third frame. Without this, a carrier that starts at MFAS 0
  in front of a fresh demux would hold back the sub-tributaries of slots 0 and
  1 for its whole first multiframe in force, one LO frame more than the
  others. A JC of a frame before those two is never taken.
* A word is emitted for a sub-tributary only when it is a sub-tributary of
  this carrier in that port's bank for the carrier, that bank is in force, and
  either that bank is also the ODU4 bank of the word or the sub-tributary is
  carried unchanged (see Carrier tables).
  The last condition drops the words of a sub-tributary that leaves the
  carrier (see Carrier tables) from the port's ODU4 flip until the carrier
  takes the new bank there. Such a sub-tributary also takes no JC from a
  frame whose announced bank is not the ODU4 bank of its row 4, and its state
  is left alone at the carrier's multiframe start.
* Each sub-tributary is delineated by its own FAS like a direct context
  (2 hits to lock, 5 misses to lose, and the restart rule inside an all-AIS
  frame).
* A sub-tributary fails on a port when its carrier fails there, when the
  carrier's bank is not in force, or when its own LO frame is lost. Its
  selector can then move, and its egress carries ODU-AIS when the selected
  copy has failed. Only a context that is a sub-tributary in the port's ODU4
  bank in force fails in this way, so a context made direct at a flip no
  longer follows its old carrier on that port.
* The demux counts the words it delivers for each sub-tributary during each
  ODU4 multiframe of the port. At the end of the multiframe it reports each
  count to the pacer as that sub-tributary's Cm, one per cycle after the
  demapper's own Cm reports. It reports only contexts that are
  sub-tributaries in the ODU4 bank of the multiframe that ended and that it
  has delivered words for, so a context made direct keeps the demapper's Cm
  alone.

Inner taps:

The overhead engine monitors and sources a sub-tributary as it does a direct
context. Its transmit inner tap sees every sub-tributary word that the mux
places, as read from the ingress buffer, which is where a direct context's
transmit tap sits. am_looh answers in the next cycle with the word to place,
rewritten for the source levels of that context or unchanged, and the mux
places the answer. The receive inner tap of each port takes the demux output,
with the server failure of that copy of the context. Stuff, fixed stuff, fill
and ODU-AIS words of a sub-tributary are not shown to the transmit tap.

============================  ===  ==============================================
signal                        dir  meaning
============================  ===  ==============================================
``amp_looh_tap_valid``        out  a sub-tributary word is placed in this cycle
``amp_looh_tap_word``         out  ``am_ctx_word_t``: the sub-tributary context,
                                   its frame start flag and the word
``amp_looh_tap_carrier``      out  context number of the carrier
``looh_amp_tap_valid``        in   the answer to the tap word of the cycle before
``looh_amp_tap_data``         in   the word to place
``amp_egr_valid``             out  a demux word of port p, also taken by the
                                   receive inner tap of port p
``amp_egr_word``              out  ``am_ctx_word_t`` of that word
============================  ===  ==============================================

The answer is taken only in the cycle right after the tap word. am_looh drives
it from the tap's output register, because the mux passes the placed word
through the carrier assembly toward the mapper without a stage of its own.
Without an answer the word is placed unchanged.

Contexts and tables
-------------------

A context is one ODU that the block multiplexes: a direct GMP tributary (leaf or
carrier) or an AMP sub-tributary. Each carrier of s sub-tributaries takes at
least s+1 slots, so 80 contexts always suffice. The context number is the AXI
TDEST, 0 to 79. Ingress words with TDEST 80 to 127 are dropped and reported as
an ingress overflow of no context.

The slot table (slot to context) and the context table (per context: kind,
parent, slots or carrier slots, nominal Cm, enable) are double-buffered.
Management writes a bank and requests a switch.

* The transmitter flips at its next ODU4 multiframe boundary and announces the
  bank in band, in bit 7 of the multiframe byte during the multiframe before.
* Each receive port flips at exactly the corresponding received multiframe
  boundary, whatever its skew.
* A receive port accepts an announced bank only from frames that are in frame
  and in multiframe, carry a valid index and no AIS, OCI or LCK, and only after
  3 consecutive such frames agree. Otherwise it keeps the bank in force.
* A port in server failure releases its bank and follows the transmit bank in
  force. After it recovers it keeps that bank and delivers no context words
  until 3 good frames have confirmed the announced bank and that bank is in
  force. An unlocked port reads no bank other than the one it reports, and it
  delivers no word and reports no Cm.
* A receive port follows the announced bank whatever the registers of its own
  chip hold. Nothing in the block checks that the announced bank has been
  written at this end.
* A carrier flips at its own next multiframe boundary, also announced in band,
  under the same acceptance rule. An AMP demux emits a word only for a
  sub-tributary of that carrier (see the receive demux of the AMP second
  stage).

Management rules:

* After reset, software loads the same table into both banks before it enables
  any context.
* After each change has taken effect at both ends of the line, software copies
  the live table into the idle bank. Two chips that face each other then agree
  on both banks, so a far end that is reset and announces the other bank still
  selects the current table.
* A change has taken effect at a receive port when the port reports the new
  bank, locked or not. A locked port reports the bank of the word leaving its
  demapper, not the bank taken at the boundary, because the payload delay line
  still holds the end of the old multiframe for about one frame. An unlocked
  port delivers nothing, so a port that stays in server failure never holds up
  the copy or a later change.
* The transmit bank in force is never written. Writes to it, and any table write
  while a switch is pending, are refused by the register block.

Two chips that face each other must order their changes, because a receive
port takes the far end's announced bank whatever its own chip is doing. Each
change runs in these steps, with the confirmations passed between the two
chips' software outside the block:

1. Both chips write the new table into their idle banks (the same bank number
   at both ends) and confirm that the write is complete.
2. Each chip sets SWITCH, in either order.
3. Each chip waits until its own change has taken effect at both of its ports
   and at every AMP carrier of the new bank (see the carrier tables of the AMP
   second stage) and the far end has confirmed the same, then copies the live
   table into its idle bank and confirms the copy.
4. The next change starts only after both copies are confirmed.

The block does not enforce this order. When the far end switches to a bank
that this chip is still writing, both receive ports of this chip demap with a
partly written table from the announced flip until the write ends, and words
of one context can reach the egress ring of another. A far end that is reset
while this chip copies into bank 0 has the same effect, because a reset
transmitter announces bank 0.

``am_csr`` broadcasts table writes, and each consumer keeps its own
double-buffered copy of the fields it needs.

The register block keeps both banks of the context table for readback in one
RAM, with a valid bit per entry in flops that reset clears, so an entry never
written reads as zero whatever the RAM holds. A write of a whole context word
reads the entry in one cycle and writes it in the next, because the other
fields of the entry go out in the same broadcast. A read address is not taken
in the cycle of that table read, so a register read and a table write never
meet on the RAM port.

Context numbers above the table
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A context number is 7 bits wide wherever it travels (TDEST, the CTX field of a
slot entry, PARENT, TTI_SEL and CAP_SEL), so it can name a context that has no
state. Every unit checks the number against the context count before it reads
or writes per-context state, and a number at or above the count never reaches
the state of another context:

* an ingress word for such a context is taken and dropped by the ingress
  buffer, which reports it as an overflow under its own number, so it sets the
  ingress overflow bit and no context counter takes it;
* a slot entry that names such a context is stored and read back as written,
  and every unit treats the slot as one with VALID clear;
* a sub-tributary whose PARENT is such a context has no carrier, gets no
  buffer pages and is never carried (see the faulty sub-tributary entries of
  the AMP second stage);
* register addresses of such a context are not mapped, and TTI_SEL and CAP_SEL
  set to such a context reach no context's TTI or capture.

The check is a compare with a constant, and the array index keeps every bit of
the number in the full build.

Reduced build
~~~~~~~~~~~~~

The block is too large to lay out or to simulate as a netlist whole, so those
builds use fewer contexts. Defining ``AM_CONTEXTS`` sets the context count of
``am_pkg`` (CONTEXTS), and the layout and netlist builds use 8. The full build
leaves it undefined and has 80.

What stays the same:

* the 80 slots of the ODU4, the frame map and the multiframe;
* the 7-bit context number on every port and in every table field;
* the two tributary buffers, with their 2,048 words, reservations, pool and
  cap;
* the 20 carrier entries of am_amp and the memories that do not scale with
  the context count (TTI, job queues, delay lines).

Per-context arrays, sweeps and searches shrink with CONTEXTS. The selector
sweep visits CONTEXTS contexts, so its period is 2 x CONTEXTS cycles, and the
pacer's scheduler keeps at least two groups of four contexts. Contexts 8 to 127
follow the rules above for numbers above the table, exactly as contexts 80 to
127 do in the full build.

``make lint`` checks every build at both sizes, ``make elab`` reads am_top at
both sizes, and ``test-top-odu0-p0-c8`` runs the port 0 ODU0 test on the top
level at 8 contexts.

Units and data flow
-------------------

::

   AXI-S in -> tbuf (ingress) -> amp mux -> gmx ------+--> ltx0 -> line 0 tx
                                                      +--> ltx1 -> line 1 tx
   line p rx -> lrx -> fecd -> ohm -> gdm --+----------------+--> select -> tbuf (egress) -> pace -> AXI-S out
                                            +--> amp demux --+
                                  (per port p = 0, 1)

=========  =========  ======================================================
unit       instances  job
=========  =========  ======================================================
am_lrx     2          frame hunt at any of 256 bit offsets, alignment state
                      machine, LOF, LOM and LOS, descrambler
am_fecd    2          16 syndrome units, one pipelined key-equation solver,
                      Chien search and Forney values, correction, counts
am_ohm     2          FEC strip, SM termination, ODU4 PM and TCM1 to TCM6,
                      server failure and ODU4-AIS, backward BDI and BEI
am_ltx     2          skew FIFO, lane expansion, overhead, BIP-8, RS encoder,
                      scrambler
am_gmx     1          transmit timebase, GMP placement, Cm generation, JC,
                      ODU-AIS for a stopped ingress
am_gdm     2          payload extraction, bank tracking, JC capture, GMP
                      decode, LO frame delineation
am_tbuf    2          shared tributary buffer, reservations, pool, caps,
                      recentering
am_pace    1          per-context rate loop, projected-credit scheduler,
                      egress AXI4-Stream
am_csr     1          AXI4-Lite registers, table broadcast, counters,
                      interrupt
am_amp     1          AMP mux, one AMP demux per port, carrier framing,
                      JC, words for the inner overhead taps
am_looh    1          LO ODU overhead taps on every context stream and
                      one time-shared engine with its state in SRAM
am_snc     1          protection selectors, hold-off and WTR timers,
                      commands
=========  =========  ======================================================

am_gdm runs per port, because 1+1 and SNC/P need the status of the standby copy
of every tributary. The GMP mapper and the AMP mux make the same
placement decision for a position of a context (``am_place``), and the GMP
demapper and the AMP demux delineate a LO frame with the same logic
(``am_lo_delin``). Both modules sit in ``rtl/common``. The protection selectors of am_snc choose the copy that
each context takes to egress, and a change of that choice flushes only that
context's egress buffer.

Each unit is synthesized and timed on its own, so a path that runs through two
units is timed by neither. A signal that leaves a unit therefore comes from a
flop, and the interface document lists any path that does not, with its
reason. The read handshake between am_pace and the egress am_tbuf is
described under Egress pacer.

Line receive
------------

The framer compares the whole 24-bit FAS at every one of the 256 bit offsets on
every valid beat and barrel-shifts to frame alignment. Output beats carry their
index, 0 to 509, and the alignment flags.

* The port goes out of frame (OOF) after 5 consecutive frames with FAS errors
  and in frame after 2 consecutive correct FAS. A flywheel keeps frame timing and
  data flowing while OOF.
* Out of multiframe (OOM) follows 5 consecutive MFAS errors and in multiframe 2
  good ones.
* LOF is declared when OOF persists for LRX_LOF_FRAMES frames and cleared when
  in frame persists as long. LOM works the same with LRX_LOM_FRAMES. The default
  of 2,568 frames is 3 ms.
* LOS is declared when rx valid has been low for more than LRX_LOS_CYCLES
  consecutive clk cycles and cleared by the next valid beat. Without it a port
  whose gearbox stops would keep its last alignment state for ever, because the
  frame counters advance only on received beats.
* A bit slip or a change of offset is recovered without a reset.

Alignment details that the testbench relies on:

* The frame found by the hunt counts as the first correct FAS. A match at the
  same place one frame later declares in frame. Only one candidate offset is
  tracked at a time, so a false match elsewhere costs one frame of hunting.
* LOF and LOM are declared or cleared at the N-th frame start after the state
  change, not counting the beat on which the state changed. During LOS no beats
  arrive, so LOF and LOM do not advance.
* In multiframe needs 2 consecutive frames whose MFAS is the previous value plus
  one. While in multiframe the expected MFAS runs free, and while out of
  multiframe it follows the received value. MFAS errors are counted while out
  of frame too, and FAS errors only while in frame.
* The descrambler keystream is 16 ones followed by
  k(n) = k(n-1) ^ k(n-3) ^ k(n-12) ^ k(n-16), starting at the MFAS byte.
* The alignment pipeline is three beats deep and advances on received beats.
  Nothing leaves while it fills after reset, so every output beat carries a
  received beat and the first one has index 0.
* A frame is missed when neither its FAS nor its MFAS matches under the
  alignment in force. The FAS is compared at the flywheel offset (or at the
  candidate that the frame confirms), and the MFAS against the value the
  multiframe state expects, as for the OOM count. Both sit in beat 0, so the
  miss flag is settled before that beat leaves and stays on every beat of the
  frame. A frame with only one of the two wrong is not missed, because line
  errors alone must not cost data. A far end that restarts at a new frame
  phase shows as missed frames while the receiver still runs on its old
  alignment, before it declares OOF.

The decoder advances on valid beats. Its data path is a fixed delay of at least
two rows, built from one-port RAM banks. One key-equation solver serves the 16
codewords of a row, pipelined across codewords, one Berlekamp-Massey iteration
per stage. Chien search and Forney values follow right behind it, so that the
root count is known before the codeword leaves the delay line.

A codeword is corrected only when the Berlekamp-Massey register length L is at
most 8 and L, the locator degree and the number of roots found are all equal.
Otherwise it is uncorrectable and passes unchanged, byte for byte. Checking L
matters: 9 symbols of a weight-16 word whose syndromes S1 to S15 are zero (a
codeword of the code with roots alpha^1 to alpha^15, not of RS(255,239)) give
L = 8 with a degree-7 locator that has 7 roots, and correcting those would
damage 7 good bytes. With this rule the decoder reproduces a bounded-distance
reference decoder on every pattern.

After an index jump, rows can end closer together than in steady framing, and
the decoder keeps each correction with the row it was computed for:

* Only a whole row is decoded, that is a row whose beats all arrived in order
  from its first beat. Any other row passes unchanged and is not counted.
* Row ends are counted from reset on the input and again on the delayed beats.
  Corrections are held in two banks chosen by the parity of that count, and a
  bank serves its row until the row's last beat has left the delay line, 255
  beats after the row ended.
* A whole row that ends fewer than 255 beats after the last decoded row of the
  same parity passes unchanged, and its 16 codewords count as uncorrectable.
  This never happens in steady framing, and one index jump costs at most one
  row.

Every output beat carries an FEC flag. It is set when a row that the beat
carries bytes of has a codeword found uncorrectable, or was not decoded whole
(a refused or partial row). A beat that holds the end of one row and the start
of the next is flagged for either row. The flag comes from the decision after
the Chien search, held per correction bank with the row's tag, so it is known
before the row's first beat leaves the delay line. Bypass only stops the
correction of the data, so the flag keeps its meaning with bypass set. The flag
is row-level, which also covers codeword 7, the codeword of column 8.

am_ohm strips the FEC columns and emits 478 ODU4 words per frame. It terminates
SM and monitors the ODU4 PM and TCM levels. The port declares server failure on
LOS, LOF, LOM, an ODU4 AIS, OCI or LCK in PM, or TSF of a sink level. While it is
failed, its ODU4 words carry ODU4-AIS and the failure flag. Every word also
carries the miss flag of its frame and an alignment flag (OOF, OOM or an index
slip since the previous word) to the demapper, together with the FEC flag of
the beats it was built from. The word that joins two rows is flagged when
either of its beats was.

Monitoring details:

* A frame is monitored when its words 0 to 477 arrive in order with no OOF,
  LOF, OOM, LOM, LOS or index slip. In a frame that is not monitored, defect
  state and persistence counts are held and every count for that frame is zero.
* BIP-8 is judged only when the previous frame was monitored too.
* TTI is judged over a whole 64-frame multiframe that is monitored and in MFAS
  order. The result then passes through the same persistence as the other
  defects. A persistence setting of 0 acts as 1.
* PM AIS, OCI or LCK fails the port even when PM is transparent, but it shows in
  the status only when PM is a sink. TSF is AIS, OCI, LCK, LTC or TIM of any
  sink level, and SM counts as a sink with TIM as its only TSF cause. TIM is
  declared only while its detection is enabled (OHM_CFG TIM_ENABLE), so a level
  with TIM detection disabled never fails the port on a trace mismatch.
* IAE exists only in the SM byte (bit 2) and in the TCM STAT code 010. In G.709
  PM STAT 010 is reserved, so PM has no IAE. While IAE is declared on a level,
  its BIP-8 errors are not counted and its backward BEI is zero. While BIAE is
  declared, its received BEI is not counted. Both rules take effect in the frame
  that declares the defect and end with the frame that clears it, which is
  counted again.
* SM BDI is sent on LOS, LOF, LOM or SM TIM, and SM BIAE follows the declared
  SM IAE. A sink level's BDI is sent on line failure, on its own AIS, OCI, LCK
  or LTC, or on its TIM.
* An extra backward update, with every BEI zero, is made whenever the line
  failure state changes, because no frame ends during LOS.
* Row 1 columns 1 to 7 (FAS, MFAS and SM) of the words passed on are zero,
  because SM is terminated.

Line transmit and the bridge
----------------------------

am_gmx produces one ODU4 stream, and each am_ltx pulls it through its own skew
FIFO of 32 words.

* A port pulls while it is enabled, its tx ready has not been low for more than
  64 cycles, and its FIFO with the words in flight is below half full.
* am_gmx emits a word in every cycle in which a port that is in sync pulls. A
  port is in sync from the first word with index 0 that its FIFO stores after a
  recenter. When no port is in sync, any pulling port sets the pace. A
  resynchronizing port therefore takes the words the others ask for and can
  never overfill a healthy port's FIFO.
* A port that did not pull and whose FIFO is full drops the word, counts an
  overrun and recenters alone.
* A port whose TXn_EN bit is clear holds its FIFO empty and sends no beats.
  Clearing the bit drops the words the FIFO held and counts one overrun, and
  setting it again restarts the port as after a recenter.
* After a recenter the FIFO stores from the next word with index 0. Once it
  holds 8 words a new OTU4 frame starts at once, and the ODU4-AIS frame sent in
  the meantime is cut short, so the far end sees one frame alignment hit.
* A FIFO that runs empty while its line needs a beat counts an underrun and
  recenters alone.

Waiting for every port instead would let a retraining transmitter starve the
healthy line within about 20 cycles, long before a 64-cycle exclusion acts. Both
transmit gearboxes must be frequency-locked to one reference.

am_ltx expands the 478-word ODU4 frame into the 510-beat OTU4 frame, inserts FAS,
MFAS, SM and the source levels of the ODU4, computes BIP-8 over columns 8 to
3,824 of frame N for frame N+1, encodes the 16 codewords of each row and
scrambles. SM and ODU4 BDI and BEI sent by port p come from port p's own
receiver. Received BEI counts are accumulated and sent at most 8 per frame, so
none is lost when receive and transmit frames are not aligned. ODU4-AIS, OCI or
LCK can be sent by command. am_ltx takes the command at each ODU4 frame start
and holds it for the whole frame, so a signal starts and ends at a frame
boundary.

Tributary buffer
----------------

Each direction has 2,048 x 256 bits in eight one-port 256 x 256 banks, organised
as 512 pages of 4 words.

* Slot s owns pages 5s to 5s+4. A direct context owns the pages of its slots,
  linked as a ring that is used as a circular buffer, so 5n pages hold exactly
  20n words whatever the head and tail offsets.
* A carrier holds no pages. Its slots' pages are split among its
  sub-tributaries by carrier slot (9 pages per ODU1 in an ODU3, 38 per ODU2 in
  an ODU3, 10 per ODU1 in an ODU2). A faulty sub-tributary entry gets no pages
  and makes its PARENT a carrier only where that is an enabled, direct ODU2 or
  ODU3.
* A context without pages (ENABLE clear, a carrier or a faulty sub-tributary)
  is never ready. Its words are taken and dropped with no event and no count.
* The other 112 pages form a pool. When a ring is full, a pool page is inserted
  behind the tail, and a context may hold at most 64 unread pool words. While
  its oldest pool page is partly read, that takes up to 17 pages.
  Each chain of inserted pool pages records how many ring words are older
  than it, and the head reads those first, so the order is kept at every head
  offset, also when head and tail share a page. A pool page leaves when the head has emptied it.
* Every word carries a frame-start tag.
* On overflow (ring full and no pool page allowed, or on egress a full bank
  queue) the context drops the word, recenters at its next frame start and
  counts the event. Nothing else moves.

Bank conflicts are resolved by a staging queue per bank, with forwarding for
reads of staged words. The side that cannot wait wins its bank: the mapper's
reads on ingress, and the demapped writes of both ports on egress. The side that
can wait yields: ingress writes see ``ing_tready`` low for a bounded number of
cycles, and pacer reads are refused, taken back and picked again. Every
staged write carries its context's generation number. Each flush, recenter or
removal advances the generation, and a stale entry is dropped at retirement and
never forwarded.

Head, tail, counts and pages of a context change only on its own writes, reads,
recenter or reconfiguration.

Buffer details:

* Word w of page p sits in bank (p + w) mod 8, so consecutive words of a context
  and neighbouring slots at the same offset fall in different banks.
* Fullness is a count of the words a context holds in its ring, so the ring
  holds exactly 20n words at every head offset. Each pool chain records how many
  ring words come before it, and reads follow those counts.
* Sub-tributary pages: in an ODU3 carrier, carrier slot f starts at page
  floor(19f/2) of the carrier's page list and an ODU1 takes 9 pages. An ODU2 in
  an ODU3 takes 38 pages on an aligned group of 4 carrier slots. In an ODU2
  carrier, carrier slot f starts at page 10f and an ODU1 takes 10 pages.
* One overflow event is raised per overflow, for the first word dropped after a
  flush or recenter. Ingress words whose TDEST is 80 or more are dropped.
* A read returns its word exactly TBUF_RD_LATENCY cycles after it is accepted.
  A read that finds no word is a miss. The context is empty, not yet ready, out
  of range or was flushed in an earlier cycle (a flush in the cycle of the read
  still returns the old head word). A miss returns no valid word and leaves the
  pointers as they are. A miss on a context in range raises its underflow
  event.

Table walk and flip:

* After every write to its shadow bank the buffer walks that bank: the slots
  twice (links, then ring wrap-around), then the contexts, carriers and
  sub-tributaries, 80 entries each. The walk therefore ends about 400 cycles
  after the last table write, and a new write restarts it.
* The walk marks a context as moved when its ENABLE, KIND, SUB, PARENT,
  SLOT_COUNT or FIRST_SLOT, its carrier role or any of its ODU4 slots differs
  from the bank in force. CARRIER_SLOTS and CM_NOMINAL are not compared. It
  then marks every sub-tributary whose carrier is marked, in its own last
  pass. At the flip, moved contexts are flushed and take their new rings. The
  AMP unit sets its change flag on every sound sub-tributary that the walk
  marks, so each one restarts on its carrier as well (see the carrier tables
  of the AMP second stage). The buffer reports the moved contexts and the
  bank it has applied, and the pacer uses both.
* One cycle after a flush or a recenter drops the words of a context, the
  buffer raises its bit of ``tbuf_dst_restart`` for one cycle. The LO overhead
  engine drops that context's frame position on it.
* A flip that arrives before the walk ends is applied when the walk ends, and
  until then every context keeps its old ring. In the block this cannot happen:
  the register block refuses table writes while a switch is pending, and the
  transmitter announces a switch for a whole multiframe (about 42,000 cycles)
  before it flips.

Staging queue bounds:

* An accepted ingress write is staged in the next cycle and shows in its bank
  queue's count one cycle later. ``ing_tready`` is low while any queue holds 3
  or more entries, so at most two writes can land above that threshold, and a
  depth of 4 never overflows. The formal job ``tbuf_queue`` proves this without
  a depth limit for one queue behind that check, with mapper reads free.
* A queue with an entry retires one in every cycle in which the mapper does not
  read its bank. The next word of a context lies in the next bank except across
  a page boundary, so one context gives at most two consecutive reads of one
  bank, and with 80 contexts the mapper reads one bank for at most 160
  consecutive cycles.
* ``ing_tready`` is therefore low for at most 2 x 80 + 4 = 164 consecutive
  cycles: 160 cycles of reads of the blocked bank, two for the writes in flight
  and two retirements. The buffer checker asserts the depth and this stall limit
  (2 per context plus 4) in every test.
* Egress writers are never held off, because the demapper cannot wait. A
  pacer read is refused when the bank under its context's head holds two or
  more staged writes when the read arrives (see the read handshake below). An
  accepted read therefore finds at most one staged write in its bank, and when
  it finds one it holds that bank's retirement for one cycle. The depth of 4
  and the write refusal below allow for that cycle.
* Without a further rule the egress fill has no bound. Each port writes one
  word a cycle to whichever context the line brings, and the next cell of a
  context can lie in any bank. When the tails of enough contexts on each port
  sit in one bank, both ports write that bank in consecutive cycles. A queue
  that retires every cycle then gains one entry a cycle and passes 4 entries in
  the fourth such cycle. Behind two accepted reads of the bank it gains two in
  each of those cycles and passes 4 in the third.
* An egress write that finds its bank queue full is therefore refused. The
  free entries are counted after this cycle's retirement, and port 0 is placed
  first, so port 1 sees one entry less in a bank that port 0 writes in the
  same cycle. A refused word counts as an overflow of its own context. The
  context's count and pointers stay as they were, it recenters at its next
  frame start and it raises one overflow event. No queue ever counts a word
  that it does not hold.
* The formal job ``tbuf_queue_egress`` proves without a depth limit
  (induction of depth 1) that no queue of the egress build with 4 contexts and
  64-bit words passes 4 entries, with both writers, the reader and the flushes
  free. The buffer checker asserts the depth of 4 in every egress test of the
  buffer bench and the top-level bench asserts it on the egress buffer in every
  top-level test. ``test-tbuf-egress-queue-full`` drives both ports into one
  bank until words are refused, with and without reads of that bank.

Mapper and demapper
-------------------

Both walk the 477 payload words of a frame, one per cycle. The slot gives the
context, the context's accumulator gives data or stuff, and per-context state is
read-modify-write with forwarding for back-to-back slots of one context.

* The mapper chooses Cm for multiframe i+1 during multiframe i from the buffer
  fill, keeping the fill near half the context's reservation.
* A context whose ingress buffer has stayed empty for more than
  AIS_IDLE_CYCLES cycles (GMX_CFG, 0 to 65,535) has stopped. It is sent as
  ODU-AIS at its nominal rate within two multiframes, with its own frame
  counter, and returns to data at a frame boundary. With 0 there is no grace
  time, and a context turns to ODU-AIS as soon as its buffer runs empty. The
  idle check cannot be turned off.
* The demapper delineates each LO ODU by its FAS at lane 0 of a word every 478
  words (2 hits to lock, 5 misses to lose) and reports loss of LO frame as
  context server failure on that port.

Mapper and demapper details:

* The mapper's buffer reads pass through am_amp, which serves a read for a
  carrier with a carrier word that it builds and passes other reads to the
  buffer unchanged. Both kinds of word leave am_amp after the buffer latency
  plus 2 cycles. A direct read that misses in the buffer leaves as an all-ones
  word, which the mapper places like any data word. The AMP mux decides each
  carrier's next words a few positions ahead and queues them, so the read for
  the owning sub-tributary reaches the buffer in the cycle the mapper asks.
* The transmit outer tap of am_looh takes each returned word and registers it
  after the rewrite, so the mapper sees the word the buffer latency plus 3
  cycles after its request (GMX_RD_LATENCY, 7 cycles). The mapper has no
  capture register of its own and assembles the line word straight from the
  tap's register, so the pull latency toward am_ltx is unchanged.
* The demapper delays the words of direct contexts by the demux's latency and
  merges them with the sub-tributary words that the demux emits, so each
  port still writes at most one word per cycle into the egress buffer.
* A switch request is announced for one whole multiframe, and the bank flips at
  the boundary after that, so that every receiver can see 3 agreeing frames
  first. The flip therefore comes one or two boundaries after the request.
* The Cm loop aims at a fill of 10n words, half the reservation. Cm is the
  nominal value plus a quarter of the fill error, with the fraction carried from
  one multiframe to the next, and it is clamped to [0, P].
* A newly enabled context starts as ODU-AIS. It moves to data at the first
  frame-start word it reads once its fill has reached the target. While in AIS
  and with a Cm in force of zero, it drains any surplus at its own positions.
  With a Cm above zero it never drains. Its next data position takes the head
  word, and a drain at a stuff position after a burst that lifts the fill past
  the target would discard word 0 of its first frame.
* The demapper reads the 80 stored JC values after the multiframe byte of frame
  79, once the next bank is settled, so the Cm reports to the pacer come as a
  burst at each multiframe end, at most one per cycle.
* The scan pipeline computes the CRC syndrome of each JC, looks it up in a
  table of the 24 single-bit syndromes and flips the matching bit. The JC
  store keeps one FEC flag per entry, the OR of the flags of the words that
  carried JC1, JC2 and JC3, and a flagged entry takes no correction. A context
  gets a fresh Cm for the next multiframe only from a clean or corrected JC
  within range. Every fresh Cm is dropped at the multiframe byte of frame 79,
  as the scan starts, and at a realignment, because the multiframe that a
  realignment starts may get no scan of its own JC.
* A context without a fresh Cm is handled as after a port failure. The port
  delivers none of its words in that multiframe and shows server failure for
  the context, its LO framer is marked for a re-phase, and the pacer gets no
  Cm report for it. Its egress gap is covered by ODU-AIS like any other gap.
* A carrier that loses a multiframe on a port also costs its sub-tributaries
  more than that multiframe there. Its AMP demux loses carrier framing and
  the carrier bank, and each sub-tributary's LO framer starts over, so the
  sub-tributaries return once the demux has found the carrier multiframe and
  bank again and each framer has seen two FAS, up to about 53 carrier frames
  after the lost multiframe.
* A recovered port delivers again from a multiframe start, once its bank is
  confirmed and the context has a fresh Cm, read from a JC of the multiframe
  before it. A line that stops gets no JC scan for the multiframes it loses, so
  the JC store is emptied when a failure has lasted 37,762 cycles (79 frames of
  478 words), or when the first good frame after a gap does not continue the
  last good frame before it. The far end steps the MFAS and the multiframe index
  together, so a gap inside one multiframe moves both by the same number of
  frames. A lower index, or an MFAS step that differs from the index step, means
  that the line came back in a later multiframe or from a far end that
  restarted. A shorter failure on the same far end keeps the JC read earlier in
  its own multiframe.
* A frame is monitored when the port has not failed and no miss, OOF, OOM or
  index slip has been flagged from its word 0 up to its multiframe byte. A loss
  of signal between two words of the frame counts as a failure of that frame.
  Only a monitored frame that carries no ODU4 AIS, OCI or LCK gives an index,
  a JC or a bank bit.
* A frame is good when it is monitored, carries no ODU4 AIS, OCI or LCK, and
  its index is the previous index plus one. Only good frames
  write the JC store, and the gap is judged at the first good frame after it,
  against the last good frame before it. After a short loss the
  line framer can stay on its old phase for a few frames and pass random words
  without server failure, and an index read from them must neither empty the
  store nor overwrite a stored JC.
* The multiframe byte comes late in its frame (word 358), and a far-end
  restart inside a frame shows only at the next frame start. The demapper
  therefore holds the payload in a delay line of 479 words, so that payload
  word 0 of a frame leaves two words after word 0 of the next frame has
  arrived, and it decodes every frame with its own received index. When the
  byte cannot be trusted (a frame that is not monitored, ODU4 AIS, OCI or LCK,
  or an index above 79), the index is the previous one plus one.
* A trusted index that is not the previous one plus one restarts the multiframe
  count. The GMP positions of the interrupted multiframe are then unknown, so
  the port delivers no context word from that frame until the next frame with
  index 0, where its bank flips as usual. Such a frame starts no JC scan, even
  with index 79, because after a loss of signal a random frame passes as
  monitored whenever its MFAS byte happens to match (1 frame in 256), and its
  index must not empty the JC store.
* Each payload word carries through the delay line whether the port failed
  between word 0 of its frame and that word, and it is gated by this status
  when it leaves, not by the port state of that cycle. Words written before a
  failure still leave during it, and words written under a failure never leave
  once it has cleared. A line in LOS sends no words, so the delay line stops
  with the words from before the loss and would release them when the line
  returns, far behind the words due. The delay line therefore drops every word
  it holds once the port has been failed for 956 cycles (two ODU4 frames).
  Words that keep flowing through a failure have left by then. Note that the port state still clears every fresh Cm
  and the bank lock at once, so a port that recovers delivers only from a
  multiframe start as described above.
* A context's LO framer sees only the words whose positions are known, that is
  the words the port delivers with a fresh Cm. It declares LO frame loss at the
  fifth consecutive frame position without a FAS, and clears it at the second of
  two FAS 478 words apart. While in frame, the frame-start flag stays on the
  flywheel position through errored FAS, up to and including the frame at
  which the loss is declared.
* A port defect or a hold neither declares nor clears LO frame loss. After a
  failure, a realignment or a lost JC the positions are unknown until the next
  multiframe with a fresh Cm, so the framer skips those words. Words were lost
  in between, so a framer in frame is marked for a re-phase, and the first FAS
  it finds once positions are known again becomes its frame start at once,
  wherever it falls. Until then it flags no frame
  start without a FAS. A framer that was not in frame needs 2 FAS as usual.
* A context in frame leaves server failure as soon as its words flow again,
  at the first multiframe start after the port has seen 3 good frames. A
  context whose JC for that multiframe was lost in the failure has no fresh Cm
  there and waits one more multiframe. Its first frame start follows within
  one LO frame of its first word. A frame found on stale positions would slip a
  few frames after the true positions return, which is why the framer never
  hunts on them.
* While every word of the tracked LO frame has been ODU-AIS since its FAS, a
  FAS at any other word starts a new frame there at once. The mapper cuts its
  AIS frame short when it moves to data, and this keeps the start flag on the
  first data frame.

A frame that the line receiver flags as missed is not demapped:

* It writes no data word, and its index, JC and bank bit are not taken.
* The port is treated as failed from the first word of the frame to its last,
  exactly as under a declared server failure. The bank lock and every fresh Cm
  are dropped, every enabled context of the port shows server failure and holds
  it until the port has seen 3 good frames and reached a multiframe start with
  a fresh Cm for the context.
* The frame before it is not delivered either, because the far end may have
  restarted anywhere inside it. A frame is delivered only when word 0 of the
  next frame arrives on a port that has not failed and without a miss.
* A frame with bit errors in only its FAS or only its MFAS is not missed and
  is demapped as usual.
* A random frame whose MFAS matches the expected value by chance (1 frame in
  256) is not missed either. If it is the first frame after a far-end restart,
  the frame in which the far end restarted is delivered, with the words of the
  new stream from the restart on. The random frame itself is dropped as long as
  the frame after it is missed. We accept this residual, up to one frame of
  foreign words on the contexts of that port in about 1 far-end restart in
  256, because closing it would need a delay line of two frames.

The words that are not delivered are covered at egress by the pacer's rule for
a failed copy. The selected copy of each context of that port shows server
failure for the missed frames, so its buffer runs empty and egress sends
ODU-AIS. Apart from the residual above, no word of another stream reaches
egress.

Egress pacer
------------

Each context has a fixed-point loop whose input is the words delivered per ODU4
multiframe (Cm of the selected port, or the demux's word count for an AMP
sub-tributary) plus its buffer fill, and whose output is a
credit added every cycle. A context can be sent when it has a word and at
least one word of credit. Each cycle the scheduler sends, of those, the one of
highest priority. The priority of a context is its credit 8 cycles ahead,
that is its lag plus 8 times its rate, in quarter words and saturated at
63.75 words. It is held in a register, so the priority used in a cycle is
computed from the lag and rate of the cycle before, less one word for a pick
committed then and plus one word for a refused read given back then. Of two
equal priorities the lower context number wins.

Ranking by lag alone fails high-rate contexts. An ODU3 at 0.35 words per cycle
that waits behind ODU0s of equal lag gains a word of credit every three cycles
of the wait, while they gain one in about 90. The projection ranks each context
by the credit it will have when a pick made now is issued and a little
beyond, so a fast context goes first at equal lag.

The selection is pipelined over three stages:

* Stage A takes every context whose priority is at least one word and that
  has a word, corrects its priority and word count for the pick committed in
  the same cycle, and forms the maximum of each group of 8 contexts. The
  maxima are formed for a pick of the candidate, of the alternative and for
  no pick, and the pick selects one. The pick depends on the lag and word
  count of the two contexts in stage C, which arrive late in the cycle
  through wide multiplexers, and there is no time left to correct the entries
  after it.
* Stage B corrects the group maxima for the candidate now in stage C,
  and keeps the maximum of the even and of the odd groups.
* Stage C sends its candidate if the context lags by at least one whole word
  and either sends ODU-AIS or has a word. Otherwise stage C sends the
  alternative on the same terms, and otherwise the cycle stays idle.

Stage A admits a context on its priority, so a fast context reaches stage C
by the time its credit reaches a word.

A read that misses in the egress buffer (the context was flushed while the read
was in flight) sends no word, and its place in the output queue is returned.
The head of the output queue is held in a register, so the egress stream
leaves am_pace from flops.

* The winners of the even and of the odd context groups both reach the last
  stage. The second one is sent when the first one cannot go, for example
  because its credit has not yet reached a whole word.
* TREADY low holds the output word. Credits keep growing and the pacer catches
  up afterwards. The words that pile up during a stall are owed, not surplus,
  so the fill term leaves out every whole word of credit beyond 3. Were they
  counted, the rate would rise with the fill for as long as the stall and the
  catch-up last, and the credit would ask for more words than the buffer
  holds, so the context would underflow once it caught up. Up to 3 words of
  credit are the ripple of normal operation at full load and stay in, so the
  loop is the same as before while egress flows.
* A context restarts at a flip when its table entry changes (enable, slot
  count, first slot or nominal Cm) or when the egress buffer reports it as
  moved, which covers a change of any of its slots or of its carrier's entry
  other than CM_NOMINAL. It also restarts when its selected port changes. The
  egress buffer flushes it in each case.
* The Cm reports of a port come as a burst of one per cycle, and the rate
  engine takes one every 35 cycles. Each context therefore holds its latest Cm
  and its arrival time until the engine takes them, and no report is lost. The
  engine takes the waiting Cm of the lowest context first, from the cycle after
  its arrival, and the new rate enters the loop 35 cycles after that.
* A context that restarts at a flip gets its nominal rate from a job that waits
  behind every Cm. A Cm that is a rate (see the floor below) and arrived after
  the restart cancels that job if it has not started, so the nominal rate never
  replaces a measured one. A Cm that waited across the flip belongs to the
  entry before it and cancels nothing. Before this rule the first Cm of the
  ODU3 in ``test-pace-full`` came during the nominal jobs of the flip, and its
  rate was overwritten with the nominal one for a whole multiframe.
* The multiframe period is one estimate shared by every context. Each Cm
  gives a sample, the time since the last Cm of the same context. A sample
  within 1/8 of the estimate moves it by 1/32 of the difference. Other samples
  are ignored. A context whose previous sample was outside the window too
  counts toward a replacement, and the fourth such sample in a row replaces the
  estimate. A Cm that the demapper does not report (for example after a JC
  lost to line errors) gives its context one long sample and then a good one,
  so a burst of errors across the JC frames of four contexts cannot move the
  estimate. A wrong estimate is still replaced, one multiframe later.
* The first Cm after a context restarts only sets its arrival time. So does
  every Cm that arrives while the selected copy of the context has failed, and
  the first one after the failure, because the spacing across a restart or a
  failure is not a period. This matters most when a far end restarts. Every
  context of that port then fails together, and without the rule their first
  Cm after the outage would give the estimate one long sample after another.
  The fourth would replace it (with three periods, for example), and every
  context whose Cm came next, on either port, would run at a fraction of its
  rate for a multiframe. Before this rule an ODU2 overflowed its egress buffer
  three or four times in that multiframe while the fill term made up the rate
  (``test-top-facing-s2`` and ``test-top-facing-s3``), and in
  ``test-pace-restart`` it reached 303 words against its 224.
* No context leaves the wait for its target fill until the egress buffer
  reports the bank in force as applied, and not in the 6 cycles after a flip, a
  port change or that report, because a flush takes that long to reach the
  fill.
* A Cm below half the nominal Cm of the context is not a rate. The context
  keeps its last rate and is treated as if its copy had failed until a Cm of
  at least half the nominal one arrives. A far end that is back in frame before
  its tables are loaded sends valid JC with Cm 0, and taking that as the rate
  left the contexts of ``test-top-facing-s2`` silent in AIS for about 80 ODU4
  frames once their failure had cleared (``test-pace-zero`` repeats the case).
* A restart at a flip clears that state, because the low Cm belongs to the
  entry or slots before the flip. Without this, a context removed while its
  far end sent Cm 0 and added again later started as ODU-AIS and stayed there
  until its first Cm, up to a multiframe (``test-pace-readd``).
* A context whose selected copy has failed and that has no buffered word is sent
  as ODU-AIS frames at its last known rate, so that a tributary whose two ports
  are both down still shows AIS downstream. The AIS ends as soon as the buffer
  holds the context's target fill, whether or not the copy is still failed,
  and the AIS frame in progress is cut short, because the egress buffer holds
  far less than one LO frame. Words below the target fill wait in the buffer
  under AIS until more arrive.
* After 200 ODU4 frames of settling, the egress word count of every context
  stays within 2 words of an ideal clock at its true rate.
* An enabled context that has started is idle on egress only while it waits
  for its target fill with a good copy and a rate. The words then arrive at no
  less than half the nominal rate, so the wait is bounded as stated in the
  interface document (section Egress pacing).

Read handshake with the egress buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

No combinational path crosses from am_pace into the egress am_tbuf or back.
Every signal between them leaves its unit from a flop:

==========================  ====  ================================================
signal (pacer side)         dir   meaning
==========================  ====  ================================================
``pace_tbuf_rd_valid``,     out   read request, one cycle after its choice
``pace_tbuf_rd_ctx``
``tbuf_pace_rd_refused``    in    the request of the cycle before was refused
``tbuf_pace_rd_valid``,     in    the word, ``TBUF_RD_LATENCY`` cycles after an
``tbuf_pace_rd_word``             accepted request
``tbuf_pace_fill[c]``       in    words held by context c, counting an accepted
                                  read from the second cycle after the request
==========================  ====  ================================================

The last scheduler stage commits its pick (one word off the lag, one slot of
the output queue, one read pending in the fill view) and registers the
request. The buffer refuses a request only when the bank under the head of
the context holds two or more staged writes when the request arrives, and it
answers in the next cycle. A refused read is taken back two cycles after its
commit: its word of lag returns to its context, it leaves the reads pending,
and its output queue slot returns when its place in the flight line comes out
empty. The context is then picked again like any other. The fill view of the
cycle of the refusal was formed in the cycle before and still counts the read
as taken, and it shows the word again from the next cycle. A context is therefore taken as drained (for
ODU-AIS or an underflow) only when its fill view is empty, it has no pick in
the cycle and no read was committed for it in the two cycles before, refused
or not.

The pacer does not look at the writes that the buffer has staged. A context
held back while the bank under its head takes writes could not be sent at all
during such a run, and an ODU3 at 0.35 words per cycle would fall about two
words behind and catch up in a burst. A read that meets a single staged write
is served instead. In the schedule model of the pacer at full load about 1.2%
of reads are refused, and nothing else in the schedule depends on the writes.

Egress stalls
~~~~~~~~~~~~~

While ``egr_tready`` is low, the output queue fills and reads stop, and the
fill of every context rises at its arrival rate r. Once TREADY is back, the
pacer sends up to one word per cycle. With ρ the sum of the rates of all
contexts in words per cycle, the backlog of every context is gone T / (1 − ρ)
cycles after a stall of T cycles began, and no fill rises after that. A
context of n slots arrives at no more than n·R, where R = 477 / 42,038 =
0.01135 words per cycle is the rate of one slot at Cm = P, so its fill rises
by at most n·R·T / (1 − ρ) words.

The margin M of a context above its target fill is 12n − 2 words of its ring
(20n words less the target of 8n, less 2 words of loop ripple). When the pool
can give every context its cap of 64 words, which holds with six contexts or
fewer (each can hold 17 of the 112 pool pages), M grows by 64. The longest
stall that the egress buffer absorbs without loss is therefore

   T_max = M·(1 − ρ) / (n·R) cycles

taken over every context. For example, an ODU0 on its ring alone gives
881·(1 − ρ) cycles, 81 cycles (180 ns) at a full ODU4 (ρ = 0.908), and five
ODU0 with their pool caps give 6,520·(1 − ρ) cycles, about 6,170 cycles
(13.7 us) at their load of ρ = 0.054. Within T_max a stall costs no word, no
context underflows or recenters, and every context returns to its ideal clock.
A longer stall fills the ring and pool cap of a context, which then drops its
words, recenters at its next frame start and counts an egress overflow. The
pacer finds it empty with credit left, counts an egress underflow and waits
for the target fill again. Only contexts whose own margin ran out are touched.

Monitoring
----------

On every tributary and on the ODU4, PM and TCM1 to TCM6 are each set to source,
sink, both or transparent. A sink level detects BIP-8 errors, BEI, BDI, STAT,
TTI SAPI/DAPI mismatch, AIS, OCI and LCK, with persistence counted in that ODU's
own frames, and is cleared to zeros after termination. A source level is
rewritten, with BDI and BEI taken from the same level's sink on the selected
port. Because BIP-8 covers only columns 8 to 3,824, rewriting overhead never
disturbs another level's BIP-8, which is the intermediate-node rule. For the
ODU4 this is done by am_ohm and am_ltx. For the LO ODUs it is the job of
am_looh, described in the next section.

Protection
----------

Each context has a selector between port 0 (working) and port 1 (protection).
The transmitter bridges every context to both ports, and selection is
unidirectional with no APS. The requests, their priorities, the commands and
the timer rules are those of the interface document, and this section covers
how am_snc carries them out.

Signal fail
~~~~~~~~~~~

The raw defect of context c on port p is registered once in flops, for all 160
pairs in parallel, from three sources:

* ``ohm_port_sf`` of port p (LOS, LOF, LOM and ODU4 defects). It is one bit per
  port, so a port failure sets the defect of every context in the same cycle.
* ``gdm_ctx_sf`` of port p (loss of the context's LO frame, or its carrier's
  failure once AMP is built).
* ``looh_snc_sf`` of the overhead engine, taken as ``pm_sf`` for 1+1 or as the
  ``tcm_tsf`` bit of the configured TCM level for SNC/P.

The copy that a context selects is reported as failed to the pacer and to
CTX_SF straight from these flops, without hold-off, so that the pacer can
start ODU-AIS at once when both copies are down.

Sweep
~~~~~

The settings and state of the 80 selectors are held in one 256 x 256 RAM
behind ``am_ram_sp``, one row of 147 bits per context at the context's
address. The RAM has one port, so the cycles alternate between a read, which
starts an operation, and a write-back. An operation is a visit of the sweep or
a register access, and one starts every second cycle.

=====  ==============================================================
Stage  Work
=====  ==============================================================
S0     Pick the operation, read its row, take the context's tick
S1     Register the row and the context's raw defects
S2     Visit: hold-off and WTR timers, request priority, command drop.
       Register access: change a field, check a command, or form
       the read word
S3     Write back the row, move the selector, raise the event
=====  ==============================================================

The write-back of an operation lands in the cycle after the read of the next
one. When the two name the same context, S1 takes the row from S3 instead of
the RAM, and operations further apart need no forwarding. While the valid bit
of a context is clear, S1 takes the reset values instead of the RAM word. The
80 valid bits are in flops, cleared at reset and set by the first write-back
of the row, so nothing depends on the RAM contents after reset. A read
operation writes nothing back.

The visits go through the contexts in order. A register access waits in a
holding register of its own, one for a write and one for a read, and takes the
next slot once three visits have passed since the previous access. A waiting
read and write are served in the order they arrived. This gives the following
bounds:

* Without register traffic a context is visited every 160 cycles.
* With accesses at the highest rate, the 79 visits between two visits of one
  context share the slots with at most 27 accesses, so the gap is at most 107
  slots or 214 cycles.
* An access waits at most 16 cycles for its slot, which is one access of the
  other kind followed by its own.

A raw defect is registered in the cycle after it arrives and sampled in S1.
In the worst case the previous visit of the context sampled it one cycle too
early, its next visit starts 214 cycles later, and the selector moves at the
end of S3, four cycles after that start. A port failure that fails all 80
contexts in one cycle therefore moves every selector within 217 cycles
(0.413 ODU4 frames), or 163 cycles (0.310 frames) without register traffic,
against the 3 ODU4 frames (1,576 cycles) allowed. S2 holds two 24-bit
decrements and a 30-bit decrement in parallel, then a priority chain of seven
terms, which fits the 2.22 ns period. The RAM output reaches its S1 register
about 220 ps after the clock through a two-way multiplexer.

Timers count frame ticks. A tick is the ODU4 frame start of the transmit
timebase, taken at the top as the mapper's word with index 0
(``gmx_ltx_valid`` and ``gmx_ltx_word.index == 0``). A tick sets a pending bit
in flops for every context, and the next visit of each context that starts
after the tick counts it and clears the bit. Ticks are at least 478 cycles
apart, more than two visit gaps, so each tick is counted exactly once by
every context, at most 214 cycles after it. While no transmitter pulls from
the mapper the ticks stop and the timers hold.

The command of a context lives in its row, so the drop of a manual switch by
a visit and a command write are operations of one pipeline and take effect in
the order they are served.

Registers and state
~~~~~~~~~~~~~~~~~~~

am_csr decodes the window 0x6000 to 0x6FFF. It places each write in a request
register as a word address and data (``csr_snc_wr_valid`` with
``csr_snc_wr``), which stays valid until am_snc takes it with
``snc_csr_wr_ready`` high. The write is answered in the cycle after that
handshake, and the write channel takes no new write while the request waits.
A read accepted after the response therefore reaches am_snc behind the write.
am_csr passes each read as a request in its read stage 2
(``csr_snc_rd_valid`` with ``csr_snc_rd_addr``) and waits there until
``snc_csr_rd_valid`` returns the word. Reads of contexts 80 to 127 are
answered with 0 in the next cycle without a slot. The switch counters are
not in am_snc. am_csr keeps them in its own per-context counter scheme as
column 4. Every switch is one event, and at most one visit ends in a cycle, so
one source per counter is enough.

=====================  ==========================  ======  ===========
array                  per context                 bits    held in
=====================  ==========================  ======  ===========
hold-off counters      2 x 24                      3,840   RAM
WTR counter            30                          2,400   RAM
WTR setting            30                          2,400   RAM
hold-off setting       24                          1,920   RAM
state                  11 (selected, request, SF,    880   RAM
                       defects, hold-off flags)
command                3                             240   RAM
revertive              1                              80   RAM
defect source          4 (SNCP, TCM)                 320   flops
raw defects            2                             160   flops
selected port          1                              80   flops
pending tick           1                              80   flops
row valid              1                              80   flops
=====================  ==========================  ======  ===========

The flops hold only what is seen or changed for every context in the same
cycle. The defect source selects the overhead term of each raw defect in every
cycle, the egress buffer and the pacer read the selected port and the failure
of the selected copy of every context in every cycle, a tick sets every
pending bit at once, and reset clears every valid bit. The selected port is also kept in the row's state, and a visit
moves the flop with the write-back. A write of SNC_CFG changes the defect
source when it leaves S2, so a read behind it sees the new value.

Reset clears every valid bit, so every selector reads as working with no
request and its registers as their reset values. After reset the sweep starts
at context 0, so the first visit of every context starts within 160 cycles,
or 214 cycles with register traffic.

Switching
~~~~~~~~~

``snc_sel_port`` goes to the egress buffer and to the pacer. The buffer flushes
a context whose bit changes and then takes that context's words from the new
port only, so the frame-start flags on egress are those of the new port's
frames. The pacer restarts the context at its target fill and ignores the Cm of
the other port. Both handle any number of changed bits in one cycle, although
am_snc changes at most one per cycle. No other context's pointers move.

Measured in the unit testbench (``make test-snc-timing`` and
``make test-snc-all-fail``), from the cycle the defect reaches am_snc to the
move of the last selector:

==========================================  =======  ==========
case                                        cycles   ODU4 frames
==========================================  =======  ==========
port failure, all 80 contexts               163      0.310
all 80 contexts, register traffic           217      0.413
LO frame loss, one context                  159      0.303
PM defect, one context, 1+1                 145      0.276
TCM defect, one context, SNC/P              128      0.244
==========================================  =======  ==========

The second row fails all 80 contexts in one cycle, by a port failure or by the
LO frame loss of every context, while selector registers are read and written
at the highest rate that am_snc takes.

Measured at the top level (``make test-top-protection``), from the change of
the port failure to the move of the last of the 80 selectors:

==============================================  ===============  =============
case                                            cycles           ODU4 frames
==============================================  ===============  =============
fibre cut on port 0 (rx valid held low)         163              0.310
random data on port 1                           163              0.310
WTR of 30 frames, port 0 recovered              14,645 - 16,391  27.87 - 31.19
hold-off of 40 frames, port 0 cut               21,008           39.979
==============================================  ===============  =============

The WTR row runs from the status reads around the last clear of SF on working
to the move, the shortest from the first read that shows it clear and the
longest from the last read that shows it set. In this run port 0 failed once
more about 4 frames after its signal returned, for about 8 frames, so SF was
declared again and WTR started from the second clear.

With the overhead engine connected (``make test-top-prot-defect``), a defect
written into the LO status byte of port 0 moves the selector within these
times, from the last status read before the defect shows as declared to the
read that shows the move:

==============================================  =======  ==========
case                                            cycles   ODU4 frames
==============================================  =======  ==========
PM LCK, 1+1                                     159      0.30
PM AIS, 1+1                                     29       0.06
TCM3 AIS, SNC/P on TCM3                         99       0.19
TCM5 LTC, SNC/P on TCM5                         179      0.34
==============================================  =======  ==========

LO overhead engine
------------------

am_looh monitors and sources the PM and TCM1 to TCM6 overhead of every LO ODU.
It has two parts. Taps sit on the context streams and do the work that must
happen at the word rate: BIP-8, overhead capture and the rewrite of outgoing
words. One engine, shared by all taps, does everything that is counted in
frames: defects, persistence, counters, TTI and the overhead that the transmit
taps insert in the next frame. The engine keeps its state in SRAM and serves
each tributary at that tributary's own frame rate, so an ODU0 is served about
once every 84 ODU4 frames and an 80-slot ODUflex about once per ODU4 frame.

Taps
~~~~

==============  =============================================  ==========  ==========
tap             stream                                         jobs        rewrites
==============  =============================================  ==========  ==========
tx outer        words that am_gmx reads from the ingress       TX          source
                buffer (direct contexts)                                   levels
tx inner        AMP sub-tributary words inside am_amp          TX          source
                                                                           levels
rx outer p      demapped words of port p toward the egress     ROW2 to     no
                buffer (direct contexts)                       ROW4
rx inner p      AMP demux output of port p                     ROW2 to     no
                                                               ROW4
egress          egress words between am_pace and the AXI       none        sink TCM,
                output                                                     AIS, OCI,
                                                                           LCK
==============  =============================================  ==========  ==========

The outer taps and the egress stage are placed on the streams between units in
am_top. The tx outer tap ends in a register that holds the rewritten word and
stands in for the mapper's capture register, so every word reaches am_gmx one
cycle after am_amp returns it. The rx outer taps only watch their streams. The
egress stage is one register slice. The inner taps are in am_looh as well, on
the streams that am_amp shows them (see the AMP second stage).

Every tap keeps, per context, the word index inside the LO frame (set to 0 by
the frame-start flag, counting every word after it), a BIP-8 accumulator and
the BIP-8 of the frame before. A context whose tap has not yet seen a frame
start since it was enabled is not monitored and not rewritten. The transmit
taps also drop the position of a context when the ingress buffer drops its
words at a flush (a table flip that moves the context) or a recenter, which
the buffer signals on ``tbuf_looh_tx_restart``. The words that follow a flush
do not start a frame, so a tap that kept counting would write overhead bytes
into payload words. The tap takes the position again at the next frame start. BIP-8 covers
columns 8 to 3,824 of all four rows, so the tap masks bytes 0 to 6 of the
overhead lane of each row (word 0 lane 0, word 119 lane 2, word 239 lane 0,
word 358 lane 2).

The egress stage keeps the word index of each context in the same way, but its
stream can restart in the middle of a frame, and a wrong index would clear
payload bytes. A context therefore loses its frame position, and its sink
bytes pass unchanged until its next frame start, in these cases:

* Its selected port changes. The words after a switch come from the other
  port at another position, and the pacer may still hold words of the old
  port, so frame starts of the context are also ignored for the next 24 egress
  words of any context (twice the pacer's output queue and read latency).
* A word that is not a frame start is all ones. The pacer fills a failed
  context with ODU-AIS and cuts that frame short when buffered words return.
  An AIS frame from upstream thus also leaves egress unchanged.
* Its index passes the end of the frame without a frame start.
* The egress buffer drops its words at a flush or a recenter and raises
  ``tbuf_looh_egr_restart`` for it. A table flip that moves the context is the
  usual cause. Frame starts are then ignored for the next 24 egress words, as
  after a port change.

After a restart from the egress buffer, the stage takes a frame start only
from a flagged word that carries the FAS. A re-slot also drops words at the
far transmitter, and the receive framer keeps flagging frame starts on its
old flywheel until it declares LO frame loss, so those flags fall inside
payload. The stage takes the position again at the first flag of the new
phase, which comes once the framer has found it.

The maintenance overwrite (AIS, OCI and LCK) does not use the index. It keeps
bytes 0 to 6 of every word that carries the frame-start flag.

The egress stage takes EGR_MAINT at every word of the context that carries the
frame-start flag and keeps it for the words up to the next one, so a commanded
signal starts and ends at a LO frame boundary of the context on egress, as
TX_MAINT does toward the line. The flag is taken even while the context is
blind after a switch or a restart, because the overwrite needs no frame
position. The consequent ODU-AIS is not held back, since the copy it replaces
has already failed.

A receive tap sends three jobs per frame, at the overhead words of rows 2, 3
and 4. A transmit tap sends one job per frame, at the row 2 word, once the TTI
byte of that frame has gone out.

The transmit taps rewrite, for every level that is source or both:

* row 2 byte l with the prepared TTI byte of level l,
* row 3 byte l with the BIP-8 of the previous frame from its own accumulator,
* row 4 byte l with BEI, BDI and STAT 001.

With TX_MAINT set, every word of the context carries the OCI, LCK or AIS
pattern instead, except bytes 0 to 6 of word 0 (FAS, MFAS and the zero SM
columns). Nothing else in the frame changes, so a transparent level keeps its
bytes and its BIP-8 stays valid (the intermediate-node rule).

A transmit tap takes TX_MAINT at each frame start of the context and keeps it
for the rest of that frame, so a signal starts and ends at a frame boundary of
the ODU it replaces. For a direct context and a carrier this is the frame start
flag on the tx outer tap, and for a sub-tributary its own frame start on the tx
inner tap, whatever the carrier frame. Without the rule a carrier frame cut by
a signal could carry pattern bytes in its JC while its row 4 shows no
maintenance, and a sub-tributary word that straddles two carrier words could
leave half data, half pattern. The BIP-8 accumulators run over the words as
sent, so the first frame after a signal carries the BIP-8 of the last pattern
frame.

Jobs
~~~~

A job is 83 bits and is held in the tap's queue.

=========  ====  ============================================================
field      bits  meaning
=========  ====  ============================================================
ctx        7     context
kind       2     0 ROW2, 1 ROW3, 2 ROW4 (receive), 3 TX (transmit)
frame_ok   1     every word of the frame up to this one arrived in order,
                 with no context server failure
bip_ok     1     the previous frame was complete and frame_ok (ROW3 only)
mfas       8     MFAS of the frame (byte 3 of word 0)
bip        8     BIP-8 computed over the previous frame (ROW3 only)
bytes      56    bytes 0 to 6 of the overhead lane, level l in byte l
=========  ====  ============================================================

The type is ``am_looh_job_t`` in the package. All six taps are instances of
one module, ``am_looh_tap``.

Transmit lookup
~~~~~~~~~~~~~~~

A transmit tap looks up the prepared overhead of the context of its input
word in the cycle the word arrives (``am_looh_prep_t``): the enable bit, the
source mask, the maintenance command, the TTI byte and the status byte of each
level. The rewritten word is registered at the tap's output, so the lookup and
the rewrite have the whole cycle. When it inserts a row 4 word it reports the
context, and the BEI it sent is subtracted from that context's BEI
accumulators in the same cycle. The prepared table is in flops, see Memories.

Engine
~~~~~~

The engine serves the six job queues round-robin, one job at a time. A job
takes two cycles: a read slot, in which it reads its state row, TTI row and
counter row, and a write slot, in which it computes and writes them back. Every
RAM is therefore used once per slot and never read and written in the same
cycle, and two jobs of one context never overlap, so no forwarding is needed.
A register access that needs a RAM takes the next read slot instead of a job.

========  ================================================================
job       work
========  ================================================================
ROW2      TTI: compare the received SAPI and DAPI bytes with the expected
          ones and feed the TTI capture
ROW3      BIP-8: error count per sink level into the counter bank, and into
          the BEI accumulator when this port is the selected one
ROW4      status: raw defects, persistence, BEI counter, BDI for the source,
          defect state toward am_snc and the egress stage
TX        read the transmit TTI byte of each level for the next frame
========  ================================================================

Engine details:

* A frame with frame_ok clear is not monitored. Its defects and persistence
  counts are held and it adds nothing to any counter.
* BIP-8 errors of level l are the popcount of the received byte l of row 3
  XOR the computed BIP-8, judged only with bip_ok. They are not counted while
  IAE, AIS, OCI or LCK of that level is declared.
* BEI is bits 7:4 of the row 4 byte. 9 to 15 count as 0. BEI is not counted
  while BIAE of that level is declared.
* Raw defects per frame: BDI is bit 3 of the status byte. STAT 111 is AIS, 110
  OCI and 101 LCK. For TCM levels, STAT 000 is LTC, 010 is IAE and BEI 1011 is
  BIAE. TIM is the result of the last complete TTI window, when TIM_ENABLE of
  the level is set.
* TTI is compared over one window of 32 frames with MFAS mod 64 = 0 to 31, in
  MFAS order and all monitored. A window that breaks is dropped, and the TIM
  result stays as it was.
* A defect is declared after PERSIST_FRAMES consecutive monitored frames with
  the raw defect present, and cleared after as many without it. A setting of 0
  acts as 1.
* Only levels that are sink or both are monitored. Other levels show no
  defects and count nothing.
* The TTI capture takes row 2 byte l of every monitored frame of the chosen
  context and port, whatever the mode of level l, so a source-only or
  transparent level returns the TTI that the far end sends there.
* A disabled context makes no jobs, so the register block completes its
  capture itself. While the context of CAP_SEL is not enabled, every position
  counts as stored. Positions stored since the CAP_SEL write keep their bytes,
  and the others read 0, because the write clears the capture buffer. A
  capture therefore always completes for a context that exists, and software
  polling COMPLETE never waits forever. A context number without a context
  is the exception, and its capture never completes.

Consequent actions:

* The transmit status byte of a level that is source or both carries BDI and
  BEI from the same level's sink on the selected port. BDI is set on the
  level's declared AIS, OCI, LCK, LTC or TIM, and whenever the selected copy has
  a server failure. BEI takes the BIP-8 errors of each ROW3 job of the
  selected port. They accumulate, and each frame sends at most 8, so none is
  lost when the receive and transmit frames are not aligned.
* The egress stage sends ODU-AIS when the selected copy has a server failure
  or when, on the selected port, a sink PM has AIS, OCI, LCK or TIM declared
  or a sink TCM has TSF (AIS, OCI, LCK or LTC). EGR_MAINT sends AIS, OCI or
  LCK by command. The pattern covers every word except bytes 0 to 6 of the
  frame-start word.
* The egress stage clears the row 2, 3 and 4 bytes of every TCM level that is
  sink or both to zero, which is "no source TC". PM bytes are passed, because
  PM belongs to the path and the ODU switch may monitor it again.
* A client OCI or LCK frame keeps those bytes. The pattern replaced the whole
  ODU upstream, so the frame carries no TC overhead to terminate, and
  clearing it would send a frame that is neither the pattern nor a TC
  source's. The stage takes the pattern from bytes 7 to 31 of the frame-start
  word and follows each later word of the context against it, so a data
  frame that leaves the pattern is cleared from that word on. Once a sink
  level declares OCI or LCK, ODU-AIS replaces the frames in any case.

Signal fail toward the selectors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``looh_snc_sf[p][c]`` (``am_looh_sf_t``) is held in flops and updated by each
ROW4 job. ``pm_sf`` is PM AIS, OCI, LCK or TIM declared on a sink PM, and
``tcm_tsf[i-1]`` is AIS, OCI, LCK or LTC declared on a sink TCMi. Server
failure of a context copy is not repeated there. The selectors take it from
the demapper, as the egress stage does. The selected port comes back to
am_looh as ``snc_looh_sel_port``.

State and counters in SRAM
~~~~~~~~~~~~~~~~~~~~~~~~~~

The state row of a context and port is 245 bits. Per level it holds the eight
declared defects, a 3-bit persistence count per defect, the TIM result and the
running TTI mismatch. It also holds the MFAS of the last TTI byte compared and
whether the TTI window is intact.

Every state row has a valid bit in flops. Reset clears all of them, and setting
ENABLE of a context clears the bits of that context on both ports. A row whose
bit is clear reads as all zeros, and its first write sets the bit, so nothing
depends on RAM contents after reset or from an earlier use of the context.

The counters of a context, level and port are near-end BIP-8 errors and
far-end BEI, 32 bits each, wrapping. They sit in two banks. The engine adds to
the live bank, and ``pm_tick`` flips the banks. The bank that was live becomes
the readable snapshot, and the new live bank starts at zero. Each bank has a
valid bit per row in flops, cleared for the new live bank at the flip and for
both banks at reset. A row whose bit is clear reads as zero, and its first
update writes the increment. A job whose read slot is in the cycle of
``pm_tick`` counts in the new interval.

The transmit TTI and expected SAPI and DAPI are configuration, written by
software before it enables a context. They are not cleared by reset.

Queue depth
~~~~~~~~~~~

Each tap queue holds 256 jobs in one RAM, with a two-entry prefetch so the
arbiter always sees the head. The worst case is every context's frame aligned
on all six taps. Each receive tap then delivers one job per context, up to 80,
within 80 cycles, and the next row of those contexts comes at least 119 of
their words later. The engine serves each non-empty queue at least once in
every 12 cycles (six queues, two cycles per job), so a queue of 80 drains in
960 cycles, less than the 119 x 80 cycles between rows of an ODU0. A context
with n slots shares the line with at most 80 - n others, so it waits at most
12 x (81 - n) cycles, always less than one row of its own. A queue thus never
holds more than one row's jobs per context, 80 in all, and 256 leaves room for
three rows. An overflow cannot occur in a legal configuration. It is asserted,
drops the job, and sets a sticky status bit and IRQ bit 20.

The TX job of frame N is sent at its row 2 word, and the engine must write the
TTI bytes of frame N+1 before row 2 of that frame, 478 words later. The bound
above gives at most 960 cycles of wait, and a context that can reach row 2 in
fewer cycles than that has more than 40 slots and so waits at most 492 cycles.

Errors and counters
-------------------

Counters are 32 bits and wrap. Each has a live value and a snapshot. The
``pm_tick`` strobe copies every live counter into its snapshot and clears the
live counter in the same cycle. An event in that cycle counts in the new
interval. The interrupt is the OR of the masked sticky event bits. The register
map is in the interface document.

Counter banks
~~~~~~~~~~~~~

Counter arrays over 4,096 bits are held in ``am_cnt_sram``, a pair of counter
banks in one-port RAM. One bank counts the current interval (the live bank) and
the other holds the interval before (the snapshot). On ``flip`` the two swap, so
the copy that the register map describes is a change of roles and no counter
is moved.
The bank that becomes live is cleared without a sweep. A valid bitmap in flops
holds one bit per row and bank. Reset clears every bit, and ``flip`` clears the
bits of the bank that becomes live. A row whose bit is clear reads as zero, and
its first increment writes the increment itself. Nothing therefore depends on
the RAM contents after reset, and a count never returns two intervals later.

=================  ============================================================
parameter          meaning
=================  ============================================================
``ROWS``           rows per bank
``COUNTERS``       counters per row, ``COUNTERS`` x ``WIDTH`` at most 256
``WIDTH``          bits per counter (counters wrap)
``INC_W``          bits of each increment
``QUEUE_DEPTH``    entries of the increment queue, at least 2 (default 4)
=================  ============================================================

===================================  ====  =====================================================
port                                 dir   meaning
===================================  ====  =====================================================
``clk``, ``rst_n``                   in    clock and asynchronous reset
``flip``                             in    PM-interval strobe, one cycle
``live_bank``                        out   bank that counts the current interval
``inc_valid``                        in    increment request, no ready
``inc_snapshot``                     in    0 adds to the live bank, 1 to the snapshot
``inc_row[ROW_W-1:0]``               in    row of the request
``inc_amount[COUNTERS][INC_W]``      in    amount added to each counter of the row
``inc_space``                        out   the queue holds at most ``QUEUE_DEPTH`` - 2 entries
``rd_valid``                         in    read request, held until ``rd_ready``
``rd_ready``                         out   the read is served in this cycle
``rd_snapshot``                      in    0 reads the live bank, 1 the snapshot
``rd_row[ROW_W-1:0]``                in    row of the read
``rd_data_valid``                    out   read data, two cycles after ``rd_ready``
``rd_data[COUNTERS][WIDTH]``         out   the whole row
===================================  ====  =====================================================

``ROW_W`` is ``$clog2(ROWS)``. Row r of bank b is RAM word 2r+b. The RAM is one
64 x 256 macro when 2 x ``ROWS`` is at most 64, and otherwise as many 256 x 256
macros as the rows need.

An increment is a read-modify-write. Its row is read in one cycle and written
back two cycles later, and the cycle between can read the row of the next
request, so the RAM retires one request every two cycles (0.5 requests per
cycle). A request that finds its row still in flight takes the new value by
forwarding, so back-to-back requests to one row both count. Requests wait in
order in a queue of ``QUEUE_DEPTH`` entries. Each cycle the RAM serves a
write-back first, then a read that is allowed to go, then the head of the
queue.

The queue takes one request per cycle and never drops one, so the requesters
must keep within its rate. No request meets a full queue as long as every
window of n consecutive cycles brings at most n / 2 + ``QUEUE_DEPTH`` - 3
requests. Reads do not count against this, because a read is served only when
the queue is empty. A requester that can wait may instead issue at most one request a
cycle and only while ``inc_space`` is high, and then never meets a full queue
whatever its rate. A bound checker asserts that no request meets a full
queue.

A read is served only in a cycle with no write-back, an empty queue and no
increment request. It therefore returns the row with every increment requested
before that cycle, and none after it. A requester that keeps the queue busy
must pause while a read waits. ``inc_snapshot`` and ``rd_snapshot`` name the
bank after any ``flip`` of the same cycle, so a request or read in the flip
cycle already belongs to the new interval. ``flip`` drops the requests still
queued for the bank that becomes live, because that interval is no longer
visible anywhere.

Counters of am_csr
~~~~~~~~~~~~~~~~~~

The 48 port counters (3,072 bits with their snapshots) stay in flops. The five
counters of each of the 80 contexts (25,600 bits with their snapshots) are held
in one ``am_cnt_sram`` with 80 rows of five 32-bit counters, one context to a
row, in 160 words of one 256 x 256 macro. A row holds as many contexts as fit
in 256 bits, so with four counters per context it would hold two.

Context events arrive faster than the RAM can take them. The six sources
(ingress buffer, egress buffer, pacer, protection selectors and the JC errors
of both ports) can each name a different context in one cycle, and the RAM
retires one row every two cycles. Events are therefore first added to pending counts in flops, 4 bits
per counter, in two sets named by bank. An event adds to the set of the live
bank, or in a tick cycle to the set of the bank that becomes live.

* A drain picks, round robin, a row with a non-zero pending count, takes the
  counts of the whole row, clears them and sends them as one increment.
  Rows of the snapshot set go before rows of the live set. The drain issues
  only while ``inc_space`` is high, so the queue never overflows.
* At ``pm_tick`` the set of the bank that becomes live is cleared, together with
  any of its requests still in flight, because the interval it belongs to is
  replaced by the new snapshot.
* A register read waits for the RAM and returns the RAM counter plus the
  pending count of the same bank, both taken in the cycle in which the RAM
  serves the read. The drain stops while a read waits, so the queue empties and
  the read is served within a few cycles.

The drain visits every row of both sets within about 320 cycles. A pending
count holds up to 15 events, far more than one counter of one context sees in
that time. A buffer overflow or a pacer underflow is followed by a recenter and
a refill before the next one, a JC error comes at most once per multiframe and
port, and the selectors visit each context at most once every 160 cycles. Only reads of an empty egress buffer could come faster, if the pacer read
an empty context on most cycles. A bound checker asserts that no pending count
wraps.

Memories
--------

=================  ================================================================  =======================
user               contents                                                          macros
=================  ================================================================  =======================
am_tbuf x2         tributary data                                                    8 x 256x256 each
am_fecd x2         row delay line                                                    banked 64x256
am_gdm x2          payload delay line                                                2 x 256x256 each
am_csr             per-context counters, both banks                                  1 x 256x256 (160 words)
am_csr             context table, both banks, 160 x 74 bits                          1 x 256x256 (160 words)
am_looh            state rows, 160 x 245                                             1 x 256x256
am_looh            transmit TTI, 1280 rows of 4 bytes x 7 levels                     5 x 256x256
am_looh            expected SAPI/DAPI, 640 rows of 4 bytes x 7 levels                3 x 256x256
am_looh            counters, BIP-8 and BEI x 2 banks, 160 rows of 7 x 32 bits each   4 x 256x256
am_looh            job queues, 6 x 256 jobs                                          6 x 256x256
am_snc             selector settings and state, 80 x 147 bits                        1 x 256x256 (80 words)
=================  ================================================================  =======================

Everything under 4,096 bits is in flops. The arrays below are larger and are
in flops too, because their access forbids a one-port RAM:

* The prepared transmit overhead of am_looh (per context the TTI byte of 7
  levels, BDI and a 5-bit BEI account per level, 7,840 bits). The transmit tap
  reads it in the cycle its word arrives from the ingress buffer, the engine
  and the tap both update the BEI accumulators in one cycle, and the buffer
  read rate leaves no guaranteed free cycle for a one-port RAM.
* The table copies of am_amp (33 bits per context and bank, 5,280 bits). All 80
  contexts are searched at once to find the owner of a carrier slot.
* The carrier state of the AMP mux and of each demux (three leftover lanes and
  counters for each of the 20 carrier entries, about 4,300 bits) and the mux's
  queues of decided carrier words (8 per entry, about 4,800 bits). They are read
  and written in every cycle for different carriers. The head of each queue is
  also held in its own register, and every context keeps the read flag and
  sub-tributary of its entry's head (80 x 8 bits), so the mapper's request
  reaches the ingress buffer through a single 80-to-1 selection.
* The per-context state of each am_tbuf (80 x 124 bits, 9,920 bits) and its
  table copy (2 x 80 x 26 bits, 4,160 bits). The writers, the reader and the
  table walk each read and write a different context's row in the same cycle.
* The skew FIFO of each am_ltx (32 x 264 bits, 8,448 bits), which is written
  by the mapper and read by the line in the same cycle.
* The context table copies of am_gmx and of each am_gdm (2 x 80 x 48 bits,
  7,680 bits) and of am_pace (2 x 80 x 47 bits, 7,520 bits). The slot walk reads
  one entry in every cycle while table writes arrive, and the pacer compares
  every context's entry in both banks at once when the bank flips.

RAMs are reached only through ``am_ram_sp``, which maps a 256 x 256 or 64 x 256
array to the ASAP7 fakeram macro of that size and has a behavioural model for
simulation.
