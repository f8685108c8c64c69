# ============================================================================
# Makefile : RTL line, branch and cover-point coverage
# ============================================================================

SHELL     := /bin/bash
REPO      := $(abspath ../..)
BUILD     ?= $(REPO)/build/cov
VERILATOR ?= verilator
VCOV      ?= verilator_coverage
JOBS      ?= 4
THRESHOLD ?= 90
PARALLEL  ?= 4
TOP_BUILDS := main acc big

DATA      := $(BUILD)/data
POINTS    := dv/coverage/shn_cov_points.sv
RTL_FILES  = $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' $(REPO)/rtl/shn_llc_full.f $(REPO)/rtl/shn_llc_accel.f | sort -u)
UNITS     := data gpu_tu ingress mesi_tu miss netport regs slice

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

# The unit and top-level runs share nothing, so they go side by side.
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
# The three builds run side by side, each outside the jobserver, because
# Verilator's own compile make would otherwise wait for tokens of this one.
# Every line of the test list gets its own coverage file. The known failures
# are copied next to the list because the runner looks for them there.
top:
	@mkdir -p $(DATA)/top $(BUILD)/top
	@rm -f $(DATA)/top/*.dat
	@for b in $(TOP_BUILDS); do \
	  [ $(REPO)/$(POINTS) -nt $(BUILD)/top/$$b/Vshn_tb_top ] && rm -f $(BUILD)/top/$$b/Vshn_tb_top; true; \
	done
	@pids=""; for b in $(TOP_BUILDS); do \
	  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) --no-print-directory -C $(REPO)/dv \
	    $(BUILD)/top/$$b/Vshn_tb_top BUILD=$(BUILD)/top JOBS=$(JOBS) VERILATOR="$(TOP_VERILATOR)" & \
	  pids="$$pids $$!"; \
	done; rc=0; for p in $$pids; do wait $$p || rc=1; done; exit $$rc
	cp $(REPO)/dv/tests/known_failures.txt $(BUILD)/top/known_failures.txt
	awk '/^[ \t]*(#|$$)/ {print; next} {print $$0 " +verilator+coverage+file+$(DATA)/top/" NR ".dat"}' \
	  $(REPO)/dv/tests/tests.list > $(BUILD)/top/tests.list
	BUILD=$(BUILD)/top JOBS=$(JOBS) bash $(REPO)/dv/tests/run.sh $(BUILD)/top/tests.list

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
	@awk -v threshold=$(THRESHOLD) -v listed="$(RTL_FILES)" -f $(REPO)/dv/coverage/summary.awk \
	  $(REPO)/dv/coverage/exclusions.txt $(BUILD)/merged.dat | tee $(BUILD)/summary.txt; \
	  rc=$${PIPESTATUS[0]}; \
	  awk -v file=$(POINTS) -f $(REPO)/dv/coverage/points.awk $(BUILD)/merged.dat | tee $(BUILD)/points.txt; \
	  rp=$${PIPESTATUS[0]}; \
	  echo "coverage: annotated sources in $(BUILD)/annotated"; \
	  [ $$rc -eq 0 ] && [ $$rp -eq 0 ]

clean:
	rm -rf $(BUILD)
