Design review
=============

The plan was reviewed twice before design work, by readers who had only the
requirements and the plan. Each finding below is a concrete failing case worked
through the plan. The table gives the fix that the specification now carries and
the test or run that covers it. A finding whose test does not exist yet says so,
and it also stands in the known-issues list of the README.

The egress pacer was also reviewed in its code, and the change of the JC rule
(single-bit correction, and no Cm for a multiframe without a good JC) was
reviewed before its RTL was written. Their findings, and those of the later
reviews and probe tests, are in the tables after the second review.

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
     - test-pace-transient, and mutant M45 through test-pace-highrate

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
       misses for the ODU3, and so do test-pace-full-seed2 and test-pace-pairs,
       see E2)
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

Review of the projected-credit scheduler
----------------------------------------

The change of Q4 (priority by credit 8 cycles ahead, the held candidate and
the stage A maxima for each pick) and the window of pending reads of Q3 were
reviewed from the requirements and the specification, and then checked
against the pacer RTL and its model. We worked these cases through without
finding a fault:

* Ties go to the lower context in the group trees, between the two halves and
  after the stage B correction.
* A priority reaches 63.75 words only after a TREADY stall, for example an
  ODU3 alone after about 175 cycles. Saturated contexts are then served in
  context order, and the catch-up is still work-conserving, so the bound on
  the fill rise of the egress stalls section holds.
* A context in ODU-AIS passes stage A and stage C without a word or a busy
  flag. A context that waits for its target fill has priority 0, and in the
  one cycle after it leaves RUN its word count is 0.
* A restart or flush with a read in flight: a refusal that arrives after the
  restart gives no lag back, because the context is not running, and a read
  that misses returns its output queue slot.
* TREADY low leaves no output credit, so no candidate is held through a stall.
* For an accepted read the window of pending reads covers the two cycles
  after the commit and the fill shows the read from the third, so the read
  is counted exactly once.

With one fast context among slow ones, the fast context tops its half on the
projected term alone (2.8 words for an ODU3) and reaches stage C while its
credit is still below a word. A slow context of that half wins only once its
lag passes that term, and in ``test-pace-highrate`` the pacer idles in 12.6%
of cycles while some context has a word of lag, a word and a free bank
(counted by instrumentation that is not committed). No context misses its
target through this, so it is not listed as a fault.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - E1
     - An ODU0 whose copy has failed drains its buffer, and the read of its
       last word, committed in cycle s, is refused in s+2. In s+2 the refund
       takes the read out of the window of pending reads, but the registered
       fill view was formed in s+1 and still counts it as taken. The context
       shows no word and no pending read, is taken as drained and starts
       ODU-AIS with the word still buffered. The word leaves after the
       return, ahead of the resumed stream, as in Q3.
     - major
     - The drained check, which also decides an underflow, takes the window
       of pending reads as registered, before the refund, so a refused read
       counts as buffered until the fill view shows its word again.
     - test-pace-refused
   * - E2
     - The ODU3 of ``test-pace-full`` spans 1.970 words of its ideal clock
       with the busy banks drawn from seed 1, but 2.260 from seed 2. With each
       busy bank held busy for two cycles, as when both ports write one bank
       in the same cycle, at the same 12% of cycles, it spans 2.405 words and
       the model 2.413, so the miss lies in the pacer as specified. Single
       10,000-cycle slices span up to 2.405 and 2.102 words in the two
       cases, so the miss comes from short excursions behind the clock, and
       slow settling adds only about 0.5 words over the window (slices
       measured by instrumentation that is not committed). The largest
       excursion of ``test-pace-pairs`` follows 9 busy cycles of the ODU3's
       bank from overlapping pairs (cycles 109,065 to 109,073), in which its
       lag rose from 1.6 to 4.8 words. Whether the egress buffer gives runs
       that long at full load has not been measured.
     - major
     - None yet. On a copy of the tree without the held candidate the ODU3
       gave 1.875, 1.867, 1.969 and 2.008 for seeds 1 to 4 (1.970, 2.260,
       1.969 and 2.009 with it) and 2.395 with busy pairs (2.405). The hold
       rule costs margin at some draws, but leaving it out does not meet the
       target at every draw either. The README lists the miss.
     - test-pace-full-seed2, test-pace-pairs (both fail)
   * - E3
     - The ODU3 is the candidate and its bank is busy, so the alternative
       goes. Its priority less one word is still the highest, so the winner
       of stage B is the ODU3 itself, it becomes its own alternative and the
       winner of the other half is dropped. If its bank is still busy in the
       next cycle, that cycle idles. In ``test-pace-full`` 14,056 of 24,034
       holds made the candidate its own alternative and 1,720 cycles idled
       this way while another context could go. At cycle 200,939 context 34
       held both places with its bank busy, and the dropped context 73 had a
       word of lag, 3 words and a free bank. In ``test-pace-pairs`` the
       ODU3's bank stays busy from cycle 109,065 to 109,073, the ODU3 holds
       both places throughout and the pacer sends nothing for 8 cycles while
       its output queue empties, so the egress stops for as long as one
       bank stays busy.
     - minor
     - None. Taking the winner of the other half in that case gave 2.010
       words for the ODU3 of ``test-pace-full`` and 2.397 with busy pairs on
       a copy of the tree, so the lost cycles do not decide the target.
     - none (counted once by instrumentation that is not committed)

