Allemande-MXP interface
=======================

Allemande-MXP has one clock (``clk``, 450 MHz) and one active-low asynchronous
reset (``rst_n``), which is synchronized inside the block. There is no other
clock domain, so a reset always resets the whole block. Every output is driven
from a known value during reset, and no port accepts a transfer while the block
is in reset: ``ing_tready``, ``s_axil_awready``, ``s_axil_wready`` and
``s_axil_arready`` are low. A transfer offered in the first cycle after reset
ends is accepted normally.

Ports
-----

================================  =====  ===================================================
Signal                            Dir    Description
================================  =====  ===================================================
``clk``                           in     Clock, 450 MHz
``rst_n``                         in     Asynchronous reset, active low
``rx0_data[255:0]``               in     Line 0 receive word from the SerDes gearbox
``rx0_valid``                     in     Line 0 receive word valid
``tx0_data[255:0]``               out    Line 0 transmit word to the SerDes gearbox
``tx0_valid``                     out    Line 0 transmit word valid
``tx0_ready``                     in     Line 0 gearbox ready
``rx1_*``, ``tx1_*``              \-     Line 1, same as line 0
``ing_tdata[255:0]``              in     LO ODU ingress word
``ing_tvalid``                    in     Ingress valid
``ing_tready``                    out    Ingress ready
``ing_tdest[6:0]``                in     Ingress context number
``ing_tuser``                     in     Ingress frame start (word 0 of a LO ODU frame)
``egr_tdata[255:0]``              out    LO ODU egress word
``egr_tvalid``                    out    Egress valid
``egr_tready``                    in     Egress ready
``egr_tdest[6:0]``                out    Egress context number
``egr_tuser``                     out    Egress frame start, from the selected port's framer
``s_axil_*``                      \-     AXI4-Lite slave, 16-bit address, 32-bit data
``irq``                           out    Interrupt, level, active high
``pm_tick``                       in     PM interval strobe, one cycle
================================  =====  ===================================================

Line ports
~~~~~~~~~~

A line port carries one 256-bit word per valid beat. Bit 255 is the first bit
on the line. The receive side takes a word in every cycle where ``rxN_valid``
is high and has no ready, because the gearbox cannot wait. The receiver finds
the frame at any bit offset of the word. ``rxN_valid`` held low for more than
``LRX_LOS_CYCLES`` consecutive cycles declares LOS.

A port that has been in server failure for 956 consecutive cycles or more
writes no word toward egress that it received before the failure. After a loss
of signal the port therefore resumes with words received after its return, and
a context selected on it resumes within the bounds given under Switching.

A received frame in which neither the FAS nor the MFAS matches under the
alignment in force is a missed frame. This is how a far end that restarts at a
new frame phase first shows, some frames before the port declares OOF or server
failure. A missed frame is not demapped, and neither is the frame before it,
in which the restart may have happened. For every context of the port:

* no word of the missed frame or of the frame before it is written toward
  egress, so no word of another stream reaches ``egr_tdata``;
* the context's copy on that port has its raw defect set from the first word of
  the missed frame, as for a server failure of the port (SF_W or SF_P in
  SNC_STATUS after hold-off, and the CTX_SFn bit when that port is selected);
* the defect stays set until the port has locked its bank on 3 good frames and
  the context has a fresh Cm at a multiframe start, as after a server failure.

The words that are not delivered are replaced at egress only as the pacer's
rule for a failed copy allows: the context's buffered words leave first, then
ODU-AIS follows while the copy stays failed. A frame with only its FAS or only
its MFAS errored is not a missed frame and is demapped as usual. LRX_STATUS does
not show missed frames.

One case is not covered. When the first frame after a far-end restart has an
MFAS that matches by chance (1 frame in 256), it is not a missed frame, and the
words of the new stream in the frame where the restart happened can reach
egress, up to one frame's worth on the contexts of that port.

The transmit side is valid/ready. A word is transferred when ``txN_valid`` and
``txN_ready`` are both high, and ``txN_data`` holds while ``txN_valid`` is high
and ``txN_ready`` is low. A port whose ready has been low for more than 64
cycles stops pulling from the multiplexer. The other port carries on without
loss, and the stalled port later counts an overrun and recenters its skew FIFO
on its own.

While the ready of one port is low and the other port pulls, the stalled port
falls behind the other line, and it keeps that lag after its ready returns,
because both lines then run at the same rate. Its skew FIFO overruns, and the
port recenters, when the lag reaches about 26 words. Neither port lags after
reset, so from then on a stall of one port of up to 27 cycles costs nothing
and one of 31 cycles or more overruns. The stalls of one port add up,
less those of the other port. A recenter starts the port with a new lag, set by
the fill of its FIFO when its first frame starts, so these two figures hold
only until a port recenters. When both ports hold ready low together neither
falls behind, and a common stall of up to 64 cycles loses nothing.

A port whose ``TXn_EN`` bit is cleared stops pulling at once, empties its skew
FIFO and counts one transmit overrun, which sets its IRQ_STATUS bit. The other
port carries on without loss. While the bit is clear the port sends no valid
beats. The beats already in its pipeline are still offered, so the OTU4 frame
in progress is cut short, and ``txN_valid`` then stays low. When the bit is set
again the port recenters. It stores from the next word with index 0 and starts
a new OTU4 frame once it holds 8 words.

Both transmit gearboxes must be frequency-locked to one reference.

LO ODU streams
~~~~~~~~~~~~~~

Ingress and egress follow the AXI4-Stream rules. A word is transferred in a
cycle where ``tvalid`` and ``tready`` are both high. Once ``tvalid`` is high it
stays high, with ``tdata``, ``tdest`` and ``tuser`` unchanged, until the
transfer happens. Each word is 32 bytes of one LO ODU frame (478 words per
frame) with byte 0 in bits 255:248. ``tdest`` is the context number 0 to 79 and
``tuser`` marks word 0 of a frame.

On ingress, words with ``tdest`` 80 to 127 are accepted and dropped. They set
the ingress overflow bit of IRQ_STATUS and count in no context counter. Words
for a context that has no pages in the ingress buffer are accepted and dropped
as well, with no event and no count. Such a context has ENABLE clear, is a
carrier, or is a sub-tributary with a faulty entry (see Slot and context
tables).
``ing_tready`` drops only while a bank queue of the ingress buffer is full,
never because one context is full. A context whose buffer overflows loses its
own words, is recentered at its next frame start and counts the event.

A sub-tributary is carried unchanged across a table switch when its own
entry, its carrier's entry and its carrier's ODU4 slots are the same in both
banks, CM_NOMINAL aside (the specification, AMP second stage, Carrier
tables, gives the fields). It keeps running through the switch. Every other
sub-tributary restarts at the switch, including one that is re-slotted inside
its carrier and every sub-tributary of a carrier that moves or changes kind,
slot count or first slot. A carrier whose only change is CM_NOMINAL keeps its
sub-tributaries running.

The words of a sub-tributary that its carrier does not carry yet are also
accepted and dropped, with no event and no count. A sub-tributary added at a
table switch, moved there from another carrier or from a direct context, or
restarted there under the same carrier, drops its words until its carrier
shows the new bank in TX_BANK of CARRIER_STATUS, one or two carrier
multiframes after TX_BANK of TABLE_CTRL flips, and for at most C + 2 cycles
(82 in the full build) after that. Its client can therefore start at the
SWITCH write. On the line the sub-tributary is sent as ODU-AIS until its
buffer holds its target fill, and from its next frame start on it carries
every word in order.

