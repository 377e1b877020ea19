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
* A receiver that sees a bad CRC or Cm > P keeps the previous Cm and counts a
  JC error.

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

An ODU2 or ODU3 tributary can be a carrier of lower-rate ODUs. Its OPU is
divided into word-interleaved 2.5G slots over its own multiframe (16 frames for
ODU3, 4 for ODU2), 477 words per slot per multiframe. A sub-tributary's
positions run in slot order. The first F positions are fixed stuff, then one NJO
and one PJO word, then data. JC (00 nominal, 01 NJO carries data, 11 PJO is
stuff, 10 never sent and read as 00) is sent three times in bits 1:0 of JC1 to
JC3 of the carrier frame whose index equals the sub-tributary's lowest slot. It
is majority-voted and governs the next carrier multiframe. Bit 7 of the carrier
multiframe byte is the carrier's table bank for the next multiframe.

======  =======  ==========  ===  ===============================
client  carrier  slots       F    nominal data per multiframe
======  =======  ==========  ===  ===============================
ODU1    ODU3     1 of 16     2    474 (needs 473.98)
ODU2    ODU3     4 of 16     3    1904 (needs 1903.93)
ODU1    ODU2     1 of 4      0    476 (needs 475.99)
======  =======  ==========  ===  ===============================

Only one AMP stage exists, so an ODU2 inside an ODU3 is always a leaf. The AMP
unit is not built yet.

Contexts and tables
-------------------

A context is one ODU that the block multiplexes: a direct GMP tributary (leaf or
carrier) or an AMP sub-tributary. Each carrier of s sub-tributaries takes at
least s+1 slots, so 80 contexts always suffice. The context number is the AXI
TDEST, 0 to 79. Ingress words with TDEST 80 to 127 are dropped and counted.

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
* A port in server failure releases its bank and follows the transmit bank.
  After it recovers it delivers no context words until 3 good frames have
  confirmed the announced bank and that bank is in force. A failed port
  therefore never blocks a later table change.
* A carrier flips at its own next multiframe boundary, also announced in band,
  under the same acceptance rule. An AMP demux emits a word only for a context
  whose parent, in that port's bank, is that carrier.

Management rules:

* After reset, software loads the same table into both banks before it enables
  any context.
* After each change has taken effect at both ends of the line, software copies
  the live table into the idle bank. Two chips that face each other then agree
  on both banks, so a far end that is reset and announces the other bank still
  selects the current table.
* The transmit bank in force is never written. Writes to it, and any table write
  while a switch is pending, are refused by the register block.

``am_csr`` broadcasts table writes, and each consumer keeps its own
double-buffered copy of the fields it needs.

Units and data flow
-------------------

::

   AXI-S in -> tbuf (ingress) -> gmx ----------------+--> ltx0 -> line 0 tx
                                                     +--> ltx1 -> line 1 tx
   line p rx -> lrx -> fecd -> ohm -> gdm --> select -> tbuf (egress) -> pace -> AXI-S out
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
am_pace    1          per-context rate loop, largest-lag-first scheduler,
                      egress AXI4-Stream
am_csr     1          AXI4-Lite registers, table broadcast, counters,
                      interrupt
am_amp     1          AMP mux and demux (not built yet)
am_looh    1          time-shared LO ODU overhead engine (not built yet)
am_snc     1          protection selectors, hold-off and WTR timers,
                      commands
=========  =========  ======================================================

am_gdm runs per port, because 1+1 and SNC/P need the status of the standby copy
of every tributary. The protection selectors of am_snc choose the copy that
each context takes to egress, and a change of that choice flushes only that
context's egress buffer.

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
* The first three output beats after reset carry index 0 with every alignment
  flag set and meaningless data.

The decoder advances on valid beats. Its data path is a fixed delay of at least
two rows, built from one-port RAM banks. One key-equation solver serves the 16
codewords of a row, pipelined across codewords, one Berlekamp-Massey iteration
per stage. Chien search and Forney values follow right behind it, so that the
root count is known before the codeword leaves the delay line.