Review of contexts that leave a carrier
---------------------------------------

A carrier follows an ODU4 table switch one or two carrier multiframes late.
We worked every way a context can leave or join a carrier through the
specification and checked each case against the RTL. The review of the AMP
carrier banks below found the same faults with tests of its own.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - L1
     - An ODU1 of an ODU3 is made direct. Until the ODU3 takes the new bank,
       the mux still places it and reads its new direct ring, so its client
       words leave on the ODU3 while its own GMP positions starve, and the
       ODU3's demux writes the old role's words into its new egress ring.
     - major
     - While a carrier's bank in force is not the ODU4 bank, the mux and each
       demux skip a sub-tributary that is not under the same parent in the
       other bank. A read decided before the flip is not made after it.
     - test-amp-move-direct, test-amp-made-direct
   * - L2
     - An ODU1 moves from an ODU3 to an ODU2. While both carriers hold it, both
       read its ring and share its position, JC and mode state, so each
       carrier's multiframe start resets the other's positions.
     - major
     - As L1.
     - test-amp-move-carrier, test-amp-moved
   * - L3
     - A context made direct keeps being reported by the demux until the old
       bank is rewritten. Once its carrier has taken the new bank that Cm is
       0 and overwrites the demapper's, so the pacer's rate floor sends the
       context as ODU-AIS. Its copy also fails when its old carrier fails on
       that port.
     - major
     - The demux reports a Cm, and fails a copy with its carrier, only for a
       sub-tributary of the port's ODU4 bank.
     - test-amp-move-direct, test-amp-made-direct
   * - L4
     - A context that joins a carrier keeps the mux mode and the demux frame
       phase of its earlier life. Unless its ingress has been idle longer than
       the idle time of GMX_CFG, it joins in data mode with an empty ring, so
       its first data positions carry all-ones words and its data starts
       mid-frame. Its egress start flags keep the old phase until its LO frame
       is lost.
     - major
     - A sub-tributary that is flagged in the bank its carrier takes joins at
       that multiframe start. The mux sets it back to ODU-AIS and each demux
       clears its LO frame, so it starts like a new sub-tributary.
     - test-amp-move-carrier, test-amp-readd
   * - L5
     - A carrier changes from ODU3 to ODU2 with its sub-tributary entries
       unchanged. Until it takes the new bank, its frames keep the ODU3 format
       at the ODU2 rate, so each ODU1 is read four times too slowly and
       overflows again and again.
     - major
     - A sub-tributary that is not carried unchanged leaves its carrier at
       the ODU4 flip, its ingress words are dropped, and it joins as ODU-AIS
       when the carrier takes the new bank. A carrier whose CM_NOMINAL or
       SLOT_COUNT changes restarts its virtual fill at the flip.
     - test-amp-carrier-kind, test-amp-carrier-kind-up,
       test-amp-carrier-slots, test-amp-reslot-restart,
       test-gmx-carrier-change, test-top-carrier-change,
       test-top-carrier-change-up, test-top-amp-restart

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
below are the remaining cases. Each of them is also a row of the review of
contexts that leave a carrier, which gives the fix.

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
     - The Cm and failure of a context made direct, as in L3. Before the fix,
       test-amp-made-direct saw 7 Cm reports of 0 words on each port and a
       failure on port 1.
     - major
     - As L3.
     - test-amp-made-direct
   * - A2
     - The reads and words of a context that leaves its carrier, as in L1 and
       L2. Before the fix, the ODU1 made direct was read 939 times by its old
       carrier and each demux emitted 940 of its words, and the moved ODU1
       met an empty buffer (a_read_has_word).
     - major
     - As L1.
     - test-amp-made-direct, test-amp-moved
   * - A3
     - The stale mux and demux state of a context that comes back, as in L4.
       Before the fix, an ODU1 removed and added back started in data
       mid-frame (word 3,763) with an all-ones word among its data, and
       egress flagged frame starts at its old phase.
     - major
     - As L4.
     - test-amp-readd
   * - A4
     - A carrier whose kind changes, as in L5. At the top level an ODU3 made
       an ODU2 on 8 of its 31 slots, with its ODU1 kept on the same carrier
       slot, cost the ODU1 6 ingress overflows and 1,327 to 1,666 words at
       egress around the flip, and then an all-ones word in about 1 of every
       25 of its words for good. The carrier kept the count of its old entry,
       so its Cm stayed at 3,816, the most that 8 slots allow, against a
       nominal 3,662.
     - major
     - As L5.
     - test-amp-carrier-kind, test-amp-carrier-kind-up,
       test-amp-carrier-slots, test-amp-reslot-restart,
       test-gmx-carrier-change, test-top-carrier-change,
       test-top-carrier-change-up, test-top-amp-restart

