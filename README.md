# Allemande-MXP

Allemande-MXP is a dual-port OTU4 multiplexing processor in synthesizable
SystemVerilog. It grooms up to 80 lower-order ODUs (ODU0, ODU1, ODU2, ODU2e, ODU3
and ODUflex) by GMP into one ODU4, with a second AMP stage for ODU1 and ODU2
inside ODU2 and ODU3 carriers. It carries the ODU4 on two OTU4 lines with
RS(255,239) FEC, monitors PM and TCM1 to TCM6 on the ODU4 and on every LO ODU,
selects each tributary from either line, and delivers each tributary back out
at its own rate. The block runs on one 450 MHz clock and targets ASAP7.

```
                 +------------------------------------------------------------------+
 AXI-S ingress ->| tbuf (ingress) -> amp mux -> [looh tap] -> gmx --+--> ltx0 ------|-> line 0 tx
                 |                                                  +--> ltx1 ------|-> line 1 tx
 line 0 rx ----->| lrx0 -> fecd0 -> ohm0 -> gdm0 -+-> [looh tap] -+                 |
 line 1 rx ----->| lrx1 -> fecd1 -> ohm1 -> gdm1 -+-> amp demux --+-> tbuf (egress) |
                 |                                  snc selects --^   -> pace       |
                 |                                                 -> [looh egress]-|-> AXI-S egress
 AXI4-Lite ----->| csr (registers, tables, counter RAM, irq)   looh engine (SRAM)   |
                 +------------------------------------------------------------------+
```

The design is specified in `doc/spec.rst`, the ports and registers in
`doc/interface.rst`, and the review findings with their tests in
`doc/design_review.rst`. Software sees the block through `sw/am_regs.h`.
This is not a release. Two small builds are laid out, the fix of one JC data
fault has passed its unit tests but not yet its top-level test, and the
top-level test on the netlist has not run (see Layout on ASAP7 and the known
issues).

## Features

Every unit is built, wired into `am_top` and tested in its own testbench:

- Frame hunt at any of the 256 bit offsets, OOF/LOF, OOM/LOM and LOS, and the
  frame-synchronous descrambler (`am_lrx`).
- A 16-way interleaved RS(255,239) decoder with one pipelined key-equation
  solver, Chien search and Forney correction ahead of a RAM delay line, the
  bounded-distance failure rule, and corrections kept with their own row after
  an index jump (`am_fecd`).
- FEC strip, SM termination and ODU4 PM and TCM1 to TCM6 monitoring with
  persistence, IAE and BIAE suppression, server failure and ODU4-AIS, and
  backward BDI and BEI (`am_ohm`).
- The line transmitter with its skew FIFO, lane expansion, overhead insertion,
  BIP-8, RS encoder, scrambler and maintenance signals (`am_ltx`).
- GMP mapping of 80 contexts over 80 slots with Cm from buffer fill (a virtual
  fill for AMP carriers), JC with CRC-8, ODU-AIS for a stopped ingress and
  double-buffered tables switched at a multiframe boundary (`am_gmx`), and the
  matching demapper, which decodes each frame with its own received multiframe
  index, with in-band bank tracking and LO frame delineation per port. A frame
  whose FAS and MFAS both fail under the current alignment is not demapped,
  and each word carries its frame's failure status through the delay line
  (`am_gdm`).
- The AMP second stage: transmit mux for ODU1 in ODU3, ODU2 in ODU3 and ODU1 in
  ODU2 with justification from buffer fill, and one demux per port with JC
  majority vote, carrier bank acceptance, each JC read in the bank its own
  frame announces, and the JC of the two frames that bring a carrier into
  multiframe taken once the third confirms them (`am_amp`).
- Maintenance signals inserted by command (LCK, OCI, AIS) start and end at a
  frame boundary of the ODU they replace, on the ODU4, a direct tributary, a
  carrier or a sub-tributary toward the line, and on every context toward
  egress (`am_ltx`, `am_looh`).
- The shared tributary buffer with rings of 20n words, a capped pool, per-bank
  staging queues with generation numbers, overflow recentering, the
  sub-tributary page split, and in the egress build a write refused and counted
  as an overflow of its own context when its bank queue is full (`am_tbuf`).
- The egress pacer with a per-context rate loop, a pipelined largest-lag
  scheduler, a restart on every slot change and AIS for failed contexts. It
  reads the egress buffer through registered busy flags and a registered
  refusal, so no combinational path crosses the two units (`am_pace`).
- The LO overhead engine: BIP-8, overhead capture and source rewrite taps on
  the transmit, receive and egress streams of direct tributaries and, inside
  the AMP mux and demux, of AMP sub-tributaries, and one time-shared engine with
  its state, TTI and counters in SRAM (`am_looh`).
- Protection selectors for 1+1 and SNC/P with G.873.1 priorities without APS,
  hold-off, WTR, revertive and non-revertive operation, and lockout, forced and
  manual commands, with each selector's settings and state in a one-port RAM
  visited by a sweep (`am_snc`).
- AXI4-Lite registers, the context table and the per-context counters in RAM
  behind valid bits, table broadcast and the interrupt (`am_csr`).

## Use

```
make ci                       # what CI runs: lint, elab, proofs, every test and the mutants in one pool, then coverage
make lint test elab mutants   # the checks one after another
make coverage                 # merged line and branch coverage of the unit benches, and the cover points
make test-<name>              # one test, for example test-fecd
make formal                   # every SymbiYosys proof, one line each
make formal-<job>             # one proof
make mutants-equiv            # equivalence proofs of the mutants that no test can see
make syn-<unit>               # ORFS synthesis and slow-corner timing of one unit
make synth                    # every unit netlist, am_top's own logic, one OpenSTA session over the block
make gls                      # the netlist at 8 contexts, one top-level test on it and its release from reset from X
```

`.ci/run` installs ccache and python3-venv with apt where they are missing, the
Python packages into `build/venv`, and runs `make ci`. Tests need Verilator
5.052, slang, Yosys, SymbiYosys with yices and bitwuzla, ccache, and the Python
packages `reedsolo` and `numpy` from PyPI. Simulator builds compile through
ccache in `build/ccache`, which the mutant copies share. Unit benches are built
with line coverage unless `COVERAGE=0` is given, and the top-level benches
always without it (see known issues). Checks that fail for a reason listed in
`dv/known_failures.txt` are reported but do not fail `make ci`.

`make gls` checks the synthesized netlist and runs outside CI. It first
synthesizes the block bottom-up at 8 contexts on the full 80 slots
(`make gls-netlist`, the same as `make synth-units SYN_CONTEXTS=8`), which
leaves one netlist per unit build and one of am_top's own logic in
`build/synth-c8/netlist`. A unit whose elaboration at 8 contexts equals its
full-size one, compared without source line attributes, takes the full-size
netlist from `build/syn` when one exists. Two checks then run on that netlist:

