# Allemande-MXP build, lint and test targets.
SHELL := /bin/bash
ROOT := $(abspath .)
BUILD := $(ROOT)/build
JOBS ?= $(shell nproc)
export JOBS

# Shipped builds: every rtl/<top>.f, linted with <top> as its top module.
# The PDK macros are read from their simulation models, which have the same ports.
BUILDS := $(basename $(notdir $(wildcard rtl/*.f)))
MACROS := $(wildcard rtl/sim/fakeram7_*.sv)

# Tests: each dv/<area>/test.mk adds its targets to TESTS and the simulation builds they share
# to SIM_BUILDS
TESTS :=
SIM_BUILDS :=
include $(sort $(wildcard dv/*/test.mk))

# The longest tests and builds start first, in this order. The tests are listed by their run
# time on a plain -O1 build of the model (3,200 to 3,800 cycles per CPU second), where
# test-top-protection took 384 CPU seconds, test-top-isolation-odu0 323 to 367 s, test-top-facing
# 361 s (two chips) and test-top-egress-stall 126 s. The profile build of sim-top runs the one-chip
# tests in about half the time of the plain one (test-top-pace-drain 29 against 61 CPU seconds,
# test-top-looh-bip 40 against 85) and takes about 2.8 times as long to build (757 against 269 CPU
# seconds, 190 of them in its training runs). The sim-top-facing build took about 690 s, and about
# 30% less since its functions are split.
LONG_TESTS := test-top-facing test-top-facing-s2 test-top-facing-s3 test-top-isolation-odu0
LONG_TESTS += test-top-protection test-top-isolation-mix test-top-egress-stall test-top-oh-errors
LONG_TESTS += test-top-short-fail
LONG_TESTS += test-top-amp-reconfig test-top-cm-range test-top-amp-r6-maint test-top-isolation
LONG_TESTS += test-top-looh-defects test-top-failures test-top-tx-stall test-top-looh-counters
LONG_TESTS += test-top-amp-sub-ais test-top-amp-r6-lof test-top-prot-wtr test-top-looh-clean
LONG_TESTS += test-top-ohm test-top-looh-clean-mix test-top-prot-holdoff test-top-looh-amp-ais
LONG_TESTS += test-top-looh-amp-bip test-top-looh-amp-clean test-top-odu0-p0
LONG_TESTS += test-top-odu0-p1 test-top-odu0-p0-c8 test-top-prot-both test-top-prot-commands test-top-amp-carriers
LONG_TESTS += test-top-amp-regs test-top-prot-switch test-top-prot-isolation test-top-amp-r5
LONG_TESTS += test-top-looh-bip test-top-amp-r4 test-top-amp-protection test-top-prot-defect
LONG_TESTS += test-top-amp-start test-top-pace-drain
LONG_TESTS += test-top-pace-load
LONG_TESTS += test-pace-burst test-pace-odu3 test-fecd
LONG_BUILDS := sim-top sim-top-c8 sim-top-facing sim-amp-looh sim-amp sim-formal-sva sim-fecd

# Line coverage and the cover points of dv/coverage in the unit benches. The top-level benches
# build without them, because coverage adds about 75,000 points (one per instance) to the
# top-level build and made it several times longer. make COVERAGE=1 test-top-<name> still
# measures one. Mutant runs take the main tree's setting.
COVERAGE ?= 1
export COVERAGE
TOP_LEVEL_SIMS := sim-top sim-top-c8 sim-top-facing $(filter test-top-%,$(TESTS))
$(TOP_LEVEL_SIMS): COVERAGE := 0

# Proofs (make formal), one target per job, and the same properties as SVA in simulation
include dv/formal/formal.mk

# Mutants (deliberate test bugs on copies of the tree) and their equivalence proofs
include dv/mutants/mutants.mk

# Synthesis and timing on ASAP7: syn-<unit> for each rtl/am_<unit>.f, synth for the whole block
include syn/syn.mk

# Layout of every unit, whole, reduced or by sub-module: pnr-<build> for each, pnr for all
include syn/pnr.mk

# Gate-level checks of the netlist at 8 contexts, outside CI
include dv/gls/gls.mk

.PHONY: all ci lint lint-verilator lint-slang lint-header test coverage elab synth clean
.PHONY: $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS))
.PHONY: $(addprefix lint-verilator-c8-,$(BUILDS)) $(addprefix lint-slang-c8-,$(BUILDS))

all: lint test elab

# The builds are linted in parallel, one per job, with the whole block first because it takes longest
LINT_ORDER := $(filter am_top,$(BUILDS)) $(filter-out am_top,$(BUILDS))

