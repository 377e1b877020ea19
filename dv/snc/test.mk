SNC_BENCH := -f rtl/am_snc.f rtl/sim/fakeram7_256x256.sv dv/snc/am_snc_chk.sv dv/snc/snc_model.sv \
  dv/snc/tb_snc.sv

TESTS += test-snc test-snc-timing test-snc-all-fail test-snc-write-back

.PHONY: test-snc test-snc-timing test-snc-all-fail test-snc-write-back
test-snc:
	@SEED=3 scripts/vsim snc tb_snc $(SNC_BENCH) -- +TEST=random +FRAMES=400

test-snc-timing:
	@SEED=5 scripts/vsim snc-timing tb_snc $(SNC_BENCH) -- +TEST=timing

test-snc-all-fail:
	@SEED=7 scripts/vsim snc-all-fail tb_snc $(SNC_BENCH) -- +TEST=all_fail

test-snc-write-back:
	@SEED=11 scripts/vsim snc-write-back tb_snc $(SNC_BENCH) -- +TEST=write_back
