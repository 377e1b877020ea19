# Top-level tests and the environment self-test
TOP_TB := +incdir+dv/tb rtl/common/am_pkg.sv dv/tb/am_tb_if.sv dv/tb/am_tb_pkg.sv

TESTS += test-top-tb-selftest

test-top-tb-selftest:
	@mkdir -p build/sim/top-tb-selftest
	@python3 dv/top/rs_vectors.py build/sim/top-tb-selftest/rs_vectors.hex 8
	@scripts/vsim top-tb-selftest tb_selftest $(TOP_TB) dv/tb/tb_selftest.sv

.PHONY: test-top-tb-selftest