- `make gls-top` runs `test-top-odu0-p0` (`+TEST=odu0 +PORT=0`, seed 3) in the
  top-level testbench in Verilator, from random initial state. The bench's
  buffer and protection probes reach into the RTL hierarchy, so they are off.
  Yosys writes a model of every standard cell from the flow's Liberty files
  into `build/gls`, and the fakeram macros use the models in `rtl/sim`. Each
  unit netlist is verilated alone into a library, two at a time
  (`make gls-libs`, `GLS_LIB_JOBS`), and the bench links the libraries,
  because Verilator needs about 27 KB per cell to take the block in one piece.
  The run prints a `PROGRESS` line every 10,000 cycles (`+PROGRESS=`).
- `make gls-x` runs `dv/gls/tb_gls_reset.sv` in Icarus with the PDK's own cell
  models and no initial values. It holds `rst_n` low for 10 cycles with the
  clock running, every valid low, every ready high and all data zero, and then
  releases it. It fails if any of the 15 control output bits (`tx0_valid`,
  `tx1_valid`, `egr_tvalid`, `egr_tuser`, `ing_tready`, the three AXI4-Lite
  readies, `bvalid`, `rvalid`, `bresp`, `rresp` and `irq`) is not 0 or 1 in the last cycle of reset or on any
  cycle from the 16th to the 512th after release, and prints each such output
  by name. Unknown bits on the data outputs are counted but do not fail it.

Both checks fail when a netlist file is missing, and at a wall-clock limit of
4 hours (`gls-top`) or 1 hour (`gls-x`). `make gls` fails when the synthesis or
either check fails.

## Measured results

Figures measured in this tree, each with the make target that produced it.
Timing figures come from synthesis and OpenSTA at the slow (WC) corner with a
2,222 ps clock, before placement. Layout figures are under Layout on ASAP7.

