# Allemande-MXP

Allemande-MXP is a dual-port OTU4 multiplexing processor in synthesizable
SystemVerilog. It grooms up to 80 lower-order ODUs (ODU0, ODU1, ODU2, ODU2e, ODU3
and ODUflex) by GMP into one ODU4, carries it on two OTU4 lines with RS(255,239)
FEC, and delivers each tributary back out at its own rate. The block runs on one
450 MHz clock and targets ASAP7.

```
                 +--------------------------------------------------------------+
 AXI-S ingress ->| tbuf (ingress) -> gmx (GMP, timebase) --+--> ltx0 ------------|-> line 0 tx
                 |                                         +--> ltx1 ------------|-> line 1 tx
 line 0 rx ----->| lrx0 -> fecd0 -> ohm0 -> gdm0 --+                            |
 line 1 rx ----->| lrx1 -> fecd1 -> ohm1 -> gdm1 --+-> select -> tbuf (egress)  |
                 |                                             -> pace ---------|-> AXI-S egress
 AXI4-Lite ----->| csr (registers, tables, counters, irq)                       |
                 +--------------------------------------------------------------+
```

The design is specified in `doc/spec.rst`, the ports and registers in
`doc/interface.rst`, and the review findings with their tests in
`doc/design_review.rst`. Software sees the block through `sw/am_regs.h`.

## Features

Built and tested at unit level:

- Frame hunt at any of the 256 bit offsets, OOF/LOF, OOM/LOM and LOS, and the
  frame-synchronous descrambler (`am_lrx`).
- A 16-way interleaved RS(255,239) decoder with one pipelined key-equation
  solver, Chien search and Forney correction ahead of a RAM delay line, and the
  bounded-distance failure rule (`am_fecd`).
- FEC strip, SM termination and ODU4 PM and TCM1 to TCM6 monitoring with
  persistence, server failure and ODU4-AIS, and backward BDI and BEI (`am_ohm`).
- The line transmitter with its skew FIFO, lane expansion, overhead insertion,
  BIP-8, RS encoder, scrambler and maintenance signals (`am_ltx`).
- GMP mapping of 80 contexts over 80 slots with Cm from buffer fill, JC with
  CRC-8, ODU-AIS for a stopped ingress and double-buffered tables switched at a
  multiframe boundary (`am_gmx`), and the matching demapper with in-band bank
  tracking and LO frame delineation per port (`am_gdm`).
- The shared tributary buffer with rings of 20n words, a capped pool, per-bank
  staging queues with generation numbers, overflow recentering and the
  sub-tributary page split (`am_tbuf`).
- The egress pacer with a per-context rate loop, a pipelined largest-lag
  scheduler and AIS for failed contexts (`am_pace`).
- AXI4-Lite registers, table broadcast, counters with PM snapshot and the
  interrupt (`am_csr`).

Not built yet: the AMP second stage (`am_amp`), the LO ODU overhead engine
(`am_looh`) and the protection selectors (`am_snc`). Until `am_snc` exists,
each context takes its egress copy from the port named in EGR_SEL.

## Use

```
make lint test elab mutants   # what CI runs (.ci/run installs the Python packages first)
make test-<name>              # one test, for example test-fecd
make formal                   # SymbiYosys proofs
make mutants-equiv            # equivalence proofs of the mutants that no test can see
make syn-<unit>               # ORFS synthesis and slow-corner timing of one unit
make synth                    # the same for the whole block
```

Tests need Verilator 5.052, slang, Yosys, and the Python packages `reedsolo`
and `numpy` from PyPI. Tests that fail for a reason listed in
`dv/known_failures.txt` are reported but do not fail `make test`.

## Measured results

Figures measured in this tree, each with the make target that produced it.
Timing figures come from synthesis and OpenSTA at the slow (WC) corner with a
2,222 ps clock, before placement. No layout has been run.

