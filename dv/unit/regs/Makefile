# ============================================================================
# Makefile : register block unit test
# ============================================================================

ROOT      := $(abspath ../../..)
BUILD     ?= $(ROOT)/build/unit/regs
VERILATOR ?= verilator
JOBS      ?= $(shell nproc)
SEED      ?= 1

EDGE_SRCS := $(ROOT)/rtl/common/shn_fifo.v \
             $(ROOT)/rtl/common/shn_rr_arb.v \
             $(ROOT)/rtl/common/shn_link_credit.v \
             $(ROOT)/rtl/llc/shn_llc_netport.v \
             $(ROOT)/rtl/llc/shn_llc_ingress.v \
             $(ROOT)/rtl/llc/shn_llc_regs.v \
             $(ROOT)/rtl/llc/shn_llc_regs_log.v \
             $(ROOT)/rtl/llc/shn_llc_regs_maint.v \
             $(ROOT)/rtl/sva/shn_fifo_chk.sv \
             $(ROOT)/rtl/sva/shn_llc_netport_chk.sv \
             $(ROOT)/rtl/sva/shn_link_credit_chk.sv \
             $(ROOT)/rtl/sva/shn_bind_link.sv \
             $(ROOT)/rtl/sva/shn_llc_ingress_chk.sv \
             $(ROOT)/rtl/sva/shn_llc_regs_chk.sv \
             $(ROOT)/rtl/sva/shn_bind_edge.sv
VERDICT   := $(ROOT)/dv/tb/shn_tb_verdict_pkg.sv $(ROOT)/dv/tb/shn_tb_verdict.cpp
# the simulations are short, so the C++ is built without optimization
OPT       ?= OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1
VFLAGS    := --binary --timing --assert -j $(JOBS) -MAKEFLAGS "$(OPT)" \
             -I$(ROOT)/rtl/include --top-module tb_regs --x-assign unique --x-initial unique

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

# the full-size configuration, three slices, and one small slice
CFG_full  := -GNUM_SLICES=8 -GFULL_SIZE=1
CFG_three := -GNUM_SLICES=3 -GS_CAPABLE_RESET=32\'h0000_5A5A
CFG_small := -GNUM_SLICES=1 -GNUM_SETS=16 -GNUM_WAYS=4 -GLINE_BYTES=128 -GNUM_CLIENTS=2 \
             -GNUM_TRACKERS=8 -GPADDR_WIDTH=40 -GSHARERS_EN=0 -GNUM_VBUFS=1
CONFIGS   := full three small

.PHONY: run
run: $(foreach c,$(CONFIGS),$(BUILD)/$(c)/Vtb_regs)
	@set -e; for c in $(CONFIGS); do echo "config $$c"; \
	  $(BUILD)/$$c/Vtb_regs +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	  $(if $(COVERAGE),+verilator+coverage+file+$(COVERAGE)/regs_$$c.dat); done

$(BUILD)/%/Vtb_regs: tb_regs.sv $(EDGE_SRCS) $(VERDICT)
	mkdir -p $(BUILD)/$*
	$(VERILATOR) $(VFLAGS) $(CFG_$*) --Mdir $(BUILD)/$* -o Vtb_regs $(EDGE_SRCS) $(VERDICT) tb_regs.sv \
	  > $(BUILD)/$*/build.log