| target (requirement) | measured | make target |
|---|---|---|
| FEC: every pattern of up to 8 byte errors is corrected | 2,879 codewords with 0 to 8 errors (row edges, split beats and parity bytes included), 0 mismatching | `make test-fecd` |
| FEC: 9 to 16 errors match the reference decoder | 1,473 codewords with 9 to 16 errors, every byte and the uncorrectable count equal to reedsolo's. After index jumps, 4,842 half-rows decoded and 1,288 passed unchanged, as the bench model predicts | `make test-fecd` |
| Frame alignment at every bit offset | all 256 offsets acquired and descrambled | `make test-lrx` |
| Pacing: within 2 words of an ideal clock after 200 frames | ODU0 at +100 and -100 ppm: 0.557 words; one 80-slot ODUflex: 1.808 words; an ODU3 among 49 ODU0: 1.444 words; all 80 slots with the top-level mix and 12% of cycles busy per buffer bank: 1.908 words (2.0 words from the NumPy model); a context started 64 words above target and stepped between +100 and -100 ppm: fill and phase error within 1.0 and 1.037 words of the model at every frame (tolerance 2 words), and a copy with the fill gain multiplied by 8 fails it (mutant M45) | `make test-pace-ppm`, `test-pace-flex`, `test-pace-odu3`, `test-pace-full`, `test-pace-transient` |
| Egress TREADY stalls up to the specification's bound | five ODU0 at a load of 0.054 words per cycle, bound 6,169 cycles: stalls of 45 to 6,169 cycles move no counter and leave every context within 0.586 words of its ideal clock; a stall of 20,000 cycles costs each context 1 or 2 overflows, 1 underflow and a jump to a frame start per overflow, each counted on its own context, with 0 byte errors | `make test-top-egress-stall` |
| Cm at both ends of its range in a full ODU4 | Cm = P = 19,080 and Cm = 0 carried and demapped | `make test-gmx-cmrange`, `test-top-cm-range` |
| JC errors at the demapper | 24 single-bit errors on 16 contexts corrected and counted as corrected with no word lost; 276 two-bit errors counted, each costing its context one multiframe on that port and nothing else; 4 JC lost to 5 frames flagged OOF cost their contexts one multiframe and count nothing (unit level) | `make test-gdm-jcfix`, `test-gdm-jcdouble`, `test-gdm-jcoof` |
| One ODU0 end to end through each port | bytes in order and unchanged, 0 BIP-8 or FEC errors on the clean line | `make test-top-odu0-p0`, `test-top-odu0-p1` |
| Transmit stall of 100 us on one port | 0 errors on the other line, 0 ingress overflows | `make test-top-tx-stall` |
| Isolation over 2,000 frames with 80 ODU0 | 80 ODU0 on 80 slots over 2,004 frames: 64 untouched contexts with 0 byte errors, 0 BIP-8 errors and 0 counter changes, during adds, removes, re-slots, client stops, AIS rounds and overflow rounds, each overflow counted only on its own context | `make test-top-isolation-odu0` |
| Isolation over 2,000 frames with a mix of every direct type | ODU0, ODU1, ODU2, ODU2e, ODU3 and ODUflex on all 80 slots at up to +-100 ppm over 2,001 frames with adds, removes, re-slots, a failed tributary, one with AIS and one overflowing: 14 untouched contexts with 0 byte errors, 0 BIP-8 errors and 0 counter events, and 0 byte errors on the 7 touched contexts | `make test-top-isolation-mix` |
| Isolation with AMP carriers | two ODU3 and one ODU2 carrier with their sub-tributaries among direct contexts: 33 untouched contexts with 0 byte and 0 BIP-8 errors, carrier Cm 14,712 to 14,713 (ODU3, nominal 14,712.68) and 3,662 to 3,663 (ODU2, nominal 3,662.65) on both lines. Every top-level AMP test passes: re-slots, carrier LOF, maintenance signals, AMP registers, carrier protection and one of sixteen ODU1 in AIS, each with 0 errors on untouched contexts | `make test-top-amp-carriers`, `test-top-amp-*` |
| Fault onset inside a carrier frame | at most one mixed word per sub-tributary, then fault words within the interface's bound: a broken carrier put 433 fault words on each client (bound 597), a carrier LCK 89 (bound 90) | `make test-top-amp-protection`, `test-top-amp-regs` |
| FAS or MFAS errors alone cost no data | 10 FAS-only and 14 MFAS-only frames: 0 byte, order and LO BIP-8 errors, no OOF, 41 FEC corrections for 41 bytes hit; each frame with both wrong is not demapped, and its contexts miss words with no foreign word | `make test-top-oh-errors` |
| Short failures of the selected port | LOF for 9 frames and a 600-cycle LOS followed by random frames with index 79: no word that no client wrote reaches egress, and every context resumes | `make test-top-short-fail`, `test-gdm-restart`, `test-gdm-los79`, `test-gdm-failgate` |
| Far-end restart (two chips facing each other) | seeds 37, 53 and 71: 0 foreign words after the reset, 0 egress overflows and underflows on all 16 contexts of each chip, every gap covered by ODU-AIS, longest egress silence of a started context 822, 886 and 906 cycles (bound 2,527 to 2,534) | `make test-top-facing`, `-s2`, `-s3` |
| Pacer after an outage and after a Cm of 0 | eight contexts losing words and Cm for 90 frames: ODU2 peak fill 66 words (cap 224), 0 overflows; an ODU0, ODU1 and ODU2 given Cm 0 for 140 frames after a failure: egress 0, 0 and 0.185 words behind the nominal rate (tolerance 2) | `make test-pace-restart`, `test-pace-zero` |
| ODU4 overhead through the loop | 916 injected bit errors over 150 frames: for SM, PM and every TCM the BIP-8 count, the BEI sent back and the far-end BEI counter all equal the model's 446; AIS, OCI and LCK by command, TIM, LTC and IAE declared and cleared within their persistence; BDI returned on the same port | `make test-top-ohm` |
| Protection moves within 3 frames of the defect | port failure moving all 80 contexts: fibre cut and random data 162 cycles each (0.308 ODU4 frames); PM LCK 189 and PM AIS 49 cycles (1+1), TCM3 AIS 109 and TCM5 LTC 199 cycles (SNC/P) from the defect declaration read back to the selector move, worst 0.38 frames; in the selector's own bench all 80 contexts failing in one cycle move within 163 cycles, or 217 under register traffic at the highest rate | `make test-top-protection`, `test-top-prot-defect`, `test-snc-timing`, `test-snc-all-fail` |
| Hold-off, WTR and commands | WTR of 30 frames returns to working 14,645 to 16,003 cycles (27.9 to 30.5 frames) after the reads around the last SF clear; a hold-off of 40 frames declares after 20,904 cycles (39.8 frames); a port defect that clears inside a hold-off does not move the selector; lockout, forced and manual switches against SF and both ports failing agree with the selector model | `make test-top-protection`, `test-top-prot-wtr`, `test-top-prot-holdoff`, `test-top-prot-commands`, `test-top-prot-both` |
| LO overhead at the top level | 80 ODU0 with every level in mode both: 1,432 LO frames and 33,432 overhead bytes checked on a clean loop with 0 errors; a mix of 30 contexts of every direct type: 1,471 frames, 0 errors; 30 injected payload bits give 30 BIP-8 errors on every level and the matching BEI on both lines; 90 of 90 injected bits counted across 4,002 PM intervals; every LO defect declared and cleared with its consequent action | `make test-top-looh-clean`, `-clean-mix`, `-bip`, `-defects`, `-counters` |
| LO overhead on AMP carriers | every level of two carriers and their sub-tributaries in mode both with 0 errors; 12 bits injected into one ODU1 of an ODU3 count 12 on every sink level of that ODU1 and of its carrier on the port with the errors, 0 on the other; one ODU1 of sixteen in AIS declared and cleared after 3 frames on all seven levels, nothing on the others | `make test-top-looh-amp-clean`, `-bip`, `-ais` |
| Maintenance signals written in the middle of a frame | LCK, OCI and AIS on a direct ODU3 each cover 8 whole frames on both lines, and LCK and AIS on an ODU2 inside an ODU3 6 whole frames, with no frame that mixes data and pattern; each declared after 4 pattern frames (persistence 3) and cleared after 3 clean ones; 0 byte and BIP-8 errors on the untouched contexts. EGR_MAINT LCK, OCI and AIS on a direct ODU3: 0 egress frames that mix data and pattern | `make test-top-maint-direct`, `test-top-maint-sub`, `test-top-egr-maint`, `test-looh-maint` |
| AMP sub-tributaries from their first client word | 0 words lost at start-up on 9 sub-tributaries (carrier slots 0 to 4 and 9, three added to running carriers) and 3 direct contexts; in the AMP bench every ODU1 of an ODU3 starts at word 478 and every ODU1 of an ODU2 at 956, as the model gives | `make test-top-amp-startup`, `test-amp-reslot` |
| Random data on the selected port | 3 rounds of random data on port 1 with every selector moving to port 0: 0 foreign words at egress on every context (bound 6 to 185 words per context) | `make test-top-prot-random` |
| Reset in traffic and the first cycle after it | resets of 1 and 19 clock edges with an ingress word on offer: no ready and no transmit valid from the first edge of reset to the second edge after release; a write of IRQ_MASK, a read of ID and an ingress word offered in the first cycle after release are taken, and every context runs strict again | `make test-top-reset-rst_n` |
| Protection with carriers over all 80 slots, random failures and commands | 17 clients (ten of them inside an ODU3 and an ODU2 carrier) on all 80 slots, two rounds of 4 and 4 random commands with both ports failed in turn (ODU4 AIS then random data, LOS then LOF) and restored in random order: every selector state equal to the selector model's after each step, every move within 3 frames of the declaration (worst 162 cycles, 0.31 frames, for LOF, 157 for LOS, 149 for AIS, and within 791 cycles of the onset of random data), 0 foreign words, a sub-tributary's mixed word under ODU4-AIS within the interface's carrier fault rule. The direct contexts moved back to port 0 during its LOS resume within the switching bounds | `make test-top-prot-wide` |
| Far-end restart followed by a frame whose MFAS matches | three restarts on port 0 at payload words 421, 371 and 359 of row 4, each followed by a random frame with the expected MFAS and index and six missed frames: on each of five contexts the egress carries its words up to the restart, then exactly its data positions after the restart as foreign words (0 to 45, 212 in all) and nothing of the matching frame; the two contexts of port 1 see 0 errors and 0 counter events | `make test-top-restart-match` |
| Reset state and the first access after each reset | resets of 1, 9 and 79 edges, idle, with a write address taken and no data, and with a read response held: no ready, response valid, transmit valid or egress valid from the first edge of reset to the second after release; the first read of SNC_WTR, the context table and a context counter returns its reset value, the first write of SNC_HOLDOFF and CTX_CFG lands and a slot write is refused with SLVERR, one response each and none for the cut transaction; 691 registers (global, port, selector, LO, both table banks, context counters) read their reset values | `make test-top-reset-access` |
| LO TTI capture | four captures (PM sourced, TCM3 sink, TCM6 transparent, TCM5 of a second context) complete after 64 LO frames with all 64 bytes equal to the model's; a capture of context 100 never completes | `make test-top-tti-capture` |
| Transmit enable and the mapper's idle time | each port disabled for 60 frames: 1 overrun counted and its IRQ_STATUS bit set on re-enable, 0 errors and 0 transmit events on the other port; AIS_IDLE_CYCLES at 65535, 30000 and 1500: the first ODU-AIS frame 66,586, 31,443 and 2,597 cycles after the client's last word, never before the idle time | `make test-top-tx-enable`, `test-top-ais-idle`, `test-gmx-idle`, `test-ltx` |
| OOM and LOM on a line port | MFAS replaced in 4, 7 and 21 frames in a row with LRX_LOM_FRAMES at 8: no OOM after 4; OOM declared at frame 5 and cleared at the third clean frame; LOM declared at frame 13 and cleared 8 frames after in multiframe, with SERVER_FAIL, CTX_SF, SM BDI, ODU-AIS on egress and IRQ_STATUS bits 2 and 6 (bit 6 again when it clears); OOM alone failed nothing and lost no word; 32 MFAS bytes hit and 32 corrected, 0 errors on port 1 | `make test-top-oom-lom` |
| BIAE and IAE on ODU4 TCM levels | BEI 1011 on TCM4 and STAT 010 with BIP-8 errors on TCM2 of port 0: the TCM4 BEI counter 80 (18 left out under BIAE), the TCM2 BIP-8 counter 14 (23 left out under IAE) and the 14 BEI sent back all equal the model's, and each defect was declared and cleared at the model's frame | `make test-top-odu4-biae` |
| Interrupt events | bits 0 to 9, 11, 12, 15, 17 and 19 each set by its own event, sticky after the cause, driving `irq` only through IRQ_MASK, kept by a write of 0 and cleared by a write of 1; bits 6 and 7 set again when server failure clears; bit 20 never set. Bit 10 and the JC error counters of port 1 and of the context count a JC CRC error hit on the standby port at the scan 79 frames later (the test waits up to 82 frames). **The test fails** on the known JC data fault: 52 scoreboard errors, all-zero words on the egress of that context once it is forced onto port 1 (see `dv/known_failures.txt`). An event and a write of 1 in one cycle leave the bit set, on bits 8 and 16, with writes from 4 edges before to 4 edges after the event's cycle | `make test-top-irq-events` |
| Line transmit underruns | each port's tx ready held low for 100 us: 87 and 86 overruns on the stalled port and its IRQ_STATUS bit set, 0 underruns and 0 overruns on the other with its bit clear; 0 underruns on either port and no beat missing on either line. No stimulus at the pins causes an underrun, so the counter has only been seen at 0 | `make test-top-tx-underrun` |
| Build with 8 contexts on 80 slots | the port 0 ODU0 test passes on the RTL at 8 contexts; every build is linted and the block elaborated at both sizes | `make test-top-odu0-p0-c8`, `make lint`, `make elab` |
| Counters and tables from random RAM contents | every per-context counter and context table entry reads zero after power-up and after a reset in traffic | `make test-csr` |
| Coverage of the RTL, 90% of lines and branches | lines 97.9% (2,643 of 2,701) and branches 97.8% (1,783 of 1,824) over the unit benches, every unit at 90% or more, with exclusions and reasons in `dv/coverage/exclusions.txt`; every cover point of the test plan hit. The top-level benches are not instrumented | `make coverage` (in `.ci/run` of a9d631a) |
| Formal: buffer isolation and ordering at 4 contexts, 64-bit word | isolation of the pointer state proved unbounded (k-induction), an ingress staging queue and an egress staging queue never above 4 entries unbounded, order and no loss or duplication to depth 9, isolation of pool pages to depth 10 | `make formal` |
| Formal: table-switch atomicity | proved unbounded (abc pdr) at 4 contexts and 4 slots | `make formal-gmx_switch` |
| Mutants | 44 rows (M31 left the table when its line left am_snc): 35 killed by the test named in `dv/mutants.tsv`, 8 marked equivalent and 1 waived (M21). Of the 8, M02 (eqy, 2,235 partitions, 1,644 s), M26 (Yosys equivalence of the ingress and egress builds, 241 s), M30 (the same for am_gdm, 742 s) and M40 (miter, 34 s) were proved on this tree. M16 and M20 (miters that start both copies from reset), M28 and M43 were proved earlier on files that have not changed since | `make mutants`, `make mutants-equiv` |
| Timing at 450 MHz, whole block | **Not finished** on this tree. The bottom-up run timed every unit but am_pace, whose synthesis got no slot and which was linked as a black box, so `make synth` exits 1: worst slack +486.2 ps (TNS 0) over 2,388,696 cells, 322,686 flops and 50 macros, on unit netlists of earlier trees (table below). am_pace alone meets 450 MHz by +179.4 ps (`make syn-pace`) | `make synth` |
| Gate level: the synthesized netlist passes one top-level test and leaves reset from X with every control output known | Reset from X **passes**: in Icarus with the PDK's cell models and no initial values, all 15 control output bits of am_top are known in the last reset cycle and on every cycle from the 16th to the 512th after release, and no data output bit is unknown either (938 s, 15.9 GB peak). The top-level test on the netlist (`gls-top`) was still building when this tree was written, so it has **no result**. The netlist at 8 contexts was synthesized unit by unit from the RTL at 0de91ba in 61 minutes (`make gls-netlist`); am_lrx, am_fecd, am_ltx and am_ohm (both ports) took their full-size netlists, because their elaborations at both sizes compared equal, and am_gdm's port 1 took the netlist of port 0. Without the egress buffer it holds 1,236,774 standard cells for 17 unit instances and am_top's own logic. The fixes merged after 0de91ba (pacer, AMP start-up, LO egress, transmit enable, idle count) are not in it | `make gls-x`, `make gls-top`, `make gls-netlist` |
| CI run time (aims: 60 minutes on two cores, 30 on eight) | eight cores: 2,265 s (38 minutes) from a fresh clone of a9d631a with an empty HOME and the machine otherwise idle, 191 passed, 0 failed, 1 listed (`test-top-irq-events`); the pool counted 17,674 CPU seconds. Two cores: **missed**, not measured. Half the pool's CPU time gives about 147 minutes, over the aim and over CI's 120-minute limit, although CPU time with all eight cores busy runs above that of a two-core machine (13,459 s on 160b47b, which had 20 fewer tests) | `.ci/run` |

