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

# Tests: each dv/<area>/test.mk adds its targets to TESTS
TESTS :=
include $(sort $(wildcard dv/*/test.mk))

# Proofs (make formal) and the same properties as SVA in simulation
include dv/formal/formal.mk

# Mutants (deliberate test bugs on copies of the tree) and their equivalence proofs
include dv/mutants/mutants.mk

# Synthesis and timing on ASAP7: syn-<unit> for each rtl/am_<unit>.f, synth for the whole block
include syn/syn.mk

.PHONY: all lint lint-verilator lint-slang test elab synth clean

all: lint test elab

lint: lint-verilator lint-slang

lint-verilator:
	@set -e; for b in $(BUILDS); do \
	  macros=$$(grep -q am_ram_sp rtl/$$b.f && echo "$(MACROS)" || true); \
	  echo "verilator -Wall $$b"; \
	  verilator --lint-only -Wall --top-module $$b -f rtl/$$b.f $$macros rtl/lint.vlt; \
	done

# The shared package serves every unit, so a build that uses part of it is not at fault.
# An output connected to nothing is written that way on purpose (a ready that is constant by role).
SLANG_WAIVERS := -Wno-unused-package-parameter -Wno-unused-package-typedef -Wno-unused-package-subroutine
SLANG_WAIVERS += -Wno-empty-output-connection

lint-slang:
	@set -e; for b in $(BUILDS); do \
	  macros=$$(grep -q am_ram_sp rtl/$$b.f && echo "$(MACROS)" || true); \
	  echo "slang $$b"; \
	  slang --top $$b -f rtl/$$b.f $$macros -Weverything -Werror $(SLANG_WAIVERS) --error-limit 50 -q; \
	done

test:
	@scripts/run_tests $(TESTS)

elab:
	@set -e; for b in $(filter am_top,$(BUILDS)) ; do scripts/elab $$b; done

synth: syn-top

clean:
	rm -rf $(BUILD)
