# Allemande-MXP

Allemande-MXP is a dual-port OTU4 multiplexing processor in synthesizable
SystemVerilog. It grooms up to 80 lower-order ODUs (ODU0, ODU1, ODU2, ODU2e, ODU3
and ODUflex) by GMP into one ODU4, with a second AMP stage for ODU1 and ODU2
inside ODU2 and ODU3 carriers. The ODU4 is carried on two OTU4 lines with
RS(255,239) FEC. PM and TCM1 to TCM6 are monitored on the ODU4 and on every LO
ODU, each tributary is selected from either line, and each leaves at its own
rate. The block runs on one 450 MHz clock and targets ASAP7.

This is not release 1.0, because `make pnr` is not complete, the pacing
target is missed at full load, and two facing chips that change their tables
out of the specified order can put one context's words into another context's
ring (see Known issues).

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

The design is described in the Allemande-MXP specification, and the ports and
registers in the Allemande-MXP interface. The design review keeps the findings
on the plan with the tests that cover them, the Allemande-MXP test plan lists
every test and what it checks, and the implementation notes cover synthesis,
layout and the gate-level checks. Software sees the block through
`sw/am_regs.h`.

## Features

Every unit is built, connected in `am_top` and tested in its own testbench.

- Frame hunt at any of the 256 bit offsets, OOF/LOF, OOM/LOM and LOS, and the
  frame-synchronous descrambler (`am_lrx`).
- A 16-way interleaved RS(255,239) decoder with one pipelined key-equation
  solver, Chien search and Forney correction ahead of a RAM delay line, and
  the bounded-distance failure rule (`am_fecd`).
- SM termination and ODU4 PM and TCM1 to TCM6 with persistence, IAE and BIAE,
  server failure, ODU4-AIS and backward BDI and BEI (`am_ohm`).
- The line transmitter with its skew FIFO, overhead insertion, BIP-8, RS
  encoder, scrambler and maintenance signals (`am_ltx`).
- GMP mapping of 80 contexts over 80 slots, with Cm from buffer fill, JC with
  CRC-8 and double-buffered tables switched at a multiframe boundary
  (`am_gmx`), and the matching demapper with in-band bank tracking and LO frame
  delineation per port (`am_gdm`).
- The AMP second stage for ODU1 in ODU2 or ODU3 and ODU2 in ODU3, with JC
  majority vote in the demux. A sub-tributary that joins or leaves a carrier
  at a table switch, or that is not carried unchanged (re-slotted, or under a
  carrier that moves or changes its entry), restarts once the carrier's own
  bank agrees with the ODU4 bank, on transmit and on each receive port. A
  carrier that changes between ODU2 and ODU3 takes the new bank only at an
  ODU3 multiframe start, and the mapper restarts a carrier's rate count when
  its slot count or nominal Cm changes (`am_amp`, `am_gmx`).
- The shared tributary buffer per direction, with rings of 20n words, a capped
  pool, per-bank staging queues and overflow recentering counted on the
  context that overflowed (`am_tbuf`).
- The egress pacer with a per-context rate loop, a pipelined scheduler that
  ranks contexts by their credit 8 cycles ahead, and ODU-AIS for failed
  contexts (`am_pace`).
- One time-shared LO overhead engine with its state, TTI and counters in SRAM,
  fed by taps on the transmit, receive and egress streams of direct
  tributaries and AMP sub-tributaries (`am_looh`).
- LCK, OCI and AIS by command, starting and ending at a frame boundary of the
  ODU they replace (`am_ltx`, `am_looh`).
- 1+1 and SNC/P selectors with hold-off, WTR, revertive and non-revertive
  operation, and lockout, forced and manual commands, without APS (`am_snc`).
- AXI4-Lite registers, the context table and per-context counters in RAM,
  table broadcast and one level interrupt (`am_csr`).

## Build and test

```
make ci                       # what CI runs: lint, elab, proofs, tests and mutants in one pool, then coverage
make lint test elab mutants   # the same checks one after another
make coverage                 # merged line and branch coverage of the unit benches and the cover points
make test-<name>              # one test, for example test-fecd
make formal                   # every SymbiYosys proof (make formal-<job> for one)
make mutants-equiv            # equivalence proofs of the mutants that no test can see
make syn-<unit>               # synthesis and slow-corner timing of one unit
make synth                    # every unit netlist and one OpenSTA session over the whole block
make pnr                      # every layout build (make pnr-<build> for one)
make gls                      # the netlist at 8 contexts, one top-level test on it and its reset from X
```

`.ci/run` is the CI entry. It checks that Verilator, slang, Yosys, SymbiYosys,
yices and bitwuzla are present, installs ccache and python3-venv with apt where
they are missing, installs `reedsolo` and `numpy` from PyPI into `build/venv`
and runs `make ci`. The testbench needs Verilator 5.052. Simulator builds
compile through ccache in `build/ccache`, which the mutant copies share. A
check that fails for a reason listed in `dv/known_failures.txt` is reported
but does not fail `make ci`.

