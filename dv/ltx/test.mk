TESTS += test-ltx

.PHONY: test-ltx
test-ltx:
	@mkdir -p build/sim/ltx
	@python3 dv/ltx/rs_vectors.py build/sim/ltx/rs_vectors.hex
	@scripts/vsim ltx tb_ltx -f dv/ltx/tb_ltx.f -- +rs_vectors=rs_vectors.hex