Review of the carrier change rule
---------------------------------

The rule that restarts every sub-tributary that is not carried unchanged, and
the restart of a carrier's count when its rate changes, were reviewed by
reading the specification, the interface and the RTL of am_amp, am_tbuf,
am_gmx, am_top and am_pace. No test or simulation was run for the review.
The cases found sound include a carrier that changes kind or moves, a
sub-tributary re-slotted inside its carrier, a carrier whose only change is
CM_NOMINAL, and one port in frame loss across the flip.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - C1
     - An ODU2 carrier becomes an ODU3 and keeps a sub-tributary at a
       FIRST_SLOT below 4. It takes the new bank at a frame with MFAS mod 16
       equal to 4, 8 or 12, so the first ODU3 multiframe is partial. In that
       frame the mux indexes word 0 with the ODU2 mask and the other words
       with the ODU3 index, while the demux uses index 0 for the whole frame.
       The frame fails the demux's index check, the sub-tributary gets no JC
       for the first full ODU3 multiframe, and each port loses about 474
       words of its first data frame. A sub-tributary of the new bank at
       FIRST_SLOT 4 or above gets no JC for the partial multiframe.
     - major
     - A carrier whose kind differs between its bank in force and the
       announced bank takes the new bank only at a carrier multiframe start
       with MFAS mod 16 = 0, at the mux and at each demux. At such a flip a
       sub-tributary of the new bank whose JC the old format could not carry
       (FIRST_SLOT 4 or above in an ODU2 made an ODU3) takes JC 00 for the
       first multiframe at both ends.
     - test-amp-kind-phase
   * - C2
     - Two chips face each other and follow the order of a change. B switches
       first, then A. B's ports show A's new bank about one frame after A's
       flip, so A may copy its live table into its old bank while its own
       mux carriers keep that bank in force for up to two carrier
       multiframes. The same is allowed in loopback when no port has the
       carrier locked. The copy rewrites the identical entry of an untouched
       ODU1 under an unchanged carrier, A's mux leaves its positions at zero
       for up to a carrier sweep, and B's demux takes about 2 all-zero words
       as its data, so its LO frame slips and it takes BIP-8 errors. Under a
       carrier that changed kind, a sub-tributary then compares as carried
       unchanged and is carried from its flushed ring in its old mode, with
       all-ones words and no restart.
     - major
     - A management rule. Before it rewrites the old bank, software waits
       until every carrier of the new bank shows the new bank in TX_BANK of
       CARRIER_STATUS as well as on each port where it is locked.
     - none. The rule is in the specification and the interface, and no
       test covers it.
   * - C3
     - An ODU3 carrier becomes an ODU2 and is not locked on a port when the
       rewrite is checked. During the lag it keeps the ODU3 format at the
       ODU2 rate, so a carrier multiframe takes 195 us. The far end announces
       the old bank for up to 195 us after its ODU4 flip and flips up to
       390 us after it, but the wait was 2 carrier multiframes (100 us). A
       port that locks at 150 us accepts the old bank and demaps the carrier
       with the rewritten one.
     - minor
     - A management rule. The wait is 2 carrier multiframes of the old format
       at the carrier's new rate, about 390 us for an ODU3 made an ODU2.
     - none. The rule is in the specification and the interface, and no
       test covers it.
   * - C4
     - The banks differ only in the PARENT field of a direct carrier, which
       the carrier does not use. Both tributary buffers flush every
       sub-tributary of the carrier and the pacer restarts them, but the rule
       as first written compared only the parent's ENABLE, KIND, SUB,
       SLOT_COUNT and FIRST_SLOT, so none of them was flagged. The mux kept
       them in data on empty rings, with all-ones words and the old egress
       frame phase.
     - minor
     - The change flag compares every field that the buffers compare, the
       parent's PARENT included, so the flagged sub-tributaries are exactly
       the flushed ones.
     - test-amp-parent-field
   * - C5
     - A port on which the carrier lost lock across a change of its kind
       recovers after the mux has taken the new bank. Its demux still has
       the old bank in force and checks the index with the old mask. For an
       ODU2 made an ODU3 it flips at MFAS mod 16 = 4 with index 0, so in that
       frame each carrier slot takes the words of the slot 4 higher. For an
       ODU3 made an ODU2 it flips with a JC from three ODU2 multiframes
       earlier. The restart of the sub-tributaries hides both, because that
       copy is in signal fail until its LO frame locks, and the words reach
       egress only while a forced or lockout command selects that port.
     - minor
     - Partly. The aligned flip of C1 removes the slot offset of an ODU2 made
       an ODU3. The stale JC of an ODU3 made an ODU2 remains, hidden by the
       restart as above.
     - partly by the aligned flip, and no test covers it

