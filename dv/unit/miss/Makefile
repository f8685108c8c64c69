# ============================================================================
# Makefile : miss unit testbench
# ============================================================================

ROOT      ?= ../../..
BUILD     ?= $(ROOT)/build/miss
VERILATOR ?= verilator
JOBS      ?= $(shell nproc)

RTL := $(ROOT)/rtl/common/shn_fifo.v \
       $(ROOT)/rtl/common/shn_ram_1r1w.v \
       $(ROOT)/rtl/common/shn_ram_1r1w_lw.v \
       $(ROOT)/rtl/llc/shn_llc_axi_rd.v \
       $(ROOT)/rtl/llc/shn_llc_axi_wr.v \
       $(ROOT)/rtl/llc/shn_llc_vbuf.v \
       $(ROOT)/rtl/llc/shn_llc_miss.v \
       $(ROOT)/rtl/sva/shn_llc_miss_chk.sv

TB  := $(ROOT)/dv/tb/shn_tb_verdict_pkg.sv \
       $(ROOT)/dv/tb/shn_tb_verdict.cpp \
       $(ROOT)/dv/tb/shn_tb_pkg.sv \
       $(ROOT)/dv/tb/shn_tb_axi_mem.sv \
       shn_tb_miss_pkg.sv \
       shn_tb_miss.sv

# ----------------------------------------------------------------------------
# Builds: full size and the parameter corners
# ----------------------------------------------------------------------------

PARAMS_full    := -GNUM_TRACKERS=48 -GNUM_VBUFS=8 -GLINE_BYTES=64  -GPADDR_WIDTH=48
PARAMS_line128 := -GNUM_TRACKERS=16 -GNUM_VBUFS=4 -GLINE_BYTES=128 -GPADDR_WIDTH=52
PARAMS_small   := -GNUM_TRACKERS=8  -GNUM_VBUFS=2 -GLINE_BYTES=64  -GPADDR_WIDTH=40
PARAMS_onebuf  := -GNUM_TRACKERS=64 -GNUM_VBUFS=1 -GLINE_BYTES=128 -GPADDR_WIDTH=48

CONFIGS := full line128 small onebuf

# config:test:seed
RUNS := full:basic:1 full:random:1 full:random:2 full:random:3 full:errors:1 full:reset:1 \
        full:wpt_full:1 full:bandwidth:1 full:w_stream:1 \
        line128:basic:1 line128:random:4 line128:errors:2 line128:reset:2 line128:wpt_full:2 \
        line128:w_stream:2 line128:w_stream:3 \
        small:basic:1 small:random:5 small:errors:3 small:reset:3 small:wpt_full:3 small:w_stream:3 \
        onebuf:basic:1 onebuf:random:6 onebuf:errors:4 onebuf:reset:4 onebuf:wpt_full:4 onebuf:w_stream:4

# the simulations are short, so the C++ is built without optimization
OPT       ?= OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1
VFLAGS := --binary --timing --assert -MAKEFLAGS "$(OPT)" -j $(JOBS) -O2 --x-assign unique --x-initial unique \
          -I$(ROOT)/rtl/include -I$(ROOT)/dv/tb -Wno-fatal -Wno-WIDTH -Wno-UNUSED -Wno-DECLFILENAME \
          --top-module shn_tb_miss --timescale 1ns/1ps

# coverage data, one file per run, written only when COVERAGE names a folder
COVERAGE  ?=
ifneq ($(COVERAGE),)
VFLAGS    += --coverage-line --coverage-user
else
# Every output file is compiled on its own, so a mutant copy takes the files
# its fault leaves unchanged from the compiler cache. Verilator would join
# them into one file per build job.
VFLAGS    += --output-groups 0
endif

.PHONY: all run test lint clean $(CONFIGS)

all: test

run: test

$(CONFIGS): %: $(BUILD)/%/Vshn_tb_miss

$(BUILD)/%/Vshn_tb_miss: $(RTL) $(TB)
	@mkdir -p $(BUILD)
	$(VERILATOR) $(VFLAGS) $(PARAMS_$*) --Mdir $(BUILD)/$* -o Vshn_tb_miss $(RTL) $(TB) \
	  > $(BUILD)/$*.build.log 2>&1 || (cat $(BUILD)/$*.build.log; exit 1)

# Each run leaves a log; a run passes only if it exits 0 and prints PASS.
test: $(foreach c,$(CONFIGS),$(BUILD)/$(c)/Vshn_tb_miss)
	@fail=0; for run in $(RUNS); do \
	  cfg=$${run%%:*}; rest=$${run#*:}; test=$${rest%%:*}; seed=$${rest#*:}; \
	  log=$(BUILD)/$$cfg.$$test.$$seed.log; \
	  if $(BUILD)/$$cfg/Vshn_tb_miss +test=$$test +verilator+seed+$$seed \
	       +verilator+rand+reset+2 +shn_ram_random \
	       $(if $(COVERAGE),+verilator+coverage+file+$(COVERAGE)/miss_$${cfg}_$${test}_$$seed.dat) > $$log 2>&1 && grep -q "^PASS" $$log; then \
	    echo "PASS $$cfg $$test seed $$seed"; \
	  else \
	    echo "FAIL $$cfg $$test seed $$seed ($$log)"; fail=1; \
	  fi; \
	  grep "^BANDWIDTH" $$log || true; \
	done; exit $$fail

lint:
	$(VERILATOR) --lint-only -Wall -I$(ROOT)/rtl/include $(filter %.v,$(RTL)) --top-module shn_llc_miss
	slang -I$(ROOT)/rtl/include $(filter %.v,$(RTL)) --top shn_llc_miss

clean:
	rm -rf $(BUILD)
