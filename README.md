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
| Pacing: within 2 words of an ideal clock after 200 frames | ODU0 at +100 and -100 ppm: 0.557 words; one 80-slot ODUflex: 1.404 words; an ODU3 among 49 ODU0: 1.291 words; all 80 slots with the top-level mix and 12% of reads refused per buffer bank: 1.866 words | `make test-pace-ppm`, `test-pace-flex`, `test-pace-odu3`, `test-pace-full` |
| Cm at both ends of its range in a full ODU4 | Cm = P = 19,080 and Cm = 0 carried and demapped | `make test-gmx-cmrange`, `test-top-cm-range` |
| One ODU0 end to end through each port | bytes in order and unchanged, 0 BIP-8 or FEC errors on the clean line | `make test-top-odu0-p0`, `test-top-odu0-p1` |
| Transmit stall of 100 us on one port | 0 errors on the other line, 0 ingress overflows | `make test-top-tx-stall` |
| Isolation over 2,000 frames with 80 ODU0 | 80 ODU0 on 80 slots over 2,003 frames: 64 untouched contexts with 0 byte errors, 0 BIP-8 errors and 0 counter changes, during 4 adds, 5 removes, 10 re-slots, 5 client stops, 5 AIS rounds and 5 overflow rounds (20 overflows, each counted only on its own context) | `make test-top-isolation-odu0` |
| Isolation over 2,000 frames with a mix of every direct type | ODU0, ODU1, ODU2, ODU2e, ODU3 and ODUflex on all 80 slots at up to +-100 ppm over 2,001 frames with adds, removes, re-slots, a failed tributary, one with AIS and one overflowing: 14 untouched contexts with 0 byte errors, 0 BIP-8 errors and 0 counter events. The ODU3's egress fill peaks at 254 words against the pacer's target fill of 248 | `make test-top-isolation-mix` |
| Isolation with AMP carriers | **not met**: the nine top-level AMP tests fail because sub-tributaries send all-zero words to egress (known issue). In the same runs the ODU3 carriers' Cm stays at 14,712 to 14,713 words per multiframe on both lines (nominal 14,712.68) and no carrier frame fails on a clean line | `make test-top-amp-*` |
| ODU4 overhead through the loop | 916 injected bit errors over 150 frames: for SM, PM and every TCM the BIP-8 count, the BEI sent back and the far-end BEI counter all equal the model's 446; AIS, OCI and LCK by command, TIM, LTC and IAE declared and cleared within their persistence; BDI returned on the same port. The test **fails** on egress words of its ODU0 after a forced switch at start-up (known issue) | `make test-top-ohm` |
| Protection moves within 3 frames of the defect | port failure moving all 80 contexts (fibre cut and random data): 83 cycles (0.158 ODU4 frames) from the port failure to the last selector move; at most 0.85 frames from the cut to the status read back over AXI4-Lite; PM LCK 90 cycles and PM AIS 85 cycles (1+1), TCM3 AIS and TCM5 LTC 65 cycles (SNC/P), worst 0.17 frames, from the defect declaration read back to the selector move; a LO frame loss on one context 70 cycles (0.13 frames), measured in a test that fails on a later check (known issue); PM 73 and TCM 68 cycles in the selector's own bench | `make test-top-protection`, `test-top-prot-switch`, `test-top-prot-isolation`, `test-top-prot-defect`, `test-snc-timing` |
| Hold-off, WTR and commands | WTR of 30 frames reverts after 30.150 frames, hold-off of 40 frames expires after 39.446 frames, WTR, lockout, forced and manual switches against SF and both ports failing, with the selector model. A port defect that clears inside the hold-off now **moves** the selector, because the context's LO relock takes 150 frames (`test-top-prot-holdoff`, known issue) | `make test-top-protection`, `test-top-prot-wtr`, `test-top-prot-commands`, `test-top-prot-both` |
| LO overhead at the top level | 80 ODU0 with every level in mode both: 1,432 LO frames and 33,432 overhead bytes checked on a clean loop with 0 errors and every BIP-8 and BEI counter 0; a mix of 30 contexts of every direct type: 1,471 frames, 0 errors; 30 injected payload bits give 30 BIP-8 errors on every level (50 on TCM2 with 5 corrupted TCM2 bytes) and the matching BEI on both lines, with 0 elsewhere and 0 in the next interval; 90 of 90 injected bits counted across 4,002 PM intervals. `test-top-looh-defects` fails on a line-side word loss at start (known issue) | `make test-top-looh-clean`, `-bip`, `-defects`, `-counters` |
| LO overhead engine, unit bench | exact BIP-8 and BEI counts per level and port, every defect declared and cleared with its consequent action, counters zero from random RAM, 80 aligned contexts served every frame with a largest queue fill of 80 of 256; AMP sub-tributaries through the inner taps with carried BIP-8 equal to the recomputed value and injected-error counts equal to the model's | `make test-looh-*`, `test-amp-looh-clean`, `test-amp-looh-errors` |
| AMP, unit bench | 16 ODU1 in an ODU3 at +-100 ppm and 4 ODU1 in an ODU2, an ODU2 and 12 ODU1 in an ODU3, remove, re-slot and add inside a busy carrier, a new ODU3 carrier added in the idle bank: 0 errors on the other sub-tributaries; carrier Cm held at 14,712 to 14,713 | `make test-amp-*`, `test-gmx-carrier` |
| Counters and tables from random RAM contents | every per-context counter and context table entry reads zero after power-up and after a reset in traffic, with all RAM words non-zero at power-up | `make test-csr` |
| Coverage of the RTL, 90% of lines and branches | lines 97.7% and branches 97.3% over the unit benches (53 runs), every unit at 90% or more, with exclusions and reasons in `dv/coverage/exclusions.txt`; 33 of 34 cover points hit, `cov_pace_underflow` not hit (known issue). The top-level benches are not instrumented | `make coverage` |
| Timing at 450 MHz, per unit | see the table below | `make syn-<unit>` |
| Timing at 450 MHz, whole block | **not finished** in two attempts: the hierarchical run was killed for lack of memory after 84 minutes, with ABC done on 4 of 126 modules | `make synth` |
| Formal: buffer isolation and ordering at 4 contexts, 64-bit word | isolation of the pointer state proved unbounded (k-induction, 25 s), an ingress staging queue never above 4 entries unbounded (abc pdr), order and no loss or duplication to depth 9 (520 s), isolation of pool pages to depth 10 (664 s) | `make formal` |
| Formal: table-switch atomicity | **not closed**: the `gmx_switch` proof (abc pdr) does not finish within its limit of 1,500 s | `make formal-gmx_switch` |
| Mutants | 44 drawn (30 over the first nine units, 14 over am_snc, am_looh and am_amp): 35 killed by the test named in `dv/mutants.tsv`, 6 proved equivalent (M02, M16, M20 and M28 with eqy, not rerun this time; M40 and M43 with a SymbiYosys miter and k-induction), 2 waived, 1 survivor (M26) | `make mutants`, `make mutants-equiv` |
| CI run time (aim: ten minutes, half an hour with coverage, proofs and mutants) | **missed**: 3,113 s (52 minutes) on this 8-core machine, with 113 checks passed, 0 failed and 18 listed known issues; the top-level tests and the coverage builds of the unit benches are the longest items | `.ci/run` |