lint:
	@$(MAKE) --no-print-directory -j $(JOBS) -O lint-verilator lint-slang lint-header

# The register header compiles alone as C99
lint-header:
	@echo "cc sw/am_regs.h"
	@$(CC) -std=c99 -Wall -Wextra -Werror -fsyntax-only -x c sw/am_regs.h

# Every build is also linted at the reduced size of the layout and netlist builds (8 contexts)
lint-verilator: $(foreach b,$(LINT_ORDER),lint-verilator-$(b) lint-verilator-c8-$(b))

lint-slang: $(foreach b,$(LINT_ORDER),lint-slang-$(b) lint-slang-c8-$(b))

lint_macros = $(if $(shell grep -l am_ram_sp rtl/$(1).f),$(MACROS))

$(addprefix lint-verilator-,$(BUILDS)): lint-verilator-%:
	@echo "verilator -Wall $*"
	@verilator --lint-only -Wall --top-module $* -f rtl/$*.f $(call lint_macros,$*) rtl/lint.vlt

$(addprefix lint-verilator-c8-,$(BUILDS)): lint-verilator-c8-%:
	@echo "verilator -Wall $* at 8 contexts"
	@verilator --lint-only -Wall +define+AM_CONTEXTS=8 --top-module $* -f rtl/$*.f \
	  $(call lint_macros,$*) rtl/lint.vlt

# The shared package serves every unit, so a build that uses part of it is not at fault.
# An output connected to nothing is written that way on purpose (a ready that is constant by role).
SLANG_WAIVERS := -Wno-unused-package-parameter -Wno-unused-package-typedef -Wno-unused-package-subroutine
SLANG_WAIVERS += -Wno-empty-output-connection

$(addprefix lint-slang-,$(BUILDS)): lint-slang-%:
	@echo "slang $*"
	@slang --top $* -f rtl/$*.f $(call lint_macros,$*) -Weverything -Werror $(SLANG_WAIVERS) --error-limit 50 -q

$(addprefix lint-slang-c8-,$(BUILDS)): lint-slang-c8-%:
	@echo "slang $* at 8 contexts"
	@slang -D AM_CONTEXTS=8 --top $* -f rtl/$*.f $(call lint_macros,$*) -Weverything -Werror \
	  $(SLANG_WAIVERS) --error-limit 50 -q

# A top-level test missing from LONG_TESTS still starts ahead of the unit tests
TOP_ORDER = $(filter-out $(LONG_TESTS),$(filter test-top-%,$(TESTS)))
TEST_ORDER = $(filter $(TESTS),$(LONG_TESTS)) $(TOP_ORDER) $(filter-out $(LONG_TESTS) $(TOP_ORDER),$(TESTS))
BUILD_ORDER = $(filter $(SIM_BUILDS),$(LONG_BUILDS)) $(filter-out $(LONG_BUILDS),$(SIM_BUILDS))

test:
	@scripts/run_tests $(addprefix -b ,$(BUILD_ORDER)) $(TEST_ORDER)

# Merged coverage of the runs built with COVERAGE=1, against the targets and cover points
coverage:
	@scripts/coverage

# Continuous integration: every build and check in one pool of jobs, with the longest first,
# and then the coverage of the tests that ran. A test waits outside the pool until its build has
# ended, so the short checks fill the pool while the top-level build runs. The mutants come last,
# because each reuses the compiled code of its unit bench from the compiler cache, and they are
# short enough to fill the pool's tail.
LONG_BUILD_ORDER = $(filter $(SIM_BUILDS),$(LONG_BUILDS))
SHORT_BUILD_ORDER = $(filter-out $(LONG_BUILDS),$(SIM_BUILDS))
CI_ORDER = $(addprefix -b ,$(LONG_BUILD_ORDER)) elab $(FORMAL_TARGETS) lint
CI_ORDER += $(addprefix -b ,$(SHORT_BUILD_ORDER)) $(TEST_ORDER) $(MUTANT_TARGETS)

ci:
	@rm -f build/sim/*/coverage.on build/sim/*/coverage.dat
	@JOBS=2 scripts/run_tests $(CI_ORDER); status=$$?; \
	  scripts/coverage || status=1; exit $$status

# The whole block at full size and at the 8 contexts of the layout and netlist builds
elab:
	@set -e; for b in $(filter am_top,$(BUILDS)) ; do scripts/elab $$b; scripts/elab $$b 8; done

clean:
	rm -rf $(BUILD)