A context that leaves its carrier at a table switch (made direct, moved to
another carrier, removed or restarted) is no longer carried by the old carrier
from the ODU4 flip on, although that carrier shows the old bank in TX_BANK for
one or two more carrier multiframes. Nothing is read from the context's new
ring for the old carrier. Its positions in the old carrier carry all-zero
words, except data positions decided just before the flip, which carry
all-ones words. On receive, the old carrier's demux emits none of its words
from the port's ODU4 flip on. A context made direct also gets no Cm and no
copy failure from the demux after that flip.

The egress buffer never holds back the words demapped from either port. A
word whose bank queue in the egress buffer is full is dropped, and its context
takes this as an overflow. The context loses the word, is recentered at its
next frame start and counts one egress overflow in its own counter. When words
of both ports meet on one bank in the same cycle, the word of port 0 is placed
first.

On egress, ``tuser`` follows the LO frame delineation of the selected port.
While that port is in frame for the context, the flag marks the word where the
FAS is due, also when the FAS is errored, until the port declares LO frame loss
at the fifth errored FAS. After a port defect the flag comes back at the first
FAS found.

On egress, each context leaves at its own rate, which the pacer recovers
from the Cm of the selected port and from the fill of the egress buffer. The
egress stream honours ``egr_tready`` stalls of any length. Words are held
while ``egr_tready`` is low, and a context that fell behind catches up
afterwards at up to one word per cycle.

A stall no longer than the egress buffer absorbs (T_max in the specification,
section Egress pacer, Egress stalls) costs no word: no context overflows,
underflows or recenters, and every context returns within 2 words of its
ideal clock. A longer stall overflows each context whose margin runs out.
At each overflow such a context loses words up to its next frame start, where
it restarts, and it counts its egress overflows and at least one egress
underflow in its own counters. Every word it delivers is still a word of its
own stream, in order, and it moves forward only to a frame start.

Egress pacing
~~~~~~~~~~~~~

Each context has a credit that grows every cycle by its rate and falls by
one for each word sent. The pacer sends, in each cycle, the context with the
largest credit that has at least one word of credit and one word in the
buffer, and stays idle when none has. The rate is the sum of two terms:

* Cm divided by the multiframe period, which the pacer measures from the
  spacing of each context's Cm arrivals. A Cm that arrives while the selected
  copy of the context has failed, and the first Cm after a restart of the
  context or after such a failure, are not a measure of the spacing. Until
  the first Cm arrives, the nominal Cm of the context table is used. For an AMP sub-tributary the Cm is
  the number of words the demux delivered in the port's last ODU4 multiframe.
  A Cm below half the nominal Cm (for example Cm 0 from a far end whose tables
  are not loaded yet) leaves the rate as it was.
* A fill term of 2^-12 words per cycle for each word that the buffer holds
  above its target, less the whole words of credit above 3, which are owed
  already. The target is 8 words per slot (SLOT_COUNT), and never less than 8
  words.

These rules give the following behaviour at the egress port:

* A context starts, and restarts after a recenter, only once its buffer holds
  its target fill.
* After 200 ODU4 frames of settling, the egress word count of every context
  stays within 2 words of an ideal clock at the true rate of the tributary,
  while ``egr_tready`` is high.
* A context whose credit reaches 4 words while its buffer is empty, and whose
  selected copy is not failed, counts an egress underflow, is recentered and
  waits for its target fill again.
* A context whose last Cm was below half its nominal Cm is treated as if its
  selected copy had failed, until a Cm of at least half the nominal arrives or
  the context restarts at a bank switch. A context that is added again
  therefore starts like a new one, whatever Cm it had before its removal.
* A context whose selected copy has failed and whose buffer is empty is sent
  as ODU-AIS frames at its last rate, with FAS and a running MFAS in row 1
  columns 1 to 4, zeros in columns 5 to 7 and all-ones elsewhere. It returns
  to data as soon as the buffer holds its target fill, whether or not the copy
  is still marked failed. The AIS frame in progress is then cut short, because
  the egress buffer holds far less than one LO ODU frame.
* While ``egr_tready`` is high, an enabled context that has sent its first
  word is never idle on egress (neither data nor ODU-AIS) for longer than
  2 x F x 42,038 / Cm + 1,052 cycles, with F its target fill in words and Cm
  its nominal Cm. That is twice the time of the target fill at the nominal rate
  plus two ODU4 frames, 2,534 cycles for an ODU0.
* A change of the selected port of a context, or a change of its context
  entry or of any of its slots at a bank switch, recenters that context only.
  A sub-tributary is also recentered when its carrier changes at the switch
  (moved to other ODU4 slots, its entry changed other than CM_NOMINAL, or
  made or unmade a carrier), although the sub-tributary's own entry is
  unchanged.
* The Cm of the copy that is not selected is ignored.

Management
~~~~~~~~~~

The management port is AXI4-Lite with a 16-bit byte address and 32-bit data.
The write and read channels are independent and each holds one transaction at
a time. The address and data of a write may arrive in either order. A read
returns its data on the third rising edge after its address handshake, except
a read of a per-context counter (0x4000 to 0x5FFF and SNC_SWITCHES), which
waits for a RAM and returns its data between the 6th and the 16th rising edge,
a read of the other selector registers (0x6000 to 0x6FFF), which waits for the
selector RAM and returns its data between the 7th and the 22nd rising edge, and
a read of the LO overhead window (see below). A write to the selector registers
of contexts 0 to 79 is answered only after it has been handed to the selectors.
Its response is raised between the 2nd and the 18th rising edge after the later
of its address and data handshakes, and it is later than the 2nd edge only while
the previous selector write still waits for its slot.
For contexts C to 127 (see Builds with fewer contexts) the counter and selector
windows return 0 on the third rising edge, as other unmapped addresses do.
Every latency in this paragraph, and those given for the LO overhead window,
counts the rising edges after the edge of the handshake up to the edge at which
RVALID or BVALID rises. A read that does not wait therefore raises RVALID at the
third edge.

* A register is written only when all four ``wstrb`` bits are set. Otherwise
  the write is ignored with an OKAY response.
* Reads of unmapped addresses return 0 with OKAY, and writes to unmapped or
  read-only addresses are ignored with OKAY.
* A table write that is refused (see below) returns SLVERR and changes
  nothing.
* ``irq`` is the OR of the IRQ_STATUS bits enabled in IRQ_MASK.

Register map
------------

All registers are 32 bits at byte addresses. Access types are RO (read only),
RW (read and write), W1C (write one to clear) and WO (write only, reads as 0).
Fields not listed read as 0 and ignore writes.

Global registers
~~~~~~~~~~~~~~~~

============  ================  ======  ============================================
Address       Name              Access  Fields
============  ================  ======  ============================================
0x0000        ID                RO      0x414D5850
0x0004        VERSION           RO      0x00010000
0x0008        CTRL              RW      bit 0 TX0_EN, bit 1 TX1_EN (reset 1, 1)
0x0010        IRQ_STATUS        W1C     sticky event bits, see below (reset 0)
0x0014        IRQ_MASK          RW      bits 20:0, 1 enables the bit into ``irq`` (reset 0)
0x0020        TABLE_CTRL        mixed   see below
0x0030        GMX_CFG           RW      bits 15:0 AIS_IDLE_CYCLES (reset 4096)
0x0050        CTX_SF0           RO      bit c, the selected copy of context c is failed, c = 0..31
0x0054        CTX_SF1           RO      contexts 32..63
0x0058        CTX_SF2           RO      bits 15:0, contexts 64..79
============  ================  ======  ============================================

AIS_IDLE_CYCLES is the number of cycles that a context's ingress buffer must
stay empty before the context is sent as ODU-AIS. Every value from 0 to 65,535
applies, and with 0 a context turns to ODU-AIS as soon as its buffer runs
empty. The egress copy of each context is chosen by its protection selector
(see below), and CTX_SFn shows the raw defect of the port that is selected.
Addresses 0x0040 to 0x0048 are not mapped.

