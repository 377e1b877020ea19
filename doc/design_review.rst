Design review
=============

The plan was reviewed twice before design work, by readers who had only the
requirements and the plan. Each finding below is a concrete failing case worked
through the plan. The table gives the fix that the specification now carries and
the test or run that covers it. A finding whose test does not exist yet says so,
and it also stands in the known-issues list of the README.

The egress pacer was also reviewed in its code, and the change of the JC rule
(single-bit correction, and no Cm for a multiframe without a good JC) was
reviewed before its RTL was written. Those findings are in the last two
tables.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - Port 1's transmit gearbox holds tx ready low while it retrains. Its skew
       FIFO fills, the mapper stops because it waits for both FIFOs, port 0
       underruns and every ingress context overflows within about 17 us.
     - critical
     - The mapper advances on the ports that pull. A port with tx ready low for
       more than 64 cycles stops pulling, and its FIFO overruns and recenters
       alone.
     - test-top-tx-stall (port 1 stalled for 45,000 cycles), test-ltx-backpressure
   * - R2
     - Ten ODU2e fill the ODU4 (0.903 writes and reads per cycle). One in-order
       write queue with reads winning is served at 0.887 per cycle and
       overflows, dropping words of untouched contexts.
     - critical
     - A staging queue per bank and pages rotating through the banks. The side
       that cannot wait wins, the other yields.
     - test-tbuf-aligned, test-tbuf-egress-aligned. The ingress queue depth is
       proved by the formal job tbuf_queue. On egress a full queue refuses the
       word as an overflow of its context (test-tbuf-egress-queue-full, formal
       job tbuf_queue_egress).
   * - R3
     - With 4-word pages and the head at word 3, five pages hold only 17 words.
       The 18th needs a pool page while others hold the whole pool, so a context
       inside its reservation drops a word.
     - critical
     - A context's pages form a ring used as a circular buffer, so 5n pages
       hold exactly 20n words. Pool pages join only a full ring.
     - test-tbuf-offsets
   * - R4
     - An ODU3 carrier with 16 ODU1 reserves 155 pages it never uses, while the
       ODU1s overflow when failed ODU0s take the pool.
     - critical
     - A carrier holds no pages. Its pages are split among its sub-tributaries
       by carrier slot, and the AMP mux reads each sub-tributary from its own
       share.
     - test-top-amp-r4 (an ODU3 with 16 ODU1 while ten ODU0 clients overflow
       and take the pool), test-tbuf-sub for the page split, and the test-amp
       unit tests.
   * - R5
     - A carrier's buffer fill is always zero, so its Cm is 0 or pinned at P and
       every AMP sub-tributary starves.
     - critical
     - Carrier Cm comes from a virtual fill that rises at the carrier's nominal
       rate and falls per carrier word sent. The Cm loop sees the count left
       before each rise, because the count swings by a whole Cm inside a
       multiframe.
     - test-top-amp-r5 (ODU1 in ODU3, ODU2 in ODU3 and ODU1 in ODU2 with every
       client at +100 or -100 ppm, carrier Cm checked on both lines),
       test-gmx-carrier, test-amp-stress (JC both ways at 1500 ppm).
   * - R6
     - LCK on a carrier turns its multiframe byte into 0x55, so a receiver reads
       bank 0 and maps a sub-slot to a context that has moved. AIS after LOF
       forces bank 1 likewise.
     - critical
     - A bank is accepted only from in-frame, in-multiframe frames with a valid
       index and no AIS, OCI or LCK, after 3 agreeing frames. A demux emits
       only for contexts whose parent in that port's bank is that carrier. A
       carrier in AIS, OCI or LCK also loses its accepted bank, and JC counts
       only from good frames.
     - test-top-amp-r6-maint (LCK with bank 1 in force and AIS with bank 0 in
       force on a carrier, each after a re-slot), test-top-amp-r6-lof (a
       re-slot in two carriers during LOF on port 1), test-gdm-bank,
       test-top-failures, test-amp-lck, test-amp-loss.
   * - R7
     - A 9-error codeword gets a degree-8 locator with 2 roots. Correcting the
       roots on the way out, before the mismatch is known, damages 2 more
       bytes where the reference passes the codeword unchanged.
     - critical
     - Chien search and Forney values right behind the solver, corrections held
       until the codeword leaves a longer delay line.
     - test-fecd (every output byte against reedsolo for 9 to 16 errors)
   * - R8
     - Three chained Berlekamp-Massey iterations per cycle take 2.4 to 3.5 ns
       against a 2.22 ns period.
     - major
     - One solver pipelined across codewords, one iteration per stage.
     - test-fecd (back-to-back rows), make syn-fecd
   * - R9
     - A switch flushes context X while one of its writes is staged. The freed
       page goes to context Y, and X's stale write later overwrites Y's word.
     - major
     - Every staged write carries its context's generation number. Stale
       entries are dropped and never forwarded.
     - test-tbuf-aligned (flush with a staged write and the page reused), make formal (tbuf_isolation), test-formal-sva
   * - R10
     - A one-bit epoch brings back an old count two intervals later, and after
       reset RAM rows hold random counts and defect state.
     - major
     - A valid bitmap per bank in flops, cleared at the flip and at reset.
       State rows initialised on context enable.
     - test-csr (context counters read zero from random RAM after power-up and
       after a reset in traffic, intermittent events over several intervals
       with close ticks, an event in the tick cycle), test-looh-r10 (every LO
       counter reads zero after reset from random RAM contents, a BIP-8 job in
       the strobe cycle counts in the new interval, a re-enabled context starts
       clean), test-looh-errors (counts over intervals).
   * - R11
     - Picking the largest lag of 80 contexts and feeding back the decrement
       takes about 7 ns. A naive pipeline underflows or caps a context below an
       ODU3's rate.
     - major
     - Pipelined selection with in-flight correction, idling rather than
       sending a missing word.
     - test-pace-flex, test-pace-odu3, test-pace-highrate, test-top-pace-load
       (test-pace-flex and test-top-pace-load miss the 2-word target)
   * - R12
     - The overhead engine needs about 13 macros before job queues and about 20
       with them, not 8 to 10.
     - major
     - Memory table corrected (19 macros in am_looh). Job queues of 256 jobs,
       sized for every context's frames aligned on all six taps.
     - test-looh-r12 (80 contexts aligned on the three outer taps and the two
       receive inner taps, 76 on the transmit inner tap, no overflow, every
       context counted every frame). No synthesis report of the memory count has been run.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - A receive port whose gearbox stops sending valid beats never declares
       failure, because frame counters advance only on received beats. All
       services stay on a silent port, and with both ports silent the pacer
       sends nothing, not even AIS.
     - critical
     - LOS after a programmable number of cycles without rx valid declares
       server failure. The pacer sends ODU-AIS at the last rate for a failed
       context with no buffered word.
     - test-lrx (LOS), test-top-failures (both ports down sends AIS on egress),
       test-top-protection (rx valid held low on port 0 moves all 80 selectors to
       port 1, and egress resumes without errors), test-snc-timing
   * - S2
     - Both skew FIFOs are full. Port 1 drops tx ready, the mapper stops at once
       and port 0 runs dry in about 20 cycles, well before the 64-cycle
       exclusion. Ready that toggles with short gaps repeats it.
     - critical
     - The mapper emits a word whenever any port pulls. A full FIFO drops the
       word, counts an overrun and recenters alone.
     - test-top-tx-stall, test-ltx-backpressure
   * - S3
     - A full one-slot ring with head and tail in the same page gets a pool
       page. Linked after or before the shared page, it sends word 21 ahead of
       older words.
     - critical
     - The split offset is recorded with the inserted page. The head reads the
       rest of the ring and the start of the shared page before the pool page.
     - test-tbuf-offsets (pool insertion at every head offset)
   * - S4
     - Two chips face each other with the current table in bank 0 and an old
       one in bank 1. One is reset, loads the current table into bank 1 and
       switches. The other accepts bank 1 and demaps with the old table.
     - major
     - Specified management rule: both banks are loaded after reset, and after
       each change the live table is copied into the idle bank.
     - test-top-facing, -s2 and -s3 (two instances, one reset under traffic
       after a table change)
   * - S5
     - Nine symbols of a weight-16 word whose syndromes S1 to S15 are zero give register
       length 8 with a degree-7 locator and 7 roots. The degree-equals-roots
       rule corrects 7 good bytes.
     - critical
     - A codeword is corrected only when L is at most 8 and L, the locator
       degree and the root count are equal.
     - test-fecd (9 symbols of the weight-16 word with roots alpha^1 to alpha^15)
   * - S6
     - Port 1 loses its signal for hours. Management switches to bank 1, and
       port 1 keeps bank 0, which may not be rewritten. No table change is
       possible until the fibre is repaired.
     - major
     - A failed port (or carrier) releases its bank and follows the transmit
       bank. After recovery it delivers nothing until 3 good frames confirm the
       announced bank.
     - test-gdm-bank (a failed port follows the transmit bank)

