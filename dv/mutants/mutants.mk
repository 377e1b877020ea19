MUTANT_PROOFS := $(sort $(basename $(notdir $(wildcard dv/mutants/M*.eqy))))
MUTANT_EQUIV_DIR := build/mutants/equiv

.PHONY: mutants mutants-equiv $(addprefix mutants-equiv-,$(MUTANT_PROOFS))

# Every row whose test column names a make target
mutants:
	@scripts/mutant_run $$(awk -F'\t' '$$8 ~ /^test-/ {print $$1}' dv/mutants.tsv)

mutants-equiv: $(addprefix mutants-equiv-,$(MUTANT_PROOFS))

# The PDK macros are black boxes with the ports of their models
$(addprefix mutants-equiv-,$(MUTANT_PROOFS)): mutants-equiv-%:
	@dv/mutants/mutant_file $*
	@printf '(* blackbox *) module fakeram7_%s(output [255:0] rd_out, input [%s:0] addr_in, input we_in, input [255:0] wd_in, input clk, input ce_in); endmodule\n' \
	  64x256 5 256x256 7 > $(MUTANT_EQUIV_DIR)/macros.v
	@rm -rf $(MUTANT_EQUIV_DIR)/$*/eqy
	@if eqy -j $${JOBS:-4} -d $(MUTANT_EQUIV_DIR)/$*/eqy dv/mutants/$*.eqy > $(MUTANT_EQUIV_DIR)/$*.log 2>&1 \
	  && grep -q "DONE (PASS" $(MUTANT_EQUIV_DIR)/$*.log; then \
	  echo "$*: equivalent"; \
	else \
	  tail -n 5 $(MUTANT_EQUIV_DIR)/$*.log; echo "$*: not proved"; exit 1; \
	fi
