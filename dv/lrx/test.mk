TESTS += test-lrx

.PHONY: test-lrx
test-lrx:
	@scripts/vsim lrx tb_lrx -f dv/lrx/tb_lrx.f
