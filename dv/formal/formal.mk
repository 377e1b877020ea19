# Proofs run from dv/formal and keep their work in build/formal/<job>. A job passes only when sby
# reports PASS, so an error, a time-out or an undecided proof fails the target.
FORMAL_JOBS := tbuf_isolation_core tbuf_isolation tbuf_order tbuf_queue gmx_switch
FORMAL_TIMEOUT ?= 600

TESTS += test-formal-sva

.PHONY: formal test-formal-sva

formal:
	@mkdir -p $(BUILD)/formal; status=0; \
	for job in $(FORMAL_JOBS); do \
	  sby_file=dv/formal/$$job.sby; \
	  mode=$$(awk '$$1 == "mode" {print $$2}' $$sby_file); \
	  depth=$$(awk '$$1 == "depth" {print $$2}' $$sby_file); \
	  engine=$$(awk '/^\[engines\]/ {getline; print; exit}' $$sby_file); \
	  start=$$(date +%s); \
	  (cd dv/formal && timeout $(FORMAL_TIMEOUT) sby -f -d $(BUILD)/formal/$$job $$job.sby) \
	    > $(BUILD)/formal/$$job.log 2>&1; \
	  result=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $(BUILD)/formal/$$job.log | tail -n 1); \
	  [[ -n $$result ]] || result=TIMEOUT; \
	  [[ $$result == PASS ]] || status=1; \
	  if [[ $$mode == bmc ]]; then scope="depth $$depth"; else scope=unbounded; fi; \
	  printf "formal %-20s %-28s %-10s %-8s %ss\n" $$job "$$engine" "$$scope" $$result \
	    $$(( $$(date +%s) - start )); \
	done; exit $$status

test-formal-sva:
	@scripts/vsim formal_sva tb_formal_sva -f dv/formal/formal_sva.f
