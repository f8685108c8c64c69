# ============================================================================
# Makefile : RTL line, branch and cover-point coverage
# ============================================================================

SHELL     := /bin/bash
REPO      := $(abspath ../..)
BUILD     ?= $(REPO)/build/coverage
VCOV      ?= verilator_coverage
THRESHOLD ?= 90
LIST      := $(REPO)/dv/tests/tests.list

DATA      := $(BUILD)/data
RESULTS   := $(BUILD)/dv/results
POINTS    := dv/coverage/shn_cov_points.sv
RTL_FILES  = $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' $(REPO)/rtl/shn_llc_full.f $(REPO)/rtl/shn_llc_accel.f | sort -u) \
             $(patsubst $(REPO)/%,%,$(wildcard $(REPO)/rtl/include/*.vh))
PLAIN     = $(shell cd $(REPO) && grep -LE '^\s*(always|initial)\b|\bfunction\b' $(RTL_FILES))

.PHONY: all data merge report clean

# The data is written by make test COVER=1 from the top folder, which builds
# and runs every unit testbench and list line once, instrumented.
all:
	$(MAKE) --no-print-directory -C $(REPO) coverage BUILD=$(dir $(BUILD))

# ----------------------------------------------------------------------------
# Data of the top-level lines
# ----------------------------------------------------------------------------
# A run stopped by an assertion writes no data file. That fails the target
# unless the run failed and make test took it as a known failure.
data:
	@for n in $$(awk '!/^[ \t]*(#|$$)/ {print NR}' $(LIST)); do \
	  [ -s $(DATA)/top/$$n.dat ] && continue; \
	  if [ -f $(RESULTS)/$$n.res ] && ! grep -q '^PASS' $(RESULTS)/$$n.res; then \
	    echo "coverage: test list line $$n, a known failure, wrote no coverage data"; \
	  else \
	    echo "coverage: test list line $$n wrote no coverage data"; \
	  fi; \
	done | tee $(BUILD)/missing.txt; \
	! grep -qv "known failure" $(BUILD)/missing.txt

# ----------------------------------------------------------------------------
# Merge, annotate and summarize
# ----------------------------------------------------------------------------
# Unit testbenches name sources by absolute path and the top level by path
# in the repository, so the prefix is stripped before the merge. Only RTL is
# annotated, because the unit testbench sources are named relative to their
# own folders.
merge: data
	@rm -f $(BUILD)/merged.dat
	sed -i 's|$(REPO)/||g' $(DATA)/unit/*.dat
	$(VCOV) --write $(BUILD)/merged.dat $(DATA)/unit/*.dat $(DATA)/top/*.dat
	awk '/^#/ || index($$0, "\001f\002rtl/")' $(BUILD)/merged.dat > $(BUILD)/merged_rtl.dat
	rm -rf $(BUILD)/annotated
	cd $(REPO) && $(VCOV) --annotate $(BUILD)/annotated --annotate-min 1 $(BUILD)/merged_rtl.dat \
	  > $(BUILD)/annotate.log

report: merge
	@awk -v threshold=$(THRESHOLD) -v listed="$(RTL_FILES)" -v structural="$(PLAIN)" \
	  -f $(REPO)/dv/coverage/summary.awk $(REPO)/dv/coverage/exclusions.txt $(BUILD)/merged.dat \
	  | tee $(BUILD)/summary.txt; \
	  rc=$${PIPESTATUS[0]}; \
	  cd $(REPO) && awk -v file=$(POINTS) -f dv/coverage/points.awk \
	  dv/tests/tests.list $(POINTS) rtl/sva/*.sv $(DATA)/unit/*.dat $(DATA)/top/*.dat | tee $(BUILD)/points.txt; \
	  rp=$${PIPESTATUS[0]}; \
	  echo "coverage: annotated sources in $(BUILD)/annotated"; \
	  [ $$rc -eq 0 ] && [ $$rp -eq 0 ]

clean:
	rm -rf $(BUILD)
