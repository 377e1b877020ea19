TESTS += test-ltx test-ltx-backpressure
SIM_BUILDS += sim-ltx

LTX_SIM := tb_ltx -f dv/ltx/tb_ltx.f

.PHONY: sim-ltx test-ltx test-ltx-backpressure
sim-ltx:
	@VSIM_BUILD_ONLY=1 scripts/vsim sim-ltx $(LTX_SIM)

test-ltx: sim-ltx
	@mkdir -p build/sim/ltx
	@python3 dv/ltx/rs_vectors.py build/sim/ltx/rs_vectors.hex
	@scripts/vsim ltx $(LTX_SIM) -- +rs_vectors=rs_vectors.hex

test-ltx-backpressure: sim-ltx
	@mkdir -p build/sim/ltx_backpressure
	@python3 dv/ltx/rs_vectors.py build/sim/ltx_backpressure/rs_vectors.hex
	@SEED=7 scripts/vsim ltx_backpressure $(LTX_SIM) -- \
	  +rs_vectors=rs_vectors.hex +ready_percent=55
