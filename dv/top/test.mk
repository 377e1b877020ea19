# Top-level tests and the environment self-test
TOP_TB := +incdir+dv/tb dv/tb/am_tb_if.sv dv/tb/am_tb_pkg.sv

# Every top-level test runs the same build
TOP_RTL := -f rtl/am_top.f $(wildcard rtl/sim/*.sv) +define+AM_TB_TBUF_PROBE +define+AM_TB_SNC_PROBE

TOP_TESTS := dv/top/am_top_tests.sv dv/top/am_top_line_tests.sv
TOP_BENCH := $(TOP_RTL) $(TOP_TB) $(TOP_TESTS) dv/tb/tb_top.sv

TESTS += test-top-tb-selftest test-top-odu0-p0 test-top-odu0-p1 test-top-tx-stall test-top-failures
TESTS += test-top-isolation test-top-cm-range test-top-protection
TESTS += test-top-isolation test-top-cm-range
TESTS += test-top-ohm test-top-isolation-odu0 test-top-isolation-mix
TESTS += test-top-facing

# Two chips facing each other need their own build
FACING_BENCH := $(TOP_RTL) $(TOP_TB) $(TOP_TESTS) dv/tb/tb_facing.sv

test-top-tb-selftest:
	@mkdir -p build/sim/top-tb-selftest
	@python3 dv/top/rs_vectors.py build/sim/top-tb-selftest/rs_vectors.hex 8
	@scripts/vsim top-tb-selftest tb_selftest rtl/common/am_pkg.sv $(TOP_TB) dv/tb/tb_selftest.sv

test-top-odu0-p0:
	@VSIM_SHARED=top SEED=3 scripts/vsim top-odu0-p0 tb_top $(TOP_BENCH) -- +TEST=odu0 +PORT=0

test-top-odu0-p1:
	@VSIM_SHARED=top SEED=5 scripts/vsim top-odu0-p1 tb_top $(TOP_BENCH) -- +TEST=odu0 +PORT=1

test-top-tx-stall:
	@VSIM_SHARED=top SEED=7 scripts/vsim top-tx-stall tb_top $(TOP_BENCH) -- +TEST=tx_stall +PORT=0

test-top-failures:
	@VSIM_SHARED=top SEED=11 scripts/vsim top-failures tb_top $(TOP_BENCH) -- +TEST=failures

test-top-isolation:
	@VSIM_SHARED=top SEED=17 scripts/vsim top-isolation tb_top $(TOP_BENCH) -- +TEST=isolation +FRAMES=2000

test-top-cm-range:
	@VSIM_SHARED=top SEED=19 scripts/vsim top-cm-range tb_top $(TOP_BENCH) -- +TEST=cm_range +FRAMES=240

test-top-ohm:
	@VSIM_SHARED=top SEED=23 scripts/vsim top-ohm tb_top $(TOP_BENCH) -- +TEST=ohm

test-top-isolation-odu0:
	@VSIM_SHARED=top SEED=29 scripts/vsim top-isolation-odu0 tb_top $(TOP_BENCH) -- +TEST=isolation_odu0 +FRAMES=2000

test-top-isolation-mix:
	@VSIM_SHARED=top SEED=31 scripts/vsim top-isolation-mix tb_top $(TOP_BENCH) -- +TEST=isolation_mix +FRAMES=2000

test-top-facing:
	@VSIM_SHARED=facing SEED=37 scripts/vsim top-facing tb_facing $(FACING_BENCH)

.PHONY: test-top-tb-selftest test-top-odu0-p0 test-top-odu0-p1 test-top-tx-stall test-top-failures
test-top-protection:
	@VSIM_SHARED=top SEED=23 scripts/vsim top-protection tb_top $(TOP_BENCH) -- +TEST=protection

.PHONY: test-top-isolation test-top-cm-range test-top-protection
.PHONY: test-top-isolation test-top-cm-range test-top-ohm test-top-isolation-odu0
.PHONY: test-top-isolation-mix test-top-facing