IRQ_STATUS bits are set by the event and stay set until software writes 1 to
them. A level condition (LOF, LOM, LOS) sets its bit when it is declared, and
server-fail sets its bit on both edges.

======  ==================================================
Bit     Event
======  ==================================================
0, 1    LOF declared, port 0, port 1
2, 3    LOM declared, port 0, port 1
4, 5    LOS declared, port 0, port 1
6, 7    Server-fail change, port 0, port 1
8       Ingress buffer overflow (any context)
9       Egress buffer overflow (any context)
10      JC error (either port)
11, 12  FEC uncorrectable codeword, port 0, port 1
13, 14  Line transmit underrun or overrun, port 0, port 1
15      Transmit table switch done
16      PM tick
17      Protection switch (the selected port of any context changed)
18      AMP event (see the AMP registers)
19      LO defect declared or cleared (any context)
20      LO job queue overflow
======  ==================================================

TABLE_CTRL controls the double-buffered slot and context tables.

=====  ==============  ======  ====================================================
Bit    Name            Access  Description
=====  ==============  ======  ====================================================
0      SWITCH          WO      Write 1 to request a transmit table switch
4      WBANK           RW      Bank that the table windows write and read (reset 0)
8      TX_BANK         RO      Transmit bank in force
9      SWITCH_PENDING  RO      A switch is requested and not yet done
10     P0_BANK         RO      Bank of the words that receive port 0 demaps
11     P0_LOCKED       RO      Port 0 has accepted an announced bank
12     P1_BANK         RO      Bank of the words that receive port 1 demaps
13     P1_LOCKED       RO      Port 1 has accepted an announced bank
=====  ==============  ======  ====================================================

The transmit side flips to the other bank at its next multiframe boundary after
SWITCH. Each receive port follows the bank announced in band, whatever
TABLE_CTRL holds. Software must not rewrite a bank that a receive port or an
AMP carrier of the new bank still uses.

P0_BANK and P1_BANK change when the first word of the new multiframe leaves the
demapper of the port, about one frame after the received boundary. The old bank
can be rewritten once both ports show the new bank, whether or not they are
locked, and every context that is an AMP carrier in the new bank shows the new
bank in TX_BANK of CARRIER_STATUS and in Pn_BANK on each port where Pn_LOCKED
is set. A context that is a carrier only in the old bank keeps showing that
bank until the old bank is rewritten, and does not hold up the rewrite. The
carriers must be checked at least 2 carrier multiframes of the old format, at
the carrier's new rate, after both ports show the new bank, which is up to
about 390 us for an ODU3 made an ODU2. A port in server failure shows the
transmit bank and is not locked, and after it recovers it shows that bank
until it has locked. An unlocked port delivers no word, so a port that stays
down never stops a rewrite.

A receive port takes a bank that the far end announces even while this chip is
still writing it, and no register stops that. The order in which two chips
that face each other must make a change is given in the specification
(Contexts and tables).

The egress buffer and the pacer work with the transmit bank in force. Words
that a receive port demaps for a context that this bank does not hold are
therefore dropped, without a count, until this chip switches as well.

Slot and context tables
~~~~~~~~~~~~~~~~~~~~~~~

The table windows write and read bank WBANK. A write to a window is refused
with SLVERR while WBANK equals TX_BANK or while SWITCH_PENDING is set.

==============================  ======  ===========================================
Address                         Access  Fields
==============================  ======  ===========================================
0x1000 + 4s, s = 0..79          RW      Slot s: bit 7 VALID, bits 6:0 CTX
0x2000 + 16c, c = 0..79         RW      Context c CFG0
0x2004 + 16c                    RW      Context c CFG1: bits 15:0 CARRIER_SLOTS
0x2008 + 16c                    RW      Context c CM_NOMINAL, UQ16.16 words per multiframe
==============================  ======  ===========================================

CFG0 holds bit 0 ENABLE, bits 3:1 KIND (0 ODU0, 1 ODU1, 2 ODU2, 3 ODU2e,
4 ODU3, 5 ODUflex), bit 4 SUB, bits 14:8 PARENT, bits 22:16 SLOT_COUNT and
bits 30:24 FIRST_SLOT. Every table register resets to 0 in both banks.

CM_NOMINAL is the nominal rate of the client in 32-byte words per ODU4
multiframe of 80 frames (93.416 us). Software writes the value of the table
below, or for an ODUflex its bit rate in Gbit/s times 364.905, and both ends
of a link hold the same value. The mapper uses it as the base of its Cm and
as the rate of ODU-AIS, and the pacer uses it as the rate of a context until
its first Cm and as the floor below which a received Cm is not a rate.
An AMP carrier whose CM_NOMINAL or SLOT_COUNT changes at a switch sends a Cm
near its new nominal from the first multiframe of the new bank (see the
specification, AMP second stage, Carrier rate).

=========  =========  ==========
Client     Words      CM_NOMINAL
=========  =========  ==========
ODU0       454.00     0x01C60000
ODU1       911.82     0x038FD1EC
ODU2       3,662.65   0x0E4EA666
ODU2e      3,794.84   0x0ED2D70A
ODU3       14,712.68  0x3978AE14
=========  =========  ==========

A value that does not match the client is not refused, and it has these
effects at the pacer of the receiving end:

* A value above the true Cm makes the context run too fast until its first
  Cm, so it can underflow and recenter several times in that first
  multiframe.
* A value more than twice the true Cm makes every received Cm fall below the
  floor. The context then keeps the nominal rate. It is sent as ODU-AIS while
  its buffer is empty and its data leaves in bursts at the nominal rate, for as
  long as the value stays wrong.
* A value below the true Cm makes the context run too slow until its first
  Cm, and its fill grows in that time.

At the mapper, the Cm of a context moves from CM_NOMINAL only by a quarter
of its fill error (see the specification, section Mapper and demapper), so
a client far enough from the value runs its ingress buffer empty or full.

An accepted write to any word of a slot or context entry sends the whole
updated entry to every unit that keeps a copy, one cycle after the write.

A sub-tributary entry has ENABLE and SUB set and names its carrier in PARENT.
FIRST_SLOT, SLOT_COUNT and CARRIER_SLOTS give its carrier slots. An ODU1 takes
one carrier slot, below 4 in an ODU2 carrier and below 16 in an ODU3 carrier.
An ODU2 takes four, only in an ODU3 carrier and from FIRST_SLOT 0, 4, 8 or 12.
Two sub-tributaries of one carrier must not share a carrier slot, and
CARRIER_SLOTS must match FIRST_SLOT and KIND. The block checks neither rule.

An entry with one of the faults below in the bank in force is faulty. Neither
tributary buffer gives it pages, and the AMP mux and demux never carry it, so
its ingress words are accepted and dropped, the line carries none of its words
and egress sends none. A faulty entry makes its parent a carrier only where
the parent is an enabled, direct ODU2 or ODU3, as a correct entry would. No
counter or IRQ_STATUS bit shows the fault.

==========================================  ==================================================
Fault of the sub-tributary entry            Outcome on the line
==========================================  ==================================================
PARENT at or above C                        Never carried
Parent with ENABLE clear                    Never carried
Parent not a direct ODU2 or ODU3            Never carried. The context that PARENT names keeps
                                            its own pages and is mapped, demapped and sent to
                                            egress as its own tributary
KIND or FIRST_SLOT does not fit the parent  Never carried. Its CARRIER_SLOTS carry all-zero
                                            words, as slots that no sub-tributary owns
==========================================  ==================================================

