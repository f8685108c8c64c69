# ============================================================================
# Makefile : data array and merge unit tests
# ============================================================================

SHELL     := /bin/bash
ROOT      := $(abspath ../../..)
BUILD     ?= $(ROOT)/build/unit/data
VERILATOR ?= verilator
JOBS      ?= $(shell nproc)
# the simulations are short, so the C++ is built without optimization
OPT       ?= OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1
VFLAGS    := --binary --timing --assert -MAKEFLAGS "$(OPT)" --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
             -I$(ROOT)/rtl/include -j $(JOBS) --x-assign unique --x-initial unique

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

RTL       := $(ROOT)/rtl/common/shn_ram_1rw.v \
             $(ROOT)/rtl/common/shn_ram_1r1w.v \
             $(ROOT)/rtl/common/shn_secded_enc.v \
             $(ROOT)/rtl/common/shn_secded_dec.v \
             $(ROOT)/rtl/llc/shn_llc_amo.v \
             $(ROOT)/rtl/llc/shn_llc_merge.v \
             $(ROOT)/rtl/llc/shn_llc_data_bank.v \
             $(ROOT)/rtl/llc/shn_llc_data.v \
             $(ROOT)/rtl/sva/shn_llc_data_chk.sv
VERDICT   := $(ROOT)/dv/tb/shn_tb_verdict_pkg.sv $(ROOT)/dv/tb/shn_tb_verdict.cpp

# name : line bytes : clients : seeds
CONFIGS   := l64:64:32:1,2 \
             l128:128:2:3

.PHONY: run secded data clean

run: secded data

secded: $(BUILD)/secded/Vtb_secded
	$(BUILD)/secded/Vtb_secded +verilator+rand+reset+2 +verilator+seed+1 $(if $(COVERAGE),+verilator+coverage+file+$(COVERAGE)/data_secded.dat)

$(BUILD)/secded/Vtb_secded: tb_secded.sv $(RTL) $(VERDICT)
	mkdir -p $(BUILD)/secded
	$(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/secded --top-module tb_secded \
	  $(ROOT)/rtl/common/shn_secded_enc.v $(ROOT)/rtl/common/shn_secded_dec.v $(VERDICT) tb_secded.sv

data:
	@set -e; for cfg in $(CONFIGS); do \
	  IFS=: read -r name line clients seeds <<< "$$cfg"; \
	  mkdir -p $(BUILD)/$$name; \
	  $(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/$$name --top-module tb_data \
	    -GLINE_BYTES=$$line -GNUM_CLIENTS=$$clients $(RTL) $(VERDICT) tb_data.sv >/dev/null; \
	  for seed in $${seeds//,/ }; do \
	    $(BUILD)/$$name/Vtb_data +shn_ram_random +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed \
	      $(if $(COVERAGE),+verilator+coverage+file+$(COVERAGE)/data_$${name}_$$seed.dat); \
	  done; \
	done

clean:
	rm -rf $(BUILD)