`make syn-<unit>`, `make synth`, `make pnr` and `make gls` run outside CI and
need the OpenROAD flow scripts (`FLOW_HOME`), and `make gls` also needs Icarus
Verilog. The layout is split into whole units, reduced builds at 8 contexts
(`-c8`) and sub-modules, because most units are too large to lay out whole.
`make gls` verilates the netlist one unit at a time into libraries, because
the whole netlist needs about 35 GB to verilate. The implementation notes give
the rules of both.

## Measured results

Each figure was measured in this tree by the make target named with it,
unless the row names an older commit.

| Target | Measured | Make target |
|---|---|---|
| Isolation: over 2,000 ODU4 frames, with 80 mixed tributaries at up to ±100 ppm while others are reconfigured or failed, 0 byte and 0 BIP-8 errors on untouched tributaries | 80 ODU0 on 80 slots over 2,004 frames with adds, removes, re-slots, client stops, AIS and overflow rounds: 64 untouched contexts with 0 byte errors, 0 BIP-8 errors and 0 counter changes. ODU0, ODU1, ODU2, ODU2e, ODU3 and ODUflex on all 80 slots at up to ±100 ppm over 2,001 frames, with adds, removes, re-slots and a failed, an AIS and an overflowing tributary: 14 untouched contexts with 0 byte and 0 BIP-8 errors. Two ODU3 and one ODU2 AMP carrier: 33 untouched contexts with 0 byte and 0 BIP-8 errors | `make test-top-isolation-odu0`, `test-top-isolation-mix`, `test-top-amp-carriers` |
| FEC: every pattern of up to 8 byte errors is corrected | 2,879 codewords with 0 to 8 errors (row edges, split beats and parity bytes included), 0 mismatching | `make test-fecd` |
| FEC: for 9 to 16 errors, the outcome matches the reference decoder | 1,473 codewords with 9 to 16 errors, every byte and the uncorrectable count equal to reedsolo's | `make test-fecd` |
| Protection: the selector moves within 3 ODU4 frames of defect declaration | All 80 contexts move on a fibre cut or random data in 162 cycles (0.308 frames). PM LCK 189 and PM AIS 49 cycles (1+1), TCM3 AIS 109 and TCM5 LTC 199 cycles (SNC/P), worst 0.38 frames. Carriers on all 80 slots with random commands: worst 162 cycles (0.31 frames) | `make test-top-protection`, `test-top-prot-defect`, `test-top-prot-wide` |
| Hold-off, WTR and commands | WTR of 30 frames returns to working 14,645 to 16,003 cycles (27.9 to 30.5 frames) after the reads around the last SF clear. A hold-off of 40 frames declares after 20,904 cycles (39.8 frames). Lockout, forced and manual switches against SF and both ports failing agree with the selector model | `make test-top-prot-wtr`, `test-top-prot-holdoff`, `test-top-prot-commands`, `test-top-prot-both` |
| Pacing: after 200 frames, within ±2 words of an ideal clock at the true rate | Judged at every egress word. Top level with an exact far end, so that this chip's mapper plays no part: an ODU3, a 20-slot ODUflex at 24 Gbit/s, an ODU2, an ODU2e, an ODU1 at +100 ppm and an ODU0 at -100 ppm within 1.677 words with their slots in runs and 1.605 with random slots, and at 8 contexts on 72 slots within 1.479 to 1.726 words over four draws. Unit bench: ODU0 at +100 and -100 ppm 0.617 words, an ODU3 among 49 ODU0 1.796, an ODU3, a 20-slot ODUflex, an ODU2, an ODU2e, an ODU1 and ten ODU0 on 79 slots 1.782, and runs of staged writes under the ODU3's head 1.834. Missed by the ODU3 of the full-load unit case (2.034, 2.046 with another draw, 2.423 with two writes into a bank in one cycle), by an 80-slot ODUflex alone (2.356), by a 40-slot ODUflex whose rate steps inside the window (2.159), and at the top level at full load behind this chip's own mapper by an ODU3 (2.947, see the known issues) | `make test-top-pace-exact`, `test-top-pace-exact-shuffle`, `test-top-pace-exact-c8`, `test-top-pace-exact-c8-shuffle`, `-s2`, `-s3`, `test-pace-ppm`, `test-pace-odu3`, `test-pace-highrate`, `test-pace-busy-runs`, `test-pace-full`, `test-pace-full-seed2`, `test-pace-pairs`, `test-pace-flex`, `test-pace-transient`, `test-top-pace-load` |
| Failed context at egress | After a 4,000-cycle LOS on the selected port, and after a lost JC, every buffered word leaves before the ODU-AIS and the first word after it was received after the return. No context turns to ODU-AIS with a word buffered (unit bench, 19 pacer cases), also when the read of its last word is refused | `make test-top-pace-drain`, `test-pace-drain`, `test-pace-refused` |
| A sub-tributary that leaves or joins its carrier at a table switch | Unit bench: an ODU1 of an ODU3 made direct, and two ODU1 that trade an ODU3 and an ODU2 carrier: 0 reads of the new rings by the old carriers, 0 old-role words on either egress port after the flip, each new role from a frame start with no all-ones word and every start flag in place, and no Cm report or copy failure of the made-direct context from the demux, also with its old carrier lost on port 1. An ODU1 removed and added back returns at a frame start. Top level: two ODU1 made direct and two that trade carriers, with their clients sending through the switch, carry every word of the new role in order on both lines and egress (0 all-ones, 0 old-role words), 9 untouched contexts clean. Two ODU1 that return as sub-tributaries with AIS_IDLE_CYCLES at 65,535 start from word 0 of a frame with no all-ones word | `make test-amp-move-direct`, `test-amp-move-carrier`, `test-amp-made-direct`, `test-amp-moved`, `test-amp-readd`, `test-top-amp-move`, `test-top-amp-restart` |
| A carrier that changes its own entry at a table switch | An ODU3 carrier on 31 slots made an ODU2 on 8 of them, and an ODU2 made an ODU3, each with an unchanged ODU1 under it: 0 ingress overflows, the ODU1 restarts from word 0 of a frame and carries every later word in order on both lines and at egress over 159,000 cycles (0 lost, 0 all-ones, 0 all-zero words), the carrier's Cm 3,662 to 3,663 (ODU2) or 14,712 to 14,713 (ODU3) in every multiframe of the new bank, and the direct ODU0 beside it loses nothing. Unit bench: the same for kind changes at every ODU3 multiframe phase, a carrier moved to other slots, a carrier whose PARENT field alone changes and an ODU1 re-slotted in its carrier, and a carrier whose only change is CM_NOMINAL keeps its ODU1 running | `make test-top-carrier-change`, `test-top-carrier-change-up`, `test-top-amp-restart`, `test-amp-carrier-kind`, `test-amp-carrier-kind-up`, `test-amp-kind-phase`, `test-amp-kind-phase-12`, `test-amp-carrier-slots`, `test-amp-parent-field`, `test-amp-reslot-restart`, `test-gmx-carrier-change` |
| A sub-tributary whose client starts with the table switch | ODU1 in ODU2, ODU1 in ODU3 and ODU2 in ODU3, each client started at the TABLE_CTRL write at +50 ppm: 0 ingress overflows, the line starts at a frame start and carries every later word in order with no all-ones word. Two sub-tributary clients that stop under running carriers: every written word reaches the line before the first all-ones word | `make test-top-amp-start`, `test-amp-switch-start`, `test-amp-drain` |
| Frame alignment at every bit offset | All 256 offsets acquired and descrambled | `make test-lrx` |
| JC errors at the demapper | 24 single-bit errors corrected and counted as corrected with no word lost. 276 two-bit errors counted, each costing its context one multiframe on that port and nothing else. 4 JC lost to frames flagged OOF cost their contexts one multiframe and count nothing. 24 single-bit errors on words with the FEC flag counted as JC errors, each costing its multiframe, and 8 clean JC with the flag taken (unit level) | `make test-gdm-jcfix`, `test-gdm-jcdouble`, `test-gdm-jcoof`, `test-gdm-jcfec` |
| JC loss on the selected port at the top level | Two-bit JC hits in multiframes whose Cm steps by +1, -1 and +2, single bits in rows with a failed FEC codeword, and FAS errors alone in 5 and 7 frames across the JC frame: each case leaves one egress gap of exactly the lost Cm, covered by ODU-AIS, 0 foreign words, the JC error counted once with IRQ_STATUS bit 10 (none for a FAS run), the context back within 1.3 words of its ideal clock after settling (judged at every egress word), and 0 byte, BIP-8 or gap events on the other contexts. 56 of 56 checks pass; the same test fails 19 checks on the tree before the JC change | `make test-top-jc-loss` |
| JC correction at the top level with the FEC decoder in bypass | Six single-bit hits over JC1 to JC3 (two in multiframes whose Cm steps by -1 and +1): each counted once in port counter 24, no JC error, no IRQ_STATUS bit 10, no word lost, and the 1 SM and 1 PM BIP-8 error and the BEI that the flipped bit costs. Three two-bit hits: each one JC error with bit 10 and one egress gap of exactly the lost Cm covered by ODU-AIS. 0 byte, BIP-8 or gap events on the other contexts, 86 checks | `make test-top-jc-bypass` |
| JC error on the working port against the SNC hold-off | A two-bit JC error costs that context one multiframe on that port and shows it failed there for 79.9 frames. With 1+1 and a 30-frame hold-off the selector declares SF and moves once, leaving one gap of 1,682 words covered by ODU-AIS. With SNC/P on TCM2 and a 100-frame hold-off it stays on working, with one gap of exactly the lost Cm (4,532 words) covered by ODU-AIS. 0 byte, BIP-8, gap or move events on the other contexts, 37 of 37 checks | `make test-top-snc-jc-holdoff` |
| Table switches that move carriers and reuse context numbers | An ODU2 carrier moved to free slots while a direct ODU2 takes its old slots in the same switch, then swapped with a direct ODU2: 11 untouched contexts clean, AMP_STATUS 2 at every read. Seven ODU2 carriers replaced twice, the third set reusing the first set's context numbers in swapped roles: AMP_STATUS 8, 15, 8 in both switches, FULL never set | `make test-top-probe-carrier-move`, `test-top-probe-carrier-churn` |
| Re-slot and swap of a context with sink and source TCM levels | An ODU2 with TCM1 to TCM3 sink and TCM4 source re-slotted, swapped and re-slotted again: 0 changed payload words on it (the overhead taps and the egress stage find its LO frame again after each flush), 0 errors on the untouched contexts | `make test-top-probe-reslot-tcm`, `test-looh-restart` |
| Cm at both ends of its range in a full ODU4 | Cm = P = 19,080 and Cm = 0 carried and demapped | `make test-gmx-cmrange`, `test-top-cm-range` |
| One of sixteen ODU1 in an ODU3 going to AIS | Declared and cleared after 3 frames on all seven levels, nothing on the others, 0 errors on untouched contexts | `make test-top-amp-sub-ais`, `test-top-looh-amp-ais` |
| Egress TREADY stalls | Stalls of 45 cycles up to the specification's bound (6,169 cycles for five ODU0) move no counter and keep every context within 1.091 words of its ideal clock, judged at every egress word. A 20,000-cycle stall costs each context 1 or 2 overflows and 1 underflow, counted on that context, with 0 byte errors | `make test-top-egress-stall` |
| ODU4 monitoring | 916 injected bit errors over 150 frames: for SM, PM and every TCM the BIP-8 count, the BEI sent back and the far-end BEI counter all equal the model's 446 | `make test-top-ohm` |
| Reset under traffic and the first access after it | No ready and no valid from the first edge of reset to the second after release, the first access and ingress word after release taken, 1,348 registers at their reset values, among them port counter 24 (corrected JC) after a corrected JC on each line before every reset | `make test-top-reset-rst_n`, `test-top-reset-access` |
| Coverage: 90% of lines and branches | Lines 97.8% (2,759 of 2,821) and branches 97.7% (1,850 of 1,894) over the unit benches, every unit at 90% or more, every cover point hit, on cd28302. Exclusions and reasons are in `dv/coverage/exclusions.txt` | `make coverage` (in `.ci/run`) |
| Formal: buffer isolation and table-switch atomicity at four tributaries and an 8-byte word | At 4 contexts and a 64-bit word, pointer isolation and staging queues of at most 4 entries proved unbounded, order and no loss or duplication to depth 9, pool page isolation to depth 10. Table switch proved unbounded (abc pdr) at 4 contexts and 4 slots | `make formal`, `make formal-gmx_switch` |
| Mutants: 30 one-line faults, each caught by a test or proved equivalent, at most two waived | 44 rows: 35 killed (M45 by `test-pace-highrate`, because `test-pace-transient` and `test-pace-full` miss the pacing target on the clean tree), 8 proved equivalent (M16, M20, M28 and M43 on an older tree, on files unchanged since), 1 waived (M21) | `make mutants`, `make mutants-equiv` |
| Timing at 450 MHz, whole block | +209.7 ps (TNS 0) at WC before placement over 2,663,161 cells, 358,463 flops and 50 macros, every unit netlist from the RTL of db40dcf (am_pace, am_tbuf and am_top synthesized from it, the other units from files unchanged since their own commits) | `make synth` |
| Layout: every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | 15 of 31 builds met (pace-c8 and tbuf-small-egress on the RTL of db40dcf, amp-tbl-c8, amp-mux-own-c8, amp-dmx-c8 and gmx-c8 on files unchanged since 4aadf65, amp-own-c8 on files unchanged since 54aada4, the other 8 on older RTL), 2 missed in their first run (amp-queue-c8, looh-engine-c8) and 14 have not been laid out (see Layout on ASAP7) | `make pnr` |
| Gate level: one top-level test on the netlist, and reset from X | On the netlist of the RTL of db40dcf at 8 contexts (`make gls-netlist`): `test-top-odu0-p0` passes with 0 scoreboard errors over 481,403 cycles. Reset from X in Icarus was not run on this netlist; it last passed on the netlist of 4aadf65, with all 15 control output bits known | `make gls-top`, `make gls-x` |
| CI run time: half an hour, and within 100 minutes on two cores | `.ci/run` from a fresh clone of cd28302 with CI=true and an empty HOME, limited to two cores with `taskset -c 0,1`: exit 0 in 86.7 minutes (5,203 s), 235 passed, 0 failed, 7 listed known failures, coverage targets met, pool 10,350 CPU seconds. Eight cores were not timed on this tree | `.ci/run` |

