# ============================================================================
# Makefile : lint, elaboration, tests, models and implementation
# ============================================================================

SHELL      := /bin/bash
BUILD      ?= $(CURDIR)/build
VERILATOR  ?= verilator
JOBS       ?= $(shell nproc)

FULL_F     := rtl/shn_llc_full.f
ACCEL_F    := rtl/shn_llc_accel.f
VLT        := rtl/lint/waivers.vlt

# Lint and elaboration use a small configuration of each shipped build so a
# run stays within seconds. Widths do not change with NUM_SETS beyond the set
# index, and every parameter corner is simulated by the tests.
LINT_G_FULL  := -GNUM_SLICES=2 -GNUM_SETS=16 -GSHARERS_EN=1
LINT_G_ACCEL := -GNUM_SLICES=2 -GNUM_SETS=16 -GSHARERS_EN=0
UNITS      := $(sort $(dir $(wildcard dv/unit/*/Makefile)))

.PHONY: all lint lint-verilator lint-slang lint-format elab test test-unit test-top test-top-lines \
        formal coverage model mutants synth pnr clean

all: lint elab test

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
lint: lint-verilator lint-slang lint-format

lint-verilator:
	$(VERILATOR) --lint-only -Wall $(VLT) -f $(FULL_F) --top-module shn_llc $(LINT_G_FULL)
	$(VERILATOR) --lint-only -Wall $(VLT) -f $(ACCEL_F) --top-module shn_llc $(LINT_G_ACCEL)
	$(VERILATOR) --lint-only -Wall $(VLT) -f $(FULL_F) --top-module shn_mesi_tu
	$(VERILATOR) --lint-only -Wall $(VLT) -f $(FULL_F) --top-module shn_gpu_tu

lint-slang:
	slang --quiet -f $(FULL_F) --top shn_llc $(LINT_G_FULL)
	slang --quiet -f $(ACCEL_F) --top shn_llc $(LINT_G_ACCEL)
	slang --quiet -f $(FULL_F) --top shn_mesi_tu
	slang --quiet -f $(FULL_F) --top shn_gpu_tu

lint-format:
	@set -e; for f in $$(sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' $(FULL_F) $(ACCEL_F) | sort -u) rtl/sva/*.sv \
	  $$(find dv formal syn/tb -name '*.sv' -o -name '*.svh' -o -name '*.v' | sort); do \
	  verible-verilog-format --verify $$f >/dev/null 2>&1 || { echo "lint-format: $$f is not formatted"; exit 1; }; \
	done; echo "lint-format: clean"

# ----------------------------------------------------------------------------
# Elaboration: no latch, combinational loop, undriven or multiply driven net
# ----------------------------------------------------------------------------
elab:
	mkdir -p $(BUILD)/elab
	syn/elab.sh $(FULL_F) shn_llc "$(LINT_G_FULL)" $(BUILD)/elab/full.log
	syn/elab.sh $(ACCEL_F) shn_llc "$(LINT_G_ACCEL)" $(BUILD)/elab/accel.log
	syn/elab.sh $(FULL_F) shn_mesi_tu "" $(BUILD)/elab/mesi_tu.log
	syn/elab.sh $(FULL_F) shn_gpu_tu "" $(BUILD)/elab/gpu_tu.log

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
# Unit testbenches and top-level lines share one pool of JOBS jobs. The
# Verilator runtime and unchanged model files are compiled once and then
# taken from the compiler cache, when ccache is installed.
export OBJCACHE          ?= $(shell command -v ccache)
export CCACHE_DIR        ?= $(BUILD)/ccache
export CCACHE_BASEDIR    ?= $(CURDIR)
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime

# longest units first
UNIT_ALL   := $(notdir $(patsubst %/,%,$(UNITS)))
UNIT_FIRST := $(filter $(UNIT_ALL),slice data miss)
UNIT_NAMES := $(UNIT_FIRST) $(filter-out $(UNIT_FIRST),$(UNIT_ALL))

# With COVER=1 every build is instrumented for coverage and made under
# build/coverage, and every run writes its data file there for make coverage.
# The plain builds are kept apart so that make test alone never reuses an
# instrumented model.
COVER      ?=
COV_BUILD  := $(BUILD)/coverage
COV_DATA   := $(COV_BUILD)/data
COV_DONE   := $(COV_DATA)/tests.done
TEST_BUILD := $(if $(COVER),$(COV_BUILD),$(BUILD))
UNIT_COV    = $(if $(COVER),ROOT=$(CURDIR) COVERAGE=$(COV_DATA)/unit)
TOP_COV    := $(if $(COVER),COVERAGE=$(COV_DATA)/top)

test:
	@rm -f $(COV_DONE)
	@$(if $(COVER),rm -rf $(COV_DATA) && mkdir -p $(COV_DATA)/unit $(COV_DATA)/top)
	@$(MAKE) --no-print-directory -k -j $(JOBS) test-top-lines $(addprefix test-unit-,$(UNIT_NAMES)); \
	  status=0; \
	  for u in $(UNIT_NAMES); do \
	    if [ -f $(TEST_BUILD)/unit/$$u.pass ]; then echo "PASS unit $$u"; else echo "FAIL unit $$u, see $(TEST_BUILD)/unit/$$u.log"; status=1; fi; \
	  done; \
	  $(MAKE) --no-print-directory -C dv sum BUILD=$(TEST_BUILD)/dv $(TOP_COV) || status=1; \
	  $(if $(COVER),[ $$status -eq 0 ] && touch $(COV_DONE);) \
	  exit $$status

test-unit: $(addprefix test-unit-,$(UNIT_NAMES))

test-unit-%:
	@mkdir -p $(TEST_BUILD)/unit $(if $(COVER),$(COV_DATA)/unit)
	@rm -f $(TEST_BUILD)/unit/$*.pass
	@echo "unit $*"
	@/usr/bin/time -o $(TEST_BUILD)/unit/$*.time -f "%e %U %S" \
	  $(MAKE) --no-print-directory -C dv/unit/$* run BUILD=$(TEST_BUILD)/unit/$* JOBS=$(JOBS) $(UNIT_COV) \
	  > $(TEST_BUILD)/unit/$*.log 2>&1 \
	  && touch $(TEST_BUILD)/unit/$*.pass || { tail -20 $(TEST_BUILD)/unit/$*.log; echo "FAIL unit $*"; exit 1; }

test-top:
	$(MAKE) --no-print-directory -C dv test BUILD=$(TEST_BUILD)/dv JOBS=$(JOBS) $(TOP_COV)

test-top-lines:
	+@$(MAKE) --no-print-directory -C dv lines BUILD=$(TEST_BUILD)/dv JOBS=$(JOBS) $(TOP_COV)

# ----------------------------------------------------------------------------
# Proofs and coverage
# ----------------------------------------------------------------------------
formal:
	$(MAKE) --no-print-directory -C formal all BUILD=$(BUILD)/formal

# Coverage is read from the data of the last passing make test COVER=1. When
# there is none, or an RTL or testbench file is newer, the tests are run first.
coverage:
	@if [ ! -f $(COV_DONE) ] || [ -n "$$(find rtl dv -type f -newer $(COV_DONE) -print -quit)" ]; then \
	  echo "coverage: no current data, running make test COVER=1"; \
	  $(MAKE) --no-print-directory test COVER=1; \
	fi
	$(MAKE) --no-print-directory -C dv/coverage report BUILD=$(COV_BUILD)

# ----------------------------------------------------------------------------
# Protocol models (outside CI)
# ----------------------------------------------------------------------------
model:
	$(MAKE) --no-print-directory -C model all BUILD=$(BUILD)/model

# ----------------------------------------------------------------------------
# Planted faults
# ----------------------------------------------------------------------------
mutants:
	dv/mutants/run.sh $(BUILD)/mutants

# ----------------------------------------------------------------------------
# Implementation (outside CI)
# ----------------------------------------------------------------------------
synth:
	$(MAKE) --no-print-directory -C syn synth BUILD=$(BUILD)/synth

pnr:
	$(MAKE) --no-print-directory -C syn pnr BUILD=$(BUILD)/pnr

clean:
	rm -rf $(BUILD)
