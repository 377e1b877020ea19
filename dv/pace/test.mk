PACE_CASES := ppm flex odu3 stress reslot
TESTS += $(addprefix test-pace-,$(PACE_CASES))

.PHONY: $(addprefix test-pace-,$(PACE_CASES))
$(addprefix test-pace-,$(PACE_CASES)): test-pace-%:
	@mkdir -p build/pace/$*
	@python3 dv/pace/pace_model.py $* build/pace/$*
	@VSIM_SHARED=pace scripts/vsim pace-$* tb_pace -f rtl/am_pace.f dv/pace/am_pace_chk.sv dv/pace/am_pace_sched_chk.sv \
	  dv/pace/tb_pace.sv -- +stim=$(ROOT)/build/pace/$*/stim.txt +expect=$(ROOT)/build/pace/$*/expect.txt