A codeword is corrected only when the Berlekamp-Massey register length L is at
most 8 and L, the locator degree and the number of roots found are all equal.
Otherwise it is uncorrectable and passes unchanged, byte for byte. Checking L
matters: 9 errors taken from a weight-16 codeword give L = 8 with a degree-7
locator that has 7 roots, and correcting those would damage 7 good bytes. With
this rule the decoder reproduces a bounded-distance reference decoder on every
pattern.

am_ohm strips the FEC columns and emits 478 ODU4 words per frame. It terminates
SM and monitors the ODU4 PM and TCM levels. The port declares server failure on
LOS, LOF, LOM, an ODU4 AIS, OCI or LCK in PM, or TSF of a sink level. While it is
failed, its ODU4 words carry ODU4-AIS and the failure flag.

Monitoring details:

* A frame is monitored when its words 0 to 477 arrive in order with no OOF,
  LOF, OOM, LOM, LOS or index slip. In a frame that is not monitored, defect
  state and persistence counts are held and every count for that frame is zero.
* BIP-8 is judged only when the previous frame was monitored too.
* TTI is judged over a whole 64-frame multiframe that is monitored and in MFAS
  order. The result then passes through the same persistence as the other
  defects. A persistence setting of 0 acts as 1.
* PM AIS, OCI or LCK fails the port even when PM is transparent, but it shows in
  the status only when PM is a sink. TSF is AIS, OCI, LCK or LTC of any sink
  level.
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
LCK can be sent by command.

Tributary buffer
----------------

Each direction has 2,048 x 256 bits in eight one-port 256 x 256 banks, organised
as 512 pages of 4 words.

* Slot s owns pages 5s to 5s+4. A direct context owns the pages of its slots,
  linked as a ring that is used as a circular buffer, so 5n pages hold exactly
  20n words whatever the head and tail offsets.
* A carrier holds no pages. Its slots' pages are split among its
  sub-tributaries by carrier slot (9 pages per ODU1 in an ODU3, 38 per ODU2 in
  an ODU3, 10 per ODU1 in an ODU2).
* The other 112 pages form a pool. When a ring is full, a pool page is inserted
  behind the tail, and a context may hold at most 64 unread pool words. While
  its oldest pool page is partly read, that takes up to 17 pages.
  Each chain of inserted pool pages records how many ring words are older
  than it, and the head reads those first, so the order is kept at every head
  offset, also when head and tail share a page. A pool page leaves when the head has emptied it.
* Every word carries a frame-start tag.
* On overflow (ring full and no pool page allowed) the context drops the word,
  recenters at its next frame start and counts the event. Nothing else moves.

Bank conflicts are resolved by a staging queue per bank, with forwarding for
reads of staged words. The side that cannot wait wins its bank: the mapper's
reads on ingress, and the demapped writes of both ports on egress. The side that
can wait yields: ingress writes see ``ing_tready`` low for a bounded number of
cycles, and pacer reads are refused so that the scheduler picks again. Every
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

Mapper and demapper
-------------------

Both walk the 477 payload words of a frame, one per cycle. The slot gives the
context, the context's accumulator gives data or stuff, and per-context state is
read-modify-write with forwarding for back-to-back slots of one context.

* The mapper chooses Cm for multiframe i+1 during multiframe i from the buffer
  fill, keeping the fill near half the context's reservation.
* A context whose ingress has stopped (no word for GMX_CFG cycles) is sent as
  ODU-AIS at its nominal rate within two multiframes, with its own frame
  counter. It returns to data at a frame boundary.
* The demapper delineates each LO ODU by its FAS at lane 0 of a word every 478
  words (2 hits to lock, 5 misses to lose) and reports loss of LO frame as
  context server failure on that port.

