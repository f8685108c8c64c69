# ============================================================================
# Makefile : one-slice smoke testbench
# ============================================================================

ROOT      ?= ../../..
BUILD     ?= $(ROOT)/build/unit_slice
VERILATOR ?= verilator
JOBS      ?= $(shell nproc)
SEED      ?= 1

RTL_FILES := $(wildcard $(ROOT)/rtl/common/*.v) $(wildcard $(ROOT)/rtl/llc/*.v)
SVA_FILES := $(ROOT)/rtl/sva/shn_llc_core_chk.sv $(ROOT)/rtl/sva/shn_bind_core.sv \
             $(ROOT)/rtl/sva/shn_llc_maint_chk.sv $(ROOT)/rtl/sva/shn_bind_maint.sv \
             $(ROOT)/rtl/sva/shn_llc_tp_ram_chk.sv $(ROOT)/rtl/sva/shn_llc_shr_chk.sv \
             $(ROOT)/rtl/sva/shn_llc_lbuf_chk.sv $(ROOT)/rtl/sva/shn_fifo_ram_chk.sv \
             $(ROOT)/rtl/sva/shn_fifo_ram_formal_chk.sv $(ROOT)/rtl/sva/shn_fifo_formal_chk.sv \
             $(ROOT)/rtl/sva/shn_rr_arb_formal_chk.sv $(ROOT)/rtl/sva/shn_llc_trk_age_formal_chk.sv \
             $(ROOT)/rtl/sva/shn_llc_trk_iss_chk.sv $(ROOT)/rtl/sva/shn_llc_trk_hold_chk.sv \
             $(ROOT)/rtl/sva/shn_llc_tp_formal_chk.sv $(ROOT)/rtl/sva/shn_llc_vbuf_formal_chk.sv \
             $(ROOT)/rtl/sva/shn_llc_owner_formal_chk.sv $(ROOT)/rtl/sva/shn_llc_shr_formal_chk.sv \
             $(ROOT)/rtl/sva/shn_llc_tp_dec_chk.sv
TB_FILES  := $(ROOT)/dv/tb/shn_tb_verdict_pkg.sv $(ROOT)/dv/tb/shn_tb_verdict.cpp $(ROOT)/dv/tb/shn_tb_pkg.sv \
             $(ROOT)/dv/tb/shn_tb_axi_mem.sv tb_slice.sv

# the simulations are short, so the C++ is built without optimization
OPT       ?= OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1
VFLAGS := --binary --timing --assert -MAKEFLAGS "$(OPT)" -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
          -I$(ROOT)/rtl/include -I$(ROOT)/dv/tb --top-module tb_slice -Mdir $(BUILD) -o tb_slice \
          --x-assign unique --x-initial unique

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

# random flops, variables and RAM rows at the start of every run
RUN_ARGS  := +shn_ram_random +verilator+rand+reset+2 +verilator+seed+$(SEED)

.PHONY: run test build clean

run: test accel perf perf_accel

test: build
	$(BUILD)/tb_slice $(RUN_ARGS) $(if $(COVERAGE),+verilator+coverage+file+$(COVERAGE)/slice_full.dat) | tee $(BUILD)/tb_slice.log
	grep -q "^PASS" $(BUILD)/tb_slice.log

build: $(BUILD)/tb_slice

$(BUILD)/tb_slice: $(RTL_FILES) $(SVA_FILES) $(TB_FILES)
	$(VERILATOR) $(VFLAGS) $(RTL_FILES) $(SVA_FILES) $(TB_FILES)

clean:
	rm -rf $(BUILD)

# uniform hit mix throughput, 48 trackers
.PHONY: perf
perf: $(BUILD)/perf/tb_slice
	$(BUILD)/perf/tb_slice $(RUN_ARGS) $(if $(COVERAGE),+verilator+coverage+file+$(COVERAGE)/slice_perf.dat) | tee $(BUILD)/perf/tb_slice.log
	grep -q "^PASS" $(BUILD)/perf/tb_slice.log

$(BUILD)/perf/tb_slice: $(RTL_FILES) $(SVA_FILES) $(TB_FILES)
	@mkdir -p $(BUILD)/perf
	$(VERILATOR) $(VFLAGS) -Mdir $(BUILD)/perf -DSLICE_PERF $(RTL_FILES) $(SVA_FILES) $(TB_FILES)

# the same mix without ReqS, on the accelerator-only slice
.PHONY: perf_accel
perf_accel: $(BUILD)/perf_accel/tb_slice
	$(BUILD)/perf_accel/tb_slice $(RUN_ARGS) $(if $(COVERAGE),+verilator+coverage+file+$(COVERAGE)/slice_perf_accel.dat) | tee $(BUILD)/perf_accel/tb_slice.log
	grep -q "^PASS" $(BUILD)/perf_accel/tb_slice.log

$(BUILD)/perf_accel/tb_slice: $(RTL_FILES) $(SVA_FILES) $(TB_FILES)
	@mkdir -p $(BUILD)/perf_accel
	$(VERILATOR) $(VFLAGS) -Mdir $(BUILD)/perf_accel -DSLICE_PERF -DSLICE_ACCEL $(RTL_FILES) $(SVA_FILES) $(TB_FILES)

# accelerator-only build, no sharer directory
.PHONY: accel
accel: $(BUILD)/accel/tb_slice
	$(BUILD)/accel/tb_slice $(RUN_ARGS) $(if $(COVERAGE),+verilator+coverage+file+$(COVERAGE)/slice_accel.dat) | tee $(BUILD)/accel/tb_slice.log
	grep -q "^PASS" $(BUILD)/accel/tb_slice.log

$(BUILD)/accel/tb_slice: $(RTL_FILES) $(SVA_FILES) $(TB_FILES)
	@mkdir -p $(BUILD)/accel
	$(VERILATOR) $(VFLAGS) -Mdir $(BUILD)/accel -DSLICE_ACCEL $(RTL_FILES) $(SVA_FILES) $(TB_FILES)
