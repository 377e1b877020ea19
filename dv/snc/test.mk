SNC_BENCH := -f rtl/am_snc.f dv/snc/am_snc_chk.sv dv/snc/snc_model.sv dv/snc/tb_snc.sv

TESTS += test-snc test-snc-timing

.PHONY: test-snc test-snc-timing
test-snc:
	@SEED=3 scripts/vsim snc tb_snc $(SNC_BENCH) -- +TEST=random +FRAMES=400

test-snc-timing:
	@SEED=5 scripts/vsim snc-timing tb_snc $(SNC_BENCH) -- +TEST=timing
