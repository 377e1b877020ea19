PACE_CASES := ppm flex odu3 stress reslot burst full highrate underflow transient restart zero readd early stale drain refused full-seed2 pairs busy-runs
TESTS += $(addprefix test-pace-,$(PACE_CASES))
SIM_BUILDS += sim-pace

PACE_SIM := tb_pace -f rtl/am_pace.f dv/pace/am_pace_chk.sv dv/pace/am_pace_sched_chk.sv dv/pace/tb_pace.sv

.PHONY: sim-pace $(addprefix test-pace-,$(PACE_CASES))
sim-pace:
	@VSIM_BUILD_ONLY=1 scripts/vsim sim-pace $(PACE_SIM)

$(addprefix test-pace-,$(PACE_CASES)): test-pace-%: sim-pace
	@mkdir -p build/pace/$*
	@python3 dv/pace/pace_model.py $* build/pace/$*
	@scripts/vsim pace-$* $(PACE_SIM) -- \
	  +stim=$(ROOT)/build/pace/$*/stim.txt +expect=$(ROOT)/build/pace/$*/expect.txt \
	  +underflow=$(ROOT)/build/pace/$*/underflow.txt +trace=$(ROOT)/build/pace/$*/trace.txt \
	  +cases=$(ROOT)/build/pace/$*/cases.txt
