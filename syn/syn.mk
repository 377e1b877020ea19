SYN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SYN_UNITS := $(filter-out top,$(patsubst $(SYN_ROOT)/rtl/am_%.f,%,$(wildcard $(SYN_ROOT)/rtl/am_*.f)))

# Units that am_top builds with a parameter other than its default get a build of their own
SYN_VARIANTS := ohm-port1 ltx-port1 gdm-port1 tbuf-egress

# The machine is shared, so the flow gets three cores unless told otherwise
SYN_CORES ?= 3

# A reduced build (SYN_CONTEXTS=8) sets the package's context count and keeps its own folders
SYN_CONTEXTS ?=
SYN_SUFFIX := $(if $(SYN_CONTEXTS),-c$(SYN_CONTEXTS))
SYN_BUILD := $(SYN_ROOT)/build/syn$(SYN_SUFFIX)
SYN_DEFINES := $(if $(SYN_CONTEXTS),VERILOG_DEFINES=-DAM_CONTEXTS=$(SYN_CONTEXTS))

# syn_orfs WORK, TOP, [flow variables]
syn_orfs = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile NUM_CORES=$(SYN_CORES) \
  DESIGN_CONFIG=$(SYN_ROOT)/syn/config.mk DESIGN_NAME=$(2) WORK_HOME=$(SYN_BUILD)/$(1) $(SYN_DEFINES) $(3)

# Design and parameters of a build (ohm, ohm-port1, tbuf-egress)
syn_design = am_$(firstword $(subst -, ,$(1)))
syn_params = $(if $(filter %-port1,$(1)),VERILOG_TOP_PARAMS="PORT 1")$(if $(filter %-egress,$(1)),VERILOG_TOP_PARAMS="EGRESS 1")
syn_netlist = $(SYN_BUILD)/$(1)/results/asap7/$(2)/base/1_2_yosys.v

syn_flow_check = @test -n "$(FLOW_HOME)" || { echo "$@: FLOW_HOME must point at the OpenROAD flow"; exit 1; }

# syn_synth BUILD, TOP, [flow variables], [flow target, synth unless given]
define syn_synth
	@mkdir -p $(SYN_BUILD)/$(1)
	@echo "synthesizing $(2) $(3) (log $(SYN_BUILD)/$(1)/synth.log)"
	@$(call syn_orfs,$(1),$(2),$(3)) $(or $(4),synth) >$(SYN_BUILD)/$(1)/synth.log 2>&1 || \
	  { tail -n 30 $(SYN_BUILD)/$(1)/synth.log; exit 1; }
endef