Per-port registers
~~~~~~~~~~~~~~~~~~

Port p has its registers at 0x0400 + 0x200p.

=====================  ================  ======  =================================================
Offset                 Name              Access  Fields
=====================  ================  ======  =================================================
0x000                  LRX_STATUS        RO      bit 0 OOF, 1 LOF, 2 OOM, 3 LOM, 4 LOS, bits 15:8 OFFSET
0x004                  LRX_LOF_FRAMES    RW      bits 15:0 (reset 2568)
0x008                  LRX_LOM_FRAMES    RW      bits 15:0 (reset 2568)
0x00C                  LRX_LOS_CYCLES    RW      bits 15:0 (reset 4096)
0x010                  LTX_CTRL          RW      bits 1:0 MAINT, 0 none, 1 AIS, 2 OCI, 3 LCK (reset 0)
0x014                  LEVEL_MODE        RW      bits 13:0, 2 bits per level (reset 0x0003)
0x018                  OHM_CFG           RW      bits 7:0 PERSIST_FRAMES (reset 3), bits 15:8 TIM_ENABLE (reset 0)
0x01C                  LTX_STAT          RW      bits 20:0, 3 bits per level (reset 0x000001)
0x020                  OHM_STATUS        RO      bit 0 SERVER_FAIL, bits 15:8 SM defects
0x024 + 4l, l = 0..6   LEVEL_STATUS      RO      bit 8 ACTIVE, bits 7:0 defects of level l
0x040                  FECD_CFG          RW      bit 0 BYPASS (reset 0)
0x080 + 4k, k = 0..24  counter snapshot  RO      counter k at the last ``pm_tick``
0x180 + 4k, k = 0..24  counter live      RO      counter k in the current interval
=====================  ================  ======  =================================================

OFFSET is the number of bits that precede the first FAS bit in its word,
counted from bit 255.

Both ports leave reset in OOF, LOF, OOM and LOM, so LRX_STATUS reads 0x000F and
IRQ_STATUS bits 0 to 3 are set right after reset. A port declares server
failure once its first received beats have passed the decoder, or at LOS, and
stays in server failure until in frame and in multiframe have persisted for
LRX_LOF_FRAMES and LRX_LOM_FRAMES frames and the delay below has passed.

A change of LOF or LOM in LRX_STATUS that changes the line failure reaches
SERVER_FAIL after the delay of the decoder, at most 258 received beats plus 7
cycles, and sets the IRQ_STATUS bit of the port one cycle later. On a line that
delivers beats at the nominal rate this is at most 274 cycles.

Level l is PM for l = 0 and TCMl otherwise. LEVEL_MODE holds level l in bits
2l+1:2l (0 transparent, 1 source, 2 sink, 3 both) and LTX_STAT holds the
transmitted STAT of level l in bits 3l+2:3l. TIM_ENABLE bit 8 enables SM TIM
and bit 9+l enables TIM of level l. A defect byte holds, from bit 7 down: TIM,
BDI, AIS, OCI, LCK, LTC, IAE and BIAE.

A write to MAINT takes effect at the first ODU4 frame that port p starts after
the write, and the frame in progress is sent to its end under the old value.
Every ODU4 frame on the line therefore carries the pattern (0xFF, 0x66 or
0x55) in every ODU byte except row 1 columns 1 to 7, or is not touched by it.
The ODU4 source levels are not inserted into a pattern frame, and the first
frame after the signal carries them again, with the BIP-8 of the last pattern
frame as sent.

====  ===============================  ====  ===============================
k     Counter                          k     Counter
====  ===============================  ====  ===============================
0     FEC corrected bytes              13    PM BEI
1     FEC bits corrected from 1 to 0   14    TCM1 BEI
2     FEC bits corrected from 0 to 1   15    TCM2 BEI
3     FEC uncorrectable codewords      16    TCM3 BEI
4     SM BIP-8 errors                  17    TCM4 BEI
5     SM BEI                           18    TCM5 BEI
6     PM BIP-8 errors                  19    TCM6 BEI
7     TCM1 BIP-8 errors                20    Line transmit underruns
8     TCM2 BIP-8 errors                21    Line transmit overruns
9     TCM3 BIP-8 errors                22    OOF entries
10    TCM4 BIP-8 errors                23    JC errors
11    TCM5 BIP-8 errors                24    Corrected JC
12    TCM6 BIP-8 errors
====  ===============================  ====  ===============================

A port checks the JC of every enabled direct context once per multiframe,
in a scan that follows the multiframe byte of frame 79. The JC of a context
is the one carried in the frame whose multiframe index equals its FIRST_SLOT
in the bank announced for the next multiframe. A JC whose CRC fails by a
single bit error in JC1, JC2 or JC3 is corrected and moves counter 24 of the
port alone. Any other CRC failure, or a Cm above 477 x SLOT_COUNT after
correction, is one JC error. It moves counter 23 of the port, the JC counter
of the context and IRQ_STATUS bit 10 together. Either event comes
79 − FIRST_SLOT ODU4 frames after the errored frame plus at most 100 cycles.
A JC is checked only when all of these hold:

* the frame that carried it was good, that is the port neither failed nor
  flagged a missed frame, OOF, OOM or an index slip from its first word to
  its multiframe byte, it carried no ODU4 AIS, OCI or LCK, and its index was
  one above that of the frame before;
* the port has locked its bank and has not failed at the scan;
* the frame with index 79 that starts the scan does not realign the
  multiframe count.

An uncorrectable FEC codeword in the frame does not exclude its JC. When
JC1, JC2 or JC3 sits in an OTU4 row with an uncorrectable codeword, or in a
row that the decoder did not decode whole, the JC is not corrected, so a
single-bit CRC failure there is one JC error and moves counter 23, not
counter 24. This holds with FECD_CFG.BYPASS set as well. A JC that is not
checked counts nothing.

A context with a JC error, or with no JC checked, gets no Cm for the next
multiframe on that port. The port writes none of the context's words toward
egress in that multiframe, and the context's copy on that port has its raw
defect set while the multiframe is decoded (see Defects). The context resumes
at the next multiframe for which a good or corrected JC arrived.

TTI window
~~~~~~~~~~

The transmitted TTI and the expected SAPI and DAPI of every ODU4 level are
written through a write-only window at
0x3000 + 0x400p + 0x80v + 0x40e + 4w. Here p is the port, v the level (0 SM,
1 PM, 2 to 7 TCM1 to TCM6), e is 0 for the transmitted TTI (w = 0..15) and 1
for the expected SAPI and DAPI (w = 0..7). The word holds TTI bytes 4w to 4w+3
with byte 4w in bits 31:24. The window reads as 0, and a write with e = 1 and
w above 7 is ignored.

Per-context counters
~~~~~~~~~~~~~~~~~~~~

===================  ========================================
Address              Counter of context c
===================  ========================================
0x4000 + 16c         Ingress overflows, snapshot
0x4004 + 16c         Egress overflows, snapshot
0x4008 + 16c         JC errors of both ports, snapshot
0x400C + 16c         Egress underflows, snapshot
0x5000 + 16c + 4k    The same four counters, live
===================  ========================================

Egress underflows count both pacer recenters and reads of an empty egress
buffer. A read of an empty egress buffer sends no word on the egress port.

Protection selectors
~~~~~~~~~~~~~~~~~~~~

Every context has a selector that takes its egress copy from port 0 (working)
or from port 1 (protection). The transmitter sends every context on both ports,
selection is unidirectional and no APS bytes are sent or read. The registers
of context c sit at 0x6000 + 16c and 0x6800 + 16c. Addresses of contexts 80 to
127 in this window read as 0 and ignore writes.