Slow-corner timing after synthesis. The whole-block figures come from the one
OpenSTA session of `make synth` (am_top linked from every unit netlist but
am_pace's, constraints on am_top's ports only). The unit-alone figures come from
`make syn-<unit>`, with input and output delays from `syn/constraint.sdc` (a
path from an input to an output has 839 ps). The commit column gives the last
change to the unit's own files before its netlist was written. Every unit
except am_snc and am_csr has changed since (demapper miss flag through am_lrx,
am_fecd, am_ohm and am_gmx, the AMP and LO tap fixes, the pacer read path and
the staging-queue refusal), so none of these rows is of the final tree.

| build | slack inside the block (ps) | slack alone (ps) | cells | flops | macros | netlist from | make target |
|---|---|---|---|---|---|---|---|
| am_top own logic | 2,042.8 | | 4,761 | 2,666 | 0 | ed0ff1d | `make synth` |
| am_lrx (x2) | 1,395.3 | 916.4 | 18,671 | 2,326 | 0 | 01daba4 | `make syn-lrx` |
| am_fecd (x2) | 1,338.3 | 1,180.7 | 184,865 | 20,532 | 4 | 01daba4 | `make syn-fecd` |
| am_ohm (x2) | 1,451.6 | 543.7 | 24,410 | 4,096 | 0 | 01daba4 | `make syn-ohm` |
| am_ltx (x2) | 1,310.6 | 856.9 | 112,820 | 19,425 | 0 | 01daba4 | `make syn-ltx` |
| am_gdm (x2) | 1,152.5 | | 89,976 | 16,427 | 2 | d8972eb | `make synth` |
| am_gmx | 926.6 | 373.7 | 180,270 | 24,666 | 0 | 01daba4 | `make syn-gmx` |
| am_amp | 789.8 | | 345,943 | 44,916 | 0 | 457a4b4 | `make synth` |
| am_tbuf (ingress) | 700.0 | | 307,568 | 39,073 | 8 | 20dd900 | `make synth` |
| am_tbuf (egress) | 543.1 (old read path) | 611.4 | 375,251 | 39,877 | 8 | 457a4b4 inside, the new read path alone | `make synth`, `make syn-tbuf-egress` |
| am_pace | not linked | 179.4 | 190,570 | 26,497 | 0 | pace read path | `make syn-pace` |
| am_looh | 902.6 | 341.3 | 240,489 | 35,215 | 19 | 01daba4 | `make syn-looh` |
| am_csr | 666.4 | 634.4 | 71,011 | 9,623 | 2 | ed0ff1d | `make syn-csr` |
| am_snc | 1,563.2 or more | 1,174.8 | 8,808 | 1,207 | 1 | 01daba4 | `make syn-snc` |

