# ============================================================================
# Makefile : RTL line, branch and cover-point coverage
# ============================================================================

SHELL     := /bin/bash
REPO      := $(abspath ../..)
BUILD     ?= $(REPO)/build/cov
VERILATOR ?= verilator
VCOV      ?= verilator_coverage
JOBS      ?= 2
THRESHOLD ?= 90
PARALLEL  ?= 1
LIST      := $(REPO)/dv/tests/tests.list
TOP_BUILDS = $(shell awk '!/^[ \t]*(\#|$$)/ {print $$1}' $(LIST) | sort -u)

DATA      := $(BUILD)/data
POINTS    := dv/coverage/shn_cov_points.sv
RTL_FILES  = $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' $(REPO)/rtl/shn_llc_full.f $(REPO)/rtl/shn_llc_accel.f | sort -u) \
             $(patsubst $(REPO)/%,%,$(wildcard $(REPO)/rtl/include/*.vh))
PLAIN     = $(shell cd $(REPO) && grep -LE '^\s*(always|initial)\b|\bfunction\b' $(RTL_FILES))
UNITS     := $(notdir $(patsubst %/,%,$(dir $(wildcard $(REPO)/dv/unit/*/Makefile))))

# The miss testbench names its run target test, the others run. The
# translation units are built once per seed, so one seed is run here.
UNIT_GOAL_miss := test
UNIT_GOAL      = $(or $(UNIT_GOAL_$(1)),run)
UNIT_ARGS_gpu_tu  := SEEDS=1
UNIT_ARGS_mesi_tu := SEEDS=1

# The top-level builds take the coverage switches and the cover points through
# the verilator command, because dv/Makefile keeps its own flags.
TOP_VERILATOR := $(VERILATOR) --coverage-line --coverage-user $(POINTS)

.PHONY: all unit $(addprefix unit-,$(UNITS)) top merge report clean

# The unit and top-level runs share nothing, so PARALLEL=2 puts them side by
# side. Each one builds and runs with JOBS jobs.
all:
	$(MAKE) --no-print-directory -j $(PARALLEL) unit top
	$(MAKE) --no-print-directory report

# ----------------------------------------------------------------------------
# Unit testbenches
# ----------------------------------------------------------------------------
unit: $(addprefix unit-,$(UNITS))

$(addprefix unit-,$(UNITS)): unit-%:
	@mkdir -p $(DATA)/unit
	@rm -f $(DATA)/unit/$*_*.dat
	@echo "coverage: unit $*"
	@$(MAKE) --no-print-directory -C $(REPO)/dv/unit/$* $(call UNIT_GOAL,$*) $(UNIT_ARGS_$*) ROOT=$(REPO) \
	  BUILD=$(BUILD)/unit/$* COVERAGE=$(DATA)/unit > $(BUILD)/unit_$*.log 2>&1 \
	  || { tail -20 $(BUILD)/unit_$*.log; echo "coverage: unit $* failed"; exit 1; }

# ----------------------------------------------------------------------------
# Top-level tests
# ----------------------------------------------------------------------------
# Every build named in the test list is made under BUILD with the coverage
# switches, and every list line writes its own coverage file. Each line also
# gets +coverage, so a known failure of the coverage builds alone can name it.
# The known failures are copied next to the list because the runner looks for
# them there. A run stopped by an assertion writes no coverage file, which
# fails the target unless the line is a known failure, and is listed.
top:
	@mkdir -p $(DATA)/top $(BUILD)/top
	@rm -f $(DATA)/top/*.dat $(BUILD)/top/results/*.res
	@for b in $(TOP_BUILDS); do \
	  [ $(REPO)/$(POINTS) -nt $(BUILD)/top/$$b/Vshn_tb_top ] && rm -f $(BUILD)/top/$$b/Vshn_tb_top; true; \
	done
	cp $(REPO)/dv/tests/known_failures.txt $(BUILD)/top/known_failures.txt
	awk '/^[ \t]*(#|$$)/ {print; next} {print $$0 " +coverage +verilator+coverage+file+$(DATA)/top/" NR ".dat"}' \
	  $(LIST) > $(BUILD)/top/tests.list
	@rc=0; env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) --no-print-directory -C $(REPO)/dv test \
	  LIST=$(BUILD)/top/tests.list BUILD=$(BUILD)/top JOBS=$(JOBS) VERILATOR="$(TOP_VERILATOR)" \
	  | tee $(BUILD)/top/summary.txt; \
	  [ $${PIPESTATUS[0]} -eq 0 ] || rc=1; \
	  for n in $$(awk '!/^[ \t]*(#|$$)/ {print NR}' $(LIST)); do \
	    [ -s $(DATA)/top/$$n.dat ] && continue; \
	    if grep -q "/top/$$n\.dat .*\[known:" $(BUILD)/top/summary.txt; then \
	      echo "coverage: test list line $$n, a known failure, wrote no coverage data"; \
	    else \
	      echo "coverage: test list line $$n wrote no coverage data"; \
	    fi; \
	  done | tee $(BUILD)/top/missing.txt; \
	  grep -qv "known failure" $(BUILD)/top/missing.txt && rc=1; exit $$rc

# ----------------------------------------------------------------------------
# Merge, annotate and summarize
# ----------------------------------------------------------------------------
# Unit testbenches name sources by absolute path and the top level by path
# in the repository, so the prefix is stripped before the merge. Only RTL is
# annotated, because the unit testbench sources are named relative to their
# own folders.
merge:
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