==================  ==============  ======  =====================================================
Address             Name            Access  Fields
==================  ==============  ======  =====================================================
0x6000 + 16c        SNC_CFG         RW      bit 0 SNCP, bits 3:1 TCM, bit 4 REVERTIVE (reset 0)
0x6004 + 16c        SNC_HOLDOFF     RW      bits 23:0 hold-off in frames (reset 0)
0x6008 + 16c        SNC_WTR         RW      bits 29:0 wait-to-restore in frames (reset 256,916,400)
0x600C + 16c        SNC_COMMAND     RW      bits 2:0 command held (reset 0), see below
0x6800 + 16c        SNC_STATUS      RO      see below
0x6804 + 16c        SNC_WTR_LEFT    RO      bits 29:0 frames left of a running WTR, else 0
0x6808 + 16c        SNC_SWITCHES    RO      switches of the selector, snapshot
0x680C + 16c        SNC_SWITCHES    RO      switches of the selector, live
==================  ==============  ======  =====================================================

While the ports acquire frame after reset, their server failures reach the
selectors at different times. A selector can therefore switch to protection and
back as the failures are declared, and switch to protection again if port 1
recovers before port 0. A non-revertive selector then stays on protection. Each
of these switches counts in SNC_SWITCHES and sets IRQ_STATUS bit 17.

The reset value of SNC_WTR is 5 minutes. A timer counts frame ticks. There is
one tick per ODU4 frame of the transmit timebase (the mapper's word with index
0), nominally 856,388 a second or one every 525.5 cycles. The ticks stop while
neither line transmitter pulls from the mapper.

=====  ==============  ==========================================================
Bit    SNC_STATUS      Meaning
=====  ==============  ==========================================================
3:0    REQUEST         active request, code from the table below
4      SELECTED        port in use, 0 working, 1 protection
5      WTR             wait-to-restore running
6      SF_W            signal fail declared on working (after hold-off)
7      SF_P            signal fail declared on protection (after hold-off)
8      DEFECT_W        raw defect on working, as sampled at the last visit
9      DEFECT_P        raw defect on protection, as sampled at the last visit
10     HOLDOFF_W       hold-off running on working
11     HOLDOFF_P       hold-off running on protection
=====  ==============  ==========================================================

Defects
^^^^^^^

The raw defect of context c on port p is set when any of the following holds:

* server failure of port p (LOS, LOF, LOM, ODU4 AIS, OCI or LCK, or TSF of an
  ODU4 sink level), which reaches every context in the same cycle;
* loss of the context's LO frame in the demapper of port p;
* a missed frame on port p (see line ports), until the port has locked again
  and the context has a fresh Cm;
* a multiframe that port p decodes without a Cm for the context, after a JC
  error or a JC that no good frame stored (see Per-port registers);
* with SNCP clear (1+1), PM AIS, OCI, LCK or TIM declared on the context's sink
  PM on port p;
* with SNCP set (SNC/P), TSF of the context's TCM level given by TCM (1 to 6)
  on port p. The TCM values 0 and 7 add no term.

The PM and TCM terms come from the LO overhead engine (``looh_snc_sf``). A
change of SNC_CFG changes the raw defect within 20 cycles of the write
response.

A new context has no raw defect on a port whose bank in force does not hold it
yet, unless that port is in server failure. While the two ports take the new
bank at different times, a selector with SNC_HOLDOFF at 0 can therefore move
to the port that does not carry the context yet, and back.

Visits and hold-off
^^^^^^^^^^^^^^^^^^^

The selectors are served by one sweep that visits context 0 to 79 in turn, one
every second cycle, so every context is visited once every 160 cycles. A
register access to the selector window takes the place of one visit, and at
least three visits come between two accesses, so with register traffic the
visits of a context are up to 214 cycles apart. A visit samples the raw
defects and the command, advances the timers, evaluates the request and may
move the selector. Each frame tick is counted once by every context, at its
first visit that starts after the tick. A defect that lasts less than 214
cycles can be missed.

Signal fail (SF) is declared per port from the raw defect:

* With SNC_HOLDOFF at 0, SF follows the raw defect at each visit.
* With SNC_HOLDOFF at H above 0, the visit that first finds the defect starts
  the hold-off, and the visit that counts the H-th tick after that declares SF
  if it still finds the defect. A visit that finds the defect clear stops the
  hold-off, and a new defect starts it again from H.
* SF clears at the first visit that finds the defect clear. There is no
  hold-off on clearing.

A defect is therefore declared no earlier than H-1 frames and no later than H
frames plus 432 cycles after it appears. A defect that clears before H-1 frames
have passed is never declared. A change
of SNC_HOLDOFF applies to the next hold-off that starts, except that a change
to 0 declares SF at the next visit of a context whose hold-off is running.

Requests
^^^^^^^^

Each visit takes the highest request present, as in G.873.1 unidirectional
switching without APS, and sets the selector from it.

====  =======  ===========================================  ==============
Code  Request  Present when                                 Port selected
====  =======  ===========================================  ==============
8     LO       SNC_COMMAND holds lockout of protection      working
7     SF-P     SF declared on protection                    working
6     FS       SNC_COMMAND holds forced switch              protection
5     SF       SF declared on working                       protection
4     MS-P     SNC_COMMAND holds manual switch to protect.  protection
3     MS-W     SNC_COMMAND holds manual switch to working   working
2     WTR      wait-to-restore is running                   protection
1     DNR      non-revertive and no other request, on       protection
               protection
0     NR       no other request                             working
====  =======  ===========================================  ==============

In non-revertive mode (REVERTIVE clear) a selector with no request stays where
it is, which shows as DNR on protection and NR on working. In revertive mode no
request means working.

Wait-to-restore runs only in revertive mode:

* WTR starts at a visit that finds no request above WTR when the request of
  the previous visit was SF. The selector stays on protection. SF_W in
  SNC_STATUS is the signal fail that the request uses, so this is the visit
  after which SF_W first reads clear.
* The visit that counts the W-th tick after the start (W is SNC_WTR) ends WTR
  with NR, and the selector returns to working. This comes within the same
  bounds after SF clears as a declaration after a defect appears. With W at 0
  the visit that would start WTR gives NR at once.
* Any higher request cancels WTR. If SF on working comes back during WTR, the
  selector stays on protection under SF, and WTR starts again with the full W
  when that SF clears. SF-P, FS, LO and MS cancel it the same way, and their
  clearing does not start WTR.
* Clearing REVERTIVE during WTR cancels it, and the selector stays on
  protection (DNR). Setting REVERTIVE while in DNR gives NR at the next visit,
  and the selector returns to working without WTR.

Commands
^^^^^^^^

SNC_COMMAND holds at most one command.

=====  =========================================
Value  Command
=====  =========================================
0      clear
1      LO, lockout of protection
2      FS, forced switch to protection
3      MS-P, manual switch to protection
4      MS-W, manual switch to working
=====  =========================================

* A write of 0 always clears the command. A write of 5 to 7 is ignored.
* A write of a command is accepted only when its rank in the request table is
  at least the rank of the command held and of REQUEST in SNC_STATUS. MS-P
  and MS-W count as one rank. A refused write is ignored with an OKAY response
  and leaves the command held unchanged. So LO refuses FS and MS, FS refuses
  MS, and SF or SF-P refuses MS.
* An accepted command replaces the one held. LO written over FS or MS drops
  that command, and FS written over MS drops the MS. MS-P and MS-W replace
  each other.
* FS is kept while SF-P overrides it, and it applies again when SF-P clears.
* An MS held at a visit that declares SF on either port is dropped, and
  SNC_COMMAND then reads 0. It does not come back when the SF clears.
* LO is never dropped by the selector.

