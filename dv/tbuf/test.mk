TESTS += test-tbuf-random test-tbuf-offsets test-tbuf-aligned test-tbuf-egress-random test-tbuf-egress-aligned test-tbuf-egress
TESTS += test-tbuf-switch test-tbuf-sub test-tbuf-egress-switch

TBUF_ARGS := -f dv/tbuf/tbuf.f -Idv/tbuf

test-tbuf-random:
	@scripts/vsim tbuf_random tb_tbuf $(TBUF_ARGS) -- +scenario=random

test-tbuf-offsets:
	@scripts/vsim tbuf_offsets tb_tbuf $(TBUF_ARGS) -- +scenario=offsets

test-tbuf-aligned:
	@scripts/vsim tbuf_aligned tb_tbuf $(TBUF_ARGS) -- +scenario=aligned

test-tbuf-egress-random:
	@scripts/vsim tbuf_egress_random tb_tbuf $(TBUF_ARGS) -GEGRESS=1 -- +scenario=random

test-tbuf-egress-aligned:
	@scripts/vsim tbuf_egress_aligned tb_tbuf $(TBUF_ARGS) -GEGRESS=1 -- +scenario=aligned

test-tbuf-egress:
	@scripts/vsim tbuf_egress tb_tbuf $(TBUF_ARGS) -GEGRESS=1 -- +scenario=egress

test-tbuf-switch:
	@scripts/vsim tbuf_switch tb_tbuf $(TBUF_ARGS) -- +scenario=switch

test-tbuf-sub:
	@scripts/vsim tbuf_sub tb_tbuf $(TBUF_ARGS) -- +scenario=sub

test-tbuf-egress-switch:
	@scripts/vsim tbuf_egress_switch tb_tbuf $(TBUF_ARGS) -GEGRESS=1 -- +scenario=switch

.PHONY: test-tbuf-random test-tbuf-offsets test-tbuf-aligned test-tbuf-egress-random test-tbuf-egress-aligned test-tbuf-egress test-tbuf-switch test-tbuf-sub test-tbuf-egress-switch
