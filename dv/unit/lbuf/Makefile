# ============================================================================
# Makefile : line buffer unit test
# ============================================================================

ROOT      := $(abspath ../../..)
BUILD     ?= $(ROOT)/build/unit/lbuf
VERILATOR ?= verilator
JOBS      ?= $(shell nproc)
SEED      ?= 1

SRCS      := $(ROOT)/rtl/common/shn_ram_1r1w.v \
             $(ROOT)/rtl/common/shn_ram_1r1w_lw.v \
             $(ROOT)/rtl/llc/shn_llc_lbuf.v \
             $(ROOT)/rtl/sva/shn_llc_lbuf_chk.sv \
             $(ROOT)/dv/tb/shn_tb_verdict_pkg.sv \
             $(ROOT)/dv/tb/shn_tb_verdict.cpp
# the simulations are short, so the C++ is built without optimization
OPT       ?= OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1
VFLAGS    := --binary --timing --assert -j $(JOBS) -MAKEFLAGS "$(OPT)" \
             -I$(ROOT)/rtl/include --top-module tb_lbuf --x-assign unique --x-initial unique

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

# the slice build, and 128-byte lines with few trackers
CFG_WIDE  := -GNUM_TRACKERS=8 -GLINE_BYTES=128

.PHONY: run
run: $(BUILD)/default/Vtb_lbuf $(BUILD)/wide/Vtb_lbuf
	$(BUILD)/default/Vtb_lbuf +shn_ram_random +verilator+rand+reset+2 +verilator+seed+$(SEED) $(if $(COVERAGE),+verilator+coverage+file+$(COVERAGE)/lbuf_default.dat) \
	  | tee $(BUILD)/default/run.log
	grep -q "^PASS" $(BUILD)/default/run.log
	$(BUILD)/wide/Vtb_lbuf +shn_ram_random +verilator+rand+reset+2 +verilator+seed+$(SEED) $(if $(COVERAGE),+verilator+coverage+file+$(COVERAGE)/lbuf_wide.dat) \
	  | tee $(BUILD)/wide/run.log
	grep -q "^PASS" $(BUILD)/wide/run.log

$(BUILD)/default/Vtb_lbuf: tb_lbuf.sv $(SRCS)
	mkdir -p $(BUILD)/default
	$(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/default -o Vtb_lbuf $(SRCS) tb_lbuf.sv \
	  > $(BUILD)/default/build.log

$(BUILD)/wide/Vtb_lbuf: tb_lbuf.sv $(SRCS)
	mkdir -p $(BUILD)/wide
	$(VERILATOR) $(VFLAGS) $(CFG_WIDE) --Mdir $(BUILD)/wide -o Vtb_lbuf $(SRCS) tb_lbuf.sv \
	  > $(BUILD)/wide/build.log
