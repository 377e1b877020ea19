TESTS += test-tbuf-random test-tbuf-offsets test-tbuf-aligned test-tbuf-egress-random test-tbuf-egress-aligned test-tbuf-egress
TESTS += test-tbuf-egress-queue-full test-tbuf-egress-read-busy
TESTS += test-tbuf-switch test-tbuf-sub test-tbuf-egress-switch test-tbuf-foreign
TESTS += test-tbuf-orphan-sub test-tbuf-parent-disabled test-tbuf-parent-kind test-tbuf-sub-slots
SIM_BUILDS += sim-tbuf-ingress sim-tbuf-egress

TBUF_SIM := tb_tbuf -f dv/tbuf/tbuf.f -Idv/tbuf
TBUF_EGRESS_SIM := $(TBUF_SIM) -GEGRESS=1

.PHONY: sim-tbuf-ingress sim-tbuf-egress
sim-tbuf-ingress:
	@VSIM_BUILD_ONLY=1 scripts/vsim sim-tbuf-ingress $(TBUF_SIM)

sim-tbuf-egress:
	@VSIM_BUILD_ONLY=1 scripts/vsim sim-tbuf-egress $(TBUF_EGRESS_SIM)

test-tbuf-random: sim-tbuf-ingress
	@scripts/vsim tbuf_random $(TBUF_SIM) -- +scenario=random

test-tbuf-offsets: sim-tbuf-ingress
	@scripts/vsim tbuf_offsets $(TBUF_SIM) -- +scenario=offsets

test-tbuf-aligned: sim-tbuf-ingress
	@scripts/vsim tbuf_aligned $(TBUF_SIM) -- +scenario=aligned

test-tbuf-egress-random: sim-tbuf-egress
	@scripts/vsim tbuf_egress_random $(TBUF_EGRESS_SIM) -- +scenario=random

test-tbuf-egress-aligned: sim-tbuf-egress
	@scripts/vsim tbuf_egress_aligned $(TBUF_EGRESS_SIM) -- +scenario=aligned

test-tbuf-egress: sim-tbuf-egress
	@scripts/vsim tbuf_egress $(TBUF_EGRESS_SIM) -- +scenario=egress

test-tbuf-egress-queue-full: sim-tbuf-egress
	@scripts/vsim tbuf_egress_queue_full $(TBUF_EGRESS_SIM) -- +scenario=queue-full

test-tbuf-egress-read-busy: sim-tbuf-egress
	@scripts/vsim tbuf_egress_read_busy $(TBUF_EGRESS_SIM) -- +scenario=read-busy

test-tbuf-switch: sim-tbuf-ingress
	@scripts/vsim tbuf_switch $(TBUF_SIM) -- +scenario=switch

test-tbuf-sub: sim-tbuf-ingress
	@scripts/vsim tbuf_sub $(TBUF_SIM) -- +scenario=sub

test-tbuf-egress-switch: sim-tbuf-egress
	@scripts/vsim tbuf_egress_switch $(TBUF_EGRESS_SIM) -- +scenario=switch

test-tbuf-foreign: sim-tbuf-ingress
	@scripts/vsim tbuf_foreign $(TBUF_SIM) -- +scenario=foreign

test-tbuf-orphan-sub: sim-tbuf-ingress
	@scripts/vsim tbuf_orphan_sub $(TBUF_SIM) -- +scenario=orphan-sub

test-tbuf-parent-disabled: sim-tbuf-ingress
	@scripts/vsim tbuf_parent_disabled $(TBUF_SIM) -- +scenario=parent-disabled

test-tbuf-parent-kind: sim-tbuf-ingress
	@scripts/vsim tbuf_parent_kind $(TBUF_SIM) -- +scenario=parent-kind

test-tbuf-sub-slots: sim-tbuf-ingress
	@scripts/vsim tbuf_sub_slots $(TBUF_SIM) -- +scenario=sub-slots

.PHONY: test-tbuf-random test-tbuf-offsets test-tbuf-aligned test-tbuf-egress-random test-tbuf-egress-aligned test-tbuf-egress
.PHONY: test-tbuf-switch test-tbuf-sub test-tbuf-egress-switch test-tbuf-egress-queue-full
.PHONY: test-tbuf-egress-read-busy
.PHONY: test-tbuf-foreign test-tbuf-orphan-sub test-tbuf-parent-disabled test-tbuf-parent-kind
.PHONY: test-tbuf-sub-slots