In the whole block the worst path (+486.2 ps) runs from the mapper's read
context in am_gmx through am_amp to the ingress am_tbuf. The egress am_tbuf inside
the block is the netlist of 457a4b4, before the pacer read path changed, and
its figures alone are of the new read path before the staging-queue refusal.
The pacer and the egress buffer now meet with registered busy flags, a
registered read and a registered refusal, so no combinational path crosses
them. The unit outputs that still follow a unit input in the same cycle are
listed with their reasons in `doc/interface.rst` (Paths between units). No
synthesis log shows a latch, a combinational loop or a dropped initial value.

## Layout on ASAP7

The block is laid out unit by unit with the stock OpenROAD flow on ASAP7, from
`syn/config.mk` and `syn/constraint.sdc`, at 450 MHz with separate minimum and
maximum delays on every port. A unit of up to about 60,000 cells is laid out
whole. A larger unit whose size follows the context count is laid out with 8
contexts on the full 80 slots (builds ending in `-c8`, `AM_CONTEXTS=8`).
`am_fecd` and `am_ltx` keep their size at any context count, and `am_amp`
(161,786 cells) and the ingress `am_tbuf` (135,181 cells) are still too large
at 8 contexts, so each of their sub-modules is laid out alone. The logic of
`am_ltx`, `am_amp` and `am_tbuf` outside their sub-modules is cut out by
`syn/pnr_cut.tcl`, with every pin of a sub-module instance turned into a port
of the build (`ltx-own`, `amp-own-c8`, `tbuf-own-c8`). Those ports take the
unit's port delays. A build that stands for one instance of `am_top` (the skew
FIFO of `am_ltx`, the tables, banks and pool of `am_tbuf`, and each `am_tbuf`
for its cut build) takes the parameters of that instance, which
`scripts/pnr_params` reads from an elaboration of `am_top`.

`make pnr-<build>` runs one build in `build/pnr/<build>` and ends with
`scripts/pnr_summary`, which fails on an unrouted net, a router DRC violation
or negative setup or hold slack at either corner. `make pnr` runs every build
in turn and lists the ones that missed. A build passes when every figure of its
summary is met. `make pnr-size-<build>` stops the flow after synthesis and
prints the cells and macros of the netlist.

- Port delays are taken from the clock at one flop of the unit, because the
  flops of a neighbouring unit see the same clock insertion delay. Before this
  rule the first attempt at `am_snc` failed hold on every input and removal on
  the reset by that delay.
- Slack at WC and BC is read from the routed database and its extracted
  parasitics, one corner at a time, by `syn/pnr_corners.tcl`. The table gives
  the worst slack, which is positive when met, and no run has any negative
  slack unless its row says so.
- Cells are the instances with a signal pin (logic, buffers and tie cells),
  without fill, decap and tap cells. Utilization is those cells and the macros
  over the core area.
- Wall time and peak memory are those of the whole run, synthesis included, on
  a machine shared with other builds. The flow stops at its final report, and
  no GDS is written.

| build | why this build | cells | macros | core area (um^2) | utilization | WC setup / hold slack (ps) | BC setup / hold slack (ps) | DRC | unrouted | wall time | peak memory | make target |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| snc (first attempt) | whole unit, 8,808 cells | | 1 | | | stopped in the clock tree step | | | | 6 min | 0.6 GB (largest step) | the flow alone, tree of fc09ad1 |
| snc | whole unit, 8,808 cells | 11,606 | 1 | 9,797 | 42.3% | 944.7 / 48.5 | 1,202.0 / 20.4 | 0 | 0 | 60 min | 6.5 GB | `make pnr-snc` |
| lrx (stopped) | whole unit, 18,671 cells | | 0 | | | stopped in detailed routing | | | | 35 min | 7.3 GB (router log) | `make pnr-lrx` |
| lrx (stopped again) | whole unit, 18,671 cells | | 0 | | | stopped in detailed routing | | | | 87 min | 7.2 GB (router) | `make pnr-lrx` |
| ltx-scr | sub-module of `am_ltx` | 1,466 | 0 | 594 | 43.9% | 1,044.4 / 87.9 | 1,269.4 / 38.6 | 0 | 0 | 15 min | 2.4 GB | `make pnr-ltx-scr` |
| tbuf-bank-c8 (first attempt) | sub-module of `am_tbuf`, one of 8 ingress banks | 9,259 | 1 | 10,105 | 40.6% | 74.6 / 16.5 | 456.1 / **-16.9** (TNS -1,492) | 0 | 0 | 52 min | 6.2 GB | `make pnr-tbuf-bank-c8` |
| tbuf-bank-c8 (second attempt) | the same, hold repaired 60 ps past zero | | 1 | | | stopped in the clock tree step | | | | 30 min | 0.6 GB (largest step) | `make pnr-tbuf-bank-c8` with `HOLD_SLACK_MARGIN=60` |

The first attempt at `am_snc` ran the flow on the tree of fc09ad1, whose
configuration has no layout settings and whose port delays have no reference
pin. It stopped in the clock tree step, where hold repair reached its buffer
limit after 2,528 buffers with 31.2 ps still short (187.8 ps short before
repair).
The second ran on commit c84b55d. Its flow finished, but the make target of
that commit stopped before the corner report because it did not ask the flow
for the final constraints. The figures come from `make pnr-snc` of 0a31dd8
run on the same results. Its worst setup check at WC is the recovery
of the reset (944.7 ps), its worst register path has 1,010.7 ps, and hold is
closest at BC on a write data pin of the macro (20.4 ps).

The run of `am_lrx` on commit c84b55d was stopped in the second iteration of
detailed routing, to give the machine to the synthesis of the netlist at 8
contexts, so it has no figures and does not count as an attempt.
Its peak memory is the router's own log, because the run's total misses the
terminated router. Its global route had no overflow, and the first router
iteration left 10,676 violations, mostly end-of-line keep-out on M2, as the
first iteration of `am_snc` did (2,887, and 0 after seven iterations).

The second run of `am_lrx`, on the tree of 2958cc1, reached the same 10,676
violations after the first router iteration (45 minutes on a machine loaded
to about twice its cores), and the second iteration was on course for about
an hour more. It was stopped there, because the remaining iterations could
not end within the working session, so it has no figures either and is not
counted as an attempt. Its global route again had no overflow, and its
placed area was 2,532 um^2 at 41% utilization.

