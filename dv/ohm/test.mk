TESTS += test-ohm

.PHONY: test-ohm
test-ohm:
	@scripts/vsim ohm tb_ohm -f dv/ohm/tb_ohm.f
