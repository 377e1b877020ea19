# Top-level tests and the environment self-test
TOP_TB := +incdir+dv/tb dv/tb/am_tb_if.sv dv/tb/am_tb_pkg.sv

# Every top-level test runs the same build
TOP_RTL := -f rtl/am_top.f $(wildcard rtl/sim/*.sv) +define+AM_TB_TBUF_PROBE

TOP_SIM := tb_top $(TOP_RTL) $(TOP_TB) dv/top/am_top_tests.sv dv/tb/tb_top.sv
SELFTEST_SIM := tb_selftest rtl/common/am_pkg.sv $(TOP_TB) dv/tb/tb_selftest.sv

TESTS += test-top-tb-selftest test-top-odu0-p0 test-top-odu0-p1 test-top-tx-stall test-top-failures
TESTS += test-top-isolation test-top-cm-range
SIM_BUILDS += sim-top sim-top-selftest

.PHONY: sim-top sim-top-selftest
sim-top:
	@VSIM_BUILD_ONLY=1 scripts/vsim sim-top $(TOP_SIM)

sim-top-selftest:
	@VSIM_BUILD_ONLY=1 scripts/vsim sim-top-selftest $(SELFTEST_SIM)

test-top-tb-selftest: sim-top-selftest
	@mkdir -p build/sim/top-tb-selftest
	@python3 dv/top/rs_vectors.py build/sim/top-tb-selftest/rs_vectors.hex 8
	@scripts/vsim top-tb-selftest $(SELFTEST_SIM)

test-top-odu0-p0: sim-top
	@SEED=3 scripts/vsim top-odu0-p0 $(TOP_SIM) -- +TEST=odu0 +PORT=0

test-top-odu0-p1: sim-top
	@SEED=5 scripts/vsim top-odu0-p1 $(TOP_SIM) -- +TEST=odu0 +PORT=1

test-top-tx-stall: sim-top
	@SEED=7 scripts/vsim top-tx-stall $(TOP_SIM) -- +TEST=tx_stall +PORT=0

test-top-failures: sim-top
	@SEED=11 scripts/vsim top-failures $(TOP_SIM) -- +TEST=failures

test-top-isolation: sim-top
	@SEED=17 scripts/vsim top-isolation $(TOP_SIM) -- +TEST=isolation +FRAMES=2000

test-top-cm-range: sim-top
	@SEED=19 scripts/vsim top-cm-range $(TOP_SIM) -- +TEST=cm_range +FRAMES=240

.PHONY: test-top-tb-selftest test-top-odu0-p0 test-top-odu0-p1 test-top-tx-stall test-top-failures
.PHONY: test-top-isolation test-top-cm-range
