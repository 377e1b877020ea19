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
``egr_tuser``                     out    Egress frame start
``s_axil_*``                      \-     AXI4-Lite slave, 16-bit address, 32-bit data
``irq``                           out    Interrupt, level, active high
``pm_tick``                       in     PM interval strobe, one cycle
================================  =====  ===================================================

Line ports
~~~~~~~~~~

A line port carries one 256-bit word per valid beat. Bit 255 is the first bit
on the line. The receive side takes a word in every cycle where ``rxN_valid``
is high and has no ready, because the gearbox cannot wait. The receiver finds
the frame at any bit offset of the word. ``rxN_valid`` held low for
``LRX_LOS_CYCLES`` cycles declares LOS.

The transmit side is valid/ready. A word is transferred when ``txN_valid`` and
``txN_ready`` are both high, and ``txN_data`` holds while ``txN_valid`` is high
and ``txN_ready`` is low. A port whose ready has been low for more than 64
cycles, or whose ``TXn_EN`` bit is clear, stops pulling from the multiplexer.
The other port carries on without loss, and the stalled port later counts an
overrun and recenters its skew FIFO on its own.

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
the ingress overflow bit of IRQ_STATUS and count in no context counter.
``ing_tready`` drops only while a bank queue of the ingress buffer is full,
never because one context is full. A context whose buffer overflows loses its
own words, is recentered at its next frame start and counts the event.

On egress, each context leaves at its own rate, which the pacer recovers
from the Cm of the selected port and from the fill of the egress buffer. The
egress stream honours ``egr_tready`` stalls of any length. Words are held
while ``egr_tready`` is low, and a context that fell behind catches up
afterwards at up to one word per cycle.

Egress pacing
~~~~~~~~~~~~~

Each context has a credit that grows every cycle by its rate and falls by
one for each word sent. The pacer sends, in each cycle, the context with the
largest credit that has at least one word of credit and one word in the
buffer, and stays idle when none has. The rate is the sum of two terms:

* Cm divided by the multiframe period, which the pacer measures from the
  spacing of each context's Cm arrivals. Until the first Cm arrives, the
  nominal Cm of the context table is used. For an AMP sub-tributary the Cm is
  the number of words the demux delivered in the port's last ODU4 multiframe.
* A fill term of 2^-12 words per cycle for each word that the buffer holds
  above its target. The target is 8 words per slot (SLOT_COUNT), and never
  less than 8 words.

These rules give the following behaviour at the egress port:

* A context starts, and restarts after a recenter, only once its buffer holds
  its target fill.
* After 200 ODU4 frames of settling, the egress word count of every context
  stays within 2 words of an ideal clock at the true rate of the tributary,
  while ``egr_tready`` is high.
* A context whose credit reaches 4 words while its buffer is empty, and whose
  selected copy is not failed, counts an egress underflow, is recentered and
  waits for its target fill again.
* A context whose selected copy has failed and whose buffer is empty is sent
  as ODU-AIS frames at its last rate, with FAS and a running MFAS in row 1
  columns 1 to 4, zeros in columns 5 to 7 and all-ones elsewhere. It returns
  to data as soon as the buffer holds its target fill, whether or not the copy
  is still marked failed. The AIS frame in progress is then cut short, because
  the egress buffer holds far less than one LO ODU frame.
* A change of EGR_SEL for a context, or a change of its context entry at a
  bank switch, recenters that context only.
* The Cm of the copy that is not selected is ignored.

Management
~~~~~~~~~~

The management port is AXI4-Lite with a 16-bit byte address and 32-bit data.
The write and read channels are independent and each holds one transaction at
a time. The address and data of a write may arrive in either order. A read
returns its data on the third rising edge after its address handshake.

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
0x0014        IRQ_MASK          RW      bits 16:0 and 18, 1 enables the bit into ``irq`` (reset 0)
0x0020        TABLE_CTRL        mixed   see below
0x0030        GMX_CFG           RW      bits 15:0 AIS_IDLE_CYCLES (reset 4096)
0x0040        EGR_SEL0          RW      bit c selects port 1 for context c, c = 0..31 (reset 0)
0x0044        EGR_SEL1          RW      contexts 32..63 (reset 0)
0x0048        EGR_SEL2          RW      bits 15:0, contexts 64..79 (reset 0)
0x0050        CTX_SF0           RO      bit c, the selected copy of context c is failed, c = 0..31
0x0054        CTX_SF1           RO      contexts 32..63
0x0058        CTX_SF2           RO      bits 15:0, contexts 64..79
============  ================  ======  ============================================

