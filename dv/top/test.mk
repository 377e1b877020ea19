# Top-level tests and the environment self-test
TOP_TB := +incdir+dv/tb dv/tb/am_tb_if.sv dv/tb/am_tb_pkg.sv

# Every top-level test runs the same build
TOP_RTL := -f rtl/am_top.f $(wildcard rtl/sim/*.sv) +define+AM_TB_TBUF_PROBE +define+AM_TB_SNC_PROBE

TOP_TESTS := dv/top/am_top_tests.sv dv/top/am_top_line_tests.sv dv/top/am_top_prot_tests.sv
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
.PHONY: test-top-isolation test-top-cm-range test-top-protection

test-top-protection:
	@VSIM_SHARED=top SEED=23 scripts/vsim top-protection tb_top $(TOP_BENCH) -- +TEST=protection

.PHONY: test-top-ohm test-top-isolation-odu0 test-top-isolation-mix test-top-facing

# Protection and LO overhead
PROT_TESTS := test-top-prot-switch test-top-prot-holdoff test-top-prot-wtr test-top-prot-commands
PROT_TESTS += test-top-prot-both test-top-prot-isolation test-top-prot-defect
LOOH_TESTS := test-top-looh-clean test-top-looh-clean-mix test-top-looh-bip test-top-looh-defects
LOOH_TESTS += test-top-looh-counters

TESTS += test-top-prot-model $(PROT_TESTS) $(LOOH_TESTS)

test-top-prot-model:
	@VSIM_SHARED=top SEED=23 scripts/vsim top-prot-model tb_top $(TOP_BENCH) -- +TEST=prot_model

test-top-prot-switch:
	@VSIM_SHARED=top SEED=29 scripts/vsim top-prot-switch tb_top $(TOP_BENCH) -- +TEST=prot_switch

test-top-prot-holdoff:
	@VSIM_SHARED=top SEED=31 scripts/vsim top-prot-holdoff tb_top $(TOP_BENCH) -- +TEST=prot_holdoff

test-top-prot-wtr:
	@VSIM_SHARED=top SEED=37 scripts/vsim top-prot-wtr tb_top $(TOP_BENCH) -- +TEST=prot_wtr

test-top-prot-commands:
	@VSIM_SHARED=top SEED=41 scripts/vsim top-prot-commands tb_top $(TOP_BENCH) -- +TEST=prot_commands

test-top-prot-both:
	@VSIM_SHARED=top SEED=43 scripts/vsim top-prot-both tb_top $(TOP_BENCH) -- +TEST=prot_both

test-top-prot-isolation:
	@VSIM_SHARED=top SEED=47 scripts/vsim top-prot-isolation tb_top $(TOP_BENCH) -- +TEST=prot_isolation

test-top-prot-defect:
	@VSIM_SHARED=top SEED=53 scripts/vsim top-prot-defect tb_top $(TOP_BENCH) -- +TEST=prot_defect

test-top-looh-clean:
	@VSIM_SHARED=top SEED=59 scripts/vsim top-looh-clean tb_top $(TOP_BENCH) -- +TEST=looh_clean +MIX=full

test-top-looh-clean-mix:
	@VSIM_SHARED=top SEED=61 scripts/vsim top-looh-clean-mix tb_top $(TOP_BENCH) -- +TEST=looh_clean +MIX=wide

test-top-looh-bip:
	@VSIM_SHARED=top SEED=67 scripts/vsim top-looh-bip tb_top $(TOP_BENCH) -- +TEST=looh_bip

test-top-looh-defects:
	@VSIM_SHARED=top SEED=71 scripts/vsim top-looh-defects tb_top $(TOP_BENCH) -- +TEST=looh_defects

test-top-looh-counters:
	@VSIM_SHARED=top SEED=73 scripts/vsim top-looh-counters tb_top $(TOP_BENCH) -- +TEST=looh_counters

.PHONY: test-top-prot-model test-top-prot-defect $(PROT_TESTS) $(LOOH_TESTS)