## Layout on ASAP7

Each build is laid out with the stock OpenROAD flow from `syn/config.mk` and
`syn/constraint.sdc` at 450 MHz, with separate minimum and maximum delays on
every port. Port delays are referenced to the clock pin of one flop of the
build, because the neighbouring unit sees the same clock insertion delay. A
build passes when every net is routed, the router reports no DRC violation and
no setup or hold slack is negative at the WC and BC corners. Slack is the worst
of the routed database with extracted parasitics, and wall time and peak
memory are those of the whole run, taken with another layout and the
whole-block synthesis on the machine.

A unit of up to about 40,000 cells is laid out whole. Larger units are laid
out at 8 contexts (`-c8`), by sub-module, or as the logic cut out around their
sub-modules (`-own`). am_tbuf is laid out whole at a reduced size in each
direction (`tbuf-small`, `tbuf-small-egress`), and one bank of each direction
with its RAM macro. The implementation notes give the reason for every build
and its size. Hold at the RAM macro inputs is repaired with 50 ps more
uncertainty than the SDC gives, and signed off with the SDC's own 50 ps.

| Build | Why this build | Cells | Macros | Utilization | WC setup / hold (ps) | BC setup / hold (ps) | DRC | Unrouted | Wall time | Peak memory | RTL commit | Make target |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| snc | whole unit | 11,606 | 1 | 42.3% | 944.7 / 48.5 | 1,202.0 / 20.4 | 0 | 0 | 60 min | 6.5 GB | c84b55d | `make pnr-snc` |
| lrx | whole unit | 17,614 | 0 | 40.1% | 496.3 / 37.5 | 990.4 / 26.1 | 0 | 0 | 53 min | 8.0 GB | 5fb123a | `make pnr-lrx` |
| fecd-chien | one of 4 Chien engines | 11,446 | 0 | 40.3% | 958.7 / 21.7 | 1,233.5 / 20.5 | 0 | 0 | 40 min | 5.0 GB | 5fb123a | `make pnr-fecd-chien` |
| fecd-apply | correction and output of am_fecd | 36,492 | 0 | 41.3% | 681.2 / 37.7 | 1,114.4 / 23.8 | 0 | 0 | 51 min | 12.1 GB | aba39b0 | `make pnr-fecd-apply` |
| ltx-scr | scrambler of am_ltx | 1,466 | 0 | 43.9% | 1,044.4 / 87.9 | 1,269.4 / 38.6 | 0 | 0 | 15 min | 2.4 GB | 9506e51 | `make pnr-ltx-scr` |
| gdm-delay-c8 | payload delay line of am_gdm | 9,642 | 2 | 41.2% | 474.7 / 31.0 | 1,007.4 / 19.2 | 0 | 0 | 23 min | 5.6 GB | aba39b0 | `make pnr-gdm-delay-c8` |
| looh-engine-c8 (missed) | overhead engine of am_looh with its state RAMs | not routed | 13 | 41% after CTS | | | | global route overflow 656 | 73 min | 1.5 GB | aba39b0 | `make pnr-looh-engine-c8` |
| amp-tbl-c8 | table copy of am_amp | 17,012 | 0 | 44.3% | 609.7 / 39.0 | 1,052.9 / 29.6 | 0 | 0 | 21 min | 7.4 GB | 4aadf65 | `make pnr-amp-tbl-c8` |
| amp-own-c8 | am_amp logic around its table, mux and demuxes | 3,212 | 0 | 42.7% | 856.0 / 20.2 | 1,228.5 / 23.8 | 0 | 0 | 6 min | 3.4 GB | 54aada4 | `make pnr-amp-own-c8` |
| amp-mux-own-c8 | AMP mux logic around its queues and word assembly | 9,984 | 0 | 43.7% | 241.6 / 36.9 | 563.0 / 23.1 | 0 | 0 | 10 min | 4.8 GB | 4aadf65 | `make pnr-amp-mux-own-c8` |
| pace-c8 | am_pace at 8 contexts | 39,365 | 0 | 42.0% | 485.3 / 42.1 | 1,049.8 / 16.6 | 0 | 0 | 44 min | 12.8 GB | db40dcf | `make pnr-pace-c8` |
| gmx-c8 | am_gmx at 8 contexts | 39,328 | 0 | 42.8% | 283.6 / 57.1 | 921.8 / 19.5 | 0 | 0 | 30 min | 12.9 GB | 4aadf65 | `make pnr-gmx-c8` |
| amp-queue-c8 (missed) | carrier word queues of the AMP mux | 40,186 | 0 | 41.2% | **-157.9** (TNS -579.8) / 47.4 | 342.3 / 20.2 | 0 | 0 | 46 min | 14.4 GB | 54aada4 | `make pnr-amp-queue-c8` |
| amp-dmx-c8 | one AMP demux | 42,472 | 0 | 43.3% | 314.3 / 33.0 | 608.7 / 23.2 | 0 | 0 | 39 min | 14.3 GB | 4aadf65 | `make pnr-amp-dmx-c8` |
| tbuf-bank-c8 | one of 8 ingress banks, with its RAM macro | 10,975 | 1 | 41.8% | 69.1 / 40.9 | 454.0 / 21.0 | 0 | 0 | 28 min | 5.0 GB | aba39b0 | `make pnr-tbuf-bank-c8` |
| tbuf-bank-egress-c8 | one of 8 egress banks, with its RAM macro | 12,795 | 1 | 41.8% | 10.1 / 58.5 | 402.2 / 22.7 | 0 | 0 | 38 min | 5.9 GB | aba39b0 | `make pnr-tbuf-bank-egress-c8` |
| tbuf-small-egress | whole egress am_tbuf at a reduced size | 36,304 | 0 | 41.3% | 57.5 / 39.0 | 1,025.7 / 21.7 | 0 | 0 | 51 min | 12.9 GB | db40dcf | `make pnr-tbuf-small-egress` |

