SYN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SYN_UNITS := $(patsubst $(SYN_ROOT)/rtl/am_%.f,%,$(wildcard $(SYN_ROOT)/rtl/am_*.f))

# The machine is shared, so the flow gets three cores unless told otherwise
SYN_CORES ?= 3

syn_orfs = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile NUM_CORES=$(SYN_CORES) \
  DESIGN_CONFIG=$(SYN_ROOT)/syn/config.mk DESIGN_NAME=am_$(1) WORK_HOME=$(SYN_ROOT)/build/syn/$(1)

.PHONY: $(addprefix syn-,$(SYN_UNITS))

# Synthesis, then slow-corner timing of the netlist and a one-line summary
$(addprefix syn-,$(SYN_UNITS)): syn-%:
	@test -n "$(FLOW_HOME)" || { echo "syn-$*: FLOW_HOME must point at the OpenROAD flow"; exit 1; }
	@mkdir -p $(SYN_ROOT)/build/syn/$*
	@echo "synthesizing am_$* (log build/syn/$*/synth.log)"
	@$(call syn_orfs,$*) synth >$(SYN_ROOT)/build/syn/$*/synth.log 2>&1 || \
	  { tail -n 30 $(SYN_ROOT)/build/syn/$*/synth.log; exit 1; }
	@SYN_LIBS="$$($(call syn_orfs,$*) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	  SYN_NETLIST=$(SYN_ROOT)/build/syn/$*/results/asap7/am_$*/base/1_2_yosys.v \
	  SYN_SDC=$(SYN_ROOT)/syn/constraint.sdc DESIGN_NAME=am_$* \
	  sta -no_init -no_splash -exit $(SYN_ROOT)/syn/timing.tcl >$(SYN_ROOT)/build/syn/$*/timing.rpt 2>&1
	@$(SYN_ROOT)/scripts/syn_summary am_$* $(SYN_ROOT)/build/syn/$*/timing.rpt