Code review of the egress pacer
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - P1
     - Egress TREADY stalls. Every context's fill rises with its arrivals, the
       fill term raises its rate for as long as the stall and the catch-up
       last, and the credit grows past the words the buffer holds. The context
       underflows once it has caught up and restarts at its target fill.
     - major
     - The fill term leaves out the whole words of credit beyond the 3 of
       normal operation, which are owed already. The specification derives
       the longest stall that the egress buffer absorbs.
     - test-top-egress-stall (stalls from 100 ns to the longest absorbed, and
       one beyond it)
   * - P2
     - The comparison with the NumPy model holds the fill at its target in
       both, so a fill gain 8 times off passes every pacer test.
     - minor
     - A transient case that starts contexts above their target fill and steps
       their rate, compared with the model's fill and phase error at every
       frame.
     - test-pace-transient, and mutant M45 through test-pace-full

Review of the JC rule
---------------------

The reviewer worked the new rule through the specification and the demapper
and AMP demux RTL, and checked the CRC claims by script. The 24 single-bit
syndromes are distinct and non-zero, and no two-bit error has a zero or a
single-bit syndrome. The generator is (x+1) times a degree-7 factor, so every
error of even weight is detected and none is miscorrected.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - J1
     - An ODU0 sends Cm 454 as JC 01 C6 86. An uncorrectable FEC codeword
       turns JC3 into 8B (error 0D, JC1 and JC2 intact). Syndrome 0D is that
       of JC2 bit 0, so the JC is corrected to Cm 455, which is within P, and
       the multiframe is decoded with 239 of its 455 words misplaced. Before
       the change every odd-weight error was detected. Of the three-bit
       errors 16.0% are miscorrected, and of single random byte errors in JC2
       or JC3, 8 to 11 in 255 give a wrong Cm within P.
     - major
     - am_fecd flags every beat of a row that has an uncorrectable codeword
       or was not decoded whole, am_ohm carries the flag into the ODU4 word
       and am_gdm stores it with each JC. A flagged JC is taken only with a
       zero syndrome, so a random byte error from a failed row is a JC error.
       The three-bit residual on a clean FEC row stays as stated in the
       specification.
     - test-fecd and test-fecd-soak (flag against reedsolo on every beat),
       test-ohm and test-ohm-full-rate (flag on every word), test-gdm-jcfec
       (fails with the JC gate removed)
   * - J2
     - A bit error turns the multiframe index of frame 79 into 78. The frame
       realigns and starts no scan, and the next frame (index 0) flips the
       bank and is delivered with the Cm of the scan before, so every context
       whose Cm changed is decoded on wrong positions.
     - major
     - Every fresh Cm is dropped at a realignment, so the multiframe after it
       is not delivered. The cost is one multiframe of every context of that
       port. Confirming an index jump over a second frame would avoid that
       cost and is not done.
     - test-gmx-cmrange (its model expects the new rule and failed on the
       old RTL). No test hits the index of frame 78 or 79 alone.
   * - J3
     - The FAS alone is errored in frames n to n+4, so OOF is declared at n+4
       and cleared at n+6. Frames n+4 to n+6 store no JC, although their JC
       bytes were readable, so up to three contexts lose a multiframe that
       the old rule decoded correctly when Cm had not changed.
     - major
     - Accepted as the rule: a JC that no good frame stored gives no Cm.
       Storing the JC of a frame that is unsafe only through OOF would keep
       those multiframes, and is not done.
     - test-gdm-jcoof
   * - J4
     - The lost multiframe shows the context as failed on that port for about
       80 frames. With a hold-off of 0 the selector moves, and a revertive
       selector returns after WTR. The defect list of the interface had no
       term for this, so a model written from it flags the switch.
     - major
     - The interface lists a multiframe decoded without a Cm among the raw
       defects of a context's copy, and the README names the hold-off that
       filters it.
     - test-gdm-jcdouble (unit level). The top-level protection case is not
       yet tested
   * - J5
     - An ODU3 carrier with 16 ODU1 loses one JC. The carrier fails for a
       multiframe, its demux loses carrier framing and bank, and each
       sub-tributary's LO framer starts over, so the sub-tributaries return
       up to about 53 carrier frames later, not after one multiframe.
     - major
     - Stated in the specification as the cost for a carrier. Keeping the
       demux state across one lost multiframe is not done.
     - none
   * - J6
     - Counting was undefined for a corrected JC whose Cm is above P, and for
       a JC that was never stored.
     - minor
     - A JC error is a JC that is uncorrectable or above P after correction,
       a corrected JC is one corrected and accepted, each checked JC moves at
       most one of the two counters, and a JC never stored moves neither.
     - test-gdm-jcfix, test-gdm-jcdouble, test-gdm-jcoof, test-csr

