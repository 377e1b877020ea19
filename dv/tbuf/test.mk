TESTS += test-tbuf-random test-tbuf-offsets test-tbuf-aligned test-tbuf-egress-random test-tbuf-egress-aligned test-tbuf-egress
TESTS += test-tbuf-switch test-tbuf-sub test-tbuf-egress-switch

# The ingress and egress cases each share one build
TBUF_ARGS := -f dv/tbuf/tbuf.f -Idv/tbuf

test-tbuf-random:
	@VSIM_SHARED=tbuf_ing scripts/vsim tbuf_random tb_tbuf $(TBUF_ARGS) -- +scenario=random

test-tbuf-offsets:
	@VSIM_SHARED=tbuf_ing scripts/vsim tbuf_offsets tb_tbuf $(TBUF_ARGS) -- +scenario=offsets

test-tbuf-aligned:
	@VSIM_SHARED=tbuf_ing scripts/vsim tbuf_aligned tb_tbuf $(TBUF_ARGS) -- +scenario=aligned

test-tbuf-egress-random:
	@VSIM_SHARED=tbuf_egr scripts/vsim tbuf_egress_random tb_tbuf $(TBUF_ARGS) -GEGRESS=1 -- +scenario=random

test-tbuf-egress-aligned:
	@VSIM_SHARED=tbuf_egr scripts/vsim tbuf_egress_aligned tb_tbuf $(TBUF_ARGS) -GEGRESS=1 -- +scenario=aligned

test-tbuf-egress:
	@VSIM_SHARED=tbuf_egr scripts/vsim tbuf_egress tb_tbuf $(TBUF_ARGS) -GEGRESS=1 -- +scenario=egress

test-tbuf-switch:
	@VSIM_SHARED=tbuf_ing scripts/vsim tbuf_switch tb_tbuf $(TBUF_ARGS) -- +scenario=switch

test-tbuf-sub:
	@VSIM_SHARED=tbuf_ing scripts/vsim tbuf_sub tb_tbuf $(TBUF_ARGS) -- +scenario=sub

test-tbuf-egress-switch:
	@VSIM_SHARED=tbuf_egr scripts/vsim tbuf_egress_switch tb_tbuf $(TBUF_ARGS) -GEGRESS=1 -- +scenario=switch

.PHONY: test-tbuf-random test-tbuf-offsets test-tbuf-aligned test-tbuf-egress-random test-tbuf-egress-aligned test-tbuf-egress test-tbuf-switch test-tbuf-sub test-tbuf-egress-switch
