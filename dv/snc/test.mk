SNC_BENCH := -f rtl/am_snc.f rtl/sim/fakeram7_256x256.sv dv/snc/am_snc_chk.sv dv/snc/snc_model.sv \
  dv/snc/tb_snc.sv

TESTS += test-snc test-snc-timing test-snc-all-fail test-snc-write-back
SIM_BUILDS += sim-snc

.PHONY: sim-snc
sim-snc:
	@VSIM_BUILD_ONLY=1 scripts/vsim sim-snc tb_snc $(SNC_BENCH)

.PHONY: test-snc test-snc-timing test-snc-all-fail test-snc-write-back
test-snc: sim-snc
	@SEED=3 scripts/vsim snc tb_snc $(SNC_BENCH) -- +TEST=random +FRAMES=400

test-snc-timing: sim-snc
	@SEED=5 scripts/vsim snc-timing tb_snc $(SNC_BENCH) -- +TEST=timing

test-snc-all-fail: sim-snc
	@SEED=7 scripts/vsim snc-all-fail tb_snc $(SNC_BENCH) -- +TEST=all_fail

test-snc-write-back: sim-snc
	@SEED=11 scripts/vsim snc-write-back tb_snc $(SNC_BENCH) -- +TEST=write_back