Switching
^^^^^^^^^

When a visit changes the selected port of a context, that context's egress
buffer is flushed and refilled from the new port's next word, and its pacer
restarts at its target fill. No other context is touched. The frame-start
flags on egress follow the frames of the new port. The switch counts one in
SNC_SWITCHES of the context and sets IRQ_STATUS bit 17.

A switch is not hitless, because the two copies reach the block with
different delays. The switched context may lose or repeat words as follows,
and no other context sees anything:

* Egress may first carry, in order, the words that the pacer still holds from
  the old port.
* It then resumes once, within F + D + 24 words. The resume is at most F + D
  words ahead of the word due, or at most D words behind it (a repeat). F is
  the egress capacity of the context, 20 words per slot plus 67 pool words
  (the cap of 64 is checked when a pool page is taken, and the other 3 words
  of that page follow), and D is slots x (k/80 + 2) words, where k is the
  difference of the two receive delays in cycles plus 64 cycles of
  receive-path skew.
* From the resume on, every word is in order and unchanged, and carries the
  frame-start flag of the new port's frames.

If the selected copy has failed (the CTX_SF bit is set), egress sends ODU-AIS
for the context as described under egress pacing. When both copies have
failed, SF-P selects working and egress carries ODU-AIS at the context's rate.

With SNC_HOLDOFF at 0, the selected port changes within 217 cycles of the
defect declaration (well inside the 3 ODU4 frames that the specification
allows), also when a port failure sets the defect of all 80 contexts in one
cycle. Without accesses to the selector registers the bound is 163 cycles.

AMP registers
~~~~~~~~~~~~~

=====================  ===============  ======  ==============================================
Address                Name             Access  Fields
=====================  ===============  ======  ==============================================
0x7000 + 4c, c=0..79   CARRIER_STATUS   RO      carrier state of context c, see below
0x7200 + 4c, c=0..79   SUB_JC           RO      JC in force for sub-tributary c, see below
0x7400                 AMP_STATUS       RO      bits 4:0 carrier entries in use, bit 8 FULL
=====================  ===============  ======  ==============================================

CARRIER_STATUS reads 0 for a context that is not a carrier in either bank.

=====  ============  ========================================================
Bit    Name          Description
=====  ============  ========================================================
0      CARRIER       Context c holds one of the 20 carrier state entries
1      TX_BANK       Carrier bank in force on transmit
2      TX_ANNOUNCE   Carrier bank announced on transmit
4      P0_BANK       Carrier bank in force on receive port 0
5      P0_LOCKED     Port 0 has accepted an announced bank and it is in force
6      P0_MF         Port 0 is in carrier multiframe
7      P0_FAIL       The carrier has failed on port 0
8-11   P1\_\*        The same four bits for port 1
=====  ============  ========================================================

A carrier whose Pn_LOCKED is clear delivers nothing on that port and keeps
showing the bank it last had there, so its Pn_BANK does not hold up a rewrite
of the old bank. The TX_BANK of a carrier of the new bank always does (see
TABLE_CTRL).

SUB_JC holds in bits 1:0 the JC in force on transmit for sub-tributary c, and
in bits 3:2 and 5:4 the JC in force on receive ports 0 and 1. It reads 0 for a
context that is not a sub-tributary. FULL is set while a carrier has found no
free state entry. Such a carrier is not carried, and the ingress words of its
sub-tributaries are dropped with no count.

A carrier whose kind changes at a switch takes the new bank only at a carrier
frame with MFAS mod 16 = 0, on transmit and on each port. An ODU2 carrier that
becomes an ODU3 can therefore show the old bank in TX_BANK for up to 20 ODU2
frames after TX_BANK of TABLE_CTRL flips. At that flip a sub-tributary at
FIRST_SLOT 4 or above takes JC 00 for its first ODU3 multiframe, because the
ODU2 format has no frame in which its JC could be sent.

IRQ_STATUS bit 18 is set when a carrier enters or leaves failure on either
port, when a received JC has three copies that differ, and when FULL rises.

Carrier start on receive
~~~~~~~~~~~~~~~~~~~~~~~~

A demux that sees a carrier from its first frame is in carrier multiframe
from the third frame, accepts the announced bank at the fifth and puts it in
force at the next carrier multiframe start (frame 16 of an ODU3 carrier that
starts at MFAS 0, frame 8 of an ODU2). Every sub-tributary that carries data
in that multiframe reaches egress from its first LO frame start at or after
its first data word of that multiframe, on both ports and whatever its
carrier slots. The JC of the two frames before the third is taken once the
third frame confirms them, so slots 0 and 1 need no JC from before the start.

Faults on a carrier
~~~~~~~~~~~~~~~~~~~

The AMP demux of a port sees a fault on a carrier only some words after it
starts. On that port each sub-tributary of the carrier may then deliver, in
this order:

* at most one word whose first lanes are its own data and whose other lanes
  carry the fault, when the fault starts at a carrier word boundary inside
  one sub-tributary word,
* words that carry only the fault (the pattern, or the data as the line
  corrupted it),
* nothing more from that port once the demux declares the carrier failed,
  until the carrier has recovered there.

AIS, OCI and LCK sent on a carrier replace whole carrier frames, so they give
no mixed word. The demux declares the failure at row 4 of the first pattern
frame, so only payload words 0 to 357 of that frame can reach the
sub-tributaries. A line fault can start at any word, and when it breaks the
carrier frame the failure is the loss of the carrier's LO frame at its fifth
missing FAS, less than 5 x 477 payload words after the onset. Of W
consecutive payload words, a sub-tributary of n slots in a carrier of S slots
takes at most n floor(W/S) + min(n, W mod S). The words that carry a fault,
the mixed word included, are therefore bounded per sub-tributary and port as
follows.

=======  =======  ===============  ==================
client   carrier  AIS, OCI, LCK    carrier frame lost
=======  =======  ===============  ==================
ODU1     ODU3     23               150
ODU2     ODU3     92               597
ODU1     ODU2     90               597
=======  =======  ===============  ==================

Counters
~~~~~~~~

Every counter is 32 bits wide, wraps and counts from reset. ``pm_tick`` copies
every live counter into its snapshot and clears the live counter in the same
cycle. An event in that cycle counts in the new interval. Reset clears both
copies. An event that adds more than one (FEC counts, BIP-8 errors, BEI) adds
its whole value.

LO overhead registers
~~~~~~~~~~~~~~~~~~~~~

The LO overhead engine has the window 0x8000 to 0xBFFF. A read in this window
returns its data within 24 rising edges after its address handshake, and a
write is answered within 16 edges after both its handshakes. A read and a write
to the window are served one after the other, the write first when both are
ready in one cycle. Unmapped addresses in the window read as 0, and writes to
them are ignored with OKAY.

=========================  ==========  ======  ================================================
Address                    Name        Access  Fields
=========================  ==========  ======  ================================================
0x8000                     LOOH_CFG    RW      bits 2:0 PERSIST_FRAMES (reset 3)
0x8004                     LOOH_ERR    W1C     bits 5:0 job queue overflow of tap t (reset 0)
0x8008                     LOOH_BANK   RO      bit 0 counter bank that is live
0x8010                     TTI_SEL     RW      bits 6:0 CTX, 10:8 LEVEL, 12 EXPECTED, 19:16 WORD
0x8014                     TTI_DATA    WO      TTI bytes 4 WORD to 4 WORD + 3 at TTI_SEL
0x8020                     CAP_SEL     RW      bits 6:0 CTX, 8 PORT, 18:16 LEVEL
0x8024                     CAP_STATUS  RO      bit 0 COMPLETE
0x8040 + 4w, w = 0..15     CAP_DATA    RO      captured TTI bytes 4w to 4w+3
0x8400 + 4c, c = 0..79     CTX_CFG     RW      context c, see below (reset 0)
0x8800 + 16c + 8p + 4k     CTX_STATUS  RO      defects of context c on port p, k = 0, 1
0x9000 + 128c + 64p + 4l   BIP_SNAP    RO      BIP-8 errors of level l, snapshot
0x9020 + 128c + 64p + 4l   BEI_SNAP    RO      BEI of level l, snapshot
=========================  ==========  ======  ================================================