The rows of aba39b0 ran on the flow of c63fddf, except tbuf-bank-c8
(c70baf6). Since the RTL commits of the older rows, am_snc and am_lrx have
changed, and the package has gained the FEC row flag, so the snc and lrx rows
are not of this RTL. The files of am_fecd_chien and am_ltx_scr have not
changed since. am_tbuf has changed since the tbuf-bank rows. The rows of
db40dcf, 4aadf65 and 54aada4 ran on the flow of this tree. The files of
am_amp_queue and the own logic of am_amp (amp-own-c8) are the same at
4aadf65 as at 54aada4, and the files of every row of 4aadf65 are the same at
db40dcf, so those rows are of the current RTL.

amp-queue-c8 misses WC setup on one path that runs from an input port to an
output port (`query_entry` to `query_reads`), the count of reads already
decided for a sub-tributary. Cut out of am_amp_mux, the path gets only the
40% of the period that the SDC's port delays leave. In the linked block it
starts and ends at registers of the mux, and `make synth` puts every path
inside am_amp at +909.5 ps or more. The repair after the clock tree stayed
at about -150 ps, so a wider repair margin would not close it, and no second
run has been made.

These builds have not been laid out: ohm, fecd-syn, fecd-kes, fecd-delay,
ltx-fifo, ltx-rsenc, ltx-own, csr-c8, gdm-own-c8, looh-tap-c8,
looh-tap-rx-c8, looh-own-c8, amp-asm-c8 and tbuf-small.