AIS_IDLE_CYCLES is the ingress silence after which a context is sent as
ODU-AIS. EGR_SELn with a bit at 0 takes the egress copy of that context from
port 0.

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
18      AMP event (see the AMP registers)
======  ==================================================

TABLE_CTRL controls the double-buffered slot and context tables.

=====  ==============  ======  ====================================================
Bit    Name            Access  Description
=====  ==============  ======  ====================================================
0      SWITCH          WO      Write 1 to request a transmit table switch
4      WBANK           RW      Bank that the table windows write and read (reset 0)
8      TX_BANK         RO      Transmit bank in force
9      SWITCH_PENDING  RO      A switch is requested and not yet done
10     P0_BANK         RO      Bank in force on receive port 0
11     P0_LOCKED       RO      Port 0 has accepted an announced bank
12     P1_BANK         RO      Bank in force on receive port 1
13     P1_LOCKED       RO      Port 1 has accepted an announced bank
=====  ==============  ======  ====================================================

The transmit side flips to the other bank at its next multiframe boundary after
SWITCH. Each receive port follows the bank announced in band. Software must
not rewrite a bank that a receive port still uses.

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

An accepted write to any word of a slot or context entry sends the whole
updated entry to every unit that keeps a copy, one cycle after the write.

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
0x080 + 4k, k = 0..23  counter snapshot  RO      counter k at the last ``pm_tick``
0x180 + 4k, k = 0..23  counter live      RO      counter k in the current interval
=====================  ================  ======  =================================================

Level l is PM for l = 0 and TCMl otherwise. LEVEL_MODE holds level l in bits
2l+1:2l (0 transparent, 1 source, 2 sink, 3 both) and LTX_STAT holds the
transmitted STAT of level l in bits 3l+2:3l. TIM_ENABLE bit 8 enables SM TIM
and bit 9+l enables TIM of level l. A defect byte holds, from bit 7 down: TIM,
BDI, AIS, OCI, LCK, LTC, IAE and BIAE.

====  ===============================  ====  ===============================
k     Counter                          k     Counter
====  ===============================  ====  ===============================
0     FEC corrected bytes              12    TCM6 BIP-8 errors
1     FEC corrected ones               13    PM BEI
2     FEC corrected zeros              14    TCM1 BEI
3     FEC uncorrectable codewords      15    TCM2 BEI
4     SM BIP-8 errors                  16    TCM3 BEI
5     SM BEI                           17    TCM4 BEI
6     PM BIP-8 errors                  18    TCM5 BEI
7     TCM1 BIP-8 errors                19    TCM6 BEI
8     TCM2 BIP-8 errors                20    Line transmit underruns
9     TCM3 BIP-8 errors                21    Line transmit overruns
10    TCM4 BIP-8 errors                22    OOF entries
11    TCM5 BIP-8 errors                23    JC errors
====  ===============================  ====  ===============================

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
buffer.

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

SUB_JC holds in bits 1:0 the JC in force on transmit for sub-tributary c, and
in bits 3:2 and 5:4 the JC in force on receive ports 0 and 1. It reads 0 for a
context that is not a sub-tributary. FULL is set while a carrier has found no
free state entry, and such a carrier is not carried.

IRQ_STATUS bit 18 is set when a carrier enters or leaves failure on either
port, when a received JC has three copies that differ, and when FULL rises.

Counters
~~~~~~~~

Every counter is 32 bits wide, wraps and counts from reset. ``pm_tick`` copies
every live counter into its snapshot and clears the live counter in the same
cycle. An event in that cycle counts in the new interval. Reset clears both
copies. An event that adds more than one (FEC counts, BIP-8 errors, BEI) adds
its whole value.

Requests that meet
------------------

* A write takes effect at the end of the cycle after both its address and data
  have been accepted. A read returns the new value when its address is
  accepted in the same cycle as the later of the two write handshakes, or
  later. An earlier read returns the old value.
* An IRQ_STATUS bit that is set by an event in the same cycle as a write of 1
  to it stays set, so no event is lost.
* SWITCH written while SWITCH_PENDING is set is ignored with OKAY.
* A counter event in the cycle of ``pm_tick`` counts in the new interval. The
  JC error events of both ports for one context in one cycle both count.
* A table write and a switch request cannot meet, because one write is handled
  at a time. A table write in the cycle where the transmit bank flips is
  checked against the bank in force before the flip.