Level l is PM for l = 0 and TCMl for l = 1 to 6, and tap t is 0 tx outer,
1 tx inner, 2 and 3 rx outer of port 0 and 1, 4 and 5 rx inner of port 0 and
1.

CTX_CFG of context c:

=======  ==========  ============================================================
Bits     Name        Description
=======  ==========  ============================================================
0        ENABLE      Monitor and source the context. Setting it clears the
                     context's defect state on both ports.
15:2     MODE        Level l in bits 2l+3:2l+2: 0 transparent, 1 source, 2 sink,
                     3 both
22:16    TIM_ENABLE  Bit 16+l enables TIM of level l
25:24    TX_MAINT    0 none, 1 AIS, 2 OCI, 3 LCK sent toward the line
27:26    EGR_MAINT   0 none, 1 AIS, 2 OCI, 3 LCK sent toward egress
=======  ==========  ============================================================

CTX_STATUS word k holds the defect bytes of levels 4k to 4k+3, level 4k in
bits 7:0 (word 1 has levels 4 to 6). A defect byte holds, from bit 7 down: TIM,
BDI, AIS, OCI, LCK, LTC, IAE and BIAE. Levels that are not sink or both read as
0. A context that is not enabled reads its last state.

The TTI memories are written through TTI_SEL and TTI_DATA. With EXPECTED clear,
WORD 0 to 15 selects transmit TTI bytes 4 WORD to 4 WORD + 3 of level LEVEL of
context CTX. With EXPECTED set, WORD 0 to 7 selects the expected SAPI and DAPI
bytes, and a write with WORD above 7 is ignored. Byte 4 WORD is in bits 31:24.
Each write to TTI_DATA advances WORD by one (modulo 16). LEVEL 7 names no
level. A TTI_DATA write with LEVEL 7 is taken and advances WORD but changes no
TTI byte, and TTI_SEL reads back LEVEL as written. The memories are not
cleared by reset, so software writes every TTI that it enables, and before
setting ENABLE.

Writing CAP_SEL starts a capture of the TTI received on port PORT at level
LEVEL of context CTX and clears the 64 captured bytes. Each received frame
that is monitored (see below) stores its TTI byte at MFAS mod 64, and COMPLETE
is set once all 64 positions have been stored since the write. CAP_DATA word w
holds bytes 4w to 4w+3, byte 4w in bits 31:24.

* The mode of the level does not matter. A level in source or transparent
  mode returns the bytes that the far end sends in its row 2 byte, as a sink
  level does.
* While context CTX is not enabled, COMPLETE reads 1. A capture of a disabled
  context therefore completes at once with every byte 0, and a capture whose
  context is disabled before it completes ends there, with the bytes stored
  until then and 0 at the other positions.
* LEVEL 7 names no level. A capture with LEVEL 7 stores 0 at every position
  and completes as any other capture does.

The BIP_SNAP and BEI_SNAP counters are 32 bits and wrap. Reset clears them.
``pm_tick`` makes the counts of the interval that ended readable and starts the
new interval at zero. A count of the current interval cannot be read.

IRQ_STATUS bit 19 is set when any defect of any context, port and level is
declared or cleared. Bit 20 is set when a job queue overflows, which cannot
happen in a legal configuration.

LO overhead behaviour
~~~~~~~~~~~~~~~~~~~~~

These rules hold for every enabled context, seen at the line and egress ports.
They apply from the first frame start of the context after ENABLE. The
selected port of a context is the one that its selector chooses (SELECTED in
SNC_STATUS).

Toward the line, every level in source or both mode has, in each LO frame:

* row 2 byte l (word 119, byte 16+l) equal to byte MFAS mod 64 of the level's
  transmit TTI, where MFAS is the frame's own MFAS.
* row 3 byte l (word 239, byte l) equal to the BIP-8 over columns 8 to 3,824
  of the previous frame as sent.
* row 4 byte l (word 358, byte 16+l) equal to BEI[7:4], BDI[3] and STAT 001.

The first frame after ENABLE carries 0 in row 2 and an undefined value in
row 3. Levels in transparent or sink mode, and every other byte of the frame,
pass unchanged. TX_MAINT replaces every byte of the frame with the pattern (0xFF,
0x66 or 0x55) except row 1 columns 1 to 7.

A write to TX_MAINT takes effect at the first frame start of the context
toward the line after the write, and the frame in progress is sent to its end
under the old value. A signal therefore starts and ends at a frame boundary of
the ODU it replaces, and every frame of the context carries the pattern in
full or not at all:

* for a direct context, at its own LO frame starts in the ODU4;
* for a carrier, at the carrier frame starts, so no carrier frame carries
  pattern bytes in part, in its JC bytes or in a sub-tributary word;
* for a sub-tributary, at its own LO frame starts inside the carrier,
  independent of the carrier frames.

The first frame after a signal carries the source levels again, with row 3
holding the BIP-8 of the last pattern frame as sent. On a carrier, the
sub-tributaries keep their justification under the pattern, and their words
placed there are lost. The first carrier frame after the signal carries JC,
NJO and PJO exactly as the justification of each sub-tributary for that
multiframe says, even when that JC was sent in a pattern frame. A receiver
takes no words of a sub-tributary in a multiframe whose JC it did not see.

Toward egress:

* Row 2, 3 and 4 bytes of a TCM level in sink or both mode are zero. PM bytes
  pass.
* A client OCI or LCK frame passes with those bytes. A row word keeps them
  when every word of the frame from its frame start up to that word carries
  one pattern, 0x66 or 0x55 in bytes 7 to 31 of the frame-start word and in
  every byte of the words after it.
* ODU-AIS (every byte 0xFF except row 1 columns 1 to 7) is sent while the
  selected copy has a server failure, while a sink PM has AIS, OCI, LCK or TIM
  declared on the selected port, or while a sink TCM has AIS, OCI, LCK or LTC
  declared there. EGR_MAINT sends its pattern in the same way, and AIS wins
  over it.
* A write to EGR_MAINT takes effect at the first word of the context toward
  egress after the write that carries the frame-start flag (TUSER), and the
  frame in progress leaves to its end under the old value. A commanded signal
  therefore starts and ends at a LO frame boundary of the context, and every
  egress frame carries it in full or not at all. The ODU-AIS of a failure or a
  declared defect starts and ends at any word.

A context whose words are dropped in a tributary buffer loses its LO frame
position in that direction. This happens at a table switch that moves the
context (re-slot, swap or a changed entry), at a recenter and, toward egress,
at a change of the selected port. From then to its next frame start, its words
pass unchanged, so the cut frame never has overhead bytes written into or
cleared from payload words. The source levels and the sink clearing resume at
that frame start. The row 3 byte of the first frame sent after it is
undefined, as after ENABLE. Toward egress, a frame start in the 24 egress
words that follow the drop is not taken, nor one whose word does not carry the
FAS in bytes 0 to 2. The sink clearing resumes at the next frame start that
carries it.

Monitoring, for each port and each level in sink or both mode:

* A frame is monitored when all its words arrived in order since its frame
  start and the copy had no server failure. Only monitored frames count or
  change defect state.