The first attempt at `tbuf-bank-c8` (tree of 9506e51) routed with no
violation and met setup at both corners, but missed hold at BC by 16.9 ps on
the write data pins of its macro. The macro asks for 50 ps of hold there, and
after routing its clock pin sat about 10 ps after the clock of the flops that
drive those pins, while the hold repair at the clock tree step had fixed the 39
endpoints it saw with a margin of 20 ps. The second attempt (tree of
c1ac9a0) repaired hold 60 ps past zero for the whole build and stopped in the
clock tree step, where hold repair reached its buffer limit after 2,078
buffers, because the margin applied to every flop as well. The build has
missed twice, and its best figures are those of the first attempt. A margin
on the macro's data pins alone (for example a hold margin in the SDC for
those pins) has not been tried, and the margin of 20 ps is back in force.

Not laid out yet:

- `lrx` (whole unit, 18,671 cells) and `ohm` (whole unit, 24,410 cells,
  `PORT` 0) have not run to the end. The port 1 build of `am_ohm` is not laid
  out.
- The sub-modules of `am_fecd` (`fecd-syn`, `fecd-kes`, `fecd-chien` for one
  of the four Chien engines, `fecd-delay`, `fecd-apply`) and of `am_ltx`
  (`ltx-fifo`, `ltx-rsenc`, `ltx-own`) have not been laid out.
  Their sizes are in the table below, and each is under the limit.
- No reduced build has run. The sizes at 8 contexts of the reduced units and
  of the whole `am_amp` come from `make synth-units SYN_CONTEXTS=8` on the tree
  of f154359, whose netlists a reduced layout can take (`PNR_SYN_BUILD`). That
  of the whole ingress `am_tbuf` comes from an earlier synthesis at 8
  contexts. The sub-modules of `am_amp` (`amp-tbl-c8`, `amp-mux-c8`,
  `amp-dmx-c8` for one of the two ports, `amp-own-c8`) are not measured alone.
- No `am_tbuf` build has passed. `tbuf-bank-c8` missed twice (above), and
  the other `am_tbuf` builds have not run.

We lay out `am_tbuf` as its slot and context tables (`tbuf-tables-c8`), one of
its eight RAM banks with the write staging queue of that bank (`tbuf-bank-c8`,
and `tbuf-bank-egress-c8` with the two writers of the egress buffer), its pool
(`tbuf-pool-c8`, `tbuf-pool-egress-c8`) and the rest of the unit in each
direction (`tbuf-own-c8`, `tbuf-own-egress-c8`). The head and tail steps of the
pointer update have no clock and sit inside a one-cycle path of the unit, so
they stay in the cut builds. The tables are the same in both directions.

- At 8 contexts the ingress buffer has about 74,000 cells in its banks, most
  of them in the four-entry staging queues (1,120 of the 1,381 flops of a
  bank), 24,896 in its tables, 22,851 in its pool and the rest in its own
  logic.
- The pool (`am_tbuf_pool`) holds the used and owner flags and the chain
  records of the 112 pool pages, the free-page searches, the chain read
  multiplexer and the writes of every chain record. It has 3,472 flops in
  both directions. The egress pool has a second free-page search and a second
  writer on every record, which adds 5,283 cells.
- Before the pool moved out, the cut builds were 48,179 (ingress) and 68,362
  (egress) cells, the second above the limit. They are now 29,739 cells with
  2,494 flops and 39,641 cells with 3,063 flops.
- The cut builds have 9,166 (ingress) and 11,451 (egress) port bits, because
  the pins of all eight banks become ports. The pool added 87 and 124 of them.
  With the synthesized cell area at 40% utilization and the 2 um core margin,
  the die edge of these builds would be about 380 um and 440 um, or about
  8,000 and 9,100 tracks of M4 and M5 (0.048 um pitch), so their ports need
  115% and 126% of the edge tracks. The split shrank the die but not the
  ports, so these builds need a lower utilization or pins on more layers.
  Before the split, 2,855 of the 8,049 two-input buffers of the ingress cut
  build and 4,818 of the 13,393 of the egress one drove an output port, mostly
  where one net goes to the same pin of every bank (write data, tags and
  context generations). Pin placement has not been tried on either.

The sizes with a make target below come from `make pnr-size-<build>`, one
build at a time under `nice` on a machine shared with other builds. The
`tbuf-pool` and `tbuf-own` rows are of the RTL of 4b158db, where the pool moved
into its own module, and the other rows of 2958cc1. Wall time and peak memory
are those of the flow's synthesis step (peak memory is that of its largest
process). The rows without one come from the
earlier runs named above and have no time or memory figures.

| build | why this build | cells | macros | wall time | peak memory | make target |
|---|---|---|---|---|---|---|
| fecd-syn | sub-module, syndromes | 33,237 | 0 | 3.4 min | 0.4 GB | `make pnr-size-fecd-syn` |
| fecd-kes | sub-module, key-equation solver | 46,750 | 0 | 2.8 min | 0.4 GB | `make pnr-size-fecd-kes` |
| fecd-chien | sub-module, one of 4 Chien engines | 11,876 | 0 | 1.3 min | 0.3 GB | `make pnr-size-fecd-chien` |
| fecd-delay | sub-module, beat delay line | 21,489 | 4 | 1.6 min | 0.3 GB | `make pnr-size-fecd-delay` |
| fecd-apply | sub-module, correction and output | 36,513 | 0 | 3.2 min | 0.4 GB | `make pnr-size-fecd-apply` |
| ltx-fifo | sub-module, skew FIFO | 47,524 | 0 | 2.3 min | 0.4 GB | `make pnr-size-ltx-fifo` |
| ltx-rsenc | sub-module, RS encoder | 29,186 | 0 | 2.1 min | 0.4 GB | `make pnr-size-ltx-rsenc` |
| ltx-scr | sub-module, scrambler | 1,268 | 0 | 0.5 min | 0.3 GB | `make pnr-size-ltx-scr` |
| ltx-own | unit logic outside the sub-modules | 42,236 | 0 | 2.0 min | 0.4 GB | `make pnr-size-ltx-own` |
| csr-c8 | reduced unit | 38,797 | 2 | | | |
| gdm-c8 | reduced unit, `PORT` 0 | 42,408 | 2 | | | |
| gmx-c8 | reduced unit | 34,861 | 0 | | | |
| looh-c8 | reduced unit | 55,284 | 19 | | | |
| pace-c8 | reduced unit | 33,293 | 0 | | | |
| amp (not laid out) | whole unit, split into sub-modules | 161,786 | 0 | | | |
| tbuf (not laid out) | whole ingress unit, split into sub-modules | 135,181 | 8 | | | |
| tbuf-egress (not laid out) | whole egress unit, split into sub-modules | not measured | | | | |
| tbuf-tables-c8 | sub-module, both directions | 24,896 | 0 | 1.8 min | 0.4 GB | `make pnr-size-tbuf-tables-c8` |
| tbuf-bank-c8 | sub-module, one of 8 ingress banks | 9,211 | 1 | 1.1 min | 0.3 GB | `make pnr-size-tbuf-bank-c8` |
| tbuf-bank-egress-c8 | sub-module, one of 8 egress banks | 11,010 | 1 | 1.3 min | 0.3 GB | `make pnr-size-tbuf-bank-egress-c8` |
| tbuf-pool-c8 | sub-module, ingress pool | 22,851 | 0 | 3.3 min | 0.4 GB | `make pnr-size-tbuf-pool-c8` |
| tbuf-pool-egress-c8 | sub-module, egress pool | 28,134 | 0 | 7.6 min | 0.4 GB | `make pnr-size-tbuf-pool-egress-c8` |
| tbuf-own-c8 | ingress logic outside the sub-modules | 29,739 | 0 | 3.7 min | 0.4 GB | `make pnr-size-tbuf-own-c8` |
| tbuf-own-egress-c8 | egress logic outside the sub-modules | 39,641 | 0 | 8.0 min | 0.5 GB | `make pnr-size-tbuf-own-egress-c8` |