| target (requirement) | measured | make target |
|---|---|---|
| FEC: every pattern of up to 8 byte errors is corrected | 2,794 codewords with 0 to 8 errors (269 to 353 per weight, row edges, split beats and parity bytes included), 0 mismatching | `make test-fecd` |
| FEC: 9 to 16 errors match the reference decoder | 1,446 codewords with 9 to 16 errors plus 266 drawn from a weight-17 codeword, every byte and the uncorrectable count equal to reedsolo's | `make test-fecd` |
| Frame alignment at every bit offset | all 256 offsets acquired, 167,012 beats descrambled and checked | `make test-lrx` |
| Pacing: within 2 words of an ideal clock after 200 frames | ODU0 at +100 and -100 ppm: 0.557 words; one 80-slot ODUflex: 1.404 words; an ODU3 among 49 ODU0: 1.291 words | `make test-pace-ppm`, `test-pace-flex`, `test-pace-odu3` |
| Cm at both ends of its range in a full ODU4 | Cm = P = 19,080 and Cm = 0 carried and demapped, 152,640 words checked per port | `make test-gmx-cmrange` |
| One ODU0 end to end through each port | bytes in order and unchanged, Cm 454 to 455, 0 BIP-8 or FEC errors on the clean line, 20 injected bit errors corrected | `make test-top-odu0-p0`, `test-top-odu0-p1` |
| Transmit stall of 100 us on one port | 0 errors on the other line, 0 ingress overflows, one realignment on the stalled line | `make test-top-tx-stall` |
| Isolation over 2,000 frames with 80 mixed tributaries | 17 untouched contexts in a mix of 28 on 76 slots at up to +-100 ppm: 0 byte errors and 0 BIP-8 errors over 2,001 ODU4 frames, during 5 adds, 5 removes, 5 re-slots and 5 client stops, and 0 byte errors on the touched contexts too. The mix is not yet 80 tributaries. | `make test-top-isolation` |
| Protection moves within 3 frames | not measured, am_snc is not built | |
| Timing at 450 MHz, per unit | every unit synthesized so far has no negative slack (table below) | `make syn-<unit>` |
| Timing at 450 MHz, whole block | not finished: ABC mapping of the flattened block (about 1.6 million cells) was still running after two hours | `make synth` |
| Formal: buffer isolation and ordering at 4 contexts, 64-bit word | isolation proved unbounded (k-induction) for the pointer state, isolation of pool pages to depth 10, order and no loss or duplication to depth 9 | `make formal` |
| Formal: table-switch atomicity | not closed within the time limit, so the target fails | `make formal` |
| Mutants | 30 drawn: 23 killed by the test named in `dv/mutants.tsv`, 4 proved equivalent with eqy (`make mutants-equiv`), 2 waived, 1 survivor (M26) | `make mutants` |

Slow-corner timing of each unit after synthesis (`make syn-<unit>`), with
input and output delays from `syn/constraint.sdc`:

| unit | worst slack (ps) | register to register (ps) | cells | flops | macros |
|---|---|---|---|---|---|
| am_lrx | 846 | 1,347 | 18,737 | 2,323 | 0 |
| am_fecd | 1,203 | 1,288 | 184,814 | 20,311 | 4 |
| am_ohm | 622 | 1,471 | 24,150 | 4,096 | 0 |
| am_ltx | 949 | 1,380 | 113,211 | 19,423 | 0 |
| am_gmx | 955 | 1,128 | 122,700 | 21,370 | 0 |
| am_gdm | 1,102 | 1,102 | 85,921 | 15,447 | 0 |
| am_tbuf | 706 | 706 | 301,585 | 36,195 | 8 |
| am_pace | 614 | 614 | 151,217 | 22,355 | 0 |
| am_csr | 1,183 | 1,183 | 241,750 | 37,923 | 0 |

## Known issues

Each line is a missed target, a failing test, a feature not yet built or a
weakness found by a test, a probe or by reading. Failing tests are listed with
their reason in `dv/known_failures.txt`, and `make test` reports them without
failing.

Features not built:

- The AMP second stage (`am_amp`), so no ODU1 or ODU2 can be carried inside a
  carrier. The buffer's sub-tributary page split is built and tested alone.