Slow-corner timing after synthesis (`make syn-<unit>`), with input and output
delays from `syn/constraint.sdc` (a path from an input to an output has 839 ps).
The rows of am_lrx to am_pace and am_tbuf were measured before this tree's
defect fixes and carrier paths and have not been rerun. am_snc, am_looh and
am_csr were measured on this tree before the last pacer, demapper and AMP fixes,
and am_amp on its own branch with the queue-head registers, before its
new-carrier fix, which changed a few lines of the carrier decode.

| build | worst slack (ps) | register to register (ps) | cells | flops | macros | make target |
|---|---|---|---|---|---|---|
| am_lrx | 846 | 1,347 | 18,737 | 2,323 | 0 | `make syn-lrx` |
| am_fecd | 1,203 | 1,288 | 184,814 | 20,311 | 4 | `make syn-fecd` |
| am_ohm | 622 | 1,471 | 24,150 | 4,096 | 0 | `make syn-ohm` |
| am_ltx | 949 | 1,380 | 113,211 | 19,423 | 0 | `make syn-ltx` |
| am_gmx | 955 | 1,128 | 122,700 | 21,370 | 0 | `make syn-gmx` |
| am_gdm | 1,102 | 1,102 | 85,921 | 15,447 | 0 | `make syn-gdm` |
| am_tbuf (ingress) | 706 | 706 | 301,585 | 36,195 | 8 | `make syn-tbuf` |
| am_tbuf (egress) | 83 | 619 | 372,408 | 39,718 | 8 | `make syn-tbuf-egress` |
| am_pace | 614 | 614 | 151,217 | 22,355 | 0 | `make syn-pace` |
| am_csr | 619 | 619 | 70,646 | 9,593 | 2 | `make syn-csr` |
| am_snc | 178 | 1,425 | 87,470 | 12,506 | 0 | `make syn-snc` |
| am_amp | 84 | 990 | 341,754 | 44,754 | 0 | `make syn-amp` |
| am_looh | **-228** | 884 | 241,937 | 35,488 | 19 | `make syn-looh` |

