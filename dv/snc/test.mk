SNC_BENCH := -f rtl/am_snc.f dv/snc/am_snc_chk.sv dv/snc/snc_model.sv dv/snc/tb_snc.sv

TESTS += test-snc test-snc-timing
SIM_BUILDS += sim-snc

.PHONY: sim-snc
sim-snc:
	@VSIM_BUILD_ONLY=1 scripts/vsim sim-snc tb_snc $(SNC_BENCH)

.PHONY: test-snc test-snc-timing
test-snc: sim-snc
	@SEED=3 scripts/vsim snc tb_snc $(SNC_BENCH) -- +TEST=random +FRAMES=400

test-snc-timing: sim-snc
	@SEED=5 scripts/vsim snc-timing tb_snc $(SNC_BENCH) -- +TEST=timing
