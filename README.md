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
  manual commands (`am_snc`).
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
| Pacing: within 2 words of an ideal clock after 200 frames | ODU0 at +100 and -100 ppm: 0.557 words; one 80-slot ODUflex: 1.404 words; an ODU3 among 49 ODU0: 1.291 words | `make test-pace-ppm`, `test-pace-flex`, `test-pace-odu3` |
| Cm at both ends of its range in a full ODU4 | Cm = P = 19,080 and Cm = 0 carried and demapped | `make test-gmx-cmrange`, `test-top-cm-range` |
| One ODU0 end to end through each port | bytes in order and unchanged, 0 BIP-8 or FEC errors on the clean line | `make test-top-odu0-p0`, `test-top-odu0-p1` |
| Transmit stall of 100 us on one port | 0 errors on the other line, 0 ingress overflows | `make test-top-tx-stall` |
| Isolation over 2,000 frames with 80 tributaries | 80 ODU0 on 80 slots over 2,003 frames: 64 untouched contexts with 0 byte errors, 0 BIP-8 errors and 0 counter changes, during 4 adds, 5 removes, 10 re-slots, 5 client stops, 5 AIS rounds and 5 overflow rounds (20 overflows, each counted only on its own context) | `make test-top-isolation-odu0` |
| Isolation with a mix of every direct type | **not met**: 22 contexts of ODU0, ODU1, ODU2, ODU2e, ODU3 and ODUflex on 80 slots over 2,001 frames give 0 byte errors and 0 BIP-8 errors on the untouched contexts, but 12 untouched contexts each count one egress underflow and the ODU3's egress fill peaks at 612 words against a target of 248 (known issue) | `make test-top-isolation-mix` |
| ODU4 overhead through the loop | 916 injected bit errors over 150 frames: for SM, PM and every TCM the BIP-8 count, the BEI sent back and the far-end BEI counter all equal the model's 446; AIS, OCI and LCK by command, TIM, LTC and IAE declared and cleared within their persistence; BDI returned on the same port. The test still **fails** on egress words of its ODU0 and on 407 BIP-8 mismatches of TCM4 to TCM6 on line 1 in the clean part (known issue) | `make test-top-ohm` |
| Protection moves within 3 frames of the defect | port failure moving all 80 contexts (fibre cut and random data): 83 cycles (0.158 ODU4 frames) from the port failure to the last selector move; at most 0.85 frames from the cut to the status read back over AXI4-Lite; PM (1+1) 73 cycles and TCM (SNC/P) 68 cycles in the unit bench | `make test-top-protection`, `test-top-prot-switch`, `test-snc-timing` |
| Hold-off and WTR | WTR of 30 frames reverts after 30.150 frames, hold-off of 40 frames expires after 39.446 frames, a defect inside hold-off does not switch. `test-top-prot-wtr` fails in this tree (known issue) | `make test-top-protection`, `test-top-prot-holdoff` |
| LO overhead engine | exact BIP-8 and BEI counts per level and port, every defect declared and cleared with its consequent action, counters zero from random RAM, 80 aligned contexts served every frame with a largest queue fill of 80 of 256 (unit bench only, see known issues) | `make test-looh-clean`, `-errors`, `-defects`, `-r10`, `-r12` |
| AMP | 16 ODU1 in an ODU3 at +-100 ppm and 4 ODU1 in an ODU2, an ODU2 and 12 ODU1 in an ODU3, remove, re-slot and add inside a busy carrier: 0 errors on the other sub-tributaries (unit bench); carrier Cm held at 14,712 to 14,713 | `make test-amp-*`, `test-gmx-carrier` |
| Counters from random RAM contents | every per-context counter reads zero after power-up and after a reset in traffic, with all 256 RAM words non-zero at power-up | `make test-csr` |
| Timing at 450 MHz, per unit | see the table below | `make syn-<unit>` |
| Timing at 450 MHz, whole block | **not finished**: the hierarchical run was killed for lack of memory after 84 minutes, with ABC done on 4 of 126 modules | `make synth` |
| Formal: buffer isolation and ordering at 4 contexts, 64-bit word | isolation proved unbounded (k-induction) for the pointer state, isolation of pool pages to depth 10, order and no loss or duplication to depth 9, an ingress staging queue never above 4 entries (abc pdr) | `make formal` |
| Formal: table-switch atomicity | not closed within the time limit, so the target fails | `make formal` |
| Mutants | 44 drawn (30 over the first nine units, 14 over am_snc, am_looh and am_amp): 35 killed by the test named in `dv/mutants.tsv`, 4 proved equivalent with eqy (`make mutants-equiv`, not rerun this time), 2 waived, 3 survivors (M26, M40, M43) | `make mutants` |
| CI run time (aim: ten minutes) | **missed**: 3,439 s (57 minutes) on this 8-core machine with other builds running, 97 checks passed and 15 listed known issues failed; the longest items are the top-level tests of 15 to 25 minutes each | `.ci/run` |