## Known issues

- `make gls-x` (reset from X in Icarus) has not been run on the netlist of
  db40dcf, so the reset check of the gate-level sign-off is unmet for the
  current RTL. It needs about 16 GB and runs alone.
- The pacing target is missed at full ODU4 load, and two attempts have not
  met it. In `test-top-pace-load` (all 80 slots, judged at every egress word
  over 60,000 cycles) the ODU3 strays 2.947 words from the ideal clock at its
  true rate, while every other context stays within 1.506 words. With an
  exact Cm from a far end the same kinds of context stay within 1.677 words
  (`test-top-pace-exact`), so the drift comes from the mapper's Cm loop,
  which takes a quarter of the ingress fill error of one sample and acts a
  multiframe later. It settles over about 8 multiframes, where the target
  allows 200 frames (2.5 multiframes), and a sample taken in a dip behind
  ingress backpressure leaves the fill high for several multiframes
  (`test-gmx-settle`: the ODU3 4.56 words from its ideal clock on the line).
  The floating-point path model (`dv/pace/path_model.py`) puts an ODU3 at
  ±100 ppm over 2 words with the loop as specified. With a Cm fed forward
  from the words that arrived in the last multiframe plus 1/64 of the fill
  error it stays within 2 words in each of 20 random slot draws at +100 and
  at -100 ppm, but 2 of 20 draws with the ODU3's slots side by side still
  exceed it. That loop has not been built.