## Known issues

Each line is a missed target, a failing test, a feature not finished or a
weakness found by a test, a probe or by reading. Failing checks are listed with
their reason in `dv/known_failures.txt`, and `make ci` reports them without
failing.

Data faults found by the top-level tests: the one found so far is fixed. A
port that stops sending (LOS) kept the words of its demapper delay line from before the loss
and released them when it received again, so a direct context moved back to
it during the loss repeated about 37 ODU4 frames of words. The delay line now
drops its words once the port has failed for two frames (`test-gdm-losfreeze`,
`test-top-prot-wide`). The far-end restart
tests on three seeds (`test-top-facing`, `-s2`, `-s3`) pass since the pacer
ignores the Cm spacing of a failed copy and keeps its last rate for a Cm below
half the nominal one.

Behaviour to note:

- After a far-end restart, a random frame whose MFAS matches the expected
  value by chance (1 in 256) is demapped under the last Cm, so the tail of the
  restart frame can reach egress. The specification states this case, and
  `test-top-restart-match` sends it on purpose and finds exactly the words of
  the restart frame after the restart, and none of the matching frame. Closing
  it needs a delay line of two frames.
- The demapper corrects a single-bit error in JC1 to JC3 and counts it in a
  port counter of its own. A context whose JC is in error, or was not stored
  because the frames around it were OOF, gets no Cm for the next multiframe,
  and the port delivers none of its words there and shows the context as
  failed, as after a port failure. The previous Cm is never used, which closes
  the data fault seen in the ``+JC_PORT=0`` run of ``test-top-irq-events``
  (425 all-zero words for one context). The unit tests `test-gdm-jcfix`,
  `test-gdm-jcdouble` and `test-gdm-jcoof` pass. `test-top-irq-events` has not
  been run again with the change and stays a known failure.
- A JC error therefore costs its context one multiframe on that port. With a
  SNC_HOLDOFF shorter than a multiframe (80 ODU4 frames), a single JC error on
  the selected port can switch the selector.
- The egress stage of the LO engine ignores frame-start flags for 24 egress
  words after a context's switch. The pacer's read now takes 5 cycles from its
  commit, and 24 still covers the output queue and that latency.
- A Cm below half the nominal Cm of the context table keeps the last rate and
  sends ODU-AIS until a larger one arrives. A context whose table nominal is
  more than twice its true Cm therefore never leaves that state, and its
  egress mixes ODU-AIS with bursts of its data. That is a configuration error
  that no register check refuses. The interface (Slot and context tables)
  gives the value to write and the effects of a wrong one.
- The egress silence bound of a started context (interface, Egress pacing) is
  checked by the two-chip bench only. It is not proved.
- The egress stage keeps the TCM bytes of a client OCI or LCK frame by comparing
  each word with the pattern of its frame start. A data frame whose first words
  repeat 0x55 or 0x66 keeps its TCM bytes up to the first word that differs.
- AIS_IDLE_CYCLES of 0 turns a context to ODU-AIS as soon as its ingress buffer
  runs empty, so a bursty client flips to ODU-AIS at small settings. After a
  setting of 1 the mapper bench saw an ODU1 stay in server failure at the
  demapper for 3 multiframes after its data came back. The cause is known:
  the mapper starts ODU-AIS at any word, the demapper keeps the LO frame phase
  of the data before it, and after a short ODU-AIS it counts misses on the
  returned data until it loses the frame. A demapper that restarted the frame
  after an all-ones word at the FAS position fixed the mapper bench but put an
  untouched ODU0 of `test-top-isolation-odu0` into an egress overflow with a
  jump of 122 words, so it was taken out. That interaction is not analysed.
- In the build with fewer contexts some reads still go through a truncated
  context index whose value is then discarded (the mapper, demapper and LO tap
  state of a slot that is not a context). None of them writes anything.
- A context can hold 20n + 67 words, because the pool cap is checked only when
  a new page is taken. The interface and the switch rule of the bench use this
  figure.
- `csr_snc_wr_valid` depends on `snc_csr_wr_ready`, against the usual valid and
  ready rule. The interface lists it with the other unit outputs that follow a
  unit input in the same cycle (Paths between units).

Unmet targets and open checks:

