LOOH_CASES := clean errors defects r10 r12 switch
TESTS += $(addprefix test-looh-,$(LOOH_CASES))

.PHONY: $(addprefix test-looh-,$(LOOH_CASES))
$(addprefix test-looh-,$(LOOH_CASES)): test-looh-%:
	@scripts/vsim looh-$* tb_looh -f rtl/am_looh.f rtl/sim/fakeram7_256x256.sv \
	  dv/looh/am_looh_chk.sv dv/looh/looh_tb_pkg.sv dv/looh/tb_looh.sv -- +test=$*
