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
	@set -e; for f in $$(sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' $(FULL_F) $(ACCEL_F) | sort -u) rtl/sva/*.sv; do \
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

test:
	@$(MAKE) --no-print-directory -k -j $(JOBS) test-top-lines $(addprefix test-unit-,$(UNIT_NAMES)); \
	  status=0; \
	  for u in $(UNIT_NAMES); do \
	    if [ -f $(BUILD)/unit/$$u.pass ]; then echo "PASS unit $$u"; else echo "FAIL unit $$u, see $(BUILD)/unit/$$u.log"; status=1; fi; \
	  done; \
	  $(MAKE) --no-print-directory -C dv sum BUILD=$(BUILD)/dv || status=1; \
	  exit $$status

test-unit: $(addprefix test-unit-,$(UNIT_NAMES))

test-unit-%:
	@mkdir -p $(BUILD)/unit
	@rm -f $(BUILD)/unit/$*.pass
	@echo "unit $*"
	@/usr/bin/time -o $(BUILD)/unit/$*.time -f "%e %U %S" \
	  $(MAKE) --no-print-directory -C dv/unit/$* run BUILD=$(BUILD)/unit/$* JOBS=$(JOBS) > $(BUILD)/unit/$*.log 2>&1 \
	  && touch $(BUILD)/unit/$*.pass || { tail -20 $(BUILD)/unit/$*.log; echo "FAIL unit $*"; exit 1; }

test-top:
	$(MAKE) --no-print-directory -C dv test BUILD=$(BUILD)/dv JOBS=$(JOBS)

test-top-lines:
	+@$(MAKE) --no-print-directory -C dv lines BUILD=$(BUILD)/dv JOBS=$(JOBS)

# ----------------------------------------------------------------------------
# Proofs and coverage
# ----------------------------------------------------------------------------
formal:
	$(MAKE) --no-print-directory -C formal all BUILD=$(BUILD)/formal

coverage:
	$(MAKE) --no-print-directory -C dv/coverage all BUILD=$(BUILD)/coverage JOBS=$(JOBS)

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