syn_libs = $$($(call syn_orfs,$(1),$(2)) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')

# Synthesis, then slow-corner timing of the netlist and a summary
define syn_run
	$(syn_flow_check)
	$(call syn_synth,$(1),$(2),$(3))
	@SYN_LIBS="$(call syn_libs,$(1),$(2))" SYN_NETLIST=$(call syn_netlist,$(1),$(2)) \
	  SYN_SDC=$(SYN_ROOT)/syn/constraint.sdc DESIGN_NAME=$(2) \
	  sta -no_init -no_splash -exit $(SYN_ROOT)/syn/timing.tcl >$(SYN_BUILD)/$(1)/timing.rpt 2>&1
	@$(SYN_ROOT)/scripts/syn_summary am_$(1) $(SYN_BUILD)/$(1)/timing.rpt
endef

.PHONY: $(addprefix syn-,$(SYN_UNITS) $(SYN_VARIANTS))

$(addprefix syn-,$(SYN_UNITS) $(SYN_VARIANTS)): syn-%:
	$(call syn_run,$*,$(call syn_design,$*),$(call syn_params,$*))

# WHOLE BLOCK
# Each unit instance of am_top is filled with the netlist of its own build, under the module
# name of that build (am_ohm_port1 for ohm-port1), and am_top's own logic is synthesized with
# the units as black boxes. One OpenSTA session then links the whole block.
SYNTH_BUILDS := $(SYN_UNITS) $(SYN_VARIANTS)
SYNTH_JOBS ?= 2
SYNTH_DIR := $(SYN_ROOT)/build/synth$(SYN_SUFFIX)

.PHONY: synth synth-units synth-shell $(addprefix synth-unit-,$(SYNTH_BUILDS))

synth: synth-units
	@echo "timing the whole block (report $(SYNTH_DIR)/timing.rpt)"
	@SYN_LIBS="$(call syn_libs,shell,am_top)" SYNTH_NETLISTS=$(SYNTH_DIR)/netlist \
	  SYN_SDC=$(SYN_ROOT)/syn/constraint.sdc \
	  sta -no_init -no_splash -exit $(SYN_ROOT)/syn/synth.tcl >$(SYNTH_DIR)/timing.rpt 2>&1 || \
	  { tail -n 30 $(SYNTH_DIR)/timing.rpt; exit 1; }
	@$(SYN_ROOT)/scripts/synth_summary $(SYNTH_DIR) $(SYNTH_BUILDS) >$(SYNTH_DIR)/summary.txt; \
	  status=$$?; cat $(SYNTH_DIR)/summary.txt; exit $$status

# The units run two at a time to stay inside the machine's memory
synth-units:
	@rm -rf $(SYNTH_DIR)/netlist
	@$(MAKE) --no-print-directory -j $(SYNTH_JOBS) synth-shell $(addprefix synth-unit-,$(SYNTH_BUILDS))

# syn_stamp BUILD, NETLIST, TOP: the last commit of the top's file list when the netlist was written
define syn_stamp
	@cd $(SYN_ROOT) && files="rtl/$(3).f $$(sed -e 's|//.*||' rtl/$(3).f)" && \
	if [ ! -e $(SYN_BUILD)/$(1)/commit ] || [ $(2) -nt $(SYN_BUILD)/$(1)/commit ]; then \
	  echo "$$(git log -1 --format=%h -- $$files)$$(git diff --quiet HEAD -- $$files || echo ' with local changes')" \
	    >$(SYN_BUILD)/$(1)/commit; fi
endef

.PHONY: $(addprefix syn-netlist-,$(SYNTH_BUILDS))

# Each build writes to its file source the folder whose netlist serves it
syn_rtlil = $(SYN_BUILD)/$(1)/results/asap7/$(call syn_design,$(1))/base/1_1_yosys_canonicalize.rtlil
syn_full = $(SYN_ROOT)/build/syn/$(1)
syn_full_rtlil = $(syn_full)/results/asap7/$(call syn_design,$(1))/base/1_1_yosys_canonicalize.rtlil
syn_full_netlist = $(syn_full)/results/asap7/$(call syn_design,$(1))/base/1_2_yosys.v

# syn_same_rtlil A, B: the two elaborations are equal up to their source line attributes, which
# move with any edit of the shared package
syn_same_rtlil = { [ -s $(1) ] && [ -s $(2) ] && \
  cmp -s <(grep -v '^ *attribute .src ' $(1)) <(grep -v '^ *attribute .src ' $(2)); }

# syn_elaborate BUILD: the flow's canonical RTLIL of the build, without synthesis
define syn_elaborate
	@mkdir -p $(SYN_BUILD)/$(1)
	@$(call syn_orfs,$(1),$(call syn_design,$(1)),$(call syn_params,$(1))) $(call syn_rtlil,$(1)) \
	  >$(SYN_BUILD)/$(1)/elaborate.log 2>&1 || { tail -n 30 $(SYN_BUILD)/$(1)/elaborate.log; exit 1; }
endef

# A reduced build takes the full-size netlist of a unit that elaborates exactly as at full size
# (am_fecd does not depend on the context count), when that netlist exists.
$(addprefix syn-netlist-,$(SYNTH_BUILDS)): syn-netlist-%:
	$(syn_flow_check)
ifneq ($(SYN_CONTEXTS),)
	$(call syn_elaborate,$*)
	@if [ -s $(call syn_full,$*)/commit ] && $(call syn_same_rtlil,$(call syn_full_rtlil,$*),$(call syn_rtlil,$*)) && \
	  [ $(call syn_full_netlist,$*) -nt $(call syn_full_rtlil,$*) ]; then \
	  echo "$*: elaborates at $(SYN_CONTEXTS) contexts exactly as at full size, so the full-size netlist serves"; \
	  echo $(call syn_full,$*) >$(SYN_BUILD)/$*/source; \
	else \
	  $(MAKE) --no-print-directory syn-netlist-own-$* && echo $(SYN_BUILD)/$* >$(SYN_BUILD)/$*/source; \
	fi
else
	@$(MAKE) --no-print-directory syn-netlist-own-$*
	@echo $(SYN_BUILD)/$* >$(SYN_BUILD)/$*/source
endif

.PHONY: $(addprefix syn-netlist-own-,$(SYNTH_BUILDS))

$(addprefix syn-netlist-own-,$(SYNTH_BUILDS)): syn-netlist-own-%:
	$(call syn_synth,$*,$(call syn_design,$*),$(call syn_params,$*))
	$(call syn_stamp,$*,$(call syn_netlist,$*,$(call syn_design,$*)),$(call syn_design,$*))

# syn_unit_copy BUILD, SOURCE: the netlist of the build folder SOURCE (a shell word) under the
# module name of BUILD
define syn_unit_copy
	netlist=$(2)/results/asap7/$(call syn_design,$(1))/base/1_2_yosys.v; \
	test "$$(grep -c '^module ' $$netlist)" = 1 || \
	  { echo "synth-unit-$(1): the netlist of $(2) must hold exactly one module"; exit 1; }; \
	mkdir -p $(SYNTH_DIR)/netlist && \
	sed -e 's/^module $(call syn_design,$(1))(/module am_$(subst -,_,$(1))(/' $$netlist \
	  >$(SYNTH_DIR)/netlist/am_$(subst -,_,$(1)).v && \
	cp $(2)/commit $(SYNTH_DIR)/netlist/am_$(subst -,_,$(1)).commit
endef

$(addprefix synth-unit-,$(SYN_UNITS)): synth-unit-%: syn-netlist-%
	@$(call syn_unit_copy,$*,$$(cat $(SYN_BUILD)/$*/source))

# A variant that elaborates exactly as its base build takes the base netlist, which shows that
# its parameter does not change the netlist (am_gdm's PORT only names the instance).
syn_base = $(firstword $(subst -, ,$(1)))

$(foreach variant,$(SYN_VARIANTS),$(eval synth-unit-$(variant): syn-netlist-$(call syn_base,$(variant))))

$(addprefix synth-unit-,$(SYN_VARIANTS)): synth-unit-%:
	$(syn_flow_check)
	$(call syn_elaborate,$*)
	@if $(call syn_same_rtlil,$(call syn_rtlil,$(call syn_base,$*)),$(call syn_rtlil,$*)); then \
	  echo "$*: elaborates exactly as $(call syn_base,$*), so the netlist of $(call syn_base,$*) serves"; \
	  source=$$(cat $(SYN_BUILD)/$(call syn_base,$*)/source); \
	else \
	  $(MAKE) --no-print-directory syn-netlist-$* || exit 1; \
	  source=$$(cat $(SYN_BUILD)/$*/source); \
	fi; \
	$(call syn_unit_copy,$*,$$source)

# The flow's database step cannot read the parameters of the black boxes, so the shell stops at
# the netlist. Units built with a parameter other than the default are renamed in it.
synth-shell:
	$(syn_flow_check)
	$(call syn_synth,shell,am_top,,$(call syn_netlist,shell,am_top))
	$(call syn_stamp,shell,$(call syn_netlist,shell,am_top),am_top)
	@mkdir -p $(SYNTH_DIR)/netlist
	@SYNTH_SHELL_IN=$(call syn_netlist,shell,am_top) SYNTH_SHELL_OUT=$(SYNTH_DIR)/netlist/am_top.v \
	  yosys -q -c $(SYN_ROOT)/syn/synth_shell.tcl >$(SYNTH_DIR)/shell.log 2>&1 || \
	  { tail -n 30 $(SYNTH_DIR)/shell.log; exit 1; }
	@! grep -n '#(' $(SYNTH_DIR)/netlist/am_top.v || \
	  { echo "synth-shell: a unit instance of am_top still has parameters"; exit 1; }
	@cp $(SYN_BUILD)/shell/commit $(SYNTH_DIR)/netlist/am_top.commit