Review of the table rules
-------------------------

The management rules for table switches were read again against the
specification, the interface and the RTL of the demapper, the AMP demux and
the tributary buffers.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - T1
     - Port 1 is in LOS for hours and the table switches to bank 1. The
       interface allowed bank 0 to be rewritten only once both ports showed
       bank 1 and were locked, and a failed port is never locked, so no later
       change was possible. A carrier that stays failed on one port blocked
       in the same way, because its demux keeps its old bank and does not
       follow the transmit bank as S6 assumed.
     - major
     - Documents only. An unlocked port reads no bank but the one it reports
       and delivers nothing, so the old bank may be rewritten once both ports
       show the new one, locked or not. Carriers that are not locked do not
       count, and the carrier check is made at least 2 carrier multiframes
       after the ports show the new bank.
     - test-top-amp-r6-lof (copies the live table while port 1 is in LOF),
       test-gdm-bank (unit level)
   * - T2
     - An ODU2 carrier moves to other ODU4 slots while the entries of its
       clients stay the same. The specification did not say whether the
       clients are moved, although their buffer pages change with the
       carrier's slots.
     - minor
     - The specification states the design's behaviour. The buffer walk marks
       every client of a moved carrier, so each is flushed in both tributary
       buffers and its pacer restarts.
     - test-top-probe-carrier-move
   * - T3
     - Two chips face each other. Chip B switches to bank 1 while the software
       of chip A is still writing its bank 1. Both receive ports of chip A
       follow the announcement and demap with the partly written table, so
       words of one context can reach the egress ring of another.
     - major
     - None in the RTL. The specification gives the order of a change across
       two chips and states the hazard as a limitation. A fix needs a ready
       bit per bank in TABLE_CTRL, cleared by every table write to that bank
       and set by software, and a receive port that holds its contexts failed
       rather than take an announced bank whose bit is clear.
     - none

