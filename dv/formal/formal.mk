# Proofs run from dv/formal and keep their work in build/formal/<job>. Each job is its own
# target (formal-<job>), so make ci runs them in the pool beside the tests.
FORMAL_JOBS := tbuf_isolation_core tbuf_isolation tbuf_order tbuf_queue gmx_switch
FORMAL_TARGETS := $(addprefix formal-,$(FORMAL_JOBS))

# Per-job limit in seconds, which keeps make ci within half an hour
FORMAL_TIMEOUT ?= 1200
export FORMAL_TIMEOUT

TESTS += test-formal-sva

.PHONY: formal test-formal-sva $(FORMAL_TARGETS)

formal:
	@scripts/run_tests $(FORMAL_TARGETS)

$(FORMAL_TARGETS): formal-%:
	@scripts/formal $*

test-formal-sva:
	@scripts/vsim formal_sva tb_formal_sva -f dv/formal/formal_sva.f