- amp-queue-c8 misses WC setup by 157.9 ps (TNS -579.8 ps) in its first run,
  on the pass-through from `query_entry` to `query_reads` under the port
  budget of the SDC (see Layout on ASAP7). A register on the count, or a
  count taken one stage earlier in the mux, would remove the pass-through.
  Neither is built, and no second run has been made.
- At unit level the ODU3 of the full-load case misses the pacing target by
  2.034 words in `test-pace-full` and 2.046 in `test-pace-full-seed2`, with
  each bank busy in 12% of cycles, 1% of reads refused and TREADY low in 2% of
  cycles, and by 2.423 words in `test-pace-pairs`, where two writes into a
  bank in one cycle refuse 7.1% of reads. The model's own schedule gives the
  same figures (2.775 for the pairs). The bench's buffer counts staged writes
  per bank and holds a bank's retirement for each accepted read.
- An egress read that meets one staged write holds its bank's retirement for
  a cycle. Two such reads of one bank in consecutive cycles, followed by both
  ports writing that bank in the next two cycles, fill its queue and refuse
  a write, which costs a context that did nothing an overflow (design review
  H1). The same writes behind two reads that the earlier rule accepted lose
  the same word. A Python model of both ports' writes at full load, which is
  not part of the tree, refused no write in 4 runs of a million cycles, and
  no test drives the case at the top level.