am_looh fails 450 MHz on 231 endpoints, all of them data bits of the word it
returns to the mapper: the transmit outer tap rewrites the word in the cycle it
arrives, from tables selected by the word's own context. The worst path runs
from `tbuf_looh_word` to `looh_gmx_word` (23 cells, 15 of them buffers). The
worst paths of am_snc and am_amp are a register read multiplexer and the
mapper's carrier request into the ingress buffer read. No synthesis log shows a
latch, a combinational loop or a dropped initial value.

## Known issues

Each line is a missed target, a failing test, a feature not finished or a
weakness found by a test, a probe or by reading. Failing checks are listed with
their reason in `dv/known_failures.txt`, and `make ci` reports them without
failing.

Data faults found by the top-level tests:

- `test-top-prot-holdoff` fails in this tree and passed before it. A port
  defect of a few frames now holds a context's server failure for about 150
  frames, longer than the hold-off of 40, so the selector moves. The demapper
  now keeps a context's LO framer in hunt after a port defect until a
  multiframe with a fresh Cm and then needs two LO FAS. That rule removes a LO
  frame slip that raised server failure again 17 frames after every recovery
  (which made `test-top-prot-wtr` and `test-top-prot-commands` fail), and it
  stays until the framer can re-phase a lock found during the hold instead.
  `test-top-protection` fails in this tree for the same reason most likely:
  after a port comes back, three contexts still report failure on it at the
  check, and two selectors never reach port 1 in its WTR case.
- `test-top-looh-defects` fails: the first LO frame of one context (477 words)
  never reaches either line. It passed on the branch it was written on, and
  the cause is not found. Its defect checks are not reached.
