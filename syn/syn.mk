SYN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SYN_UNITS := $(patsubst $(SYN_ROOT)/rtl/am_%.f,%,$(wildcard $(SYN_ROOT)/rtl/am_*.f))

# The machine is shared, so the flow gets three cores unless told otherwise
SYN_CORES ?= 3

# syn_orfs WORK, TOP, [flow variables]
syn_orfs = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile NUM_CORES=$(SYN_CORES) \
  DESIGN_CONFIG=$(SYN_ROOT)/syn/config.mk DESIGN_NAME=$(2) WORK_HOME=$(SYN_ROOT)/build/syn/$(1) $(3)

# Synthesis, then slow-corner timing of the netlist and a summary
define syn_run
	@test -n "$(FLOW_HOME)" || { echo "syn-$(1): FLOW_HOME must point at the OpenROAD flow"; exit 1; }
	@mkdir -p $(SYN_ROOT)/build/syn/$(1)
	@echo "synthesizing $(2) (log build/syn/$(1)/synth.log)"
	@$(call syn_orfs,$(1),$(2),$(3)) synth >$(SYN_ROOT)/build/syn/$(1)/synth.log 2>&1 || \
	  { tail -n 30 $(SYN_ROOT)/build/syn/$(1)/synth.log; exit 1; }
	@SYN_LIBS="$$($(call syn_orfs,$(1),$(2),$(3)) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	  SYN_NETLIST=$(SYN_ROOT)/build/syn/$(1)/results/asap7/$(2)/base/1_2_yosys.v \
	  SYN_SDC=$(SYN_ROOT)/syn/constraint.sdc DESIGN_NAME=$(2) \
	  sta -no_init -no_splash -exit $(SYN_ROOT)/syn/timing.tcl >$(SYN_ROOT)/build/syn/$(1)/timing.rpt 2>&1
	@$(SYN_ROOT)/scripts/syn_summary am_$(1) $(SYN_ROOT)/build/syn/$(1)/timing.rpt
endef

.PHONY: $(addprefix syn-,$(SYN_UNITS)) syn-tbuf-egress

$(addprefix syn-,$(SYN_UNITS)): syn-%:
	$(call syn_run,$*,am_$*)

# The egress build of the buffer, with two writers and read ready from the bank state
syn-tbuf-egress:
	$(call syn_run,tbuf-egress,am_tbuf,VERILOG_TOP_PARAMS="EGRESS 1")