* BIP-8 errors of a frame are the number of bit positions in which its row 3
  byte differs from the BIP-8 of the previous frame, 0 to 8. They are counted
  only when the previous frame was complete and monitored, and not while the
  level has IAE, AIS, OCI or LCK declared.
* BEI is the row 4 byte's bits 7:4. Values 9 to 15 count as 0. BEI is not
  counted while the level has BIAE declared.
* Raw defects of a frame: BDI is bit 3 of the row 4 byte. STAT 111, 110 and
  101 are AIS, OCI and LCK. For TCM levels STAT 000 is LTC, STAT 010 is IAE,
  and BEI 1011 is BIAE. TIM is judged once per window of the 32 frames with
  MFAS mod 64 = 0 to 31, all monitored and in MFAS order, and is a mismatch of
  any of the 32 bytes with the expected SAPI and DAPI, when TIM_ENABLE is set.
* A defect is declared after PERSIST_FRAMES consecutive monitored frames that
  show it and cleared after as many that do not. 0 acts as 1.
* A defect change is visible in CTX_STATUS, in ``looh_snc_sf`` and at the
  egress within 2,000 cycles after the row 4 word of the frame that causes it.

Backward information, sent in the source of the same level:

* BDI is set while the selected copy has a server failure, or while the level
  has AIS, OCI, LCK, LTC or TIM declared on the selected port.
* The BIP-8 errors of every monitored frame of the selected port are added to
  a BEI account of the level, and each transmitted frame sends at most 8 of
  it. Summed over a run, the BEI sent equals the BIP-8 errors received on the
  selected port, give or take the frames in flight.
* A level that is source only sends BDI 0 and BEI 0.

The signal fail vector toward the selectors, ``looh_snc_sf[p][c]``, carries for
port p and context c the PM fail (AIS, OCI, LCK or TIM declared on a sink PM)
and the TSF of each sink TCM (AIS, OCI, LCK or LTC declared). A context whose
ENABLE bit is clear shows no signal fail.

Builds with fewer contexts
--------------------------

Layout and netlist builds are made with ``AM_CONTEXTS`` defined, which sets
the context count C of the block (8 in those builds, 80 in the full build).
The ports, the register map and every field keep their widths: ``ing_tdest``
and ``egr_tdest`` stay 7 bits, the ODU4 keeps 80 slots and the slot table 80
entries, and each tributary buffer keeps its 2,048 words, reservations, pool
and cap. Only contexts 0 to C-1 exist, and the figures above that count
contexts (the selector sweep of 160 cycles, the bounds built on it, the
context ranges of the register windows) scale with C.

A context number from C to 127 is handled the same way at every size. In the
full build these are the numbers 80 to 127.

==========================  ==========================================================
Where the number appears    Outcome
==========================  ==========================================================
``ing_tdest``               The word is accepted and dropped. It sets the ingress
                            overflow bit of IRQ_STATUS and counts in no context counter
Slot entry CTX              Stored and read back as written. The slot carries no
                            context, as with VALID clear
Context entry PARENT        The sub-tributary has no carrier, gets no buffer pages
                            and is never carried
Register address            Not mapped, so reads return 0 and writes are ignored with
                            OKAY. This holds for the context table, the per-context
                            counters, CARRIER_STATUS, SUB_JC, and CTX_CFG, CTX_STATUS,
                            BIP_SNAP and BEI_SNAP of the LO overhead window
Selector window             Reads return 0 and writes are ignored
CTX_SF0 to CTX_SF2          The bit of the context reads 0
TTI_SEL CTX                 TTI_DATA writes are taken and advance WORD but change the
                            TTI of no context
CAP_SEL CTX                 The capture never completes
==========================  ==========================================================

``egr_tdest`` carries only contexts below C.

Requests that meet
------------------

* A write takes effect at the end of the cycle after both its address and data
  have been accepted. A read returns the new value when its address is
  accepted in the same cycle as the later of the two write handshakes, or
  later. An earlier read returns the old value. The selector registers are
  the exception, described below.
* An IRQ_STATUS bit that is set by an event in the same cycle as a write of 1
  to it stays set, so no event is lost.
* SWITCH written while SWITCH_PENDING is set is ignored with OKAY.
* A counter event in the cycle of ``pm_tick`` counts in the new interval. The
  JC error events of both ports for one context in one cycle both count.
* A read of a per-context counter returns the counter as it stood in one cycle
  between its address handshake and its data. Which cycle is not fixed, so a
  read that meets an event or ``pm_tick`` may return the value before or after
  it.
* A table write and a switch request cannot meet, because one write is handled
  at a time. A table write in the cycle where the transmit bank flips is
  checked against the bank in force before the flip.
* Reads and writes of the selector registers (0x6000 to 0x6FFF, except
  SNC_SWITCHES) are served in the order that am_snc receives them, between
  the visits. A read returns the registers as the accesses and the last visit
  served before it left them, also when that visit writes its result back in
  the cycle of the read. A write of SNC_HOLDOFF, SNC_WTR or REVERTIVE applies
  from the next visit.
* A read whose address is accepted after the response of a write to the
  selector registers returns the new value. A read accepted before that
  response can return the old value, because the write can wait for the
  previous one.
* A command write is checked against SNC_STATUS and SNC_COMMAND as the last
  visit served before it left them, also when that visit writes its result back
  in the cycle of the check. A command accepted after a visit is evaluated at
  the next visit, and an MS dropped by a visit stays dropped unless a later
  write sets it again.
* The two switch counter sources cannot meet, because at most one visit ends
  in a cycle.
* A job whose BIP-8 or BEI count meets ``pm_tick`` counts in the new interval
  when the engine processes it in the cycle of the strobe or later. The engine
  processes a job within 2,000 cycles of its overhead word.
* Jobs of a context that are still queued when ENABLE is set are processed
  against the clean state, and a job in its write slot in that cycle is
  dropped.
* A register read of CTX_STATUS in the cycle where the engine writes the same
  row returns either the old or the new state.

Paths between units
-------------------

Every signal that leaves a unit is driven from a flop, or from logic whose
inputs are all flops of that unit, except on the paths below. On these paths a
unit output follows a unit input in the same cycle, so the path continues into
the next unit. ``make synth`` times each of them across both units as part of
the whole block.

================  ====================================  ==============================  ===============================================
Unit              Outputs                               Input                           Reason
================  ====================================  ==============================  ===============================================
am_ohm            ``ohm_csr_status``, ``ohm_csr_evt``,  ``csr_ohm_cfg``                 The level modes and TIM enables come from
                  ``ohm_ltx_back``, ``ohm_port_sf``                                     registers in am_csr and mask the defects
                                                                                        without a register, so a write applies at once.
am_looh           ``looh_pace_tready``                  ``egr_tready``                  The egress output register takes a new word
                                                                                        whenever it is empty or the port takes its
                                                                                        word, as in a one-stage pipeline.
am_amp            ``amp_tbuf_rd_valid``,                ``gmx_amp_rd_valid``,           The mapper's read goes to the ingress buffer in
                  ``amp_tbuf_rd_ctx``                   ``gmx_amp_rd``                  the cycle it arrives, so carrier and direct
                                                                                        words return after the same delay.
am_amp            ``amp_gmx_rd_word``                   ``looh_amp_tap_valid``          The LO engine's rewritten overhead bytes of a
                                                                                        sub-tributary are placed into the carrier word
                                                                                        in the cycle they arrive.
am_amp            ``amp_pace_cm_valid``                 ``gdm_amp_cm_busy``             The demux reports its Cm only in a cycle where
                                                                                        the demapper reports none, because both share
                                                                                        the pacer's Cm input.
================  ====================================  ==============================  ===============================================