Slow-corner timing after synthesis (`make syn-<unit>`), with input and output
delays from `syn/constraint.sdc`. The first nine rows were measured on the
tree before the defect fixes, the counter RAM and the AMP carrier paths, and
have not been rerun since. am_amp, am_looh and am_snc have not been
synthesized.

| build | worst slack (ps) | register to register (ps) | cells | flops | macros | make target |
|---|---|---|---|---|---|---|
| am_lrx | 846 | 1,347 | 18,737 | 2,323 | 0 | `make syn-lrx` |
| am_fecd | 1,203 | 1,288 | 184,814 | 20,311 | 4 | `make syn-fecd` |
| am_ohm | 622 | 1,471 | 24,150 | 4,096 | 0 | `make syn-ohm` |
| am_ltx | 949 | 1,380 | 113,211 | 19,423 | 0 | `make syn-ltx` |
| am_gmx | 955 | 1,128 | 122,700 | 21,370 | 0 | `make syn-gmx` |
| am_gdm | 1,102 | 1,102 | 85,921 | 15,447 | 0 | `make syn-gdm` |
| am_tbuf (ingress) | 706 | 706 | 301,585 | 36,195 | 8 | `make syn-tbuf` |
| am_pace | 614 | 614 | 151,217 | 22,355 | 0 | `make syn-pace` |
| am_csr (counters in flops) | 1,183 | 1,183 | 241,750 | 37,923 | 0 | `make syn-csr` |
| am_csr (four context counters in RAM) | 847 | not reported | 143,283 | 20,620 | 1 | `make syn-csr` |
| am_tbuf (egress) | 83 | 619 | 372,408 | 39,718 | 8 | `make syn-tbuf-egress` |

The egress buffer's worst path is its read ready, from the pacer's context
number to `tbuf_dst_rd_ready`, with 83 ps left inside the 0.3-period input and
output budgets. The pacer's half of that loop is covered only by its own unit
budget, so the loop across both units is not confirmed.

## Known issues

Each line is a missed target, a failing test, a feature not finished or a
weakness found by a test, a probe or by reading. Failing tests are listed with
their reason in `dv/known_failures.txt`, and `make test` reports them without
failing.

Isolation and data faults found by the top-level tests:

- `test-top-isolation-mix` fails, so the isolation target is not met for a mix
  of types. No untouched context loses or repeats a word, but twelve untouched
  contexts count one egress underflow each in the window around a table switch,
  and the ODU3's egress fill rises to 612 words against a target of 248. The
  cause is not found.
- `test-top-facing` fails. In the tree with every unit connected, egress words
  of several contexts jump forward early in the run (for example seq 471 to
  479), as in `test-top-ohm`. On the branch it was written on, the near chip
  delivered about 11,400 words of the far chip's contexts that were never
  written, for about 170 frames after the far chip was reset. The management
  rules for a reset chip also clash ("load both banks after reset" against
  "never rewrite a bank that a port uses").
