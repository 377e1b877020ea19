TESTS += test-lrx
SIM_BUILDS += sim-lrx

LRX_SIM := tb_lrx -f dv/lrx/tb_lrx.f

.PHONY: sim-lrx test-lrx
sim-lrx:
	@VSIM_BUILD_ONLY=1 scripts/vsim sim-lrx $(LRX_SIM)

test-lrx: sim-lrx
	@scripts/vsim lrx $(LRX_SIM)

# Shortest persistence, no LOS margin and a gapless line, on a part of the offset sweep
TESTS += test-lrx-edge

.PHONY: test-lrx-edge
test-lrx-edge: sim-lrx
	@scripts/vsim lrx_edge $(LRX_SIM) -- \
	  +lof_frames=1 +lom_frames=1 +los_cycles=0 +valid_percent=100 +sweep_offsets=32
