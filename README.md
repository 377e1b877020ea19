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
  index, with in-band bank tracking and LO frame delineation per port
  (`am_gdm`).
- The AMP second stage: transmit mux for ODU1 in ODU3, ODU2 in ODU3 and ODU1 in
  ODU2 with justification from buffer fill, and one demux per port with JC
  majority vote and carrier bank acceptance (`am_amp`).
- The shared tributary buffer with rings of 20n words, a capped pool, per-bank
  staging queues with generation numbers, overflow recentering and the
  sub-tributary page split (`am_tbuf`).
- The egress pacer with a per-context rate loop, a pipelined largest-lag
  scheduler, a restart on every slot change and AIS for failed contexts
  (`am_pace`).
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
make synth                    # the same for the whole block (hierarchical)
```

`.ci/run` installs the Python packages into `build/venv` and runs `make ci`.
Tests need Verilator 5.052, slang, Yosys, SymbiYosys with yices, and the Python
packages `reedsolo` and `numpy` from PyPI. Unit benches are built with line
coverage unless `COVERAGE=0` is given, and the top-level benches always without
it (see known issues). Checks that fail for a reason listed in
`dv/known_failures.txt` are reported but do not fail `make ci`.

## Measured results

Figures measured in this tree, each with the make target that produced it.
Timing figures come from synthesis and OpenSTA at the slow (WC) corner with a
2,222 ps clock, before placement. No layout has been run.

| target (requirement) | measured | make target |
|---|---|---|
| FEC: every pattern of up to 8 byte errors is corrected | 2,879 codewords with 0 to 8 errors (row edges, split beats and parity bytes included), 0 mismatching | `make test-fecd` |
| FEC: 9 to 16 errors match the reference decoder | 1,473 codewords with 9 to 16 errors, every byte and the uncorrectable count equal to reedsolo's. After index jumps, 4,842 half-rows decoded and 1,288 passed unchanged, as the bench model predicts | `make test-fecd` |
| Frame alignment at every bit offset | all 256 offsets acquired and descrambled | `make test-lrx` |
| Pacing: within 2 words of an ideal clock after 200 frames | ODU0 at +100 and -100 ppm: 0.557 words; one 80-slot ODUflex: 1.404 words; an ODU3 among 49 ODU0: 1.291 words; all 80 slots with the top-level mix and 12% of reads refused per buffer bank: 1.866 words. A context whose buffer empties while its copy stays good underflows once, as the model predicts (cycle 127,326 against 127,323), and restarts at its target fill | `make test-pace-ppm`, `test-pace-flex`, `test-pace-odu3`, `test-pace-full`, `test-pace-underflow` |
| Cm at both ends of its range in a full ODU4 | Cm = P = 19,080 and Cm = 0 carried and demapped | `make test-gmx-cmrange`, `test-top-cm-range` |
| One ODU0 end to end through each port | bytes in order and unchanged, 0 BIP-8 or FEC errors on the clean line | `make test-top-odu0-p0`, `test-top-odu0-p1` |
| Transmit stall of 100 us on one port | 0 errors on the other line, 0 ingress overflows | `make test-top-tx-stall` |
| Isolation over 2,000 frames with 80 ODU0 | 80 ODU0 on 80 slots over 2,004 frames, with the selectors settled before traffic: 64 untouched contexts with 0 byte errors, 0 BIP-8 errors and 0 counter changes, during 4 adds, 5 removes, 10 re-slots, 5 client stops, 5 AIS rounds and 5 overflow rounds (20 overflows, each counted only on its own context) | `make test-top-isolation-odu0` |
| Isolation over 2,000 frames with a mix of every direct type | ODU0, ODU1, ODU2, ODU2e, ODU3 and ODUflex on all 80 slots at up to +-100 ppm over 2,001 frames with adds, removes, re-slots, a failed tributary, one with AIS and one overflowing: 14 untouched contexts with 0 byte errors, 0 BIP-8 errors and 0 counter events. The ODU3's egress fill peaks at 254 words against the pacer's target fill of 248 | `make test-top-isolation-mix` |
| Isolation with AMP carriers | two ODU3 and one ODU2 carrier with their sub-tributaries among direct contexts: 33 untouched contexts with 0 byte and 0 BIP-8 errors, carrier Cm 14,712 to 14,713 (ODU3, nominal 14,712.68) and 3,662 to 3,663 (ODU2, nominal 3,662.65) on both lines; the R4, R5 and sub-tributary AIS cases pass. **Not met** in five other AMP tests (re-slot, carrier LOF, maintenance signals, AMP registers, carrier protection), each with 0 errors on untouched contexts but one or more bad words on a touched one (known issues) | `make test-top-amp-carriers`, `-r4`, `-r5`, `-sub-ais`, `test-top-amp-*` |
| ODU4 overhead through the loop | 916 injected bit errors over 150 frames: for SM, PM and every TCM the BIP-8 count, the BEI sent back and the far-end BEI counter all equal the model's 446; AIS, OCI and LCK by command, TIM, LTC and IAE declared and cleared within their persistence; BDI returned on the same port; the ODU0 carried byte-exact from word 0 once its selector has settled before traffic | `make test-top-ohm` |
| Protection moves within 3 frames of the defect | port failure moving all 80 contexts (fibre cut and random data): 163 cycles (0.310 ODU4 frames) from the port failure to the last selector move; at most 1.74 frames from the last clean status read to the move read back over AXI4-Lite; PM LCK 159 and PM AIS 29 cycles (1+1), TCM3 AIS 99 and TCM5 LTC 179 cycles (SNC/P), worst 0.34 frames, from the defect declaration read back to the selector move; a LO frame loss on one context 0.12 frames; in the selector's own bench all 80 contexts failing in one cycle move within 163 cycles, or 217 cycles (0.413 frames) under register traffic at the highest rate | `make test-top-protection`, `test-top-prot-switch`, `test-top-prot-isolation`, `test-top-prot-defect`, `test-snc-timing`, `test-snc-all-fail` |
| Hold-off, WTR and commands | WTR of 40 frames returns to working 20,790 to 20,810 cycles after the signal fail clears (bounds 20,415 to 21,260); a hold-off of 30 frames declares after 15,790 to 15,810 cycles; a port defect that clears inside a hold-off of 120 frames holds the context's failure for 64.7 frames and does not move the selector; lockout, forced and manual switches against SF and both ports failing agree with the selector model, with command writes ranked against the last visit. The WTR case of `test-top-protection` **fails** (known issue) | `make test-top-prot-wtr`, `test-top-prot-holdoff`, `test-top-prot-commands`, `test-top-prot-both`, `test-top-protection` |
| LO overhead at the top level | 80 ODU0 with every level in mode both: 1,432 LO frames and 33,432 overhead bytes checked on a clean loop with 0 errors and every BIP-8 and BEI counter 0; a mix of 30 contexts of every direct type: 1,471 frames, 0 errors; 30 injected payload bits give 30 BIP-8 errors on every level (50 on TCM2 with 5 corrupted TCM2 bytes) and the matching BEI on both lines, with 0 elsewhere and 0 in the next interval; 90 of 90 injected bits counted across 4,002 PM intervals; every LO defect declared and cleared with its consequent action | `make test-top-looh-clean`, `-bip`, `-defects`, `-counters` |
| LO overhead on AMP carriers | every level of two carriers and their sub-tributaries in mode both: 786 LO frames and 19,250 overhead bytes with 0 errors and all 266 counters 0; 12 bits injected into one ODU1 of an ODU3 count 12 on every sink level of that ODU1 and of its carrier on the port with the errors, 0 on the other port, with BEI of 12 back on both; one ODU1 of sixteen in AIS declared and cleared after 3 frames on all seven levels, 1,306 consequent AIS words on its egress, nothing on the others | `make test-top-looh-amp-clean`, `-bip`, `-ais` |
| LO overhead engine, unit bench | exact BIP-8 and BEI counts per level and port, every defect declared and cleared with its consequent action, counters zero from random RAM, 80 aligned contexts served every frame with a largest queue fill of 80 of 256; AMP sub-tributaries through the inner taps with carried BIP-8 equal to the recomputed value and injected-error counts equal to the model's | `make test-looh-*`, `test-amp-looh-clean`, `test-amp-looh-errors` |
| AMP, unit bench | 16 ODU1 in an ODU3 at +-100 ppm and 4 ODU1 in an ODU2, an ODU2 and 12 ODU1 in an ODU3, remove, re-slot and add inside a busy carrier, a new ODU3 carrier added in the idle bank: 0 errors on the other sub-tributaries; carrier Cm held at 14,712 to 14,713 | `make test-amp-*`, `test-gmx-carrier` |
| Counters and tables from random RAM contents | every per-context counter and context table entry reads zero after power-up and after a reset in traffic, with all RAM words non-zero at power-up | `make test-csr` |
| Coverage of the RTL, 90% of lines and branches | lines 97.8% and branches 97.5% over the unit benches, every unit at 90% or more, with exclusions and reasons in `dv/coverage/exclusions.txt`; every cover point of the test plan hit. The top-level benches are not instrumented | `make coverage` |
| Timing at 450 MHz, per unit | see the table below | `make syn-<unit>` |
| Timing at 450 MHz, whole block | **not finished** in two attempts: the hierarchical run was killed for lack of memory after 84 minutes, with ABC done on 4 of 126 modules | `make synth` |
| Formal: buffer isolation and ordering at 4 contexts, 64-bit word | isolation of the pointer state proved unbounded (k-induction, 25 s), an ingress staging queue never above 4 entries unbounded (abc pdr), order and no loss or duplication to depth 9 (520 s), isolation of pool pages to depth 10 (664 s) | `make formal` |
| Formal: table-switch atomicity | proved unbounded (abc pdr) at 4 contexts and 4 slots, 107 s | `make formal-gmx_switch` |
| Mutants | 43 rows (30 over the first nine units, 13 over am_snc, am_looh and am_amp; M31 left the table when its line left am_snc): 34 killed by the test named in `dv/mutants.tsv`, 6 proved equivalent (M02, M16, M20 and M28 with eqy, not rerun this time; M40 and M43 with a SymbiYosys miter and k-induction), 2 waived, 1 survivor (M26) | `make mutants`, `make mutants-equiv` |
| CI run time (aim: ten minutes, half an hour with coverage, proofs and mutants) | **missed**: 2,089 s (35 minutes, 254 CPU minutes) on this 8-core machine, from a fresh clone with an empty HOME, on the tree before the last bench and README changes; 130 checks passed and 3 failed there (`test-top-protection`, listed since, and `test-top-isolation` and `test-top-isolation-odu0`, whose selector settling was fixed after it and which were rerun alone). The top-level simulations are most of the time | `.ci/run` |

Slow-corner timing after synthesis (`make syn-<unit>`), with input and output
delays from `syn/constraint.sdc` (a path from an input to an output has 839 ps).
The rows of am_lrx to am_gdm, the ingress am_tbuf, am_csr and am_amp were
measured on earlier trees and have not been rerun since their units changed.
am_gmx, am_looh and am_snc were measured on their own branches of this tree,
and am_pace and the egress am_tbuf on the tree before its last merges.

| build | worst slack (ps) | register to register (ps) | cells | flops | macros | make target |
|---|---|---|---|---|---|---|
| am_lrx | 846 | 1,347 | 18,737 | 2,323 | 0 | `make syn-lrx` |
| am_fecd | 1,203 | 1,288 | 184,814 | 20,311 | 4 | `make syn-fecd` |
| am_ohm | 622 | 1,471 | 24,150 | 4,096 | 0 | `make syn-ohm` |
| am_ltx | 949 | 1,380 | 113,211 | 19,423 | 0 | `make syn-ltx` |
| am_gmx | 273 | 844 | 178,983 | 24,666 | 0 | `make syn-gmx` |
| am_gdm | 1,102 | 1,102 | 85,921 | 15,447 | 0 | `make syn-gdm` |
| am_tbuf (ingress) | 706 | 706 | 301,585 | 36,195 | 8 | `make syn-tbuf` |
| am_tbuf (egress) | 96 | 546 | 369,843 | 39,718 | 8 | `make syn-tbuf-egress` |
| am_pace | **-14** | 556 | 173,107 | 26,205 | 0 | `make syn-pace` |
| am_csr | 619 | 619 | 70,646 | 9,593 | 2 | `make syn-csr` |
| am_snc | 1,175 | 1,608 | 8,808 | 1,208 | 1 | `make syn-snc` |
| am_amp | 84 | 990 | 341,754 | 44,754 | 0 | `make syn-amp` |
| am_looh | 341 | 903 | 240,489 | 35,234 | 19 | `make syn-looh` |

The transmit outer tap of am_looh now returns its word from a register, and
am_gmx builds the line word from it, so the word reaches the mapper 7 cycles
after its read request. The worst paths of am_looh are its BEI accumulators
(+341 ps). am_pace fails by 14 ps on the path from the egress buffer's refusal
flag to the read context it returns (an input-to-output path through the
scheduler). The worst path of the egress am_tbuf is the read context to its
read ready. No synthesis log shows a latch, a combinational loop or a dropped
initial value.

## Known issues

Each line is a missed target, a failing test, a feature not finished or a
weakness found by a test, a probe or by reading. Failing checks are listed with
their reason in `dv/known_failures.txt`, and `make ci` reports them without
failing.

Data faults found by the top-level tests:

- `test-top-facing` fails. After the far chip is reset under traffic, the near
  chip's egress carries words that no client wrote on the contexts it takes
  from the far chip. A probe showed that the egress buffer and pacer pass on
  exactly what the port 1 demapper wrote. The near chip's ports keep their old
  alignment on the flywheel for about 3 frames after the far chip restarts at a
  new frame phase, and the demapper writes the restarted stream as data under
  the last Cm until the port declares server failure. A second fault in the
  same test, all-zero words from about 83 frames after the reset until each
  context resumes, was not reproduced in the probed run. The causes are known
  only in part, and whether the receiver should fail the port sooner or the
  bench should accept data words until the port fails is not decided.
- Five of the nine top-level AMP tests fail, each with 0 errors on every
  untouched context:
  - `test-top-amp-reconfig` and `test-top-amp-r6-lof`: one all-zero word
    reaches egress on a sub-tributary at a re-slot. The buffers no longer
    return a read miss as a word, so the word most likely enters the egress
    buffer from the demux. In `-r6-lof` the 12 ODU1 of the ODU3 also never
    show the forced switch to protection written for them. The write may have
    been refused by the stale-request rule while SF-P was in force, as the
    isolation benches found at start-up, but this was not checked.
  - `test-top-amp-regs` and `test-top-amp-protection`: when LCK or a channel
    fault starts inside a carrier frame, one sub-tributary word is half data
    and half pattern. The bench accepts only whole pattern words, and the
    specification does not yet say which is right.
  - `test-top-amp-r6-maint`: when the LCK of carrier 69 ends, both lines show
    JC bytes 55 in carrier frame 0, and after its AIS ends a data word of
    ctx 66 sits at its PJO where stuff is due.
- `test-top-protection` fails at its WTR case: the 76 contexts without
  traffic read SF on working as clear within 1 to 2 frames of port 0
  recovering, but their selectors return to working about 41.5 frames after
  the recovery, beyond the interface's bound of W frames plus 432 cycles from
  the clear. Either the status hides the demapper's hold of server failure
  until a fresh Cm, or WTR starts late. The cause is not found.

Features and behaviour to note:

- The egress stage of the LO engine ignores frame-start flags for 24 egress
  words after a context's switch. The figure is twice the pacer's output queue
  plus its read latency and must follow any change of that queue.
- Client OCI and LCK frames still have their sink TCM bytes cleared on egress.
- During the first carrier frame in LCK, OCI or AIS on one port, 23 to 40
  pattern words per sub-tributary reach egress before row 4 shows the failure.
- The pacer's lag can grow past a context's fill when egress is short of
  cycles, and that context then underflows when it catches up.
- The AMP mux shares the mapper's placement, and a new sub-tributary whose
  first words arrive as one burst before a fixed stuff or justification
  position can still lose word 0 there. The mapper no longer does this for
  direct contexts (`test-gmx-start`); the AMP mux keeps the old rule.

Unmet targets and open checks:

- am_pace misses 450 MHz by 14 ps on its path from the egress buffer's
  per-context refusal flag to the read context it returns (`make syn-pace`),
  and the read-ready loop through am_pace and the egress am_tbuf is not timed
  across both units. Taking the refusal flag a cycle late was tried and
  dropped, because the pacer then missed the pacing target by over 3,000 words
  in `test-pace-full`.
- `make synth` did not finish in two attempts: ABC on the flattened block ran
  over two hours and was stopped, and the hierarchical run was killed for lack
  of memory after 84 minutes with 4 of 126 modules mapped. The unit figures
  above are the only timing.
- Coverage is measured on the unit benches only. The top-level benches are
  built without it, because the instrumented top-level build did not finish in
  70 minutes (before the run-once code was compiled at `-O0`), so
  `rtl/am_top.sv` is excluded and the two top-level cover points (a table
  switch during LOF on one port, both ports in LOF) remain directed top-level
  tests.
- `make formal`: the flip half of the table-switch proof has no mutation
  check, because a copy without the rule that no write meets a pending switch
  was not disproved within 900 s (its counterexample is about two multiframes
  deep). The bank tracking of `am_gdm` and the SRAM counter bank have no proof.
- Mutant M26 survives (no test sees it and its eqy proof was stopped after a few
  of 1,834 partitions). M21 and M30 are waived with the reasons given in
  `dv/mutants.tsv`. The eqy proofs of M16 and M20, which change reset values,
  start both copies from any state and may not be sound. M20's proof file
  gained one unmatched net when its line moved, and it has not been run again.
  M31 left the table because its line left am_snc with the selector RAM.
- No layout has been run (`make pnr` is not built).
- `.ci/run` takes longer than the aims (figure above).

Weaknesses:

- A touched context may jump forward and miss frame-start flags for up to
  about seven LO frames after a recenter, because LO delineation hunts again
  only after 5 misses.
- A client that holds back more words than half its reservation empties its
  ingress buffer, and the mapper fills the hole with all-ones words inside the
  LO frame until the idle timeout turns the context to ODU-AIS.
- For a few frames after a port's loss of signal clears, the line path passes
  random words without a failure flag, and the demapper realigns its frame
  count on their indexes. A random frame that carries index 79 starts a JC
  scan that empties the JC store (about 1 in 128 per such frame). The
  demapper's output gate also uses the current port failure on words leaving
  its delay line, so words that entered it during a failure can be written
  once the failure clears.
- When a bank staging queue of the egress buffer is full, the word is dropped
  but the queue count still rises. The depth proof covers the single-writer
  ingress build only. No test has reached it.
- `am_pace`: the comparison with the NumPy model would not notice a fill gain
  off by a factor of 8, because both hold the fill at target.
- One FEC index jump can cost at most one whole row of correction.
- `am_csr.sv` (about 1,040 lines) and `am_amp_mux.sv` are longer than the
  team's split size for one module file, and `am_amp_dmx.sv` is close to it.
- Some protection benches still check hold-off and WTR against the earlier
  bounds (H-1 frames less 80 cycles to H frames plus 240), tighter than the
  interface's present H frames plus 432 cycles. Every figure measured here
  falls inside both.

## Layout

| folder | contents |
|---|---|
| `rtl/` | the RTL, one folder per unit, and a `.f` file list per shipped build |
| `rtl/sim/` | simulation models of the ASAP7 fakeram macros |
| `dv/` | testbenches per unit, the top-level environment (`dv/tb`, `dv/top`), the test plan and the mutant table |
| `doc/` | specification, interface and design review |
| `syn/` | OpenROAD flow configuration and constraints |
| `sw/` | register header |
| `scripts/` | simulation, elaboration, mutant and synthesis helpers |