Mapper and demapper details:

* A switch request is announced for one whole multiframe, and the bank flips at
  the boundary after that, so that every receiver can see 3 agreeing frames
  first. The flip therefore comes one or two boundaries after the request.
* The Cm loop aims at a fill of 10n words, half the reservation. Cm is the
  nominal value plus a quarter of the fill error, with the fraction carried from
  one multiframe to the next, and it is clamped to [0, P].
* A newly enabled context starts as ODU-AIS. It moves to data at the first
  frame-start word it reads once its fill has reached the target. While in AIS
  it drains any surplus at its own positions.
* The demapper reads the 80 stored JC values after the multiframe byte of frame
  79, once the next bank is settled, so the Cm reports to the pacer come as a
  burst at each multiframe end, at most one per cycle.
* A recovered port delivers again from a multiframe start, once its bank is
  confirmed and the context has a fresh Cm.
* While every word of the tracked LO frame has been ODU-AIS since its FAS, a
  FAS at any other word starts a new frame there at once. The mapper cuts its
  AIS frame short when it moves to data, and this keeps the start flag on the
  first data frame.

Egress pacer
------------

Each context has a fixed-point loop whose input is the words delivered per ODU4
multiframe (Cm of the selected port) plus its buffer fill, and whose output is a
credit added every cycle. Each cycle the scheduler sends the context with the
largest lag that has a word. The selection is pipelined over a few stages, each
candidate's lag and fill are corrected for the picks still in flight, and a
cycle stays idle rather than send a word that is not there.

* TREADY low holds the output word. Credits keep growing and the pacer catches
  up afterwards.
* A context restarts when its table entry changes at a flip (enable, slot
  count, first slot or nominal Cm) or when its selected port changes, because
  the egress buffer flushes it then. No context leaves the wait for its target
  fill in the 6 cycles after a flip or a port change, since the buffer applies
  the flush a few cycles after the pacer sees it.
* A context whose selected copy has failed and that has no buffered word is sent
  as ODU-AIS frames at its last known rate, so that a tributary whose two ports
  are both down still shows AIS downstream. Buffered words end the AIS at once,
  and the AIS frame in progress is cut short, because the egress buffer holds
  far less than one LO frame.
* After 200 ODU4 frames of settling, the egress word count of every context
  stays within 2 words of an ideal clock at its true rate.

Monitoring (LO levels not built yet)
------------------------------------

On every tributary and on the ODU4, PM and TCM1 to TCM6 are each set to source,
sink, both or transparent. A sink level detects BIP-8 errors, BEI, BDI, STAT,
TTI SAPI/DAPI mismatch, AIS, OCI and LCK, with persistence counted in that ODU's
own frames, and is cleared to zeros after termination. A source level is
rewritten, with BDI and BEI taken from the same level's sink on the selected
port. Because BIP-8 covers only columns 8 to 3,824, rewriting overhead never
disturbs another level's BIP-8, which is the intermediate-node rule. For the
ODU4 this is done by am_ohm and am_ltx. For the LO ODUs it is the job of the
overhead engine am_looh, which is not built yet.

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
  ``tcm_tsf`` bit of the configured TCM level for SNC/P. The engine is not
  built yet, so the top ties this input to zero.

The copy that a context selects is reported as failed to the pacer and to
CTX_SF straight from these flops, without hold-off, so that the pacer can
start ODU-AIS at once when both copies are down.

Sweep
~~~~~

One pipeline serves the 80 selectors in turn, one context per cycle. It visits
context 0 in the first cycle after reset and every context once per 80 cycles.

=====  ==============================================================
Stage  Work
=====  ==============================================================
S0     Context counter, frame tick of the round
S1     Read the context's state, timers, registers and raw defects
S2     Hold-off and WTR timers, request priority, command drop
S3     Write back the state, move the selector, raise the event
=====  ==============================================================

