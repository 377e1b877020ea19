PNR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
PNR_BUILD := $(PNR_ROOT)/build/pnr
PNR_CORES ?= 6

# BUILDS
# A unit of up to about 60,000 cells is laid out whole. A larger unit whose size follows the
# context count is laid out with 8 contexts on the full 80 slots (-c8). am_fecd and am_ltx
# do not shrink with the contexts, and am_amp stays above 160,000 cells at 8 contexts, so
# each of their sub-modules is laid out alone. The logic of such a unit outside its
# sub-modules is its own build (ltx-own, amp-own-c8). am_tbuf is still 135,181 cells at 8
# contexts, more than this machine can route, and has no build until its sub-modules get one.
PNR_WHOLE := snc lrx ohm
PNR_FECD := fecd-syn fecd-kes fecd-chien fecd-delay fecd-apply
PNR_LTX := ltx-fifo ltx-rsenc ltx-scr ltx-own
PNR_AMP := amp-tbl-c8 amp-mux-c8 amp-dmx-c8 amp-own-c8
PNR_REDUCED := csr-c8 gdm-c8 gmx-c8 pace-c8 looh-c8
PNR_BUILDS := $(PNR_WHOLE) $(PNR_FECD) $(PNR_LTX) $(PNR_REDUCED) $(PNR_AMP)

# Sub-modules and the unit logic cut out of them
PNR_SUBMODULE_BUILDS := $(PNR_FECD) $(filter-out %-own,$(PNR_LTX)) $(filter-out %-own-c8,$(PNR_AMP))
PNR_CUT_BUILDS := ltx-own amp-own-c8
PNR_SUBMODULES_ltx := am_ltx_fifo am_ltx_rsenc am_ltx_scr
PNR_SUBMODULES_amp := am_amp_tbl am_amp_mux am_amp_dmx

pnr_unit = $(firstword $(subst -, ,$(1)))

# Top module of each build
pnr_top = $(if $(filter $(PNR_SUBMODULE_BUILDS),$(1)),am_$(subst -,_,$(patsubst %-c8,%,$(1))),am_$(call pnr_unit,$(1)))

# File list of each build: a sub-module is read with the file list of its unit
pnr_filelist = $(PNR_ROOT)/rtl/am_$(call pnr_unit,$(1)).f

# Parameters: the skew FIFO as am_ltx sets it (a pull window of GMX_PULL_LATENCY, 12 cycles)
pnr_params = $(if $(filter ltx-fifo,$(1)),VERILOG_TOP_PARAMS="DEPTH 32 PULL_WINDOW 12")

# A reduced build takes the netlist of the same build from a reduced synthesis
# (make synth-units SYN_CONTEXTS=8, in PNR_SYN_BUILD) where one is there, and is synthesized
# by the flow otherwise. Every other build is synthesized by the flow.
PNR_SYN_BUILD ?= $(PNR_ROOT)/build/syn-c8
pnr_syn_name = $(patsubst %-c8,%,$(1))
pnr_syn_netlist = $(PNR_SYN_BUILD)/$(call pnr_syn_name,$(1))/results/asap7/$(call pnr_top,$(1))/base/1_2_yosys.v
pnr_netlist = $(if $(filter %-c8,$(1)),$(wildcard $(call pnr_syn_netlist,$(1))))
pnr_defines = $(if $(filter %-c8,$(1)),VERILOG_DEFINES=-DAM_CONTEXTS=8)

# The unit logic outside the sub-modules is cut out of the RTL by syn/pnr_cut.tcl, which turns
# every pin of a sub-module instance into a port of the build.
pnr_cut = $(PNR_BUILD)/$(1)/own.v
pnr_sources = $(if $(filter $(PNR_CUT_BUILDS),$(1)),VERILOG_FILES=$(call pnr_cut,$(1)))

# pnr_orfs BUILD: the stock flow on one build
pnr_orfs = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile NUM_CORES=$(PNR_CORES) \
  DESIGN_CONFIG=$(PNR_ROOT)/syn/config.mk DESIGN_NAME=$(call pnr_top,$(1)) \
  DESIGN_FILELIST=$(call pnr_filelist,$(1)) WORK_HOME=$(PNR_BUILD)/$(1) \
  $(call pnr_defines,$(1)) $(call pnr_params,$(1)) $(call pnr_sources,$(1)) \
  $(if $(call pnr_netlist,$(1)),SYNTH_NETLIST_FILES=$(call pnr_netlist,$(1)))

