MUTANT_EQY := $(sort $(basename $(notdir $(wildcard dv/mutants/M*.eqy))))
MUTANT_MITERS := $(sort $(basename $(notdir $(wildcard dv/mutants/M*.sby))))
MUTANT_NETLISTS := $(sort $(basename $(notdir $(wildcard dv/mutants/M*.ys))))
MUTANT_PROOFS := $(MUTANT_EQY) $(MUTANT_MITERS) $(MUTANT_NETLISTS)
MITER_TIMEOUT ?= 1800
# The netlist proofs of whole units take longer (M30 ran 1,136 s on a loaded machine)
NETLIST_TIMEOUT ?= 3600
MUTANT_EQUIV_DIR := build/mutants/equiv

# Every row whose test column names a make target; each runs on its own copy of the tree.
# Rows caught by a long test go first.
mutant_rows = $(shell awk -F'\t' -v long=" $(LONG_TESTS) " '$$8 ~ /^test-/ && $(1)index(long, " " $$8 " ") {print $$1}' dv/mutants.tsv)
MUTANT_LONG := $(addprefix mutant-,$(call mutant_rows,))
MUTANT_SHORT := $(addprefix mutant-,$(call mutant_rows,!))
MUTANT_TARGETS := $(MUTANT_LONG) $(MUTANT_SHORT)

.PHONY: mutants mutants-equiv $(MUTANT_TARGETS) $(addprefix mutants-equiv-,$(MUTANT_PROOFS))

mutants:
	@JOBS=2 scripts/run_tests $(MUTANT_TARGETS)

$(MUTANT_TARGETS): mutant-%:
	@scripts/mutant_run $*

mutants-equiv: $(addprefix mutants-equiv-,$(MUTANT_PROOFS))

# The PDK macros are black boxes with the ports of their models
$(addprefix mutants-equiv-,$(MUTANT_EQY)): mutants-equiv-%:
	@dv/mutants/mutant_file $*
	@scripts/macro_stubs > $(MUTANT_EQUIV_DIR)/macros.v
	@rm -rf $(MUTANT_EQUIV_DIR)/$*/eqy
	@if eqy -j $${JOBS:-4} -d $(MUTANT_EQUIV_DIR)/$*/eqy dv/mutants/$*.eqy > $(MUTANT_EQUIV_DIR)/$*.log 2>&1 \
	  && grep -q "DONE (PASS" $(MUTANT_EQUIV_DIR)/$*.log; then \
	  echo "$*: equivalent"; \
	else \
	  tail -n 5 $(MUTANT_EQUIV_DIR)/$*.log; echo "$*: not proved"; exit 1; \
	fi

# A miter holds the design and the mutant copy, renamed, side by side
$(addprefix mutants-equiv-,$(MUTANT_MITERS)): mutants-equiv-%:
	@name=$$(basename $$(awk -F'\t' -v id=$* '$$1 == id {print $$3}' dv/mutants.tsv) .sv); \
	  dv/mutants/mutant_file $* && \
	  sed "s/^module $$name\$$/module $${name}_mutant/" $(MUTANT_EQUIV_DIR)/$*/$$name.sv \
	    > $(MUTANT_EQUIV_DIR)/$*/$${name}_mutant.sv
	@if timeout $(MITER_TIMEOUT) sby -f -d $(MUTANT_EQUIV_DIR)/$*/sby dv/mutants/$*.sby > $(MUTANT_EQUIV_DIR)/$*.log 2>&1 \
	  && grep -q "DONE (PASS" $(MUTANT_EQUIV_DIR)/$*.log; then \
	  echo "$*: equivalent"; \
	else \
	  tail -n 5 $(MUTANT_EQUIV_DIR)/$*.log; echo "$*: not proved"; exit 1; \
	fi

# A Yosys script elaborates the design and the mutant copy and proves them equal with the equiv
# passes, and it fails unless equiv_status -assert passes. Each file list of rtl/ is copied with
# the mutant file in place of the original, for the script to read the mutant build from.
$(addprefix mutants-equiv-,$(MUTANT_NETLISTS)): mutants-equiv-%:
	@dv/mutants/mutant_file $*
	@scripts/macro_stubs > $(MUTANT_EQUIV_DIR)/macros.v
	@file=$$(awk -F'\t' -v id=$* '$$1 == id {print $$3}' dv/mutants.tsv); \
	  for list in rtl/*.f; do \
	    sed "s|^$$file\$$|$(MUTANT_EQUIV_DIR)/$*/$$(basename $$file)|" $$list \
	      > $(MUTANT_EQUIV_DIR)/$*/$$(basename $$list); \
	  done
	@start=$$SECONDS; \
	if timeout $(NETLIST_TIMEOUT) yosys -q -l $(MUTANT_EQUIV_DIR)/$*.log -s dv/mutants/$*.ys > /dev/null 2>&1 \
	  && grep -q "Equivalence successfully proven" $(MUTANT_EQUIV_DIR)/$*.log; then \
	  echo "$*: equivalent ($$((SECONDS - start)) s)"; \
	else \
	  tail -n 5 $(MUTANT_EQUIV_DIR)/$*.log; echo "$*: not proved"; exit 1; \
	fi