Review of reads sent whatever the buffer has staged
---------------------------------------------------

The change under review removes the busy flags between the egress buffer and
the pacer. The last scheduler stage sends its candidate, or else the
alternative, when the context lags by at least one whole word and sends
ODU-AIS or has a word. The egress buffer refuses a read only when the bank
under the head holds two or more staged writes on arrival. The change aims at
the ODU3 of E2.

The review was worked on an earlier form of the change, in which the flags
stayed and only a context two whole words behind was read against a set flag.
The model of the review already sent every read blind to the flags, as an
upper bound on the refusals. That is the rule now in the design, so the model
figures below stand for it. We worked the change through the requirements and
the specification without reading its RTL, and ran every test-pace case,
``test-tbuf-egress-queue-full`` and the formal job ``tbuf_queue_egress`` on
the tree that carried the earlier form. No top-level test was run for this
review.

The queue and throughput figures below come from a Python model of the egress
writes that is not committed. Both ports walk the slot order of the ODU4
multiframe at 97% valid beats, and every context writes its own ring in the
page and bank layout of the buffer at its Cm, from a random port and a random
fill. A reader reads in 90% of cycles, and an accepted read holds the
retirement of the cycle after its arrival, as in the queue model of the
buffer bench. We ran 80 ODU0 and a mix of an ODU3, a 20-slot ODUflex, an ODU2,
an ODU2e, an ODU1 and eleven ODU0, two seeds each, for 10^6 cycles per run.

We worked these cases through without finding a fault:

* Pacer throughput at full load (ρ = 0.908, so 9.2% of cycles are spare). With
  every read sent blind to the flags, the model refused 0.42% to 0.53% of
  reads, far below the spare cycles. A refused read returns its lag, and
  whether the next read is refused depends on the writes and not on the lag,
  so refusals do not feed back. One bank held two or more staged writes for
  at most 7 cycles in a row, which bounds the cycles that one urgent context
  can waste in a row where the old rule sent the alternative. The catch-up after a stall
  loses about 0.5% of its cycles to refusals, where the old rule idled
  whenever both picks were busy (about 1.4% of cycles with independent
  banks).