- CI time on two cores misses its aim of 60 minutes and, by the pool CPU time
  of the last `.ci/run` (17,674 s, about 147 minutes on two cores), may pass
  CI's limit of 120 minutes on a two-core machine. It was 74 minutes on an older tree, and half of
  the pool CPU time of 160b47b (13,459 s, measured on a loaded machine) gives
  about 112 minutes, because the pool keeps both cores busy. The top-level
  simulations and their builds take about 80% of that CPU time, and the
  top-level model runs at 3,200 to 3,800 cycles per CPU second. A profile puts
  about 90% of a top-level run in the RTL model, spread over the scheduled
  functions of every unit with none above 8%, 4 to 5% in the testbench classes
  and the rest in the simulator's scheduler. Earlier runs of the per-cycle code
  at -O2 or -Os fell within the spread of repeated -O1 runs. Reaching the aim
  needs about 40% fewer simulated top-level cycles, for example one bring-up
  shared by each family of top-level tests. `test-top-prot-wide`,
  `test-top-restart-match` and `test-top-reset-access` take about 390 CPU
  seconds of simulation between them, and `test-top-oom-lom`,
  `test-top-odu4-biae`, `test-top-irq-events` and `test-top-tx-underrun` about
  1.25 million simulated cycles, or about 360 CPU seconds. Both sets were added
  after the estimate below and raise it by about 6 minutes on two cores.

  Two build changes are in this tree. The 8-context build compiles its
  per-cycle code at -Og, because it serves one test, and the two-chip build
  splits its functions at 2,000 statements. Scaled to the load of the 160b47b
  run, the first takes about 150 CPU seconds off the pool (the build saves
  about 160 s and its test costs about 16 s more) and the second about 200 s,
  because `test-top-facing` ran as fast as before. The estimate is about
  13,100 CPU seconds, or 109 minutes on two cores. It is added up from the
  items measured alone, not from a run of `make ci` or of `.ci/run`, and no
  part of the pool was run on two pinned cores, because the machine carried a
  load of 15 to 20 on eight cores throughout.

  The table lists every option we measured. Its figures come from that loaded
  machine, so they compare with each other and not with the per-item table.
  The runs are of `test-top-odu0-p0` unless another test is named, and the two
  runs of a pair ran at the same time.

  | option | build CPU (s) | run CPU (s) | outcome |
  |---|---|---|---|
  | -O1 (the default), `sim-top` | 608 (107 of it verilation) | 150.9 and 132.2 | kept |
  | -Og for the per-cycle code, `sim-top` | C++ compile 303 against about 500 | 180.7 against 150.9 | kept for `sim-top-c8` only |
  | -Og, `sim-top-c8` | 365 | 99 (`test-top-odu0-p0-c8`, passes) | kept |
  | `--output-split-cfuncs 2000`, `sim-top` | 470 | 139.5 against 132.2 | dropped for `sim-top`, the runs lose more than the build gains |
  | `--output-split-cfuncs 2000`, `sim-top-facing` | 597 against 850 | 415.3 against 417.2 (`test-top-facing`, every RESULT line the same); seeds 53 and 71 pass in 414 and 432 s | kept |
  | -O1 with `--param=max-combine-insns=2` | per-cycle code alone 403 against 375 | | dropped |
  | -O1 with profile feedback from `test-top-odu0-p0` | | | dropped, gcc 12 stops with an internal compiler error |
  | `-fno-dfg`, `sim-top-facing` | | | dropped, 171 MB of C++ against 147 MB |

  - `sim-top-facing` builds 147 MB of C++ against 85 MB for `sim-top`,
    because Verilator emits the scheduled functions of am_top once per chip.
    Split at 2,000 statements they come to 127 MB. By the -Og figures above,
    its build at -Og would save about as much as its three runs would lose, so
    it stays at -O1.
  - A unit bench gains nothing from -Og. `sim-csr` built cold in 85 s at -Og
    and 90 s at -O1, most of it verilation and the coverage code at -O0.
  - No mutant runs a top-level test, so no mutant rebuilds the top-level
    model. A mutant copy compiles only the output groups that its line
    changes. `mutant-M05` missed the compiler cache on 2 of 36 files and took
    27 s, 12 s of it verilation. `mutant-M10` changes a package function that
    is inlined across the decoder and took 140 s. The kills came from
    assertions or from a count at the end of a short run (`mutant-M32` to
    `M34` took 10 to 24 s each), so stopping at the first mismatch would save
    little. Verilation is the fixed part (12 s for `sim-gmx`, 32 s for
    `sim-fecd`).
  - The pool already starts the top-level builds, the long tests and the
    mutants of long tests first, and its tail is made of the mutants of short
    tests (10 to 27 s in the runs measured here), so a different order would
    not shorten it.
  - We found no top-level wait that checks nothing. The long waits cover LO
    frame lock and the settling that `check_defects` and the figures depend
    on (for example the four 250-frame relock waits of
    `test-top-protection`, about 40% of its cycles), so no test was shortened.

  Per-item figures of 160b47b, measured alone:

  | item | CPU seconds | simulated cycles |
  |---|---|---|
  | `sim-top` build | 406 to 416 | |
  | `sim-top-facing` build | 692 | |
  | `test-top-protection` | 384 | 1,353,848 |
  | `test-top-isolation-odu0` | 323 to 367 | 1,185,591 |
  | `test-top-facing` (two chips) | 361 | 602,255 |
  | `test-top-odu0-p0` | 128 to 145 | 481,401 |
  | `test-top-egress-stall` | 126 | 434,305 |
  | `sim-fecd` build and `test-fecd` (line coverage) | 133 and 23 | |
  | `mutant-M07` (copy, build from the compiler cache, run) | 55 | |
- `make synth` has not run to the end on this tree. Its one whole-block run
  linked am_pace as a black box and used unit netlists of earlier trees, so the
  paths of am_pace and every path into or out of it are untimed in the block,
  and the demapper, AMP, LO tap, pacer and buffer changes merged since are not
  in it. Its best figure is +486.2 ps with no failing path. The units run about
  two hours two at a time on this machine, and the block's one OpenSTA session
  needs 10 GB.
- `make pnr` is built, and two builds are laid out and met at both corners:
  `am_snc` and the scrambler of `am_ltx` (`ltx-scr`). `tbuf-bank-c8` missed
  after two attempts, with its best figures from the first: hold at BC
  -16.9 ps (TNS -1,492 ps) on the write data pins of its RAM macro, every
  other figure met. The second attempt, with hold repaired 60 ps past zero for
  the whole build, stopped at the hold buffer limit. Every other unit, reduced
  build and sub-module has not run to the end, as the section Layout on ASAP7
  lists. A whole unit of 19,000 cells (`am_lrx`) took about 45 minutes per
  router iteration on the loaded machine and was stopped twice.
- The `am_tbuf` cut builds (`tbuf-own-c8`, `tbuf-own-egress-c8`) have more
  port bits than their die edge has tracks of M4 and M5 at 40% utilization
  (115% and 126%). Pin placement has not been tried on them.
- `make gls`: the check from X passes, but the top-level test on the netlist
  at 8 contexts has not run to the end, and the netlist predates the last RTL
  fixes (see its row in Measured results).
- Coverage is measured on the unit benches only. The top-level benches are
  built without it, so `rtl/am_top.sv` is excluded and the two top-level cover
  points (a table switch during LOF on one port, both ports in LOF) remain
  directed top-level tests.
- `make formal`: the flip half of the table-switch proof has no mutation
  check, because a copy without the rule that no write meets a pending switch
  was not disproved within 900 s. The bank tracking of `am_gdm` and the SRAM
  counter bank have no proof.
- `test-pace-full` stays within its 2-word target (1.908 words) but sits at its
  2-word tolerance against the NumPy model, as before.
- `test-top-protection` accepts any foreign word during its random-data case.
  `test-top-prot-random` checks the far-end restart rule on that case (0
  foreign words in three rounds), and `test-top-prot-wide` does so with AMP
  sub-tributaries on all 80 slots.

Weaknesses:

- A touched context may jump forward and miss frame-start flags for up to
  about seven LO frames after a recenter, because LO delineation hunts again
  only after 5 misses.
- A client that holds back more words than half its reservation empties its
  ingress buffer, and the mapper fills the hole with all-ones words inside the
  LO frame until the idle timeout turns the context to ODU-AIS.
- One FEC index jump can cost at most one whole row of correction.
- Some protection benches still check hold-off and WTR against the earlier
  bounds (H-1 frames less 80 cycles to H frames plus 240), tighter than the
  interface's present H frames plus 432 cycles. Every figure measured here
  falls inside both.

## Repository layout

| folder | contents |
|---|---|
| `rtl/` | the RTL, one folder per unit, and a `.f` file list per shipped build |
| `rtl/sim/` | simulation models of the ASAP7 fakeram macros |
| `dv/` | testbenches per unit, the top-level environment (`dv/tb`, `dv/top`), the test plan and the mutant table |
| `doc/` | specification, interface and design review |
| `syn/` | OpenROAD flow configuration and constraints |
| `sw/` | register header |
| `scripts/` | simulation, elaboration, mutant, synthesis and layout helpers |
