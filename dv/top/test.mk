# Top-level tests and the environment self-test
TOP_TB := +incdir+dv/tb dv/tb/am_tb_if.sv dv/tb/am_tb_pkg.sv

# Every top-level test runs the same build
TOP_RTL := -f rtl/am_top.f $(wildcard rtl/sim/*.sv) +define+AM_TB_TBUF_PROBE +define+AM_TB_SNC_PROBE

TOP_TESTS := dv/top/am_top_tests.sv dv/top/am_top_line_tests.sv dv/top/am_top_prot_tests.sv
TOP_TESTS += dv/top/am_top_amp_tests.sv dv/top/am_top_looh_amp_tests.sv dv/top/am_top_egress_tests.sv
TOP_TESTS += dv/top/am_top_fault_tests.sv dv/top/am_top_maint_tests.sv dv/top/am_top_reset_tests.sv
TOP_TESTS += dv/top/am_top_irq_tests.sv dv/top/am_top_prot_amp_tests.sv dv/top/am_top_jc_tests.sv
TOP_TESTS += dv/top/am_top_prot_jc_tests.sv
TOP_TESTS += dv/top/am_top_probe_tests.sv
TOP_TESTS += dv/top/am_top_sub_start_tests.sv dv/top/am_top_drain_tests.sv
TOP_TESTS += dv/top/am_top_move_tests.sv
TOP_TESTS += dv/top/am_top_restart_tests.sv
TOP_TESTS += dv/top/am_top_carrier_change_tests.sv
TOP_BENCH := $(TOP_RTL) $(TOP_TB) $(TOP_TESTS) dv/tb/tb_top.sv

# The one-chip build serves most tests, so it is built from the profile of short runs of a
# direct mix, AMP carriers and LO overhead on carriers. The last two are cut at 60 frames, ahead
# of their end checks.
TOP_PROFILE := --profile-run=+TEST=isolation_mix,+FRAMES=60 --profile-run=+TEST=amp_carriers,+FRAMES=60
TOP_PROFILE += --profile-run=+TEST=looh_amp_clean,+FRAMES=60
TOP_SIM := tb_top $(TOP_BENCH) $(TOP_PROFILE)

TESTS += test-top-tb-selftest test-top-odu0-p0 test-top-odu0-p1 test-top-tx-stall test-top-failures
TESTS += test-top-isolation test-top-cm-range test-top-protection
TESTS += test-top-ohm test-top-isolation-odu0 test-top-isolation-mix
TESTS += test-top-odu4-biae test-top-tx-enable test-top-tx-underrun
TESTS += test-top-facing test-top-facing-s2 test-top-facing-s3

# Two chips facing each other need their own build. Verilator writes the scheduled code of am_top
# once per chip. Splitting its functions cut the build by about 30% and left the run time as it was
# (it slowed the one-chip model by 5%, so sim-top does not split them).
FACING_BENCH := $(TOP_RTL) $(TOP_TB) $(TOP_TESTS) dv/tb/tb_facing.sv --output-split-cfuncs 2000

# Tests of one bench share its build, which runs_tests starts ahead of them
SIM_BUILDS += sim-top sim-top-facing

.PHONY: sim-top sim-top-facing
sim-top:
	@VSIM_BUILD_ONLY=1 scripts/vsim sim-top $(TOP_SIM)

sim-top-facing:
	@VSIM_BUILD_ONLY=1 scripts/vsim sim-top-facing tb_facing $(FACING_BENCH)

test-top-tb-selftest:
	@mkdir -p build/sim/top-tb-selftest
	@python3 dv/top/rs_vectors.py build/sim/top-tb-selftest/rs_vectors.hex 8
	@scripts/vsim top-tb-selftest tb_selftest rtl/common/am_pkg.sv $(TOP_TB) dv/tb/tb_selftest.sv

test-top-odu0-p0:
	@SEED=3 scripts/vsim top-odu0-p0 $(TOP_SIM) -- +TEST=odu0 +PORT=0

test-top-odu0-p1:
	@SEED=5 scripts/vsim top-odu0-p1 $(TOP_SIM) -- +TEST=odu0 +PORT=1

test-top-tx-stall:
	@SEED=7 scripts/vsim top-tx-stall $(TOP_SIM) -- +TEST=tx_stall +PORT=0

test-top-failures:
	@SEED=11 scripts/vsim top-failures $(TOP_SIM) -- +TEST=failures

# The 2,000-frame isolation figures come from test-top-isolation-odu0 and -mix, so this earlier
# mix runs two rounds of events (1,100 frames)
test-top-isolation:
	@SEED=17 scripts/vsim top-isolation $(TOP_SIM) -- +TEST=isolation +FRAMES=1100

test-top-cm-range:
	@SEED=19 scripts/vsim top-cm-range $(TOP_SIM) -- +TEST=cm_range +FRAMES=240

test-top-ohm:
	@SEED=23 scripts/vsim top-ohm $(TOP_SIM) -- +TEST=ohm

test-top-odu4-biae:
	@SEED=199 scripts/vsim top-odu4-biae $(TOP_SIM) -- +TEST=odu4_biae

test-top-tx-enable:
	@SEED=191 scripts/vsim top-tx-enable $(TOP_SIM) -- +TEST=tx_enable

test-top-tx-underrun:
	@SEED=223 scripts/vsim top-tx-underrun $(TOP_SIM) -- +TEST=tx_underrun

test-top-isolation-odu0:
	@SEED=29 scripts/vsim top-isolation-odu0 $(TOP_SIM) -- +TEST=isolation_odu0 +FRAMES=2000

test-top-isolation-mix:
	@SEED=31 scripts/vsim top-isolation-mix $(TOP_SIM) -- +TEST=isolation_mix +FRAMES=2000

# The far-end restart lands at a different frame phase and word on each seed
test-top-facing:
	@SEED=37 scripts/vsim top-facing tb_facing $(FACING_BENCH)

test-top-facing-s2:
	@SEED=53 scripts/vsim top-facing-s2 tb_facing $(FACING_BENCH)

test-top-facing-s3:
	@SEED=71 scripts/vsim top-facing-s3 tb_facing $(FACING_BENCH)

.PHONY: test-top-tb-selftest test-top-odu0-p0 test-top-odu0-p1 test-top-tx-stall test-top-failures
.PHONY: test-top-isolation test-top-cm-range test-top-protection

test-top-protection:
	@SEED=23 scripts/vsim top-protection $(TOP_SIM) -- +TEST=protection

.PHONY: test-top-ohm test-top-isolation-odu0 test-top-isolation-mix test-top-facing
.PHONY: test-top-facing-s2 test-top-facing-s3
.PHONY: test-top-odu4-biae test-top-tx-enable test-top-tx-underrun

# Protection and LO overhead
PROT_TESTS := test-top-prot-switch test-top-prot-holdoff test-top-prot-wtr test-top-prot-commands
PROT_TESTS += test-top-prot-both test-top-prot-isolation test-top-prot-defect test-top-prot-random
LOOH_TESTS := test-top-looh-clean test-top-looh-clean-mix test-top-looh-bip test-top-looh-defects
LOOH_TESTS += test-top-looh-counters test-top-tti-capture

TESTS += test-top-prot-model $(PROT_TESTS) $(LOOH_TESTS)

test-top-prot-model:
	@SEED=23 scripts/vsim top-prot-model $(TOP_SIM) -- +TEST=prot_model

test-top-prot-switch:
	@SEED=29 scripts/vsim top-prot-switch $(TOP_SIM) -- +TEST=prot_switch

test-top-prot-holdoff:
	@SEED=31 scripts/vsim top-prot-holdoff $(TOP_SIM) -- +TEST=prot_holdoff

test-top-prot-wtr:
	@SEED=37 scripts/vsim top-prot-wtr $(TOP_SIM) -- +TEST=prot_wtr

test-top-prot-commands:
	@SEED=41 scripts/vsim top-prot-commands $(TOP_SIM) -- +TEST=prot_commands

test-top-prot-both:
	@SEED=43 scripts/vsim top-prot-both $(TOP_SIM) -- +TEST=prot_both

test-top-prot-isolation:
	@SEED=47 scripts/vsim top-prot-isolation $(TOP_SIM) -- +TEST=prot_isolation

test-top-prot-defect:
	@SEED=53 scripts/vsim top-prot-defect $(TOP_SIM) -- +TEST=prot_defect

test-top-prot-random:
	@SEED=167 scripts/vsim top-prot-random $(TOP_SIM) -- +TEST=random_select

test-top-looh-clean:
	@SEED=59 scripts/vsim top-looh-clean $(TOP_SIM) -- +TEST=looh_clean +MIX=full

test-top-looh-clean-mix:
	@SEED=61 scripts/vsim top-looh-clean-mix $(TOP_SIM) -- +TEST=looh_clean +MIX=wide

test-top-looh-bip:
	@SEED=67 scripts/vsim top-looh-bip $(TOP_SIM) -- +TEST=looh_bip

test-top-looh-defects:
	@SEED=71 scripts/vsim top-looh-defects $(TOP_SIM) -- +TEST=looh_defects

test-top-looh-counters:
	@SEED=73 scripts/vsim top-looh-counters $(TOP_SIM) -- +TEST=looh_counters

test-top-tti-capture:
	@SEED=181 scripts/vsim top-tti-capture $(TOP_SIM) -- +TEST=tti_capture

.PHONY: test-top-prot-model test-top-prot-defect $(PROT_TESTS) $(LOOH_TESTS)

# AMP carriers
AMP_TESTS := test-top-amp-carriers test-top-amp-reconfig test-top-amp-r4 test-top-amp-r5
AMP_TESTS += test-top-amp-r6-maint test-top-amp-r6-lof test-top-amp-sub-ais
AMP_TESTS += test-top-amp-protection test-top-amp-regs test-top-amp-startup

TESTS += $(AMP_TESTS)

test-top-amp-carriers:
	@SEED=79 scripts/vsim top-amp-carriers $(TOP_SIM) -- +TEST=amp_carriers +FRAMES=400

test-top-amp-reconfig:
	@SEED=83 scripts/vsim top-amp-reconfig $(TOP_SIM) -- +TEST=amp_reconfig

test-top-amp-r4:
	@SEED=89 scripts/vsim top-amp-r4 $(TOP_SIM) -- +TEST=amp_r4 +FRAMES=300

test-top-amp-r5:
	@SEED=97 scripts/vsim top-amp-r5 $(TOP_SIM) -- +TEST=amp_r5 +PPM=edge +FRAMES=400

test-top-amp-r6-maint:
	@SEED=101 scripts/vsim top-amp-r6-maint $(TOP_SIM) -- +TEST=amp_r6_maint

test-top-amp-r6-lof:
	@SEED=103 scripts/vsim top-amp-r6-lof $(TOP_SIM) -- +TEST=amp_r6_lof

test-top-amp-sub-ais:
	@SEED=107 scripts/vsim top-amp-sub-ais $(TOP_SIM) -- +TEST=amp_sub_ais

test-top-amp-protection:
	@SEED=109 scripts/vsim top-amp-protection $(TOP_SIM) -- +TEST=amp_protection

test-top-amp-regs:
	@SEED=113 scripts/vsim top-amp-regs $(TOP_SIM) -- +TEST=amp_regs

test-top-amp-startup:
	@SEED=163 scripts/vsim top-amp-startup $(TOP_SIM) -- +TEST=sub_startup

.PHONY: $(AMP_TESTS)

# LO overhead on AMP carriers and sub-tributaries
LOOH_AMP_TESTS := test-top-looh-amp-clean test-top-looh-amp-bip test-top-looh-amp-ais

TESTS += $(LOOH_AMP_TESTS)

test-top-looh-amp-clean:
	@SEED=127 scripts/vsim top-looh-amp-clean $(TOP_SIM) -- +TEST=looh_amp_clean +FRAMES=300

test-top-looh-amp-bip:
	@SEED=131 scripts/vsim top-looh-amp-bip $(TOP_SIM) -- +TEST=looh_amp_bip

test-top-looh-amp-ais:
	@SEED=137 scripts/vsim top-looh-amp-ais $(TOP_SIM) -- +TEST=looh_amp_ais

.PHONY: $(LOOH_AMP_TESTS)

# Egress TREADY stalls up to the longest that the egress buffer absorbs, and one beyond it
TESTS += test-top-egress-stall
.PHONY: test-top-egress-stall
test-top-egress-stall:
	@SEED=11 scripts/vsim top-egress-stall $(TOP_SIM) -- +TEST=egress_stall

# Every slot in use with the high-rate contexts side by side, judged against the ideal clock at
# every egress word
TESTS += test-top-pace-load
.PHONY: test-top-pace-load
test-top-pace-load:
	@SEED=239 scripts/vsim top-pace-load $(TOP_SIM) -- +TEST=pace_load

# Pacing against a far-end line generator on both lines, whose Cm follows each client's true
# rate exactly, so that this chip's mapper plays no part. The second draws the slots at random.
PACE_EXACT_TESTS := test-top-pace-exact test-top-pace-exact-shuffle

TESTS += $(PACE_EXACT_TESTS)

test-top-pace-exact:
	@SEED=281 scripts/vsim top-pace-exact $(TOP_SIM) -- +TEST=pace_exact

test-top-pace-exact-shuffle:
	@SEED=283 scripts/vsim top-pace-exact-shuffle $(TOP_SIM) -- +TEST=pace_exact_shuffle

.PHONY: $(PACE_EXACT_TESTS)
$(PACE_EXACT_TESTS): sim-top

# Frame overhead errors, short failures of the selected port, loss of multiframe and a far-end
# restart with a matching MFAS
FAULT_TESTS := test-top-oh-errors test-top-short-fail test-top-oom-lom test-top-restart-match

TESTS += $(FAULT_TESTS)

test-top-oh-errors:
	@SEED=139 scripts/vsim top-oh-errors $(TOP_SIM) -- +TEST=oh_errors

test-top-short-fail:
	@SEED=149 scripts/vsim top-short-fail $(TOP_SIM) -- +TEST=short_fail

test-top-oom-lom:
	@SEED=197 scripts/vsim top-oom-lom $(TOP_SIM) -- +TEST=oom_lom

test-top-restart-match:
	@SEED=199 scripts/vsim top-restart-match $(TOP_SIM) -- +TEST=restart_match

.PHONY: $(FAULT_TESTS)

# Every other top-level test runs the one top build, so the pool starts it only once that is built
$(filter-out test-top-tb-selftest test-top-facing% %-c8 test-top-pace-exact-c8%,$(filter test-top-%,$(TESTS))): sim-top
test-top-facing test-top-facing-s2 test-top-facing-s3: sim-top-facing

# The same bench at the 8 contexts of the layout and netlist builds
TOP_C8_SIM := tb_top $(TOP_BENCH) +define+AM_CONTEXTS=8

TESTS += test-top-odu0-p0-c8
SIM_BUILDS += sim-top-c8

# This build serves one test, so its per-cycle code is compiled at -Og, which took about 40% less
# compile time than -O1 and ran 20% slower
sim-top-c8 test-top-%-c8: export VSIM_OPT_FAST := -Og

.PHONY: sim-top-c8 test-top-odu0-p0-c8
sim-top-c8:
	@VSIM_BUILD_ONLY=1 scripts/vsim sim-top-c8 $(TOP_C8_SIM)

test-top-odu0-p0-c8: sim-top-c8
	@SEED=3 scripts/vsim top-odu0-p0-c8 $(TOP_C8_SIM) -- +TEST=odu0 +PORT=0

# The exact far end with every context of this build in use, on 72 slots in runs from slot 0 and
# drawn at random on three seeds
PACE_EXACT_C8_TESTS := test-top-pace-exact-c8 test-top-pace-exact-c8-shuffle
PACE_EXACT_C8_TESTS += test-top-pace-exact-c8-shuffle-s2 test-top-pace-exact-c8-shuffle-s3

TESTS += $(PACE_EXACT_C8_TESTS)

$(PACE_EXACT_C8_TESTS): export VSIM_OPT_FAST := -Og

.PHONY: $(PACE_EXACT_C8_TESTS)
$(PACE_EXACT_C8_TESTS): sim-top-c8

test-top-pace-exact-c8:
	@SEED=293 scripts/vsim top-pace-exact-c8 $(TOP_C8_SIM) -- +TEST=pace_exact_c8

test-top-pace-exact-c8-shuffle:
	@SEED=307 scripts/vsim top-pace-exact-c8-shuffle $(TOP_C8_SIM) -- +TEST=pace_exact_c8_shuffle

test-top-pace-exact-c8-shuffle-s2:
	@SEED=311 scripts/vsim top-pace-exact-c8-shuffle-s2 $(TOP_C8_SIM) -- +TEST=pace_exact_c8_shuffle

test-top-pace-exact-c8-shuffle-s3:
	@SEED=313 scripts/vsim top-pace-exact-c8-shuffle-s3 $(TOP_C8_SIM) -- +TEST=pace_exact_c8_shuffle

# Maintenance signals by command and ODU-AIS after the ingress idle time
MAINT_TESTS := test-top-maint-direct test-top-maint-sub test-top-egr-maint test-top-ais-idle

TESTS += $(MAINT_TESTS)

test-top-maint-direct:
	@SEED=151 scripts/vsim top-maint-direct $(TOP_SIM) -- +TEST=maint_direct

test-top-maint-sub:
	@SEED=179 scripts/vsim top-maint-sub $(TOP_SIM) -- +TEST=maint_sub

# Each egress frame that mixes data and pattern fails the test (+FRAME_RULE=0 only counts them)
test-top-egr-maint:
	@SEED=157 scripts/vsim top-egr-maint $(TOP_SIM) -- +TEST=egr_maint

test-top-ais-idle:
	@SEED=193 scripts/vsim top-ais-idle $(TOP_SIM) -- +TEST=ais_idle

.PHONY: $(MAINT_TESTS)
$(MAINT_TESTS): sim-top

# Reset in traffic, the state it leaves and the first access after it
RESET_TESTS := test-top-reset-rst_n test-top-reset-access

TESTS += $(RESET_TESTS)

test-top-reset-rst_n:
	@SEED=173 scripts/vsim top-reset-rst_n $(TOP_SIM) -- +TEST=reset

test-top-reset-access:
	@SEED=211 scripts/vsim top-reset-access $(TOP_SIM) -- +TEST=reset_access

.PHONY: $(RESET_TESTS)
$(RESET_TESTS): sim-top

# Interrupt events
IRQ_TESTS := test-top-irq-events

TESTS += $(IRQ_TESTS)

test-top-irq-events:
	@SEED=211 scripts/vsim top-irq-events $(TOP_SIM) -- +TEST=irq_events

.PHONY: $(IRQ_TESTS)
$(IRQ_TESTS): sim-top

# Random protection with AMP carriers over all 80 slots
PROT_AMP_TESTS := test-top-prot-wide

TESTS += $(PROT_AMP_TESTS)

test-top-prot-wide:
	@SEED=197 scripts/vsim top-prot-wide $(TOP_SIM) -- +TEST=wide_protection

.PHONY: $(PROT_AMP_TESTS)
$(PROT_AMP_TESTS): sim-top

# JC lost to two bit errors or to OOF on the selected port, and JC corrected from one bit error
# with the FEC decoder of that port in bypass
JC_TESTS := test-top-jc-loss test-top-jc-bypass

TESTS += $(JC_TESTS)

test-top-jc-loss:
	@SEED=227 scripts/vsim top-jc-loss $(TOP_SIM) -- +TEST=jc_loss

test-top-jc-bypass:
	@SEED=229 scripts/vsim top-jc-bypass $(TOP_SIM) -- +TEST=jc_bypass

.PHONY: $(JC_TESTS)
$(JC_TESTS): sim-top

# A JC error on the working copy against a hold-off shorter and one longer than the multiframe it costs
SNC_JC_TESTS := test-top-snc-jc-holdoff

TESTS += $(SNC_JC_TESTS)

test-top-snc-jc-holdoff:
	@SEED=229 scripts/vsim top-snc-jc-holdoff $(TOP_SIM) -- +TEST=snc_jc_holdoff

.PHONY: $(SNC_JC_TESTS)
$(SNC_JC_TESTS): sim-top

# A carrier moved in the ODU4 and swapped with a direct context, carriers replaced with their
# context numbers given new roles, and a context with sink and source TCM levels re-slotted
PROBE_TESTS := test-top-probe-carrier-move test-top-probe-carrier-churn test-top-probe-reslot-tcm

TESTS += $(PROBE_TESTS)

test-top-probe-carrier-move:
	@SEED=229 scripts/vsim top-probe-carrier-move $(TOP_SIM) -- +TEST=probe_carrier_move

test-top-probe-carrier-churn:
	@SEED=233 scripts/vsim top-probe-carrier-churn $(TOP_SIM) -- +TEST=probe_carrier_churn

test-top-probe-reslot-tcm:
	@SEED=241 scripts/vsim top-probe-reslot-tcm $(TOP_SIM) -- +TEST=probe_reslot_tcm

.PHONY: $(PROBE_TESTS)
$(PROBE_TESTS): sim-top

# A failed context's buffered words leave egress ahead of its ODU-AIS, after a loss of signal
# and after a lost JC on the selected port
TESTS += test-top-pace-drain
.PHONY: test-top-pace-drain
test-top-pace-drain: sim-top
	@SEED=257 scripts/vsim top-pace-drain $(TOP_SIM) -- +TEST=pace_drain

# A sub-tributary and its carrier added by one table switch, with the client started at the request
TESTS += test-top-amp-start
.PHONY: test-top-amp-start
test-top-amp-start: sim-top
	@SEED=251 scripts/vsim top-amp-start $(TOP_SIM) -- +TEST=sub_switch_start

# ODU1 sub-tributaries made direct and moved between carriers by one table switch, with their
# clients sending through it
TESTS += test-top-amp-move
.PHONY: test-top-amp-move
test-top-amp-move: sim-top
	@SEED=263 scripts/vsim top-amp-move $(TOP_SIM) -- +TEST=sub_move
# Sub-tributaries restarted by a re-slot and by a change of their carrier's kind, and two that
# return as sub-tributaries, with AIS_IDLE_CYCLES at its largest value
TESTS += test-top-amp-restart
.PHONY: test-top-amp-restart
test-top-amp-restart: sim-top
	@SEED=269 scripts/vsim top-amp-restart $(TOP_SIM) -- +TEST=sub_restart

# A carrier that becomes an ODU2 on 8 of its 31 slots, and one that becomes an ODU3, each with an
# ODU1 whose entry is unchanged
CARRIER_CHANGE_TESTS := test-top-carrier-change test-top-carrier-change-up

TESTS += $(CARRIER_CHANGE_TESTS)

test-top-carrier-change:
	@SEED=271 scripts/vsim top-carrier-change $(TOP_SIM) -- +TEST=carrier_change

test-top-carrier-change-up:
	@SEED=277 scripts/vsim top-carrier-change-up $(TOP_SIM) -- +TEST=carrier_change_up

.PHONY: $(CARRIER_CHANGE_TESTS)
$(CARRIER_CHANGE_TESTS): sim-top