- The egress buffer judges a read by the head bank of its context at arrival,
  which does not yet count a read of the same context taken in the cycle
  before. Such a read can be refused or accepted by the bank of the word
  before its own. The queue bound still holds, because the write room check
  keeps it, and no test measures how often it happens.
- In the exact far-end tests each receive port counts 128 uncorrectable
  codewords before the judged window, around the time the far end takes over
  the line. No counter moves in the window, and the cause has not been traced.
- A sub-tributary that restarts at a table switch, or returns from a direct
  role, counts one egress underflow at its restart (`test-top-carrier-change`,
  `-up` and `test-top-amp-restart`). The count stays on that context, but the
  specification does not say whether a restart should count one, and the
  tests print the counter without judging it.
- Software must not rewrite the old bank until every carrier of the new bank
  shows the new bank in TX_BANK of CARRIER_STATUS and on each port where it is
  locked (specification, Contexts and tables). The block does not enforce
  this. A rewrite during the lag, even an identical one, clears a
  sub-tributary's placement for up to one sweep, which can put about 2 zero
  words into an untouched sub-tributary at the far end, and it can cancel the
  restart of the sub-tributaries of a changed carrier (design review C2 and
  C3, found by reading, no test).
- A port that loses its carrier's lock across a carrier kind change and locks
  again after the mux has flipped takes the bank with JCs from before the flip
  (design review C5). The LO restart of the flagged sub-tributaries on that
  port hides it unless that port is selected while in SF. Found by reading,
  and no test covers it.
- At a flip that restarts a carrier's virtual fill, up to three carrier reads
  of old-bank positions issued just before the flip still come off the new
  count. This matters only for a carrier that owns ODU4 slots 77 to 79, and
  no test covers it.
- The interface gives the stall of one transmit port that costs nothing (up
  to 27 cycles from reset) and the stall that overruns (31 cycles) from a
  cycle model of the pull logic of am_ltx and am_gmx. No test checks either
  figure.
- After a flush or recenter, words that the buffer read before the flush can
  still reach the transmit tap after its restart. If a client frame start is
  among them, the tap takes the old phase again. This is found by reading the
  RTL and no test hits it.
- A far end that re-slots a context without a flush in the local egress
  buffer leaves the egress stage of am_looh on the receive framer's old phase
  until LO frame loss, and the receive taps get no restart, so their captures
  can fall on wrong positions until the framer realigns. Both are found by
  reading the RTL and no test hits them.
- Two chips that face each other must order their table changes as the
  specification (Contexts and tables) describes. A receive port takes any bank
  that the far end announces, so a far end that switches while this chip is
  still writing that bank makes both ports demap with a partly written table,
  and words can then land in another context's ring (read from the RTL, not
  run). The block does not detect it, and no test covers it. A ready bit per bank, cleared by any table
  write and checked by the receive ports, would close it.
- `make pnr` is incomplete. 14 of the 31 builds have not been laid out, and
  the snc, lrx and tbuf-bank layouts are of RTL that has changed since. Builds of
  about 40,000 cells need 12 to 14 GB each in detailed routing, so on this
  machine one runs at a time beside a smaller one.
- `looh-engine-c8` stops in global route with 656 overflowing edges in its
  first run (457 of them on M6), while the whole build uses 15.6% of the
  routing resources. The overflow is local, most likely in the channels
  between its 13 RAM macros, but the congestion map has not been read and no
  second run has been made.
- Three builds stay above the 40,000 cells up to which the requirements lay
  out a build whole, because their RTL has no hierarchy or parameter left to
  split them by: `fecd-kes` (46,750 cells, the logic around its iteration
  ring has more port bits than pin slots), `ltx-fifo` (47,524) and `ltx-own`
  (42,325). Moving the row queue of the solver into the syndrome step, the
  FIFO entry array into a module instanced per half, and stages 4 to 7 of
  am_ltx into a sub-module would split them. None of the three has been laid
  out.
- The macro hold repair margin raised the hold buffers to 1,755 of the
  about 2,077 that the repair may add in tbuf-bank-c8. A build with more
  macros per cell may reach that limit.
