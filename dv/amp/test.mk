TESTS += test-amp-odu3-odu1 test-amp-odu3-mixed test-amp-stress
SIM_BUILDS += sim-amp sim-amp-looh

AMP_SIM := tb_amp -f dv/amp/tb_amp.f
AMP_LOOH_SIM := tb_amp_looh -f dv/amp/tb_amp_looh.f

.PHONY: sim-amp sim-amp-looh
sim-amp:
	@VSIM_BUILD_ONLY=1 scripts/vsim sim-amp $(AMP_SIM)

sim-amp-looh:
	@VSIM_BUILD_ONLY=1 scripts/vsim sim-amp-looh $(AMP_LOOH_SIM)

.PHONY: test-amp-odu3-odu1 test-amp-odu3-mixed test-amp-stress
test-amp-odu3-odu1: sim-amp
	@scripts/vsim amp-odu3-odu1 $(AMP_SIM) -- +test=odu3_odu1
test-amp-odu3-mixed: sim-amp
	@scripts/vsim amp-odu3-mixed $(AMP_SIM) -- +test=odu3_mixed
test-amp-stress: sim-amp
	@scripts/vsim amp-stress $(AMP_SIM) -- +test=stress

TESTS += test-amp-reslot test-amp-loss test-amp-lck test-amp-tap test-amp-miss

.PHONY: test-amp-reslot test-amp-loss test-amp-lck test-amp-tap test-amp-miss
test-amp-reslot: sim-amp
	@scripts/vsim amp-reslot $(AMP_SIM) -- +test=reslot
test-amp-loss: sim-amp
	@scripts/vsim amp-loss $(AMP_SIM) -- +test=loss
test-amp-lck: sim-amp
	@scripts/vsim amp-lck $(AMP_SIM) -- +test=lck
test-amp-miss: sim-amp
	@scripts/vsim amp-miss $(AMP_SIM) -- +test=miss
test-amp-tap: sim-amp
	@scripts/vsim amp-tap $(AMP_SIM) -- +test=tap

TESTS += test-amp-looh-clean test-amp-looh-errors

.PHONY: test-amp-looh-clean test-amp-looh-errors
test-amp-looh-clean: sim-amp-looh
	@scripts/vsim amp-looh-clean $(AMP_LOOH_SIM) -- +test=clean
test-amp-looh-errors: sim-amp-looh
	@scripts/vsim amp-looh-errors $(AMP_LOOH_SIM) -- +test=errors

TESTS += test-amp-new-carrier

.PHONY: test-amp-new-carrier
test-amp-new-carrier: sim-amp
	@scripts/vsim amp-new-carrier $(AMP_SIM) -- +test=new_carrier

TESTS += test-amp-new-carrier-jc

.PHONY: test-amp-new-carrier-jc
test-amp-new-carrier-jc: sim-amp
	@scripts/vsim amp-new-carrier-jc $(AMP_SIM) -- +test=new_carrier_jc

TESTS += test-amp-reslot-jc

.PHONY: test-amp-reslot-jc
test-amp-reslot-jc: sim-amp
	@scripts/vsim amp-reslot-jc $(AMP_SIM) -- +test=reslot_jc

TESTS += test-amp-start

.PHONY: test-amp-start
test-amp-start: sim-amp
	@scripts/vsim amp-start $(AMP_SIM) -- +test=start

TESTS += test-amp-looh-maint

.PHONY: test-amp-looh-maint
test-amp-looh-maint: sim-amp-looh
	@scripts/vsim amp-looh-maint $(AMP_LOOH_SIM) -- +test=maint

AMP_FAULTS := odu0 disabled sub odu2e range fit
TESTS += $(addprefix test-amp-fault-,$(AMP_FAULTS))

.PHONY: $(addprefix test-amp-fault-,$(AMP_FAULTS))
$(addprefix test-amp-fault-,$(AMP_FAULTS)): test-amp-fault-%: sim-amp
	@scripts/vsim amp-fault-$* $(AMP_SIM) -- +test=fault_$*

TESTS += test-amp-switch-start

.PHONY: test-amp-switch-start
test-amp-switch-start: sim-amp
	@scripts/vsim amp-switch-start $(AMP_SIM) -- +test=switch_start

TESTS += test-amp-drain

.PHONY: test-amp-drain
test-amp-drain: sim-amp
	@scripts/vsim amp-drain $(AMP_SIM) -- +test=drain

TESTS += test-amp-move-direct test-amp-move-carrier

.PHONY: test-amp-move-direct test-amp-move-carrier
test-amp-move-direct: sim-amp
	@scripts/vsim amp-move-direct $(AMP_SIM) -- +test=move_direct
test-amp-move-carrier: sim-amp
	@scripts/vsim amp-move-carrier $(AMP_SIM) -- +test=move_carrier

AMP_LEAVE := made-direct moved readd
TESTS += $(addprefix test-amp-,$(AMP_LEAVE))

.PHONY: $(addprefix test-amp-,$(AMP_LEAVE))
$(addprefix test-amp-,$(AMP_LEAVE)): test-amp-%: sim-amp
	@scripts/vsim amp-$* $(AMP_SIM) -- +test=$(subst -,_,$*)

AMP_RESTART := carrier-kind carrier-kind-up carrier-kind-up-mid carrier-slots reslot-restart parent-field
TESTS += $(addprefix test-amp-,$(AMP_RESTART))

.PHONY: $(addprefix test-amp-,$(AMP_RESTART))
$(addprefix test-amp-,$(AMP_RESTART)): test-amp-%: sim-amp
	@scripts/vsim amp-$* $(AMP_SIM) -- +test=$(subst -,_,$*)

TESTS += test-amp-kind-phase test-amp-kind-phase-12

.PHONY: test-amp-kind-phase test-amp-kind-phase-12
test-amp-kind-phase: sim-amp
	@scripts/vsim amp-kind-phase $(AMP_SIM) -- +test=kind_phase +phase=4
test-amp-kind-phase-12: sim-amp
	@scripts/vsim amp-kind-phase-12 $(AMP_SIM) -- +test=kind_phase +phase=12