pnr_results = $(PNR_BUILD)/$(1)/results/asap7/$(call pnr_top,$(1))/base
pnr_final = $(PNR_BUILD)/$(1)/logs/asap7/$(call pnr_top,$(1))/base/6_report.log $(call pnr_results,$(1))/6_final.sdc
pnr_libs = $$($(call pnr_orfs,$(1)) print-$(2)_LIB_FILES | sed -n 's/^$(2)_LIB_FILES: //p')

pnr_flow_check = @test -n "$(FLOW_HOME)" || { echo "$@: FLOW_HOME must point at the OpenROAD flow"; exit 1; }

# LAYOUT
# The flow stops at its final report, which has the routed database and its parasitics. The
# GDS stream-out adds no check here and is left out.
define pnr_run
	$(pnr_flow_check)
	@mkdir -p $(PNR_BUILD)/$(1)
	@echo "laying out $(1) as $(call pnr_top,$(1))$(if $(call pnr_netlist,$(1)), from $(call pnr_netlist,$(1))) (log $(PNR_BUILD)/$(1)/flow.log)"
	@$(call pnr_orfs,$(1)) $(call pnr_final,$(1)) >$(PNR_BUILD)/$(1)/flow.log 2>&1 || \
	  { tail -n 30 $(PNR_BUILD)/$(1)/flow.log; exit 1; }
	@CORNERS="WC BC" WC_LIB_FILES="$(call pnr_libs,$(1),WC)" BC_LIB_FILES="$(call pnr_libs,$(1),BC)" \
	  PNR_RESULTS=$(call pnr_results,$(1)) \
	  openroad -no_init -no_splash -exit $(PNR_ROOT)/syn/pnr_corners.tcl \
	  >$(PNR_BUILD)/$(1)/corners.rpt 2>&1 || { tail -n 30 $(PNR_BUILD)/$(1)/corners.rpt; exit 1; }
	@$(PNR_ROOT)/scripts/pnr_summary $(1) $(PNR_BUILD)/$(1) $(call pnr_top,$(1)) \
	  | tee $(PNR_BUILD)/$(1)/summary.txt; exit $${PIPESTATUS[0]}
endef

.PHONY: pnr $(addprefix pnr-,$(PNR_BUILDS))

$(addprefix pnr-,$(PNR_BUILDS)): pnr-%:
	$(call pnr_run,$*)

# The cut netlist is written by Yosys from the RTL, and the flow synthesizes it like any other
$(foreach build,$(PNR_CUT_BUILDS),$(eval pnr-$(build): $(call pnr_cut,$(build))))

$(foreach build,$(PNR_CUT_BUILDS),$(call pnr_cut,$(build))): $(PNR_BUILD)/%/own.v: \
  $(wildcard $(PNR_ROOT)/rtl/*.f $(PNR_ROOT)/rtl/*/*.sv)
	@mkdir -p $(dir $@)
	@PNR_FILELIST=$(call pnr_filelist,$*) PNR_ROOT=$(PNR_ROOT) PNR_TOP=$(call pnr_top,$*) \
	  PNR_SUBMODULES="$(PNR_SUBMODULES_$(call pnr_unit,$*))" PNR_CUT=$@ \
	  PNR_DEFINES="$(if $(filter %-c8,$*),AM_CONTEXTS=8)" \
	  yosys -q -c $(PNR_ROOT)/syn/pnr_cut.tcl >$(dir $@)/cut.log 2>&1 || \
	  { tail -n 30 $(dir $@)/cut.log; exit 1; }

# Every build, one after another. A build that misses does not stop the others, and the
# list of misses is printed at the end.
pnr:
	@failed=""; \
	for build in $(PNR_BUILDS); do \
	  $(MAKE) --no-print-directory pnr-$$build || failed="$$failed $$build"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr: missed on$$failed"; exit 1; fi; \
	echo "pnr: every build met"
