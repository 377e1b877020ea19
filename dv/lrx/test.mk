TESTS += test-lrx

.PHONY: test-lrx
test-lrx:
	@scripts/vsim lrx tb_lrx -f dv/lrx/tb_lrx.f

# Shortest persistence, no LOS margin and a gapless line, on a part of the offset sweep
TESTS += test-lrx-edge

.PHONY: test-lrx-edge
test-lrx-edge:
	@scripts/vsim lrx_edge tb_lrx -f dv/lrx/tb_lrx.f -- \
	  +lof_frames=1 +lom_frames=1 +los_cycles=0 +valid_percent=100 +sweep_offsets=32