* Flushes, restarts and ODU-AIS. A context in ODU-AIS or waiting for its
  target fill sends no read, a refusal after a restart returns no lag, and
  stale staged writes of a flushed context count toward the two that refuse a
  read, all as before.
* A refused read of the last buffered word. The drained check counts every
  read committed in the two cycles before, whatever refused it.
  ``test-pace-refused`` and ``test-pace-drain`` passed on that tree.
* A read often finds the newest word of its own context still staged and
  takes it by forwarding, where the old rule waited for the flag to clear.
  The specification gives forwarding for reads of staged words and we found
  no fault in it. ``test-tbuf-egress-read-busy`` drives that case.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - H1
     - Bank b holds one staged write in every cycle, because one port or the
       other writes it each cycle, so it shows busy. Two contexts with heads
       in b are read in cycles t and t+1. Each finds one staged write and is
       accepted, where the old rule refused both, and each holds the retirement of the cycle after its arrival. Both ports
       write b in t+1 and t+2, so the queue goes from 1 to 3 entries, and in
       t+2 it has one free entry and the word of port 1 is refused as an
       overflow of a context that did nothing. Under the old rule the queue
       reaches 3 and nothing is lost. One such read needs three double-write
       cycles to lose a word, and no read needs four. A read that the old
       rule accepted (bank empty two cycles before, one write since) holds
       the same retirement, and the same two reads and two double-write
       cycles lose a word under it too. The change keeps the shortest losing
       run but drops the condition of an empty bank, and it aims its reads at
       banks that have been busy. In the model no write was refused under
       either rule, and both ports wrote one bank in two cycles in a row 0 to
       85 times per 10^6 cycles and never in three.
     - minor
     - None for the change. Neither rule bounds the runs in which both ports
       write one bank, so isolation on egress rests on those runs being
       rare, as it did before.
     - formal job tbuf_queue_egress proves only the depth of 4 that the
       refusal keeps (pass, unbounded, 7 s), and
       test-tbuf-egress-queue-full (pass) drives refusals on purpose. No
       test reads against a set flag while both writers fill the bank, and
       test-top-isolation-odu0 and test-top-isolation-mix, which would count
       such a loss, have not been run on the change.
   * - H2
     - The specification still gives the old rule. The read handshake says
       that a read chosen against a set flag will be refused, that the
       buffer refuses a read whose flag was set and that no read is ever
       sent against a set flag. The staging queue bounds say that a read
       seldom keeps a non-empty egress queue from retiring, while an urgent
       read now does so by design. Stage C and the held candidate give no
       two-word exception. A model written from the specification therefore
       refuses the reads that the change relies on, which is what the pacer
       bench does (H3). The 12% loss of the throughput paragraph belongs to
       the old refusal rule, and under the new one the model refused about
       0.5% of blind reads.
     - major
     - The specification gives the rule in the stages of the egress pacer,
       the read handshake with the egress buffer and the staging queue
       bounds. The busy flags are gone, stage C sends on lag and word count
       alone, the buffer refuses only a read that finds two staged writes,
       and an accepted read holds one retirement of its bank.
     - specification, sections Egress pacer, Read handshake with the egress
       buffer and Staging queue bounds
   * - H3
     - The pacer bench still holds the old rule. am_pace_chk asserts that no
       read goes out against a set flag, tb_pace refuses every read whose
       flag was set, and pace_model.py never picks a context whose bank is
       busy. On this tree 10 of the 19 test-pace cases stop at am_pace_chk
       with "read of context N against its busy flag" between cycles 1,010
       and 78,864 (full, full-seed2, pairs, highrate, odu3, burst, stress,
       reslot, flex and transient). Only flex, transient, full-seed2 and
       pairs are known failures from before the change. With the assertion
       relaxed the bench would still refuse the urgent reads, so the aim of
       the change has not been measured, and test-pace-full, which catches
       mutant M45, fails on the clean tree.
     - major
     - The pacer bench counts staged writes per bank and refuses a read at
       two, and its model follows the same rule. Mutant M45 is run against
       test-pace-highrate, which passes on the clean tree.
     - test-pace-busy-runs and the test-pace cases
