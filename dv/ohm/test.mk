TESTS += test-ohm test-ohm-full-rate
SIM_BUILDS += sim-ohm sim-ohm-port0

OHM_SIM := tb_ohm -f dv/ohm/tb_ohm.f

.PHONY: sim-ohm sim-ohm-port0 test-ohm test-ohm-full-rate
sim-ohm:
	@VSIM_BUILD_ONLY=1 scripts/vsim sim-ohm $(OHM_SIM)

sim-ohm-port0:
	@VSIM_BUILD_ONLY=1 scripts/vsim sim-ohm-port0 $(OHM_SIM) -GPORT=0

test-ohm: sim-ohm
	@scripts/vsim ohm $(OHM_SIM)

# Port 0 with a beat in every cycle, the tightest spacing between frames
test-ohm-full-rate: sim-ohm-port0
	@scripts/vsim ohm_full_rate $(OHM_SIM) -GPORT=0 -- +valid_percent=100