- `test-top-ohm`, `test-top-prot-commands`, `test-top-prot-wtr` and
  `test-top-prot-defect` fail in the tree with every unit connected, although
  the first three passed on the branches they were written on: egress words of
  a context lost or late, a WTR that does not end within 50 frames, and zeros
  in the TCM3 to TCM6 columns of words in the middle of a LO frame after
  protection switches (the egress stage of the LO overhead engine losing the
  frame position is suspected). `test-top-ohm` also counts BIP-8 mismatches on
  TCM4 to TCM6 of line 1 on a clean line. The causes are not found.
- Egress frame-start flags after a protection switch were wrong on 5 words in
  `test-top-prot-commands` and `test-top-prot-switch`, which count them but do
  not fail on them.

Features not finished:

- The AMP transmit and receive inner taps of the LO overhead engine are built as
  interfaces but not connected, so PM and TCM of AMP sub-tributaries are not
  monitored or sourced.
- No top-level test carries an AMP carrier. The carrier cases of the design
  review (R4 at the top level, R6 on a carrier) and the corner case of one of
  sixteen ODU1 inside an ODU3 going to AIS are covered only by the AMP unit
  bench or not at all. The AMP register window is read by no test. During the
  first carrier frame in LCK, OCI or AIS on one port, up to about 358 damaged
  sub-tributary words can reach that port's egress buffer before row 4 is seen.
- The LO overhead top-level tests (`test-top-looh-*`) fail in this tree. Two
  stop at the bench watchdog, `test-top-looh-clean-mix` sees one context's
  egress jump forward by about 670 words twice on a clean loop, and
  `test-top-looh-counters` sees a context fall about 1,000 words behind its
  line. Per-level BIP-8, BEI and defect behaviour of the LO engine is therefore
  checked in its unit bench only, and PM and TCM selector moves are measured in
  the selector unit bench only. `test-top-looh-defects` ran for more than 28
  CPU-minutes with no output and without reaching the cycle watchdog, so
  `scripts/vsim` now stops every simulation at a wall-clock limit of 2,400 s
  (`VSIM_TIMEOUT`) and fails it.
- The coverage target (`make coverage`) and the layout target (`make pnr`)
  are not built.

Unmet targets and open checks:

- `make synth` did not finish in two attempts: ABC on the flattened block ran
  over two hours and was stopped, and the hierarchical run was killed for lack
  of memory after 84 minutes with 4 of 126 modules mapped. The unit figures above
  are the only timing, most of them from before this tree's changes, and
  am_amp, am_looh and am_snc have never been synthesized. The combinational
  transmit tap of am_looh in front of am_gmx, the AMP mux output into am_gmx and
  the AMP slot-owner search are paths to watch.
- The read-ready loop between am_pace and the egress am_tbuf has 83 ps of slack
  in the buffer's half alone and is not timed across both units.
- `make formal`: the table-switch proof on `am_gmx` (`gmx_switch`) does not
  close within its time limit, so the target fails. The bank tracking of
  `am_gdm` and the SRAM counter bank have no proof.
- Mutants M26, M40 and M43 survive (no test sees them and no equivalence proof
  finished). M21 and M30 are waived with the reasons given in
  `dv/mutants.tsv`.
- The egress staging queue depth of 4 is asserted in every egress test but not
  derived. A bank flip before the egress buffer's table walk ends is applied
  when the walk ends, which the register rules prevent inside one block.
- The context table of `am_csr` (11,840 bits) is in flops although a one-port
  RAM would serve it.
- `.ci/run` takes about an hour against the ten-minute aim (figure above).

Weaknesses:

- A touched context may jump forward and miss frame-start flags for up to
  about seven LO frames after a recenter, because LO delineation hunts again
  only after 5 misses.
- A client that holds back more words than half its reservation empties its
  ingress buffer, and the mapper fills the hole with all-ones words inside the
  LO frame until the idle timeout turns the context to ODU-AIS.
- `am_pace`: the comparison with the NumPy model would not notice a fill gain
  off by a factor of 8, because both hold the fill at target.
- One FEC index jump can cost at most one whole row of correction.
- `am_amp_mux.sv` and `am_amp_dmx.sv` are longer than the team's split size for
  one module file.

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