- `test-top-facing` fails. Egress words of several contexts jump forward early
  in the run, as in `test-top-ohm` below. In a run with a change since
  withdrawn (egress restarting at a LO frame start after a switch), the near
  chip delivered words of other identities on two untouched contexts (13 and
  18) after the far chip was reset, so the isolation target is not shown in the
  two-chip case. The management rules for a reset chip also clash ("load both
  banks after reset" against "never rewrite a bank that a port uses"). The cause
  is not found.
- `test-top-ohm` fails on egress words only. The bench puts its ODU0 on
  protection with a forced switch before the client starts; the switch takes
  effect about one LO frame after the working copy has started egress, and the
  flush resumes from the new port's next word in the middle of a LO frame, so
  egress jumps forward by the words in flight (seq 471 to 479). Resuming at the
  new copy's next LO frame start fixed this test but broke three isolation
  tests, and was withdrawn. Every ODU4 overhead check of the test passes.
- `test-top-prot-isolation` fails: in the LO frames whose FAS was broken on
  purpose, word 0 of the target leaves egress without its frame-start flag
  before the demapper declares LO frame loss. The specification does not yet say
  whether the flag must follow the broken FAS or the expected frame position.
- The nine top-level AMP tests (`test-top-amp-*`) fail: sub-tributaries of
  the carriers send all-zero words to egress from about 250 us, before or
  instead of their data. The AMP demux takes a new carrier's kind from its bank
  in force, which is the fault that the mux had, and is suspected. The
  multiframe byte of a new ODU3 carrier is right since the mux fix
  (`test-amp-new-carrier`). The R4, R5 and R6 cases, the carrier failure moving
  its sub-tributaries' selectors, the AIS of one of sixteen ODU1 and the AMP
  registers are therefore shown only by the unit bench or by earlier runs of
  these tests.

Features and behaviour to note:

- The egress stage of the LO engine ignores frame-start flags for 24 egress
  words after a context's switch. The figure is twice the pacer's output queue
  plus its read latency and must follow any change of that queue.
- Client OCI and LCK frames still have their sink TCM bytes cleared on egress.
- During the first carrier frame in LCK, OCI or AIS on one port, 23 to 40
  pattern words per sub-tributary reach egress before row 4 shows the failure.
- The pacer's lag can grow past a context's fill when egress is short of
  cycles, and that context then underflows when it catches up.

Unmet targets and open checks:

- am_looh fails 450 MHz by 228 ps on its transmit tap (table above). Registering
  the word returned to the mapper, or looking the tables up from the mapper's
  read request a few cycles earlier, would remove the path. It has not been done.
- `make synth` did not finish in two attempts: ABC on the flattened block ran
  over two hours and was stopped, and the hierarchical run was killed for lack
  of memory after 84 minutes with 4 of 126 modules mapped. The unit figures above
  are the only timing, and several of them are from before this tree's changes.
- The read-ready loop between am_pace and the egress am_tbuf now also carries
  the buffer's per-context refusal flag into the pacer's second pick and back.
  It is not timed across both units, and neither unit was synthesized after
  the change.
- Coverage is measured on the unit benches only. The top-level benches are
  built without it, because the instrumented top-level build did not finish in
  70 minutes, so `rtl/am_top.sv` is excluded and the two top-level cover points
  (a table switch during LOF on one port, both ports in LOF) remain directed
  top-level tests.
- `make formal`: the table-switch proof on `am_gmx` (`gmx_switch`) does not
  close within its limit of 1,500 s. The bank tracking of `am_gdm` and the SRAM
  counter bank have no proof.
- Mutant M26 survives (no test sees it and its eqy proof was stopped after a few
  of 1,834 partitions). M21 and M30 are waived with the reasons given in
  `dv/mutants.tsv`. The eqy proofs of M16 and M20, which change reset values,
  start both copies from any state and may not be sound; they have not been
  checked again.
- The selector settings and state of am_snc (12,080 bits) are in flops although
  a one-port RAM would serve them if the sweep alternated reads and writes.
- No layout has been run (`make pnr` is not built).
- `.ci/run` takes longer than the aims (figure above).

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
- `am_csr.sv` (about 1,040 lines) and `am_amp_mux.sv` are longer than the
  team's split size for one module file.
- The line monitor of the top-level bench compares carried and recomputed
  BIP-8 on every ODU4 level, including transparent ones, so it counts
  mismatches on TCM4 to TCM6 of line 1 in `test-top-ohm`, where those levels
  are transparent. The test does not check that figure.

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