- CI takes 86.7 minutes on two cores, within the limit but far over the
  half-hour aim there, because the top-level tests run 20 to 280 CPU seconds
  each and most of them bring the block up on their own. Their one-chip bench
  depends on gcc profile feedback, without which they take about twice as
  long; the build now fails when its training runs leave no profile.
- Coverage is measured on the unit benches only, because coverage makes the
  top-level build several times longer. `rtl/am_top.sv` is excluded, and its
  two cover points (a table switch during LOF on one port, both ports in LOF)
  are directed top-level tests.
- The flip half of the table-switch proof has no mutation check, because the
  mutated copy was not disproved within 900 s. The bank tracking of am_gdm and
  the SRAM counter bank have no proof.
- The pacing target is missed in the pacer unit bench by the 80-slot ODUflex
  of `test-pace-flex` (2.356 words at every egress word), which has about
  0.08 words per cycle to win back the cycles that TREADY low (2%) and late
  refusals (0.5%) take away, and by the ODUflex of `test-pace-transient`
  (2.159), whose rate step
  falls inside the judged window. The NumPy model's own schedule gives the
  same figures. The high-rate case passes with little margin (1.782 words).
- `test-top-protection` accepts any foreign word in its random-data case,
  because `test-top-prot-random` and `test-top-prot-wide` check that rule.
- After a far-end restart, a random frame whose MFAS matches by chance (1 in
  256) is demapped under the last Cm, because closing it needs a delay line of
  two frames. `test-top-restart-match` checks the specified outcome.
- A JC error, or five or more frames with FAS errors alone across a JC frame,
  costs that context one multiframe on that port and shows it as failed there
  for about 80 ODU4 frames, because no Cm is known for it. With a SNC_HOLDOFF
  shorter than that, a single JC error on the selected port switches the
  selector (`test-top-snc-jc-holdoff`).
- A bit error in the multiframe index of frame 78 or 79 realigns the
  multiframe count and costs every context of that port one multiframe,
  because every fresh Cm is dropped at a realignment. Confirming an index
  jump over a second frame would avoid it and is not done, and no test hits
  that index alone.
- A carrier that loses a multiframe costs its sub-tributaries up to about 53
  carrier frames on that port, because the AMP demux loses carrier framing
  and each sub-tributary LO framer starts over. This figure is worked through
  the RTL and not measured.
- A JC with three bit errors in rows whose codewords the FEC decoder
  corrected is corrected to a wrong Cm in 324 of 2,024 patterns, because the
  CRC-8 has distance 4. Such patterns need a decoder miscorrection, or
  FECD_CFG.BYPASS with errors left in a decodable row, which the FEC row flag
  does not cover.
- A context whose table nominal Cm is more than twice its true Cm never leaves
  ODU-AIS, because no register check refuses that configuration error.
- The egress silence bound of a started context is checked by the two-chip
  bench only, because it has no proof.
- A data frame whose first words repeat 0x55 or 0x66 keeps its TCM bytes at
  egress up to the first word that differs, because client OCI and LCK frames
  are recognised by that pattern.
- At small AIS_IDLE_CYCLES settings a bursty client flips to ODU-AIS, and after
  a setting of 1 an ODU1 stayed in server failure at the demapper for 3
  multiframes, because the mapper starts ODU-AIS at any word and the
  demapper keeps the LO frame phase of the data before it.
- A context can hold 20n + 67 words, because the pool cap is checked only when
  a new page is taken.
- A touched context may jump forward and miss frame starts for up to about
  seven LO frames after a recenter, because LO delineation hunts again only
  after 5 misses.
- A client that holds back more than half its reservation gets all-ones words
  inside its LO frame until the idle timeout turns it to ODU-AIS, because its
  ingress buffer runs empty.
- After a reset, the live uncorrectable-codeword counter of each clean line
  reads 60 to 64, about one frame of codewords, once the line has acquired
  frame (`test-top-reset-access` prints it and does not judge it). The
  specification does not say what the decoder counts while the framer
  acquires, and the cause has not been looked into.
- The interface does not say what the FEC counters of a port count with
  FECD_CFG.BYPASS set. In bypass the corrected-byte counter moves by one for
  each wrong byte that the decoder would have corrected
  (`test-top-jc-bypass` prints it and does not judge it).
- One FEC index jump can cost at most one whole row of correction, because
  corrections are kept only with their own row.
- Some protection benches check hold-off and WTR against bounds tighter than
  the interface's H frames plus 432 cycles, because they predate it. Every
  figure measured falls inside both.

## Repository layout

| Folder | Contents |
|---|---|
| `rtl/` | the RTL, one folder per unit, a `.f` file list per shipped build, and RAM macro models in `rtl/sim/` |
| `dv/` | unit testbenches, the top-level environment, proofs, the mutant table and the test plan |
| `doc/` | specification, interface, design review and implementation notes |
| `syn/` | OpenROAD flow configuration and constraints |
| `sw/` | register header |
| `scripts/` | simulation, elaboration, mutant, synthesis and layout helpers |
