TESTS += test-ohm test-ohm-full-rate

.PHONY: test-ohm test-ohm-full-rate
test-ohm:
	@scripts/vsim ohm tb_ohm -f dv/ohm/tb_ohm.f

# Port 0 with a beat in every cycle, the tightest spacing between frames
test-ohm-full-rate:
	@scripts/vsim ohm_full_rate tb_ohm -GPORT=0 -f dv/ohm/tb_ohm.f -- +valid_percent=100