- The LO ODU overhead engine (`am_looh`). LO PM and TCM levels are not
  monitored or sourced, LO overhead passes unchanged, and there are no
  per-tributary BIP-8 or BEI counters.
- The protection selectors (`am_snc`). Selection moving within 3 frames of a
  defect is not measured.
- The coverage target (`make coverage`) and the layout target (`make pnr`).

Failing tests and unmet targets:

- The isolation target asks for 80 mixed tributaries. `test-top-isolation`
  runs 28 contexts on 76 slots (direct GMP tributaries only, since AMP is not
  built), so the target is met only for that mix.
- Mutant M26 (`am_tbuf`, one extra pass of a loop over the writers past the end
  of the array) survives. No test sees it and its equivalence proof did not
  finish. M21 and M30 are waived with the reasons given in `dv/mutants.tsv`.
- `make formal`: the table-switch proof on `am_gmx` (`gmx_switch`) does not
  close within its time limit, so the target fails. The buffer proofs pass.
  The bank tracking of `am_gdm` has no proof.
- `make synth` (the whole block at full size) did not finish. The units are timed one by one with `make syn-<unit>`. No layout (`make pnr`) has been run.

Weaknesses:

- Top-level tests use direct GMP tributaries only, and a touched context may
  jump forward and miss frame-start flags for up to about seven LO frames after
  a recenter, because LO delineation hunts again only after 5 misses.
- The two-chip test with one end reset (management rule for both banks) is not
  written.
- The ODU4 PM and TCM source levels, injected BIP-8 and BEI counts and defect
  persistence are tested in the unit testbenches of `am_ltx` and `am_ohm`, not
  yet through the top level.
- A client that holds back more words than half its reservation (an ingress
  gap of 1,500 cycles for an ODU0) empties its ingress buffer, and the mapper
  fills the hole with all-ones words inside the LO frame until the idle timeout
  turns the context to ODU-AIS.
- `am_ohm` does not let IAE suppress BIP-8 counting or BIAE suppress BEI
  counting, detects IAE on the TCM levels only, and does not raise server
  failure on TIM.
- `am_gdm` predicts the multiframe index, so a frame received just as the
  index realigns is decoded with the wrong slots.
- `am_tbuf`: the ingress stall bound and the staging queue depth of 4 are not
  derived or proved. A bank flip that comes before the table walk ends (about
  400 cycles after the last table write) flushes a moved context late.
- `am_fecd`: after an index jump, a row that ends while the solver is busy is
  passed with the corrections of an older row.
- `am_pace`: the comparison with the NumPy model would not notice a fill gain
  off by a factor of 8, because both hold the fill at target.
- `am_lrx`: the first three output beats after reset carry index 0 with every
  alignment flag set.
- `am_pace` restarts a context when its first slot or slot count changes, but
  not when a multi-slot context keeps both and changes its other slots. The
  egress buffer then empties the context and the pacer can read an empty
  context, which sends an all-zero word. The 6-cycle hold after a bank flip
  assumes the buffer has finished its table walk by then.
- Data cut short by a switch to ODU-AIS costs about 5 LO frames of missing
  frame-start flags before the demapper hunts again.
- The egress build of `am_tbuf` (two writers, read ready from the bank state)
  has not been timed. `make syn-tbuf` times the ingress build only, and the
  read-ready loop from `am_pace` through `am_tbuf` and back has about 850 ps
  for the buffer's part, which only a whole-block run can confirm.
- Every timing figure is before placement. `am_pace` and `am_tbuf` have the
  least margin, about 610 to 710 ps.
- The counters of `am_csr` are flops (38,000 flops, 242,000 cells), not SRAM
  banks behind a valid bitmap as planned.
- The whole block is about 1.6 million cells before placement (sum of the unit
  syntheses), far beyond a single layout run here.
- `.ci/run` (lint, test, elab and the mutants) took 27 minutes on an 8-core
  machine, against an aim of ten.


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