The write-back of a context lands two cycles after its read and 78 cycles
before its next read, so the pipeline needs no forwarding. A port failure that
fails all 80 contexts in one cycle moves all of them within one round, so the
worst switch time is 83 cycles after the defect reaches am_snc, against 3 ODU4
frames (1,576 cycles) allowed. S2 holds two 24-bit decrements and a 30-bit
decrement in parallel, then a priority chain of seven terms, which fits the
2.22 ns period. The read in S1 is an 80-to-1 multiplexer of about 160 bits.

Timers count frame ticks. A tick is the ODU4 frame start of the transmit
timebase, taken at the top as the mapper's word with index 0
(``gmx_ltx_valid`` and ``gmx_ltx_word.index == 0``). Ticks are at least 478
cycles apart, so a round of 80 cycles sees at most one. The tick is latched
when context 0 enters S0 and is applied to every context of that round, which
counts each tick exactly once per context. While no transmitter pulls from the
mapper the ticks stop and the timers hold.

The command of a context has two writers: the register write from am_csr and
the drop of a manual switch decided in S2. A register write wins a conflict in
the same cycle. A drop clears the command only while it still equals the value
that S1 read, so a command written between the read and the write-back is
never lost.

Registers and state
~~~~~~~~~~~~~~~~~~~

am_csr decodes the window 0x6000 to 0x6FFF and hands am_snc each write as a
word address and data. Reads go through a multiplexer inside am_snc that the
read pipeline of am_csr registers, except the switch counters, which am_csr
keeps in its own per-context counter scheme as column 4. Every switch is one
event, and as only one context is visited per cycle, one source per counter is
enough.

All state is in flops, and no array reaches 4,096 bits.

=====================  ==========================  ======
array                  per context                 bits
=====================  ==========================  ======
hold-off counters      2 x 24                      3,840
WTR counters           30                          2,400
WTR setting            30                          2,400
hold-off setting       24                          1,920
state                  11 (selected, request, SF,    880
                       defects, hold-off flags)
configuration          5                             400
command                3                             240
raw defects            2                             160
=====================  ==========================  ======

Reset clears every selector to working with no request, and the registers to
their reset values. After reset the selectors are visited in order from
context 0, so the first visit of every context takes place within 83 cycles.

Switching
~~~~~~~~~

``snc_sel_port`` goes to the egress buffer and to the pacer. The buffer flushes
a context whose bit changes and then takes that context's words from the new
port only, so the frame-start flags on egress are those of the new port's
frames. The pacer restarts the context at its target fill and ignores the Cm of
the other port. Both handle any number of changed bits in one cycle, although
am_snc changes at most one per cycle. No other context's pointers move.

Measured in the unit testbench (``make test-snc-timing``), from the cycle the
defect reaches am_snc to the move of the last selector:

==========================================  =======  ==========
case                                        cycles   ODU4 frames
==========================================  =======  ==========
port failure, all 80 contexts               83       0.158
LO frame loss, one context                  80       0.152
PM defect, one context, 1+1                 73       0.139
TCM defect, one context, SNC/P              68       0.129
==========================================  =======  ==========

Errors and counters
-------------------

Counters are 32 bits and wrap. Each has a live value and a snapshot. The
``pm_tick`` strobe copies every live counter into its snapshot and clears the
live counter in the same cycle. An event in that cycle counts in the new
interval. The interrupt is the OR of the masked sticky event bits. The register
map is in the interface document.

Memories
--------

=================  ======================================  =======================
user               contents                                 macros
=================  ======================================  =======================
am_tbuf x2         tributary data                           8 x 256x256 each
am_fecd x2         row delay line                           banked 64x256
=================  ======================================  =======================

Everything under 4,096 bits is in flops. RAMs are reached only through
``am_ram_sp``, which maps a 256 x 256 or 64 x 256 array to the ASAP7 fakeram
macro of that size and has a behavioural model for simulation.