Faults found by the probe tests
-------------------------------

These were found by top-level probe tests after the reviews, and are kept here
in the same form.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - Q1
     - An ODU2 with TCM1 to TCM3 sink and TCM4 source is re-slotted by a table
       switch. The ingress buffer flushes its words and the transmit tap keeps
       counting, so the TCM4 BIP-8 and status land in payload words 320 and
       439 on both lines. On egress the TCM1 to TCM3 clear lands 80 words
       late, and later re-slots move it by 39 to 115 words, for 3 to 4 LO
       frames each time.
     - major
     - Each tributary buffer reports the contexts whose words it drops at a
       flush or recenter. The transmit taps drop the context's frame position
       until its next frame start. The egress stage treats the drop as a port
       change and then takes only a frame start that carries the FAS, because
       the receive framer flags the old phase until LO frame loss.
     - test-top-probe-reslot-tcm, test-looh-restart
   * - Q2
     - An ODU1 and its ODU2 carrier are added by one switch, and the ODU1's
       client starts at the request at +50 ppm. The ingress buffer gives the
       ODU1 its ring at the ODU4 flip, but the carrier takes the new bank about
       44,000 cycles later and nothing reads the ring before that. The ODU1
       counts 3 ingress overflows, starts far above its target fill, loses 374
       words at a recenter and carries 220 all-ones words. An ODU1 and an ODU2
       in an ODU3 fail the same way.
     - major
     - A sub-tributary's ingress words are dropped in front of the buffer, with
       no count, until its carrier's bank in force carries it, so its fill
       starts from zero and the start rule holds. The AMP unit flags such
       contexts on its carrier sweep. The egress side needs no change, because
       its pacer sends the new sub-tributary as ODU-AIS until the demux
       delivers its words.
     - test-top-amp-start, test-amp-switch-start
   * - Q3
     - An ODU2 on the selected port loses signal for 4,000 cycles. Its buffered
       words leave, but the pacer counts the last read twice for one cycle,
       takes the context as drained and sends ODU-AIS with one word still
       buffered. That word leaves after the return, spliced ahead of the
       resumed stream. A lost JC gives the same shape.
     - major
     - The pacer's window of pending reads ends one cycle before the egress
       buffer's fill shows the read.
     - test-top-pace-drain, test-pace-drain
   * - Q4
     - An ODU3 among a 20-slot ODUflex, an ODU2, an ODU2e, an ODU1 and ODU0s at
       full ODU4 load waits at the last scheduler stage behind contexts of
       equal lag in words and strays 2.1 to 2.7 words from its ideal clock,
       judged at every egress word.
     - major
     - Contexts are ranked by their credit 8 cycles ahead, so a fast context
       goes first at equal lag, and a candidate held back only by its busy
       flag stays for the next cycle.
     - test-pace-highrate, test-pace-full, test-top-pace-load (the last still
       misses for the ODU3)
   * - Q5
     - The AMP mux adds reads issued 1 to 4 cycles ago to its queue count,
       while its registered fill already shows reads 3 or more cycles old and
       the queue count still holds the read of the cycle before. Up to 3 reads
       count twice, so with 1 to 3 words left a data position carries an
       all-ones word ahead of a buffered word, for example when a client
       stops.
     - minor
     - Only reads issued 2 cycles before the decision are added to the queue
       count.
     - test-amp-drain

