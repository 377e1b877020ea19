# Proofs run from dv/formal and keep their work in build/formal/<job>. Each job is its own
# target (formal-<job>), so make ci runs them in the pool beside the tests.
# Longest first
FORMAL_JOBS := tbuf_isolation tbuf_order gmx_switch tbuf_isolation_core tbuf_queue_egress tbuf_queue
FORMAL_TARGETS := $(addprefix formal-,$(FORMAL_JOBS))

# Per-job limit in seconds. The proofs start at the head of the make ci pool, so a job that
# runs to the limit still ends inside half an hour.
FORMAL_TIMEOUT ?= 1500
export FORMAL_TIMEOUT

TESTS += test-formal-sva
SIM_BUILDS += sim-formal-sva

.PHONY: formal sim-formal-sva test-formal-sva $(FORMAL_TARGETS)

formal:
	@scripts/run_tests $(FORMAL_TARGETS)

$(FORMAL_TARGETS): formal-%:
	@scripts/formal $*

sim-formal-sva:
	@VSIM_BUILD_ONLY=1 scripts/vsim sim-formal-sva tb_formal_sva -f dv/formal/formal_sva.f

test-formal-sva: sim-formal-sva
	@scripts/vsim formal_sva tb_formal_sva -f dv/formal/formal_sva.f
