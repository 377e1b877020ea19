MUTANT_PROOFS := $(sort $(basename $(notdir $(wildcard dv/mutants/M*.eqy))))
MUTANT_EQUIV_DIR := build/mutants/equiv

# Every row whose test column names a make target; each runs on its own copy of the tree
MUTANT_ROWS := $(shell awk -F'\t' '$$8 ~ /^test-/ {print $$1}' dv/mutants.tsv)
MUTANT_TARGETS := $(addprefix mutant-,$(MUTANT_ROWS))

.PHONY: mutants mutants-equiv $(MUTANT_TARGETS) $(addprefix mutants-equiv-,$(MUTANT_PROOFS))

mutants:
	@JOBS=2 PARALLEL=$$(( $$(nproc) > 3 ? $$(nproc) / 2 : 1 )) scripts/run_tests $(MUTANT_TARGETS)

$(MUTANT_TARGETS): mutant-%:
	@scripts/mutant_run $*

mutants-equiv: $(addprefix mutants-equiv-,$(MUTANT_PROOFS))

# The PDK macros are black boxes with the ports of their models
$(addprefix mutants-equiv-,$(MUTANT_PROOFS)): mutants-equiv-%:
	@dv/mutants/mutant_file $*
	@scripts/macro_stubs > $(MUTANT_EQUIV_DIR)/macros.v
	@rm -rf $(MUTANT_EQUIV_DIR)/$*/eqy
	@if eqy -j $${JOBS:-4} -d $(MUTANT_EQUIV_DIR)/$*/eqy dv/mutants/$*.eqy > $(MUTANT_EQUIV_DIR)/$*.log 2>&1 \
	  && grep -q "DONE (PASS" $(MUTANT_EQUIV_DIR)/$*.log; then \
	  echo "$*: equivalent"; \
	else \
	  tail -n 5 $(MUTANT_EQUIV_DIR)/$*.log; echo "$*: not proved"; exit 1; \
	fi
