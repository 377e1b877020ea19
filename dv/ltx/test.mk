TESTS += test-ltx test-ltx-backpressure

.PHONY: test-ltx test-ltx-backpressure
test-ltx:
	@mkdir -p build/sim/ltx
	@python3 dv/ltx/rs_vectors.py build/sim/ltx/rs_vectors.hex
	@VSIM_SHARED=ltx scripts/vsim ltx tb_ltx -f dv/ltx/tb_ltx.f -- +rs_vectors=rs_vectors.hex

test-ltx-backpressure:
	@mkdir -p build/sim/ltx_backpressure
	@python3 dv/ltx/rs_vectors.py build/sim/ltx_backpressure/rs_vectors.hex
	@VSIM_SHARED=ltx SEED=7 scripts/vsim ltx_backpressure tb_ltx -f dv/ltx/tb_ltx.f -- \
	  +rs_vectors=rs_vectors.hex +ready_percent=55
