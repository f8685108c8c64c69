# ============================================================================
# Makefile : netport unit test
# ============================================================================

ROOT      := $(abspath ../../..)
BUILD     ?= $(ROOT)/build/unit/netport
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
             -I$(ROOT)/rtl/include --top-module tb_netport --x-assign unique --x-initial unique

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

# default depths, and the smallest and largest legal buffers
CFG_SMALL := -GREQ_GEN_DEPTH=1 -GREQ_WB_DEPTH=1 -GRSP_IN_DEPTH=16 -GDAT_IN_DEPTH=2

.PHONY: run
run: $(BUILD)/default/Vtb_netport $(BUILD)/small/Vtb_netport
	$(BUILD)/default/Vtb_netport +verilator+rand+reset+2 +verilator+seed+$(SEED) $(if $(COVERAGE),+verilator+coverage+file+$(COVERAGE)/netport_default.dat)
	$(BUILD)/small/Vtb_netport +verilator+rand+reset+2 +verilator+seed+$(SEED) $(if $(COVERAGE),+verilator+coverage+file+$(COVERAGE)/netport_small.dat)

$(BUILD)/default/Vtb_netport: tb_netport.sv $(EDGE_SRCS) $(VERDICT)
	mkdir -p $(BUILD)/default
	$(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/default -o Vtb_netport $(EDGE_SRCS) $(VERDICT) tb_netport.sv \
	  > $(BUILD)/default/build.log

$(BUILD)/small/Vtb_netport: tb_netport.sv $(EDGE_SRCS) $(VERDICT)
	mkdir -p $(BUILD)/small
	$(VERILATOR) $(VFLAGS) $(CFG_SMALL) --Mdir $(BUILD)/small -o Vtb_netport $(EDGE_SRCS) $(VERDICT) tb_netport.sv \
	  > $(BUILD)/small/build.log