Review of the AMP carrier banks
-------------------------------

Each AMP carrier keeps its own bank in force and takes an ODU4 switch one or
two carrier multiframes late, while both tributary buffers give every context
its new ring at the ODU4 flip. We worked every way in which a context's role
can differ between the ODU4 bank and its carrier's bank through the
specification and the RTL of am_amp, am_top and am_pace: a new, removed or
re-slotted sub-tributary, one made direct and a direct one made a
sub-tributary, one moved to another carrier, a carrier moved, removed or
changed in kind, a context number reused, and a switch while a carrier is not
locked on one port. A new sub-tributary is handled by the ingress drop of Q2.
A re-slot, a moved carrier, a removed carrier and a removed sub-tributary
lose nothing beyond the flush that the specification states. The faults
below are the remaining cases.

We also checked the drop rule against start-up. The register block refuses
every table write to the transmit bank in force, so at the top level no table
is ever loaded into it, and the drop flags of new sub-tributaries are always
formed before the flip that needs them.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - A1
     - An ODU1 of an ODU3 carrier is made a direct ODU1. Each port's demux
       keeps reporting a Cm for it at every ODU4 multiframe until software
       copies the table into the old bank, because it still has SUB set there
       and the demux delivered it before. Once the carrier has taken the new
       bank that Cm is 0, it comes after the demapper's and replaces it in
       the pacer, so the pacer's rate floor sends the context as ODU-AIS.
       If the old carrier fails on a port in that time, the direct context
       is failed on that port too.
     - major
     - Open. The demux must report a Cm, and show a failure, only for a
       context that is a sub-tributary in that port's bank.
     - test-amp-made-direct (fails, 7 Cm reports of 0 words on each port and
       a failure on port 1)
   * - A2
     - The same ODU1 made direct is still read by its old carrier in the
       carrier's old bank, from the new direct ring, until the carrier takes
       the new bank (939 reads). The mapper sends it as ODU-AIS meanwhile,
       because the carrier keeps the fill near zero, and each port's demux
       writes the carrier's words of it into its new egress ring among the
       demapper's (940 words on each port). An ODU1 moved to another carrier
       is read and emitted by the old carrier in the same way, and where the
       new carrier takes the bank first both carriers read it and share its
       position and JC state, so a read finds its buffer empty.
     - major
     - Open. The old carrier must neither read nor place a context that it
       does not carry under the same parent in the ODU4 bank, and each
       port's demux must emit none of it while the carrier's bank differs
       from the port's ODU4 bank.
     - test-amp-made-direct, test-amp-moved (both fail)
   * - A3
     - An ODU1 is removed and later added back. The mux keeps its placement
       mode from before, so where AIS_IDLE_CYCLES is longer than the wait for
       its carrier it starts in data at once, with all-ones words at its
       first positions and data from mid-frame (word 3,763), and carries an
       all-ones word among its data later. The demux keeps its old LO frame
       phase, so egress frame start flags are wrong for several frames. An
       ODU1 made direct leaves its carrier in data at any setting.
     - major
     - Open. The mux and demux state of a context must restart when it
       becomes a sub-tributary.
     - test-amp-readd (fails)
   * - A4
     - An ODU3 carrier becomes an ODU2, and an ODU1 keeps its entry at
       FIRST_SLOT 2. From the ODU4 flip the mapper takes the carrier at the
       ODU2 rate, while the mux builds ODU3 carrier frames until it takes
       the new bank, up to 390 us later. The ODU1 gets about a quarter of
       its rate, so its ring overflows and recenters again and again instead
       of being flushed once.
     - minor
     - Open.
     - none
